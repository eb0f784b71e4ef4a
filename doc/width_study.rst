Width study
===========

Every internal word of the front end and the CD compensation was sized with
the fixed-point model and its penalty measured against a floating-point chain.
The front end and the CD compensation together hold 0.10 dB of the 0.5 dB
implementation budget (0.03 dB for the front end and 0.07 dB for the CD
compensation), which leaves 0.40 dB for the MIMO equalizer, the NCO, carrier
recovery and the decimations. The shipped widths use 0.013 dB of that share.

The budget table of Shipped widths, the trims and the skew filter rows at
9-bit taps were measured with the receive matched filter in the CD
coefficients, and so were the closed-loop trims (Trims). The sweeps, the
loading table, the carrier path, the MIMO equalizer, the other closed-loop
tables and the acquisition widths were measured before the matched filter
moved into the CD coefficients and the equalizer start became the centre
spike, and have not been run again. A is at most 1, so the widths and the
scaling of the H multiply and the inverse transform are unchanged.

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
filter with the exact response and matched filter for the provisioned β and
δ. The ADC quantization is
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
(65.6 dB). The total penalty is measured with every other width at its shipped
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
     - 49.9
     - 0.0018
   * - DC-removed sample ``y``
     - 11
     - 52.8
     - 0.0009
   * - skew output ``z``
     - 11
     - 53.4
     - 0.0008
   * - skew taps
     - 9
     - 45.1
     - 0.0053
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
     - 51.6
     - 0.0012
   * - forward output
     - 14
     - 64.6
     - 0.0001
   * - twiddle table
     - 12
     - 64.9
     - 0.0001
   * - H_CD coefficient
     - 12
     - 67.7
     - 0.0000
   * - H_CD phase terms
     - 16
     - 72.1
     - 0.0000
   * - H_CD phase address ψ
     - 11
     - 61.0
     - 0.0001
   * - H multiply output, inverse input
     - 14
     - 54.1
     - 0.0007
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
     - 42.9
     - 0.0088
     - 0.03
   * - CD compensation
     - 46.2
     - 0.0042
     - 0.07
   * - both, measured together
     - 41.3
     - 0.0129
     - 0.10

With ``--cd 25000`` the total is 41.3 dB and 0.0129 dB at the reference
channel's 25,000 ps/nm, whose spread of 451 samples is slightly more than
the overlap, and with ``--seed 2`` it is 41.4 dB and 0.0125 dB (both from the
shipped row of the trimmed table). At the reduced size (P = 16, N = 256) the
budget gives 41.6 dB and 0.0119 dB. The skew taps of 9 bits take most of the
front end's part. With the earlier 7 taps of 12 bits, before the matched
filter, the same runs gave 42.9, 42.7 and 43.3 dB (0.0090, 0.0092 and
0.0081 dB). The interpolation error of the skew filter is not in these
figures (Skew filter, below).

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
     - 9
     - 7: 0.1463, 8: 0.0214, 9: 0.0053, 10: 0.0011, 11: 0.0003, 12: 0.0000
     - 0.0335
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
constant the total at 11 bits is 43.2 dB instead of 40.8 dB.

The skew tap row was measured again with the 5-tap filter of 9-bit taps
(``--width skew_tap_w``), on a floor of 65.6 dB. The other rows were measured
with the earlier 7 taps of 12 bits, whose own penalty was 0.0002 dB, so each
of their totals in the last column is about 0.004 dB below what the 9-bit
taps now give.

Findings
--------

Every shipped width fits its share by a factor of five. The skew taps
(0.005 dB), the two bus widths ``DSC_FE_W`` and ``DSC_CD_W`` and the forward
internal width carry most of the error, at about 0.002 dB each for the last
three. Judged against the share alone, every width but
the skew taps could lose one bit (the last column of the sweep table). The
skew taps at 8 bits exceed the front end's share over the delay codes (Skew
filter).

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

The skew output ``z`` at 10 bits and the last three of these trims were
measured alone and together at full size, measured by
``python3 scripts/width_study.py --table trimmed --size full``. The own
penalty of a unit is taken as in the unit table above, from the own error of
each of its words at the widths of the row:

.. list-table::
   :header-rows: 1

   * - Widths
     - SNR_err (dB)
     - Penalty (dB)
     - Front end own (dB)
     - CD compensation own (dB)
   * - shipped
     - 41.26
     - 0.0129
     - 0.0088
     - 0.0042
   * - ``z`` 10 bits
     - 41.49
     - 0.0123
     - 0.0112
     - 0.0042
   * - H_CD coefficient 10 bits
     - 41.07
     - 0.0135
     - 0.0088
     - 0.0046
   * - H_CD phase terms 14 bits
     - 41.19
     - 0.0131
     - 0.0088
     - 0.0044
   * - ψ 10 bits
     - 41.11
     - 0.0134
     - 0.0088
     - 0.0046
   * - the four together
     - 41.09
     - 0.0134
     - 0.0112
     - 0.0053
   * - the four with the IQ and gain multiplies at 12 bits and the forward
       output at 13
     - 40.93
     - 0.0139
     - 0.0114
     - 0.0054

With ``--cd 25000`` the four together give 0.0134 dB against 0.0129 dB
shipped, and with ``--seed 2`` 0.0140 dB against 0.0125 dB. The own penalty
of the front end is then 0.0112 and 0.0111 dB and that of the CD
compensation 0.0053 dB in both. The coefficient of 10 bits keeps 1.0 = 256
in both the phase term and h.
The total with ``z`` at 10 bits falls below the shipped one on this record,
but the own penalty of the front end rises, so it is not a gain. No shipped width is short.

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

Skew filter
-----------

The tables above compare the fixed-point front end with the same filter in
double precision, so they count the rounding of the skew FIR but not its
interpolation error. The tap count and design of the skew FIR are measured
against an exact delay instead. Every lane is set to one delay code, and the
reference delays each lane by exactly d/32 sample in the frequency domain
(``floatchain.deskew``), with the rest of the front end in double precision
as above. The error is taken at the FE output within ±18 GHz, first and last
block excluded, and it counts every word of the front end, so its penalty is
held against the whole 0.03 dB share of the front end. Each configuration is
run at all 64 codes, and the table gives the worst. The signal and the front
end settings are those of the Method section at the reduced size (2,000
words), measured by
``python3 scripts/width_study.py --table skew --size reduced``. At code 0 the
filter is the unit impulse, and every configuration with 11-bit samples gives
47.10 dB (0.0034 dB), the front end without interpolation.

Windowed sinc is the earlier table, sinc(t)·cos²(π·t/(n + 1)) for n taps
with unit sum. Least squares is the fit of Front end over
``|f| ≤ 0.275`` cycle per sample.

.. list-table::
   :header-rows: 1

   * - Taps
     - Count
     - Tap bits
     - Worst code
     - SNR at the worst code (dB)
     - Penalty at the worst code (dB)
     - Mean penalty over the codes (dB)
     - Fits 0.03 dB
   * - windowed sinc (earlier table)
     - 7
     - 12
     - −23
     - 37.97
     - 0.0275
     - 0.0136
     - yes
   * - windowed sinc
     - 5
     - 12
     - −22
     - 30.27
     - 0.1594
     - 0.0701
     - no
   * - windowed sinc
     - 4
     - 12
     - 20
     - 19.45
     - 1.6198
     - 0.4175
     - no
   * - least squares
     - 7
     - 12
     - 15
     - 46.02
     - 0.0043
     - 0.0040
     - yes
   * - least squares
     - 5
     - 12
     - 15
     - 41.12
     - 0.0133
     - 0.0086
     - yes
   * - least squares
     - 4
     - 12
     - 20
     - 31.93
     - 0.1096
     - 0.0418
     - no
   * - least squares
     - 5
     - 8
     - 16
     - 34.30
     - 0.0637
     - 0.0256
     - no
   * - least squares (shipped)
     - 5
     - 9
     - −18
     - 38.65
     - 0.0235
     - 0.0127
     - yes
   * - least squares
     - 5
     - 10
     - −19
     - 40.41
     - 0.0157
     - 0.0097
     - yes
   * - least squares
     - 5
     - 11
     - −18
     - 40.97
     - 0.0138
     - 0.0087
     - yes
   * - least squares
     - 5
     - 13
     - −17
     - 41.09
     - 0.0134
     - 0.0086
     - yes

The windowed sinc loses taps on one side of the delay as the delay grows,
and its 7 taps held the share only narrowly. The least-squares fit with 5 taps
does better than the windowed sinc with 7, and 4 taps cost more than three
times the share with either design, because an even tap count is centred half
a sample off and one sign of the delay runs past the end of the filter. Below
9 bits the tap rounding dominates. The shipped filter has 5 taps of 9 bits
(7 fractional bits) on 11-bit samples, 0.0235 dB of the 0.03 dB share at its
worst code (−18, a delay of −0.56 sample), against 0.0275 dB for the earlier
7 taps of 12 bits.
At full size (``--size full``, 300 words) every row is within 0.002 dB of
these, and the shipped filter gives 0.0242 dB at code −17 against 0.0280 dB
for the earlier 7 taps. The front end's part of the budget above (0.0090 dB)
is contained in these figures, because they count the whole front end.

The samples were narrowed as well, with the DC-removed sample ``y`` (the
filter input) and the filter output ``z`` at 10 bits, one fraction bit less:

.. list-table::
   :header-rows: 1

   * - Samples
     - Tap bits
     - Worst code
     - SNR at the worst code (dB)
     - Penalty at the worst code (dB)
   * - y 10 bits
     - 12
     - −15
     - 40.37
     - 0.0159
   * - z 10 bits
     - 12
     - −15
     - 40.52
     - 0.0153
   * - y and z 10 bits
     - 12
     - 15
     - 39.85
     - 0.0179
   * - y 10 bits
     - 10
     - 19
     - 39.78
     - 0.0181
   * - y and z 10 bits
     - 10
     - 19
     - 39.31
     - 0.0202
   * - z 10 bits
     - 9
     - −18
     - 38.20
     - 0.0261

With the shipped 9-bit taps a 10-bit ``z`` gives 0.0261 dB at its worst code
at the reduced size and 0.0244 dB at code 17 at full size, against 0.0242 dB
shipped (``--width skew_w`` runs only these rows and the shipped one).
These hold the share with 10-bit taps, but a 10-bit ``y`` changes the DC
removal to half an ADC LSB and a 10-bit ``z`` changes the IQ correction input
and the units of the ``FE_STAT_*`` registers, so both stay at 11 bits. An
11 by 9-bit product is about the size of a 10 by 10-bit one.

Carrier path
------------

The equalizer and carrier path hold the remaining 0.40 dB of the
implementation budget. It is allocated as follows. The carrier recovery and
demapper widths are measured on the carrier path alone, and every width of
the equalizer, the adaptation, the NCO and again the carrier recovery in the
closed loop of the chain model (Closed loop method, below). The measured
column gives the cost of the shipped widths against the same unit two or
more bits wider, and for the carrier recovery against the floating-point
search.

.. list-table::
   :header-rows: 1

   * - Unit
     - Share (dB)
     - Measured (dB)
     - Fits
   * - MIMO equalizer
     - 0.10
     - 0.05 in 16QAM and 0.00 in QPSK for the 10-bit taps, closed loop;
       0.00 to 0.01 for the EQ bus
     - yes
   * - adaptation
     - 0.05
     - 0.00 (bank, error and gradient words, closed loop); 0.00 for the
       6-bit windows against 10 bits (within ±0.02 of noise)
     - yes
   * - FOE and NCO
     - 0.05
     - 0.00 (NCO word in the closed loop, estimator word against float)
     - yes
   * - carrier recovery
     - 0.15
     - 0.12 in 16QAM and 0.02 in QPSK against the float chain, decided from
       the LLR signs; −0.02 in both formats decided by the nearest point
     - yes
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
recovery is not in the path, so the NCO word is zero. The row ``shipped,
nearest point`` decides the carrier recovery output by the nearest point
instead, which leaves the demapper out.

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
- The group size and the windows are ``GROUP``, ``WINDOW_HALF`` and
  ``BPS_HALF`` of ``cpr.py``, and a window spans 2·``WINDOW_HALF`` + 1 or
  2·``BPS_HALF`` + 1 groups.
- BPS trial entries of ``w`` bits are round(2^(w−2)·cos) and
  round(2^(w−2)·sin) of the trial phases, and the rotation shifts by
  ``w`` − 2.
- The BPS distance clamp is ``DISTANCE_CLAMP`` of ``cpr.py``, the 255 of the
  distance e(x) in Carrier recovery.
- The 12-bit ``DEMAP_SCALE`` field is rounded (half up) to its upper bits.

The model is run with these constants set for the run and restored after it.
At the shipped values the run is the model itself, which
``dv/tests/test_widths.py`` checks bit for bit.

Carrier path results
~~~~~~~~~~~~~~~~~~~~

16QAM at full size, seed 1, measured by
``python3 scripts/width_study.py --table carrier --modulation 16qam --size full``.
The float chain needs 13.77 dB and the shipped model 13.89 dB, a penalty of
0.12 dB. Decided by the nearest point, the shipped model needs 13.75 dB.
At the reduced size (``--size reduced``, 12,000 symbols per polarization)
seeds 1, 2 and 3 give 0.13, 0.11 and 0.10 dB.

.. list-table::
   :header-rows: 1

   * - Width
     - Shipped
     - Penalty (dB) at the values swept
   * - EQ bus (``DSC_EQ_W``)
     - 10
     - 7: 0.01, 8: 0.00, 9: 0.00
   * - derotation table address
     - 10
     - 7: 0.03, 8: 0.01, 9: 0.00
   * - CPR group, symbols
     - 4
     - 2: 0.36 (35 slips), 8: −0.04
   * - phase-search window, groups each side
     - 4
     - 2: 0.20 (19 slips), 3: 0.05, 5: −0.02, 6: −0.03
   * - BPS distance clamp
     - 255
     - 31: 0.47 (30 slips), 63: 0.10, 127: 0.00, 511: 0.00
   * - BPS trial entries
     - 10
     - 7: 0.03, 8: 0.02, 9: 0.00, 12: 0.00
   * - demapper scale, bits
     - 12
     - 4: every LLR zero, 6: 0.00, 8: 0.00
   * - demapper input
     - 10
     - 6: −0.01, 7: 0.04, 8: 0.00, 9: −0.01

QPSK at full size, seed 1, measured by
``python3 scripts/width_study.py --table carrier --modulation qpsk --size full``.
The float chain needs 7.33 dB and the shipped model 7.34 dB, a penalty of
0.02 dB. Decided by the nearest point, the shipped model needs 7.31 dB.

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
   * - Viterbi-Viterbi window, groups each side
     - 3
     - 1: 0.58 (72 slips), 2: 0.15, 4: −0.05, 5: −0.08
   * - demapper input
     - 10
     - 6: 0.00, 7: 0.02, 8: 0.00, 9: 0.00

MIMO equalizer
~~~~~~~~~~~~~~

The same 16QAM symbols, noise included, are interpolated to two samples per
symbol with no excess band and sent through a fixed polarization rotation
with 0.32 symbol (10 ps) of DGD, then rounded to the CD bus at an RMS of 128
per component. The taps are the least-squares inverse over the noiseless
signal, rounded to the tap word with its headroom kept and taken by the
bit-accurate MIMO model (``mimo.py``), whose output goes through the carrier
path above. A narrower EQ bus rounds the 10-bit output again. With 12-bit
taps the equalized path needs 13.94 dB, 0.004 dB more than the carrier path
alone.

Measured by
``python3 scripts/width_study.py --table mimo --modulation 16qam --size full``
when the MIMO multiplied 12-bit taps, so the penalty is given against 12
bits:

.. list-table::
   :header-rows: 1

   * - Width
     - Shipped
     - Penalty (dB) at the values swept
   * - MIMO taps (``DSC_MIMO_TAP_W``)
     - 10 (12 when measured)
     - 5: 2.99 (76 slips), 6: 0.54, 7: 0.17, 8: 0.04, 10: 0.00
   * - EQ bus (``DSC_EQ_W``)
     - 10
     - 7: 0.00, 8: 0.01, 9: 0.00

The fixed taps are near unity, so a tap word of 8 bits still resolves them
to 1/64. An adapting bank also needs the tap word to carry small taps and
their updates, which the closed loop below measures.

Closed loop method
~~~~~~~~~~~~~~~~~~

The widths of the equalizer and its adaptation only show in a loop, because
the taps are formed from the errors that the taps produce. They are measured
in the closed-loop chain model (``eqchain.py``), entered at the CD bus at the
reduced size (P = 16, N = 256), with every width and decimation a parameter
of the unit models (``eqchain.LoopWidths``) or of the carrier path above.

The symbols are generated as in the MIMO case above (DP-QPSK with the inner level
at 128, or DP-16QAM with the inner level at 57 so that the CMA radius of
13.2·A² fits its register), with the same polarization rotation and 0.32
symbol of DGD, the laser phase noise of the reference channel, additive
white Gaussian noise and a frequency offset of 150 MHz, which the NCO is
preset to remove (``FOE_NCO`` = 4915, no tracking). The CD bus is rounded at
an RMS of 128 per component.

The bank is preloaded through tap commands and adapts from the first word.
In QPSK it is preloaded with the least-squares taps of a channel whose
rotation angles differ by 0.1 to 0.2 rad and whose DGD is 0.16 symbol
instead of 0.32, and adapts in DD-LMS with a step of 2^−4, so the loop must
find the channel on its own. In 16QAM it is preloaded with the
least-squares taps of the channel itself and adapts in RDE with a step of
2^−8, because from a start that far off the RDE update of the model does
not reach the error of the float RDE at the steps and widths tried (see
Closed loop findings). Each run is 3,000 words (24,000 symbols per
polarization), and the errors of the last 2,000 words are counted as for the
carrier path, with every segment turned by the best quarter turn. The BER is measured at two
points (7.25 and 8.0 dB Es/N0 in QPSK, 14.0 and 15.0 dB in 16QAM) and the
Es/N0 at the threshold BER of 1.2e-2 is interpolated as above. Every
configuration sees the same bits, phase noise and noise.

A bank of ``bank_w`` bits and a tap word of ``tap_w`` bits keep two integer
bits, so their LSB moves. A narrower error word drops fraction bits of the
same product (floor, as the shipped error does) and a wider one keeps more.
The gradient word keeps the upper bits of the exact 25-bit sum. In every
case the step shift is corrected so that one ``mu`` gives the same step at
every width, and a correction that would shift left multiplies the update.
The phase bus is rounded half up to its width before the DD error takes it,
and the NCO frequency is rounded to its width at every load. The BPS trial
entries keep 1.0 = 1024 and lose their lower bits, and a narrower demapper
input is rounded with its headroom kept.

The reference is the floating-point chain on the unrounded CD-bus samples:
the equalizer of ``floatchain.py`` from the same start, adapted once per
symbol with a step of 2·10^−4 (RDE in 16QAM, CMA in QPSK because its DD
update needs the carrier phase), the offset removed exactly, and the search
or Viterbi-Viterbi estimate over 28 symbols as above. The 99 % interval of a
threshold Es/N0 is the threshold of the two ends of the Clopper-Pearson
intervals of its measured BERs. Two configurations share their noise, so a
difference between them is known more closely than either interval.

Closed loop results
~~~~~~~~~~~~~~~~~~~

Both tables were measured with 12-bit MIMO taps, before the tap word was
trimmed to ten bits (Trims, below), so every penalty is the rise over that
configuration, and a negative value is a gain. With the 10-bit taps the
loop needs 7.51 dB in QPSK and 14.25 dB in 16QAM, 0.19 and 0.30 dB above
the float chain, and ``make width-study`` now measures against them.

QPSK at the reduced size, seed 1, 64,000 bits per point, measured by
``python3 scripts/width_study.py --table loop --modulation qpsk``. The float
chain needs 7.32 dB (99 % interval 7.20 to 7.46 dB) and the loop with 12-bit
taps 7.51 dB (7.40 to 7.64 dB), 0.19 dB more.

.. list-table::
   :header-rows: 1

   * - Width
     - Shipped
     - Penalty (dB) at the values swept
   * - MIMO taps (``DSC_MIMO_TAP_W``)
     - 10 (12 when measured)
     - 8: 0.056, 9: 0.017, 10: −0.001, 11: 0.002, 14: 0.003
   * - tap bank
     - 24
     - 16: 0.003, 18: 0.003, 20: 0.005, 22: 0.003, 28: 0.011
   * - adaptation error
     - 12
     - 5: 0.096, 6: 0.028, 8: 0.004, 10: −0.004, 14: 0.000
   * - gradient sum
     - 25
     - 12: no threshold (155 slips), 14: 0.339, 16: 0.036, 18: 0.010, 20: 0.011
   * - update rounding
     - half up
     - floor: −0.004
   * - gradient positions G
     - 2
     - 1: 0.049, 4: −0.018
   * - phase bus (``DSC_PH_W``)
     - 12
     - 5: −0.016, 6: 0.006, 7: 0.004, 8: 0.000 (equal LLRs)
   * - NCO phase and frequency
     - 20
     - 10: 0.003, 12: −0.005, 14: 0.003, 16: 0.001
   * - step shift ``MU_DD``
     - 4
     - 2: 0.245, 3: 0.032, 5: 0.030, 6: 0.196
   * - CPR group, symbols
     - 4
     - 2: 0.448 (8 slips), 8: −0.108
   * - CPR window, groups each side
     - 3
     - 2: 0.337 (3 slips), 4: −0.063
   * - demapper input
     - 10
     - 7: 0.034, 8: 0.005, 9: −0.005 (measured with 10-bit taps)

16QAM at the reduced size, seed 1, 128,000 bits per point, measured by
``python3 scripts/width_study.py --table loop --modulation 16qam``. The float
chain needs 13.94 dB (99 % interval 13.85 to 14.04 dB) and the loop with
12-bit taps 14.20 dB (14.09 to 14.31 dB), 0.26 dB more. No run slipped
except the gradient of 12 bits. The update rounding, G and the CPR group are
left out, because they act alike in both formats or were measured on the
carrier path.

.. list-table::
   :header-rows: 1

   * - Width
     - Shipped
     - Penalty (dB) at the values swept
   * - MIMO taps (``DSC_MIMO_TAP_W``)
     - 10 (12 when measured)
     - 8: 0.649, 9: 0.146, 10: 0.048, 11: −0.019, 14: 0.002
   * - tap bank
     - 24
     - 16: −0.013, 18: 0.003, 20: 0.001, 22: −0.017, 28: −0.005
   * - adaptation error
     - 12
     - 5: −0.012, 6: −0.014, 8: −0.003, 10: 0.001, 14: −0.006
   * - gradient sum
     - 25
     - 12: 0.864 (2 slips), 14: 0.071, 16: 0.015, 18: 0.000, 20: 0.000
   * - step shift ``MU_CMA`` (RDE)
     - 8
     - 6: 0.269, 7: 0.083, 9: −0.092, 10: −0.100
   * - NCO phase and frequency
     - 20
     - 10: −0.019, 12: −0.025, 14: 0.004, 16: −0.014
   * - CPR window, groups each side
     - 3
     - 2: 0.052, 4: −0.038
   * - BPS distance clamp
     - 255
     - 127: 0.000
   * - BPS trial entries
     - 10 (12 when measured)
     - 8: 0.009, 9: −0.003, 10: 0.000
   * - demapper input
     - 10
     - 7: 0.067, 8: −0.039, 9: −0.012 (measured with 10-bit taps)

Adaptation windows
~~~~~~~~~~~~~~~~~~

The input windows of ``dsc_adapt`` feed only the gradient, so their samples
can be narrower than the CD bus that the MIMO filters. A window of W bits
keeps the upper W bits of each 10-bit part and the gradient takes the middle
of the interval below them, ``2^(10−W)·(s >> (10−W)) + 2^(9−W)``, which is the
shipped form of Equalizer adaptation at W = 6. Two other forms were run at W = 8:
the floor ``4·(s >> 2)`` and rounding half up with saturation at 127. The
loop is that of the Closed loop method with 10-bit MIMO taps, and each
penalty is the rise of the threshold Es/N0 over the same loop with 10-bit
windows on the same seed, so it shares every noise sample with it. These
runs were made with a study build of the adaptation model, before the model
took the window width as a parameter (``window_w`` of ``adapt.Widths`` and
``eqchain.LoopWidths``). ``make width-study`` now sweeps that width at 4,
6, 8 and 10 bits in its closed-loop case, but it has not been run since, so
the table below is still the study build's.

.. list-table::
   :header-rows: 1

   * - Case
     - Float chain (dB)
     - 10-bit windows (dB)
     - Penalty (dB) at the window widths run
   * - QPSK, seed 1
     - 7.247
     - 7.393
     - 3: 0.009, 4: 0.008, 5: 0.000, 6: −0.001, 7: −0.002, 8: 0.005,
       9: 0.008; at 8 bits floor 0.004, half up −0.001
   * - QPSK, seed 2
     - 7.267
     - 7.390
     - 4: −0.002, 6: −0.001, 7: −0.007, 8: −0.016
   * - QPSK, seed 3
     - 7.238
     - 7.385
     - 4: −0.013, 6: −0.021, 7: −0.013, 8: −0.017
   * - 16QAM, seed 1
     - 13.942
     - 14.216
     - 3: −0.015, 4: 0.006, 5: 0.016, 6: 0.007, 7: 0.005, 8: 0.015,
       9: 0.009; at 8 bits floor 0.008, half up 0.014
   * - 16QAM, seed 2
     - 13.951
     - 14.311
     - 4: −0.005, 6: −0.003, 7: 0.001, 8: −0.001
   * - 16QAM, seed 3
     - 13.888
     - 14.185
     - 4: 0.006, 6: 0.013, 8: −0.005

No run slipped. Every width from 3 to 9 bits lies within ±0.021 dB of the
10-bit windows, and the spread does not grow as the width falls, so it is
the noise of the comparison and not a cost of the width. The gradient sums
many products of the error with the samples, and the quantization error of
a sample is nearly independent of the error, so it adds noise to the
gradient 29 dB below the signal at 6 bits and an RMS of 128 per component,
and moves its mean by nothing measurable. The window width is therefore
set by the range of input levels rather than by the penalty at the design
level. Six bits keep three bits above the narrowest width run, so an input
up to 18 dB below the AGC target of 128 sees its windows no coarser than
3-bit windows see the design level. The share of the adaptation, 0.05 dB, is
held with every other adaptation word at its shipped width. The loop starts
from preloaded taps, so these runs measure tracking. From reset, the
acquisition model at 16/256 with the same study build
(``scripts/targets_acq.py --seed 1``) locks QPSK and 16QAM with the CD
provisioned at cycle 18,688 with 6-bit and with 10-bit windows, and enters
every state of the sequencer at the same cycle. The full size was not run.

Frequency estimator
~~~~~~~~~~~~~~~~~~~

The estimator only acts on the NCO when ``FOE_CTRL.TRACK`` is set, which
the loop above leaves clear, so its words are measured on the estimates
themselves. The symbols of the loop, with the 150 MHz offset, are taken at
the EQ-bus level to the FOE model with tracking set and 64 words per
estimate (``FOE_CTRL.AVG`` = 6), at the lower Es/N0 point of each format. The
reference is the same fourth-power sum over the same positions and windows
in double precision on the unrounded symbols. The estimator word is the
width of both squarings of Frequency recovery (shipped 12), varied with its
fraction bits. The last column is the RMS difference from the float estimate
of the same window, taken modulo the quarter-turn ambiguity, so it holds
the error of the word alone.

Measured by ``python3 scripts/width_study.py --table foe --modulation 16qam``
(and ``qpsk``), 99 estimates each, seed 1:

.. list-table::
   :header-rows: 1

   * - Estimator
     - 16QAM at 14 dB, RMS error (MHz)
     - 16QAM, RMS to float (MHz)
     - QPSK at 7.25 dB, RMS error (MHz)
     - QPSK, RMS to float (MHz)
   * - float
     - 651
     - 0
     - 400
     - 0
   * - word of 6 bits
     - 744
     - 210
     - 437
     - 93
   * - word of 8 bits
     - 655
     - 39
     - 402
     - 21
   * - word of 10 bits
     - 658
     - 16
     - 401
     - 6.8
   * - word of 12 bits (shipped)
     - 654
     - 7.1
     - 401
     - 4.2
   * - word of 14 bits
     - 654
     - 7.1
     - 400
     - 3.7
   * - 1 position per word
     - 1,035
     -
     - 711
     -
   * - 4 positions per word
     - 499
     -
     - 270
     -

The shipped word adds 7 MHz RMS to a spread of 650 MHz, which is set by the
noise and by the number of products in a window. At the reduced size the
estimator takes two positions per word (eight at full size), and the spread
falls with the square root of the positions and of the words averaged.

Carrier path findings
~~~~~~~~~~~~~~~~~~~~~

The EQ bus, the derotation table and the distance clamp are not what limits
the carrier path. At the 16QAM level of 80 the EQ bus could lose two bits
for about 0.01 dB, the derotation table could be addressed with 9 bits (512
entries) at no measurable cost, and the clamp could be 127 for no cost. A
clamp of 63 cuts the outer points and costs 0.10 dB. The BPS trial entries
cost nothing measurable down to 9 bits.

The group and the window decide the estimate. Groups of two symbols, or a
window of one group each side in QPSK and two in 16QAM, slip. The phase
search has its own window of nine groups (36 symbols), which gains 0.05 dB
over seven groups, and longer windows gain a further 0.02 to 0.03 dB at the
phase noise of the reference channel, because 200 kHz of combined linewidth
is slow against these windows. The float chain keeps its window at 28
symbols.

Against the float chain the shipped 16QAM path costs 0.12 dB, within the
0.15 dB share of the carrier recovery, and nearly all of it lies in the
decision rather than in the phase estimate. Decided by the nearest point,
the same estimates need 0.02 dB less than the float chain. At the reset
scale of ``0x040`` a metric from −8 to 7 gives a zero LLR, which is a band
16 LSB wide at every decision boundary, and deciding those bits by the coin
costs the remaining 0.13 dB. A larger ``DEMAP_SCALE`` narrows the band.

Rounding the demapper scale field to 6 or 8 bits leaves the reset value of
``0x040`` unchanged, so those rows equal the shipped model. At 4 bits the
scale rounds to zero and every LLR is zero.

Closed loop findings
~~~~~~~~~~~~~~~~~~~~

The adaptation words have a wide margin. With the bank adapting away from a
wrong start in QPSK, a bank of 16 bits, an error of 8 bits and an update
rounded by floor each cost 0.005 dB or less against the 0.05 dB share, and
an error of 6 bits costs 0.03 dB. The gradient sum needs its upper 16 to 18
bits of 25 (0.01 to 0.04 dB at 16), and at 14 bits the update becomes coarse
enough to cost 0.07 to 0.34 dB. The 16QAM loop starts at its solution, so it
shows the cost of holding the taps there rather than of finding them, and
there the adaptation words are free down to the narrowest values swept.

The MIMO tap word costs 0.05 dB at ten bits and 0.15 dB at nine in 16QAM,
and less in QPSK, where the decision regions are larger. Eleven bits cost
nothing measurable in either format.

One gradient position per word costs 0.05 dB at the reduced size and four
gain 0.02 dB, so G = 2 at P = 16 is near the knee. At full size the shipped
G = 4 takes one position in 20, and the same step per word gives a slower
loop in symbols, which this reduced-size study does not measure.

The phase bus needs eight bits. The DD error rounds the phase to 256 steps,
so a bus of eight bits rounded half up gives the same LLRs as the shipped
twelve (``test_widths.py`` checks this), and down to five bits the cost stays
within 0.02 dB. The two lowest bits of the shipped bus are constant zero
and synthesis removes them, so the bus width costs no area as it stands.

The NCO holds the frequency to 20 bits, but ten bits leave a residual offset
of 6 MHz at 150 MHz (16 MHz at worst), which the carrier recovery follows at
no measurable cost in either format. The width is set by the resolution of the
estimates that it takes in tracking, not by the penalty.

The frequency estimator word of 12 bits adds 4 to 7 MHz RMS to estimates
whose spread is 400 to 650 MHz at the threshold with 64 words per estimate,
so the spread, not the word, limits tracking at the reduced size.

The tracking step decides more than any width. In QPSK a DD step of 2^−4 is
best, and one step either way costs 0.03 dB. In 16QAM the RDE update gains
0.09 to 0.10 dB with a step of 2^−9 or 2^−10 over the 2^−8 used here, and
loses 0.27 dB at 2^−6. Started from the taps of a nearby channel, the RDE
loop of the model settles at a higher BER than the float RDE from the same
taps, at steps of 2^−6 and 2^−8 and with every adaptation word four bits
wider alike, so that shortfall lies in the update and not in a width. This
was found with runs of the same case that ``make width-study`` does not
repeat, and it is why the 16QAM loop starts at its solution.

The BPS trial entries cost nothing measurable at 9 bits, the demapper input
could be 8 bits at no measurable cost, and the clamp 127 as on the carrier
path alone.

Trims
~~~~~

The MIMO tap word is trimmed from twelve to ten bits (``DSC_MIMO_TAP_W``).
The tap bus and the bank keep their widths, so the monitor, ``MON_TAP`` and
the tap commands are unchanged, and the MIMO multiplies the upper ten bits
of each bus tap. The trim costs 0.05 dB of the 0.10 dB share of the MIMO
equalizer in 16QAM and nothing measurable in QPSK. Each of the 4,800
complex multiplies of the MIMO filters at full size shrinks from 10 by 12 to
10 by 10 bits, and the tap broadcast registers from 38 to 32 bits per tap.
Synthesized alone by ``make synth-dsc_mimo_fir``, one MIMO output takes
8,694 µm² (83,640 cells) instead of the 9,887 µm² of Synthesis and timing,
and its complex multiply 230 µm² instead of 263 µm², with a worst slack of
926 ps at the slow corner. Over the 160 outputs at full size this saves
0.19 mm² of 1.58 mm². The tap broadcast registers of ``dsc_mimo`` were not
synthesized.

The BPS trial entries are trimmed from twelve to ten bits (1.0 = 256), which
costs nothing measurable on the carrier path (0.00 dB in 16QAM at full size)
or in the closed loop (0.000 dB, measured with the twelve-bit entries
rounded to ten). Nine bits measure the same, but at 1.0 = 128 the fine
entries turn up to 2.2/4096 turn away from their nominal phases, over a
quarter of the fine step, and one decision of
``test_bps_ramp_unwrapped_continuously`` (16QAM, 6 degrees per group,
P = 160) then falls across a boundary, so ten bits are taken. The constant
trial rotations take 10-bit constants, and the rotation to the coarse winner
is a ``dsc_cmul`` of 10 by 10 bits, three products in place of four of 10 by
12 bits. Synthesized alone by ``make synth-dsc_cpr_bps``, one slice of eight
symbols takes 53,532 µm² (509,147 cells) instead of 58,846 µm², with a
worst slack of 362.6 ps at the slow corner, so the phase search at full
size takes 1.07 mm² instead of 1.18 mm².

The adaptation windows are trimmed from ten to six bits per part
(``DSC_WIN_W``, Adaptation windows above), which costs nothing measurable in
either format. The window line at full size shrinks from 117,600 to 70,560
flip-flops, and each of the 720 gradient products of ``dsc_adapt_grad``
from 12 by 11 to 12 by 6 bits. Synthesized alone by
``make synth-dsc_adapt_grad``, one tap gradient takes 978 µm² (9,056 cells,
worst slack 821.9 ps at the slow corner) instead of 1,572 µm² (15,017 cells,
483.3 ps), so the 60 gradients at full size take 0.059 mm² instead of
0.094 mm².

The carrier-side trims were measured again in the closed loop with the
present models (10-bit MIMO taps, the centre-spike start and the 13-group
phase search), each alone and together, by
``python3 scripts/width_study.py --table looptrims --modulation qpsk`` (and
``16qam``). With the shipped widths the loop needs 7.36 dB in QPSK and
14.38 dB in 16QAM at seed 1, 0.18 and 0.44 dB above the float chain (0.15
dB in QPSK and 0.53 and 0.46 dB in 16QAM on seeds 2 and 3). The
penalty (dB) is the rise over the shipped loop on the same seed, and no run
slipped:

.. list-table::
   :header-rows: 1

   * - Trim
     - QPSK, seed 1
     - QPSK, seed 2
     - 16QAM, seed 1
     - 16QAM, seed 2
     - 16QAM, seed 3
   * - adaptation error 8 bits
     - 0.011
     - −0.006
     - −0.006
     - 0.004
     - 0.002
   * - gradient sum 18 bits
     - 0.015
     - −0.013
     - 0.000
     - 0.000
     - 0.000
   * - tap bank 20 bits
     - 0.008
     - −0.017
     - −0.004
     - 0.031
     - 0.018
   * - the three adaptation trims together
     - 0.007
     - −0.001
     - −0.011
     - 0.033
     - 0.004
   * - phase bus 8 bits
     - 0.000 (same error count)
     - 0.000 (same error count)
     - 0.000 (same error count)
     - 0.000 (same error count)
     - 0.000 (same error count)
   * - BPS distance clamp 127
     -
     -
     - 0.000 (same error count)
     - 0.000 (same error count)
     - 0.000 (same error count)
   * - every trim of this table together
     - 0.007
     - −0.001
     - −0.011
     - 0.033
     - 0.004

The QPSK sweep of the same widths at seed 1 (``--table loop --width
error_w --width gradient_w --width bank_w --width ph_w``) gives an error of
5 bits 0.087 dB and 6 bits 0.025 dB, a gradient sum of 14 bits 0.265 dB and
16 bits 0.030 dB (12 bits loses lock, 64 slips), a bank from 16 to 28 bits
within 0.017 dB, and a phase bus of 5 to 7 bits within 0.032 dB. The 99 %
interval of a threshold is about ±0.12 dB in QPSK and ±0.11 dB in 16QAM,
but every configuration shares its noise with the shipped loop.

The phase bus of 8 bits (exact, wires only), the BPS distance clamp of 127
and the front-end and CD trims of Findings (a 10-bit skew output, a 10-bit
H_CD coefficient from 14-bit phase terms and a 10-bit ψ) are taken.

The three adaptation trims are not taken. The tap leak of Equalizer
adaptation, Leak, leaves every bank part within ±2^(LEAK−1) of zero
untouched, so its reach depends on the fraction bits of the bank. With a
20-bit bank the reset shift of 16 leaves the undriven taps at a norm of 353
after 2^17 words, above the bound of 256 of ``test_leak_bounds_undriven_taps``
(149 with the 24-bit bank). A shift of 14 brings the norm to 76 but costs
0.04 dB of output SNR over the shift of 16 in the same run
(``python3 dv/tests/test_adapt_drift.py --table`` with the 20-bit bank:
13.916 against 13.953 dB), which with the 0.033 dB of the three trims passes
the adaptation's share of 0.05 dB. The error and gradient trims alone would
need a left shift of the gradient for the reset step sizes, because an 8-bit
error has sixteen times the LSB of a 12-bit one, and were not built.

Acquisition widths
------------------

The tone and clock recovery widths set how well the timing phase θ and the
offset estimate δ are measured, not the BER of the data path, so they are
measured against the same arithmetic in double precision. The channel is the
reference channel in 16QAM at Es/N0 = 16 dB without the rotation, with the
CD provisioned at the largest value the overlap holds. The spectra are the H
multiply outputs of the bit-accurate front-end and CD model, so both sides
start from the same 14-bit words. θ in floating point is the argument of the
determinant of the wide matrix formed from those words without rounding, and
δ in floating point is the power centroid of the same lanes, over windows of
16 blocks. One width at a time is varied, the others at their shipped
values. A component width keeps its headroom, so one more bit is one more
fraction bit, and the reduction of P' follows the square of the component
width.

The θ error is the rms difference from floating point in units of θ
(2^−16 turn of the determinant), and its cost is the increase of the
detector's own scatter, 10·log10(1 + (error/scatter)²) dB, where the scatter
is the rms of θ in floating point from block to block (997 units at full
size). The δ error is the rms difference of T/S0 before its rounding to whole
bins, which adds 0.29 bin rms at every width. At full size, measured by
``scripts/width_study.py --table acquisition --size full`` (63 blocks, seed
1, part of ``make width-study``):

.. list-table::
   :header-rows: 1

   * - Width
     - Values
     - θ error (units)
     - Scatter increase (dB)
   * - tone matrix components (12)
     - 10, 11, **12**, 13, 14
     - 39.9, 19.1, **9.0**, 6.6, 0.9
     - 0.0069, 0.0016, **0.0004**, 0.0002, 0
   * - scaled matrix parts (16)
     - 10, 12, **16**, 18
     - 18.0, 9.9, **9.0**, 8.9
     - 0.0014, 0.0004, **0.0004**, 0.0003
   * - scaled determinant (16)
     - 10, 12, 14, **16**
     - 33.8, 13.0, 9.6, **9.0**
     - 0.0050, 0.0007, 0.0004, **0.0004**
   * - CORDIC iterations (16)
     - 8, 10, 12, **16**
     - 43.4, 13.9, 9.4, **9.0**
     - 0.0082, 0.0009, 0.0004, **0.0004**

.. list-table::
   :header-rows: 1

   * - Width
     - Values
     - δ error (bins rms)
   * - centroid components (10)
     - 6, 8, **10**, 12, 14
     - 0.837, 0.196, **0.098**, 0.093, 0.106

The shipped widths add 9 units to a scatter of 997, 0.0004 dB, and 0.1 bin to
an estimate whose own scatter is 0.9 bin over a window of 16 blocks. Every width of
the timing path could lose two bits (the tone matrix one) for less than
0.01 dB. At the reduced size (``--size reduced``, 255 blocks) the scatter is
6,070 units because a block holds 80 symbols, and the shipped widths add
112 units (0.0015 dB) and 0.066 bin. That figure is not monotone in the
matrix width (307 units at 10 bits, 325 at 11) because a few blocks with a
determinant near zero dominate it.

Running the study
-----------------

``make width-study`` runs the sweep at the reduced size and the budget,
trimmed and loading tables at full size, the carrier path in 16QAM and QPSK
and the MIMO equalizer in 16QAM, also at full size, and then the closed
loop and the frequency estimator in both formats at the reduced size. Every
run is seeded (seed 1 unless ``--seed`` is given). A front-end or CD table
takes under a minute, a carrier path table about three minutes with two
worker processes (``--jobs``) and 1.6 GB, a closed-loop table 30 to 40
minutes with two workers on a loaded machine, and an estimator table about
a minute. ``dv/tests/test_widths.py``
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

For the closed loop it checks that the CD-bus entry of the chain model gives
the same LLRs with the widths given explicitly, that a phase bus of eight
bits gives the same LLRs as twelve and one of seven does not, that every
loop width (tap word, bank, error, gradient, rounding, G, NCO and demapper
input) reaches the LLRs when narrowed, and that the adapting bank makes at
most 1.5 times the errors of the float chain while a held bank makes at
least 1.2 times those of the adapting one. For the estimator it checks that
the estimates of the shipped word differ from the float estimates by less
than 2% of their spread (RMS) and that those of a 6-bit word differ by more
than 10%.
