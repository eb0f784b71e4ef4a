Width study
===========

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

Carrier path
------------

The equalizer and carrier path hold the remaining 0.40 dB of the
implementation budget. It is allocated as follows. The carrier recovery and
demapper widths are measured on the carrier path alone, and every width of
the equalizer, the adaptation, the NCO and again the carrier recovery in the
closed loop of the chain model (Closed loop, below). The measured column
gives the cost of the shipped widths against the same unit four or more bits
wider, and for the carrier recovery against the floating-point search.

.. list-table::
   :header-rows: 1

   * - Unit
     - Share (dB)
     - Measured (dB)
     - Fits
   * - MIMO equalizer
     - 0.10
     - 0.00 (taps and EQ bus, fixed and adapted taps)
     - yes
   * - adaptation
     - 0.05
     - 0.00 (bank, error and gradient words, closed loop)
     - yes
   * - FOE and NCO
     - 0.05
     - 0.00 (NCO word in the closed loop, estimator word against float)
     - yes
   * - carrier recovery
     - 0.15
     - 0.17 in 16QAM, 0.02 in QPSK, against the float chain
     - no in 16QAM
   * - demapper
     - 0.05
     - 0.00
     - yes

Carrier path method
~~~~~~~~~~~~~~~~~~~

The carrier path is measured from the EQ bus to the signs of the LLRs. The
symbols are DP-16QAM with the inner level at 80 (``DEMAP_LEVEL``), or DP-QPSK
with the same symbol energy, with the laser phase noise of the reference
channel (a Wiener process for two lasers of 100 kHz each at 32 Gbaud) and
additive white Gaussian noise. They are rounded to the 10-bit EQ bus and
taken through the bit-accurate carrier recovery model (``cpr.py``, the blind
phase search in 16QAM and the Viterbi-Viterbi estimate in QPSK) and the
demapper model with the reset scale (``0x040``). A bit is decided from the
sign of its LLR, and a zero LLR is decided by a seeded coin. The frequency
recovery is not in the path, so the NCO word is zero.

The reference is the floating-point chain of ``floatchain.py`` on the
unrounded symbols: the two-stage blind phase search (16 coarse and 8 fine
trials) or the Viterbi-Viterbi estimate over the same 28-symbol window, then
nearest-point decisions. Every configuration sees the same bits, phase noise
and noise samples.

The BER is measured at two points (13.5 and 14.5 dB Es/N0 in 16QAM, 7.25 and
8.0 dB in QPSK), and the Es/N0 at the threshold BER of 1.2e-2 is interpolated
on log BER. The penalty of a width is the rise of that Es/N0 over the shipped
model. Errors are counted in segments of 256 symbols of one polarization,
and every segment is first turned by the quarter turn that fits it best,
because the quadrant is resolved outside this chain. Each change of that
quarter turn is counted as a slip. The tables are measured at full size
(P = 160) over 1,500 words, which is 120,000 symbols per polarization and
about 11,000 bit errors at the threshold in 16QAM.

The widths are changed as follows, with every other width at its shipped
value:

- The EQ bus is rounded (half away from zero) to fewer bits with its headroom
  kept, so the LSB moves up. Only narrower buses can be measured, because the
  carrier recovery model takes the 10-bit bus.
- The derotation sine table (1,024 entries, ``foe.rotate``) is addressed by the
  angle rounded to fewer bits.
- The group size and the window are ``GROUP`` and ``WINDOW_HALF`` of
  ``cpr.py``, and the window spans 2·``WINDOW_HALF`` + 1 groups.
- The BPS distance clamp is ``DISTANCE_CLAMP`` of ``cpr.py``, the 255 of the
  distance e(x) in ``cpr.rst``.
- The 12-bit ``DEMAP_SCALE`` field is rounded (half up) to its upper bits.

The model is run with these constants set for the run and restored after it.
At the shipped values the run is the model itself, which
``dv/tests/test_widths.py`` checks bit for bit.

Carrier path results
~~~~~~~~~~~~~~~~~~~~

16QAM at full size, seed 1, measured by
``python3 scripts/width_study.py --table carrier --modulation 16qam --size full``.
The float chain needs 13.77 dB and the shipped model 13.93 dB, a penalty of
0.17 dB. At the reduced size (``--size reduced``, 12,000 symbols per
polarization) seeds 1, 2 and 3 give 0.18, 0.11 and 0.12 dB.

.. list-table::
   :header-rows: 1

   * - Width
     - Shipped
     - Penalty (dB) at the values swept
   * - EQ bus (``DSC_EQ_W``)
     - 10
     - 7: 0.00, 8: −0.01, 9: 0.00
   * - derotation table address
     - 10
     - 7: 0.02, 8: 0.00, 9: 0.00
   * - CPR group, symbols
     - 4
     - 2: 0.71 (117 slips), 8: −0.08
   * - CPR window, groups each side
     - 3
     - 1: 0.87 (157 slips), 2: 0.18, 4: −0.05, 5: −0.06
   * - BPS distance clamp
     - 255
     - 31: 0.72, 63: 0.12, 127: 0.00, 511: 0.00
   * - demapper scale, bits
     - 12
     - 4: every LLR zero, 6: 0.00, 8: 0.00

QPSK at full size, seed 1, measured by
``python3 scripts/width_study.py --table carrier --modulation qpsk --size full``.
The float chain needs 7.33 dB and the shipped model 7.34 dB, a penalty of
0.02 dB.

.. list-table::
   :header-rows: 1

   * - Width
     - Shipped
     - Penalty (dB) at the values swept
   * - EQ bus (``DSC_EQ_W``)
     - 10
     - 7: 0.01, 8: 0.01, 9: 0.00
   * - derotation table address
     - 10
     - 7: 0.00, 8: 0.00, 9: 0.00
   * - CPR group, symbols
     - 4
     - 2: 0.56 (58 slips), 8: −0.11
   * - CPR window, groups each side
     - 3
     - 1: 0.58 (72 slips), 2: 0.15, 4: −0.05, 5: −0.08

MIMO equalizer
~~~~~~~~~~~~~~

The same 16QAM symbols, noise included, are interpolated to two samples per
symbol with no excess band and sent through a fixed polarization rotation
with 0.32 symbol (10 ps) of DGD, then rounded to the CD bus at an RMS of 128
per component. The taps are the least-squares inverse over the noiseless
signal, rounded to the 12-bit tap word (1.0 = 1024) and taken by the
bit-accurate MIMO model (``mimo.py``), whose output goes through the carrier
path above. A narrower tap word keeps its headroom and moves its LSB, and a
narrower EQ bus rounds the 10-bit output again. With 12-bit taps the
equalized path needs 13.94 dB, 0.004 dB more than the carrier path alone.

Measured by
``python3 scripts/width_study.py --table mimo --modulation 16qam --size full``:

.. list-table::
   :header-rows: 1

   * - Width
     - Shipped
     - Penalty (dB) at the values swept
   * - MIMO taps (``DSC_TAP_W``)
     - 12
     - 5: 2.99 (76 slips), 6: 0.54, 7: 0.17, 8: 0.04, 10: 0.00
   * - EQ bus (``DSC_EQ_W``)
     - 10
     - 7: 0.00, 8: 0.01, 9: 0.00

The fixed taps are near unity, so a tap word of 8 bits still resolves them
to 1/64. An adapting bank also needs the tap word to carry small taps and
their updates, which this measurement does not cover, so the shipped 12 bits
are not trimmed on this result alone.

Carrier path findings
~~~~~~~~~~~~~~~~~~~~~

The EQ bus, the derotation table and the distance clamp are not what limits
the carrier path. At the 16QAM level of 80 the EQ bus could lose two bits
for about 0.01 dB, the derotation table could be addressed with 9 bits (512
entries) at no measurable cost, and the clamp could be 127 for no cost. A
clamp of 63 cuts the outer points and costs 0.12 dB.

The group and the window decide the carrier recovery penalty. Groups of two
symbols, or a window of one group each side, slip in both formats. A longer
window (8-symbol groups, or four or five groups each side) gains 0.05 to
0.11 dB at the phase noise of the reference channel, because 200 kHz of
combined linewidth is slow against a 28-symbol window. The comparison with
the float chain holds the window at 28 symbols, so the 0.17 dB against it
is the cost of the two-stage search with shared fine windows and of its
rounding, not of the window length. It is over the 0.15 dB share of the
carrier recovery, and a window of four groups each side would bring it
within the share at the cost of a longer look-ahead.

The demapper scale has no effect on the pre-FEC BER as long as the reset
value survives. At 4 bits the reset scale of ``0x040`` rounds to zero and
every LLR is zero.

Running the study
-----------------

``make width-study`` runs the sweep at the reduced size and the budget,
trimmed and loading tables at full size, and then the carrier path in 16QAM
and QPSK and the MIMO equalizer in 16QAM, also at full size. Every run is
seeded (seed 1 unless ``--seed`` is given). A front-end or CD table takes under a minute, and a
carrier path table about three minutes with two worker processes
(``--jobs``) and 1.6 GB. ``dv/tests/test_widths.py``
checks that the parameterized model equals the model at the shipped widths,
that the floating-point reference compensates the dispersion (and fails with
the wrong sign), that the shipped widths stay within the share of each unit at
the reduced size, and that a width cut to 6 bits (or a twiddle table of 8
bits) exceeds the share. For the MIMO equalizer it checks that the fitted taps
equalize the channel to better than 25 dB and that taps of 4 bits exceed the
0.10 dB share of the MIMO equalizer. For the carrier path it checks that the run
equals the carrier recovery and demapper models at the shipped values and
restores them after a varied run, that the shipped path stays within
0.40 dB of the float chain, and that an EQ bus of 4 bits, a clamp of 31, a
derotation table of 16 entries or a window of one group exceeds the 0.15 dB
share of the carrier recovery. These checks run in ``make test`` on 400 words
and take about a minute. The check of the carrier recovery against its own
share runs on 1,500 words and is an expected failure, listed as a known
issue.
