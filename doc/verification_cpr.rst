Carrier recovery verification
=============================

The carrier recovery (``dsc_cpr``) is tested alone through its ports. The
bench compares every output word, the status and the slip event tick by tick
with a bit-accurate model written from Carrier recovery, Frequency recovery,
Demapper and Interface. The carrier algorithms of the floating-point chain
and the bit error rate of the carrier path are checked against theory.

Reference model
---------------

``CprModel`` of ``dv/dsc_model/cpr.py`` is stepped once per tick with the
values on the input ports and returns the port values after the clock edge.
The look-ahead ``D`` = ceil(14/NG) is set by the longest Viterbi-Viterbi
window whatever ``VV_WINDOW`` holds. The phase-search half-window HB is the
constant ``BPS_HALF`` (6), with reach DB = ceil(HB/NG). The model keeps the
last 3·D + 1 words and forms both estimates of a word when the word 2·D words
later arrives. The output registers take the word of tick t at tick
t + 2·D + 27, and the slip track takes it three ticks earlier.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Content
   * - Viterbi-Viterbi
     - fourth power with its clamps and roundings, group sums, the window of
       7, 15 or 29 groups from the ``VV_WINDOW`` of the word that holds the
       centre group, scaling, vector CORDIC and θ
   * - blind phase search
     - coarse and fine tables from their formulas, trial rotation, clamped
       distance to the nearest 16QAM point, coarse window metric over 2·HB + 1
       groups, fine metric at each group's winner shared by groups with the
       same winner, least index on ties
   * - 16QAM gain
     - scaling of 16QAM words, the power of each group's first symbol, the
       update five ticks later, clamp and hold
   * - unwrapping, rotation
     - jumps, prefix sum modulo 16, the quadrant carried over valid words,
       the rotation and the total phase rebuilt from the NCO state
   * - slip track
     - the second-order track seeded by valid words 0 and 1, the NCO
       feed-forward, the slope limit, the outside flag with hysteresis, the
       lost-track seed after 128 words, the slip count, ``CPR_PHASE`` and the
       event
   * - fields
     - ``CPR_CTRL``, ``DEMAP_CTRL.FORMAT`` and ``DEMAP_LEVEL.D`` loaded on a
       valid first word with a new epoch and continuously in reset

The model also counts the formats processed, the format changes and the
groups whose coarse or fine minimum was not unique. ``CPR_PHASE`` is taken to
change at the tick at which the slip count changes.

Testbench
---------

``tb_cpr`` drives ``dsc_cpr`` once per cycle with ticks at random density.
Every tick carries random ``s_foe_nco`` and ``s_foe_freq`` values, and some
carry an invalid word. First words are the valid words of ticks 0, 10, 20
and so on. In the cycle after every tick the bench compares the slip count,
``CPR_PHASE``, the slip event, both valids, and for a valid word ``first``,
``epoch``, every symbol and every phase of both polarizations. After a cycle
without a tick no output may change, and after a reset cycle every valid,
status and event must be zero. The stimulus is QPSK at an amplitude of 200 or
16QAM with inner level d, with Gaussian noise, on a phase shaped as a ramp or
steps, and Y carries the conjugate of X.

Tests
-----

``test_cpr.py`` runs ``tb_cpr`` at P = 16 on seeds 1 and 2 in ``make test``
and at P = 160 in ``make test-slow``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Stimulus and check beyond the model comparison
   * - ``random_words``
     - full-range, edge and small symbols with loads of random track shift,
       format, level and gain shift
   * - ``ramp_across_quadrants``, ``qam16_ramp``
     - QPSK at 10° and 16QAM at 6° per group over several turns; quadrant
       changes inside words and on word boundaries
   * - ``slips_on_boundaries``
     - a staircase of three 30° steps whose middle step falls inside a group,
       on a group boundary and on a word boundary; one slip per polarization
       each
   * - ``window_edges``
     - runs of one to three valid words between invalid ones, both formats
   * - ``track_shift_in_flight``
     - ramps with new ``TRACK_SHIFT`` at most first words; a slip event
   * - ``reset_in_traffic``, ``one_cycle_reset_after_slip``
     - resets of 1 to 4 cycles with a valid word in the next cycle; nothing
       from before a reset appears, counts restart
   * - ``bps_ties``
     - noiseless 16QAM on tie phases and all-zero words longer than the
       window; ten coarse and ten fine ties
   * - ``qam16_gain``
     - gain within 6 % of the ratio to 10·d², held at a shift of 0, 1.0
       after a reset
   * - ``format_switch``
     - the format toggled at most first words; ten format changes
   * - ``back_to_back_slips``
     - staircases in X and, one word later, in Y; two pairs of slip events
       on consecutive ticks
   * - ``window_lengths``, ``window_switch_in_flight``
     - every ``VV_WINDOW`` code, entered by a reset and changed while one
       window holds words of different codes
   * - ``nco_steps``, ``nco_steps_after_reset``
     - NCO frequency steps fed forward into the track
   * - ``ramp_past_slope_limit``
     - 52° per word at P = 16, above the slope limit; the limit acts and the
       track is seeded again

``test_cpr_vv_128`` runs ``tb_cpr_vv`` on ``dsc_cpr_vv`` alone at P = 128
(16 groups a word, so the prefix levels across blocks of eight groups exist)
and compares every group's estimate with the model's window sums and
arctangent on full-range, edge, small and QPSK words with every window code,
gaps and resets. ``test_cpr_smoke.py`` runs ``tb_cpr_smoke`` at P = 16: a
residual offset of 16 or 160 MHz (QPSK) and 16 or 40 MHz (16QAM) counts no
slip, and a quarter-turn excursion spread over four groups is counted once
(``test_cpr_160_offset_no_false_slip`` at P = 160 is slow). The phase-search
cases of ``test_cpr_bps.py`` are in 16QAM path verification.

Model checks
------------

``test_cpr_model.py`` checks the model without simulation against closed
forms, the tables printed in Carrier recovery and the floating-point search:
the vector CORDIC against that of the frequency recovery, the latency and
``PH_DELAY`` at both sizes, static phases within 3 (Viterbi-Viterbi) and 8
(phase search) of 4,096 per turn, ramps unwrapped without a quadrant error,
a quarter-turn staircase on a chosen group, the track with feed-forward,
slope limit and seed against a plain-integer track written from Carrier
recovery, Slip detection, no slip on NCO steps of 61 MHz at P = 16 and
12.8 MHz at P = 160, the total phase as the phase removed, invalid words as
zero, every window code against a direct window sum, the phase-search window
against a plain-integer estimate from the formulas at HB of 4, 6 and 9, the
window constants (latencies of 42 and 30 words, largest metric 422,656),
the fixed and floating searches within 0.03 rad, and the 16QAM gain loop.

``test_cpr_track.py`` checks the track of one polarization alone. A wild word
right after the seed is pulled in by the slope limit without a slip. A quarter
turn spread over 1 to 120 groups at P = 160 (1 to 20 at P = 16), in both
directions and at residual offsets up to 20 MHz, is one slip. 127 words in a
row outside seed nothing, and 128 seed once.

``test_reseed_model.py`` runs the ADC words, commits and tap commands of the
top-level case ``cma_singular_reseed`` through the chain model: after the
re-seed both polarizations decode without a symbol error at every window
length, also with tracked frequency steps, and a switch to ``TRACK`` waits
for a window taken with ``TRACK`` set.

Floating-point chain
--------------------

``floatchain.py`` holds the equalizer and carrier algorithms in double
precision, per symbol and without the decimations, and
``test_floatchain_eq.py`` checks them against known answers.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Test
     - Check
   * - ``test_cma_undoes_known_rotation``,
       ``test_rde_undoes_known_rotation_on_16qam``
     - the mixing from sent symbols to outputs has one term of 1 ± 0.1 per
       output and cross terms below 0.1
   * - ``test_dd_lms_reaches_channel_snr``
     - decision SNR within 1 dB of 16 dB
   * - ``test_fourth_power_offset``
     - 150 MHz, −1.1 GHz and ±3 GHz within 2·10⁻⁴ turn per symbol
   * - ``test_viterbi_viterbi_recovers_known_phase``,
       ``test_viterbi_viterbi_follows_laser_phase_without_slip``
     - mean error below 0.005 rad and rms below 0.05 rad at 15 dB; no slip
       over 50,000 symbols with two 100 kHz lasers and 5 MHz offset
   * - ``test_blind_phase_search_recovers_known_phase``,
       ``test_blind_phase_search_follows_ramp``
     - within half a fine step and 0.03 rad rms; BER below 10⁻³ on a 2 MHz
       ramp at 24 dB
   * - ``test_maxlog_llrs``
     - QPSK LLRs equal 4·a·r/σ²; LLR signs equal nearest-point decisions
   * - ``test_viterbi_viterbi_qpsk_slip_rate_at_one_db_above_threshold``
     - 1.6·10⁷ QPSK symbols at 8.07 dB per window code; the 99 % lower bound
       of the slip rate at most 10⁻⁷ (code 0 expected to fail)
   * - ``test_float_qpsk_ber_matches_theory``
     - 4, 7 and 9 dB inside the 99 % interval

Carrier-path bit error rate
---------------------------

``test_ber_qpsk.py`` sends QPSK over pure AWGN through ``FoeModel`` (F = 0),
``CprModel`` and ``DemapModel`` at P = 160, 2,000 words at an amplitude of
128 and a ``DEMAP_SCALE`` of 1.0, and counts the LLR signs (a zero LLR by a
fair coin) without the first and last 400 symbols, 636,800 bits a point.
``test_carrier_path_qpsk_ber_matches_theory`` runs the 15- and the 29-group
window on seeds 1 to 3 at 9, 10 and 11 dB.

.. list-table:: ``make test`` (``test_ber_qpsk.py``), BER divided by theory, seeds 1 / 2 / 3
   :header-rows: 1

   * - Window
     - 9 dB
     - 10 dB
     - 11 dB
     - Predicted (Carrier recovery, Window length)
   * - 15 groups
     - 1.08* / 1.08* / 1.06
     - 1.01 / 1.12* / 1.05
     - 1.17 / 1.15 / 0.98
     - 1.07 / 1.08 / 1.09
   * - 29 groups (reset)
     - 1.02 / 1.05 / 1.03
     - 0.95 / 1.07 / 1.00
     - 1.09 / 1.07 / 0.93
     - 1.04 / 1.04 / 1.05

An asterisk marks theory outside the 99 % interval, an expected failure. The
predicted factor averages the QPSK bit error rate over the Gaussian phase
error of the window, and the slow ``test_window_cost_follows_the_estimate_variance``
checks it at 9 dB over the three seeds pooled for both windows. Beside it,
``test_carrier_path_qpsk_ber_matches_float_chain`` checks that the float
chain lies inside the interval of the bit-accurate rate, and
``test_carrier_path_qpsk_slips_at_one_db_above_threshold`` finds no slip in
320,000 symbols at 8.07 dB, which cannot show the target met.

``test_ber_16qam.py`` sends 16QAM with d = 80 over AWGN through ``CprModel``
and ``DemapModel`` at P = 160 (377,600 bits) and checks at 14 and 16 dB that
the float chain with the two-stage search lies inside the 99 % interval of
the bit-accurate rate. Both points pass.

Slips and window length
-----------------------

``make targets-slips`` counts slips of the carrier path alone over 10⁷
symbols at 1 dB above threshold, in 16QAM by the method of Carrier recovery,
Results, and in QPSK at 8.07 dB (1 dB above the QPSK Es/N0 of the 1.2·10⁻²
threshold) on a carrier with 200 kHz combined linewidth and a residual offset
of 1 MHz. A slip is a lasting quarter-turn change of the estimate against the
true carrier, and the ``CPR_SLIP`` count of the model's track is reported
beside it. ``make vv-window`` measures the QPSK bit error rate through the
carrier path for every window length (10⁶ bits a point) and runs the QPSK
slip count for each. Both first check their vector form against ``CprModel``
word by word over 400 words at full size.

.. list-table:: ``make targets-slips`` and ``make vv-window``, 10⁷ symbols at 1 dB above threshold
   :header-rows: 1

   * - Case
     - Slips (``CPR_SLIP``)
     - Target
   * - 16QAM, carrier path, nine-group search, 14.79 dB
     - 0 in 10,000,640
     - at most 1 per 10⁷
   * - QPSK, 29 groups (reset), 1 MHz; 20 MHz
     - 0 (0); 0 (3)
     - at most 1 per 10⁷
   * - QPSK, 15 groups, 1 MHz; 20 MHz
     - 0 (1); 0 (8)
     - at most 1 per 10⁷
   * - QPSK, 7 groups, 1 MHz; 20 MHz
     - 6 (11); 6 (55)
     - at most 1 per 10⁷

The 16QAM row was measured with the nine-group search. At the 16QAM
threshold itself (13.79 dB) the 13-group search counted no slip in 10,000,640
symbols where the nine-group search counted four. Through the carrier path
the 29-group window is 1.04, 1.04 and 1.11 times theory at 9, 10 and 11 dB
over three seeds, the 15-group window 1.08, 1.08 and 1.14, and the 7-group
window 1.15, 1.18 and 1.26, as the estimate variance predicts. ``VV_WINDOW``
resets to 29 groups for this reason.

The slip count grows with the residual offset as the fall of the window sum
predicts. At 1 dB above threshold the 29-group window keeps the slip figure
up to about 30 MHz (31 slips in 2·10⁶ symbols at 40 MHz) and the 15-group
window up to about 45 MHz, so ``FOE_CTRL.SMOOTH`` must stay set with
``TRACK``.

Weaknesses
----------

- ``VV_WINDOW`` 0 (7 groups) slips about six times in 10⁷ QPSK symbols at
  1 dB above threshold, and 15 groups cost 7 % of BER at 9 and 10 dB.
- ``make targets-slips`` scales its symbols as the converged gain would and
  runs neither the gain loop, the equalizer nor the frequency recovery.
- The 13-group search follows a 16QAM ramp of 4° per group (89 MHz) but not
  one of 6° (133 MHz), which the nine-group window followed.
- A 16QAM quarter turn spread over 12 to 16 groups reaches the unwrapped
  phase spread over 25 to 29 groups, which the track follows without passing
  its limit at the reduced size, so the quarter turn is not reported.
- Above about 26 MHz of residual offset at full size the spread of the groups
  of a word passes the detector's return band, so later slips are not counted
  until the track is seeded again.
- A field phase jump of 3π/8 reaches the fourth-power estimate as a step of
  −π/8 (−256 in Φ), which the detector does not count, and no window length
  makes such a jump visible.
- With ``TRACK_SHIFT`` 2 the model's track counts some quarter turns spread
  over one to six words twice, and the reset is 3. Shifts of 0 and above 4 are
  loaded only through resets and random field words.
- The slip counts are not driven to their 16-bit wrap, and no tick is driven
  while ``rst`` is high.
