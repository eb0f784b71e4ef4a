Width study of the front end and CD compensation
================================================

Every internal word of the front end and the CD compensation was sized with
the fixed-point model and its penalty measured against a floating-point chain.
The front end and the CD compensation together hold 0.10 dB of the 0.5 dB
implementation budget (0.03 dB for the front end and 0.07 dB for the CD
compensation), which leaves 0.40 dB for the MIMO equalizer, the NCO, carrier
recovery and the decimations. The shipped widths use 0.009 dB of that share.

Method
------

The signal is DP-16QAM at 32 Gbaud with a root-raised-cosine roll-off of 0.1,
at two samples per symbol, through the largest dispersion whose delay spread
over the occupied band fits in the overlap (24,814 ps/nm at N = 2048 and
5,317 ps/nm at N = 256), with no noise and no other impairment. The 8-bit ADC
clips at four times the RMS of a lane, so a lane has an RMS of 32 ADC LSB. The
front end runs with every correction enabled (DC removal with a shift of 6,
skew codes 4, −4, 2 and −2, IQ coefficients of a few percent off unity, and a
manual gain that sets the FE RMS to 64 FE LSB per component, the design point
of the transforms), and the CD compensation is provisioned with the same
dispersion.

The fixed-point chain is the bit-accurate model of ``dv/dsc_model`` with each
width made a parameter (``dv/dsc_model/widths.py``). At the shipped widths it
equals the model exactly, which ``dv/tests/test_widths.py`` checks at both
sizes. The reference takes the same ADC samples through the same front-end
operations in double precision, with the unrounded DC estimate and skew taps
and the exact coefficients, and then through a double-precision overlap-save
filter with the exact response for the provisioned β. The ADC quantization is
common to both and is not counted.

A width that is varied keeps the headroom of its word, so one more bit is one
more fraction bit. The forward internal width follows the FE width as the
transform's ``IN_W + 4`` does, and the width of the inverse input is also its
internal width. The twiddle width covers the 2048-entry table and the W_8
constant. The H_CD phase terms are the 16-bit ``slope16``, ``base16``,
``row16`` and θ, and the phase address is ψ. The DC estimate ``D`` (32 bits)
and the AGC loop are not varied.

The error is the difference between the two CD outputs, first block excluded,
measured within ±18 GHz (the error outside the occupied band is removed by
the later filters). Its signal-to-error ratio SNR_err is taken as an Es/N0,
which overstates the error by about 0.5 dB because the measurement band is
wider than the symbol rate. The penalty is that of an independent noise at the
16QAM operating point of Es/N0 = 16 dB:

.. code-block:: text

   penalty = 10·log10(1 + 10^((16 − SNR_err)/10))   dB

The own penalty of one width is measured with every other width four bits
wider than shipped, from the error power above that configuration's floor
(67.6 dB). The total penalty is measured with every other width at its shipped
value.

Shipped widths
--------------

At full size (P = 160, N = 2048), measured by
``python3 scripts/width_study.py --table budget --size full``:

.. list-table::
   :header-rows: 1

   * - Word
     - Shipped bits
     - Own SNR_err (dB)
     - Own penalty (dB)
   * - FE output (``DSC_FE_W``)
     - 10
     - 49.5
     - 0.0020
   * - DC-removed sample ``y``
     - 11
     - 53.0
     - 0.0009
   * - skew output ``z``
     - 11
     - 53.0
     - 0.0009
   * - skew taps
     - 12
     - 60.1
     - 0.0002
   * - IQ coefficients a, b, c
     - 16
     - above 80
     - 0.0000
   * - manual gain
     - 16
     - above 80
     - 0.0000
   * - forward internal
     - 14
     - 51.4
     - 0.0012
   * - forward output
     - 14
     - 64.3
     - 0.0001
   * - twiddle table
     - 12
     - 64.4
     - 0.0001
   * - H_CD coefficient
     - 12
     - 68.0
     - 0.0000
   * - H_CD phase terms
     - 16
     - 72.0
     - 0.0000
   * - H_CD phase address ψ
     - 11
     - 61.0
     - 0.0001
   * - H multiply output, inverse input
     - 14
     - 54.4
     - 0.0006
   * - inverse output (``DSC_CD_W``)
     - 10
     - 49.4
     - 0.0020

.. list-table::
   :header-rows: 1

   * - Unit
     - Own SNR_err (dB)
     - Penalty (dB)
     - Share (dB)
   * - front end
     - 46.5
     - 0.0039
     - 0.03
   * - CD compensation
     - 46.2
     - 0.0041
     - 0.07
   * - both, measured together
     - 42.9
     - 0.0090
     - 0.10

The same command with ``--cd 25000`` gives 42.9 dB and 0.0089 dB at the
reference channel's 25,000 ps/nm, whose spread of 451 samples is slightly
more than the overlap. ``--seed 2`` gives 42.7 dB and 0.0092 dB. At the
reduced size (P = 16, N = 256) the same figures are 43.3 dB and 0.0081 dB.

Sweeps
------

Each width was varied alone at the reduced size, measured by
``python3 scripts/width_study.py --table sweep --size reduced``. The own
penalty (dB) is given at each value, and the total penalty at one step below
the shipped value. ``--size full`` gives figures that differ by less than
0.002 dB within one bit of each shipped value.

.. list-table::
   :header-rows: 1

   * - Word
     - Shipped
     - Own penalty at the values swept
     - Total, one step narrower
   * - FE output (``DSC_FE_W``)
     - 10
     - 8: 0.0317, 9: 0.0079, 10: 0.0020, 11: 0.0005, 12: 0.0001
     - 0.0171
   * - DC-removed sample ``y``
     - 11
     - 9: 0.0145, 10: 0.0034, 11: 0.0009, 12: 0.0002, 13: 0.0001
     - 0.0106
   * - skew output ``z``
     - 11
     - 9: 0.0139, 10: 0.0035, 11: 0.0009, 12: 0.0002, 13: 0.0001
     - 0.0096
   * - skew taps
     - 12
     - 8: 0.0264, 9: 0.0056, 10: 0.0013, 11: 0.0001, 12: 0.0002, 14: 0.0000
     - 0.0077
   * - IQ coefficients a, b, c
     - 16
     - 10: 0.0001, 12: 0.0000, 14: 0.0000, 16: 0.0000, 18: 0.0000
     - 0.0081 (at 14)
   * - manual gain
     - 16
     - 10: 0.0019, 12: 0.0001, 14: 0.0000, 16: 0.0000, 18: 0.0000
     - 0.0080 (at 14)
   * - forward internal
     - 14
     - 12: 0.0229, 13: 0.0060, 14: 0.0016, 15: 0.0005, 16: 0.0002
     - 0.0113
   * - forward output
     - 14
     - 12: 0.0020, 13: 0.0005, 14: 0.0001, 15: 0.0000, 16: 0.0000
     - 0.0099
   * - twiddle table
     - 12
     - 9: 0.0443, 10: 0.0035, 11: 0.0037, 12: 0.0000, 13: 0.0000, 14: 0.0000
     - 0.0143
   * - H_CD coefficient
     - 12
     - 9: 0.0017, 10: 0.0005, 11: 0.0001, 12: 0.0000, 13: 0.0000, 14: 0.0000
     - 0.0081
   * - H_CD phase terms
     - 16
     - 12: 0.0038, 13: 0.0010, 14: 0.0003, 15: 0.0001, 16: 0.0000, 18: 0.0000
     - 0.0082
   * - H_CD phase address ψ
     - 11
     - 8: 0.0098, 9: 0.0022, 10: 0.0004, 11: 0.0001, 12: 0.0000, 13: 0.0000
     - 0.0083
   * - H multiply output, inverse input
     - 14
     - 12: 0.0075, 13: 0.0019, 14: 0.0005, 15: 0.0002, 16: 0.0000
     - 0.0104
   * - inverse output (``DSC_CD_W``)
     - 10
     - 8: 0.0312, 9: 0.0079, 10: 0.0020, 11: 0.0005, 12: 0.0001
     - 0.0139

The twiddle width of 11 bits measures worse than 10 because the W_8 constant
rounds poorly at that width (91/128 against 0.7071). With an exact W_8
constant the total at 11 bits is 43.2 dB instead of 40.8 dB. A skew tap width
of 11 bits measures slightly better than 12, and both are far below the
share.

Findings
--------

Every shipped width fits its share by a factor of ten. The two bus widths
``DSC_FE_W`` and ``DSC_CD_W`` and the forward internal width carry most of the
error, at about 0.002 dB each. Judged against the share alone, every width
could lose one bit (the last column of the sweep table).

These widths are wasteful by the measurement, because narrower values cost no
measurable penalty:

- The IQ multiplies use 16-bit coefficients, but 12 bits cost below 0.0001 dB.
  The registers can stay 16 bits with the multiplies taking the upper 12.
- The gain multiply uses a 16-bit gain, but 12 bits cost 0.0001 dB.
- The H_CD coefficient uses 12 bits, but 10 bits cost 0.0005 dB, and the H
  multiply is three products per bin, each as wide as the coefficient.
- The H_CD phase address ψ uses 11 bits, but 10 bits cost 0.0004 dB and halve
  the sine table.
- The H_CD phase terms use 16 bits, but 14 bits cost 0.0003 dB.
- The forward output uses 14 bits, but 13 bits cost 0.0005 dB.

Taken together with skew taps of 11 bits, these trims give 41.6 dB and
0.0119 dB at full size against 42.9 dB and 0.0090 dB shipped, measured by
``python3 scripts/width_study.py --table trimmed --size full``. No shipped width
is short.

The area these widths cost is measured per unit in the Area section of
Synthesis and timing. At full size the H_CD multiply alone is about
0.24 mm² after synthesis, so the coefficient trim is the largest of them.

Loading
-------

The same shipped widths at other FE levels, measured by
``python3 scripts/width_study.py --table loading --size full``:

.. list-table::
   :header-rows: 1

   * - FE RMS per component (FE LSB)
     - SNR_err (dB)
     - Penalty (dB)
   * - 32
     - 38.1
     - 0.0266
   * - 45
     - 41.0
     - 0.0137
   * - 64
     - 42.9
     - 0.0090
   * - 90
     - 45.4
     - 0.0049
   * - 128
     - 47.3
     - 0.0032
   * - 181
     - 33.2
     - 0.0817
   * - 256
     - 20.4
     - 1.3479

The AGC reset target puts the FE RMS at 128, the best of these levels, where
the ADC full scale maps onto the FE full scale. At 3 dB above it about 1% of
the FE components saturate, so the target must not be raised above the reset
value.

Running the study
-----------------

``make width-study`` runs the sweep at the reduced size and the budget,
trimmed and loading tables at full size. Every run is seeded (seed 1 unless
``--seed`` is given) and takes under a minute. ``dv/tests/test_widths.py``
checks that the parameterized model equals the model at the shipped widths,
that the floating-point reference compensates the dispersion (and fails with
the wrong sign), that the shipped widths stay within the share of each unit at
the reduced size, and that a width cut to 6 bits (or a twiddle table of 8
bits) exceeds the share.
