Carrier recovery verification
=============================

The carrier recovery (``dsc_cpr``) is tested alone through the ports of
``cpr.rst``. Its testbench compares every output word, the status and the
slip event tick by tick with a bit-accurate NumPy model written from
``cpr.rst``, ``foe.rst``, ``demap.rst`` and ``interface.rst``. No expected
value is taken from the design. Every run starts from random initial state
(``+verilator+rand+reset+2``) with the bound checkers compiled in
(``--assert``).

Reference model
---------------

``dv/dsc_model/cpr.py`` holds ``CprModel``, driven once per tick with the
values on the input ports. ``D`` is set by the longest Viterbi-Viterbi
window, ``ceil(14/NG)``, whatever ``VV_WINDOW`` holds. The phase-search
half-window HB is the one constant ``BPS_HALF`` (6), and its reach
``DB = ceil(HB/NG)`` is 1 word at full size and 3 at the reduced size. The
model keeps the last ``3·D + 1`` words, so that the coarse winners of a word
are formed when the word ``D`` words later arrives and both estimates of a
word when the word ``2·D`` words later arrives. The unit forms its coarse
winners ``DB`` words later and delays the BPS estimate by ``2·(D − DB)``
stages to the slot (``cpr.rst``), so both reach the slot with the same
word. The output does not depend on the internal stage at which the model
forms them, as long as ``DB`` is not above ``D``, which holds for any HB up
to 14. The result of a word then passes through a line of
27 words to the output and of 24 words to the slip track. The output
registers take the word taken at tick ``t`` at tick ``t + 2·D + 27``, so it
is on ``m_cpr_*`` during tick ``t + 2·D + 28``, and the slip track takes it
at tick ``t + 2·D + 24``, three ticks before the output registers, where the
count changes and after which the event is raised.

.. list-table::
   :header-rows: 1

   * - Part
     - Content
   * - Viterbi-Viterbi
     - fourth power with its clamps and roundings, group sums, the negated
       window of 7, 15 or 29 groups from the ``VV_WINDOW`` of the word that
       holds the centre group, the scaling to 12 bits, the CORDIC (Z = 14, 10
       iterations, a vector form of the CORDIC of ``foe.py``) and ``θ``
   * - blind phase search
     - coarse and fine tables computed from their formulas, the trial
       rotation without clamp, the clamped distance to the nearest 16QAM
       point with the level of the word, the coarse window metric over
       2·HB + 1 groups with HB = ``BPS_HALF`` (6),
       the fine metric at the winner of each group, the window shared by the
       groups with the same coarse winner, the least index on ties and ``θ``
   * - 16QAM gain
     - scaling of 16QAM words only, the power of the first symbol of each
       group, the update five ticks after the word, the clamp of the
       accumulator and the hold at a shift of 0
   * - unwrapping
     - jumps, prefix sum modulo 16, ``Φ`` and the quadrant carried over valid
       words only
   * - rotation and phase
     - ``r`` from ``Φ``, the rotation of ``foe.py``, ``a[k]`` rebuilt from the
       NCO state of the word and the total phase
   * - slip track
     - the second-order track seeded by valid words 0 and 1, the slope
       limit, the outside flag with its hysteresis, the lost-track count and
       the phase seed, the slip count, ``CPR_PHASE`` and the event
   * - fields
     - ``CPR_CTRL``, ``DEMAP_CTRL.FORMAT`` and ``DEMAP_LEVEL.D`` loaded on a
       valid first word with a new epoch and continuously in reset, and
       carried with the word

``step`` returns the port values after the tick's clock edge. The model also
counts, for the tests, the formats it has processed, the changes of format
and the groups whose coarse or fine minimum was not unique.

``cpr.rst`` does not give the tick at which ``CPR_PHASE`` changes. The model
and the testbench take it at the tick at which the slip count changes.

Testbench
---------

``dv/tests/tb_cpr.py`` drives ``dsc_cpr`` once per clock cycle, samples the
outputs on the falling edge and applies the next inputs right after it. A
tick is a cycle with ``tick`` high, ticks are numbered from 0 after every
reset, and the tick pattern is random with a stated density. Every tick
carries random ``s_foe_nco`` and ``s_foe_freq`` values, and some ticks carry
a word with ``valid`` low. First words are the valid words on ticks 0, 10,
20 and so on. New fields are loaded at a stated share of them with a new
epoch, and the committed words also change at random without an epoch in
about one tick in ten. A third of the field words carry random bits outside
their fields.

In the cycle after every tick the testbench compares with the model:
``CPR_SLIP_COUNT``, ``CPR_PHASE``, ``evt_cpr_slip``, ``m_cpr_valid``, and
``m_ph_valid`` against ``m_cpr_valid``. For a valid word it also compares
``m_cpr_first``, ``m_cpr_epoch``, every symbol of ``m_cpr_x`` and
``m_cpr_y`` and every phase of ``m_ph_x`` and ``m_ph_y``. After a cycle
without a tick no output may change and ``evt_cpr_slip`` must be low. After
a reset cycle ``m_cpr_valid``, ``m_ph_valid``, ``stat_cpr`` and
``evt_cpr_slip`` must be zero.

The carrier stimulus is QPSK at an amplitude of 200 or 16QAM with inner level
``d``, with Gaussian noise of 2 or 3 LSB, on a phase that a test shapes as a
ramp or as steps. The Y polarization carries the conjugate of X, so the two
polarizations move in opposite directions.

Tests
-----

``dv/tests/test_cpr.py`` runs ``tb_cpr`` on ``dsc_cpr`` at P = 16 with seeds
1 and 2.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the model comparison
   * - ``random_words``
     - full-range, edge (−512, 511, 0, ±362) and small symbols, 320 words at
       60 % density with 15 % invalid words, loads at 60 % of the first words
       with ``K`` of 1 to 4, random format and level 0 to 511, and random
       ``GAIN_SHIFT`` in 30 % of the loads
     - at least 250 words compared
   * - ``ramp_across_quadrants``
     - QPSK on a ramp of 10 degrees per group, 200 words at 70 %
     - more than four turns, so the quadrant changes inside words and on
       word boundaries
   * - ``slips_on_boundaries``
     - three steps of 30 degrees, 24 symbols apart, whose middle step falls
       inside a group, on a group boundary inside a word and on a word
       boundary, each after a reset with ``K`` = 4
     - each staircase is counted as exactly one slip in each polarization
   * - ``window_edges``
     - runs of one to three valid words between one to three invalid words,
       QPSK and then 16QAM after a reset
     - both formats processed
   * - ``track_shift_in_flight``
     - QPSK ramps of 8, −2, 12, 0 and −9 degrees per group, new ``K`` at 80 %
       of the first words
     - at least one slip event
   * - ``reset_in_traffic``
     - resets of 1, 3, 2 and 4 cycles in traffic, each followed by a valid
       word in the first cycle after the reset
     - nothing from before a reset appears
   * - ``qam16_ramp``
     - 16QAM with ``d`` = 90 on a ramp of 6 degrees per group, 200 words
     - more than two turns
   * - ``bps_ties``
     - noiseless 16QAM at phases of 0, 32, 36, 4 and −28 (1/4096 turn), runs
       of all-zero words longer than the 13-group window (eight words at the
       reduced size, six at full size), then random and edge symbols at
       levels 0, 1, 255 and 511
     - at least ten coarse and ten fine minima that are not unique
   * - ``qam16_gain``
     - 16QAM at a grid of 72 with ``d`` = 80 and ``GAIN_SHIFT`` = 2, 300
       words at 70 %, then a load with ``GAIN_SHIFT`` = 0 and 40 words, then
       a reset in traffic and 40 words
     - the gain within 6 % of the ratio that brings the power to 10·d²,
       unchanged while held, 1.0 after the reset
   * - ``format_switch``
     - 16QAM with ``d`` near 80 on a slow ramp, the format toggled at 80 %
       of the first words, 300 words at 60 % with 5 % invalid words
     - at least ten changes of format
   * - ``back_to_back_slips``
     - staircases in X and, one word later, in Y with a tick in every cycle
     - at least two pairs of slip events on consecutive ticks
   * - ``one_cycle_reset_after_slip``
     - a staircase that is counted as a slip, a reset of one cycle, a valid
       word in the next cycle and 40 more words
     - the counts and the outputs restart from their reset values
   * - ``window_lengths``
     - QPSK with noise of 45 LSB on a slow ramp with one step of 35 degrees,
       100 words at 70 % with 15 % invalid words for each ``VV_WINDOW`` code
       0, 1, 2, 3 and 0 again, each code entered by a reset of two cycles
       while the words of the previous code are in flight
     - at least 200 words compared
   * - ``window_switch_in_flight``
     - QPSK with noise of 40 LSB on a slow ramp, a random ``VV_WINDOW`` code
       at 70 % of the first words, 400 ticks at 70 % with 10 % invalid
       words, so one window holds groups of words with different codes
     - every code loaded, at least 300 words compared
   * - ``ramp_past_slope_limit``
     - QPSK on a ramp of 26 degrees per group (52 degrees per word at
       P = 16, above the slope limit of 45), 400 words at 80 %
     - in each polarization the model's slope limit acts and the track is
       seeded again at least once

The 160-sample build (``test_cpr_160``) runs the same module with seed 1 and
is marked ``slow``.

``dv/tests/test_cpr_bps.py`` runs ``tb_cpr_bps``, the same bench with words
built for the phase search, on ``dsc_cpr`` at P = 16 with seeds 1 and 2, at
P = 32 (four groups per word) with seed 1, and at P = 160 with seed 1 as a
``slow`` test.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the model comparison
   * - ``bps_window_edges``
     - 16QAM whose phase steps by 25 to 45 degrees every second word, runs
       of one to ``D`` + 1 valid words between invalid ones with new levels
       at first words, and a lone word after each of three resets
     - the estimate moves by half a coarse step at 15 or more word
       boundaries
   * - ``bps_trial_ties``
     - words filled with symbols whose coarse or fine distances tie with
       the least index not zero, at levels 90 and 64, each held for
       ``2·D`` + 2 words
     - at least 20 coarse and 20 fine ties
   * - ``bps_ramp_across_quadrants``
     - 16QAM on a ramp of 4 degrees per group, then ramps of 14 to 38
       degrees per group after resets
     - no quarter turn lost on the first ramp and a quadrant change inside
       a word, two quadrant changes in one word on the fast ramps
   * - ``slip_counted_once``
     - a quarter turn in three 30 degree steps inside a group, on a group
       boundary and on a word boundary, in QPSK and 16QAM
     - one slip per polarization

Model checks
------------

``dv/tests/test_cpr_model.py`` checks the model without simulation, against
closed forms, the tables printed in ``cpr.rst`` and the floating-point
search.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``test_vector_cordic_matches_scalar``
     - the vector CORDIC equals the CORDIC of ``foe.py`` on 3000 inputs
   * - ``test_latency_and_phase_delay``
     - the latency and ``PH_DELAY`` of ``cpr.rst`` at both sizes, and a single
       valid word leaves at that latency
   * - ``test_estimate_of_static_phase``
     - Viterbi-Viterbi ``Φ`` within 3 of the carrier phase from −44 to 44
       degrees
   * - ``test_ramp_unwrapped_continuously``
     - ramps of about 10 degrees per group, several quadrant changes inside one
       word at P = 160, ``Φ`` within 12 of the true phase and no symbol
       decided in the wrong quadrant, with the seven-group window (a
       29-group window spans more than a turn of the fourth power at this
       rate)
   * - ``test_quarter_turn_staircase_on_boundary``
     - the quadrant jump falls on the chosen group, no quadrant error, one
       slip per polarization
   * - ``test_slow_track_follows_without_slip``
     - a residual offset raises no slip
   * - ``test_track_feed_forward_matches_text``
     - at both sizes and for ``K`` of 2 to 4, 300 words of random ``Φ`` with
       NCO frequencies of both signs changing at random words, given as
       20-bit words, give the slip of every word and the final ``T``, ``S``
       and ``E`` of a track written with plain integers from the slip
       detection section, feed-forward, slope limit and phase seed
       included, and the slope limit acts
   * - ``test_nco_steps_raise_no_slip``
     - QPSK at a constant offset through an NCO whose frequency steps up
       and down (steps of 61 MHz at P = 16 and 12.8 MHz at P = 160, the
       largest three times that), from the reset ``CPR_CTRL``; the model's
       track state and counts equal the plain-integer track on the model's
       ``Φ``, no slip is counted, and the same track without the
       feed-forward counts at least three
   * - ``test_total_phase_is_phase_removed``
     - through ``FoeModel`` and ``CprModel`` the output equals the EQ word
       rotated by ``−phi`` within 3 LSB
   * - ``test_invalid_words_count_as_zero_in_window``
     - the symbols of an invalid word never reach an estimate
   * - ``test_reset_restarts_quadrant_and_track``
     - after a reset the model repeats a fresh model
   * - ``test_window_field_lengths``
     - at both sizes, for every ``VV_WINDOW`` code and for a change of code at
       a block boundary, with 20 % invalid words, every ``θ`` equals the
       estimate of a window sum taken directly over the group stream with
       the half-window of the word's own code
   * - ``test_window_reset_value``
     - ``CPR_CTRL`` resets to a 15-group window
   * - ``test_bps_tables_match_the_listed_entries``
     - the tables equal those printed in ``cpr.rst`` and no entry is a tie
   * - ``test_fine_trials_tile_the_quarter_turn``
     - the 128 fine phases are the quarter turn in steps of 8
   * - ``test_distance_is_squared_distance_to_nearest_point``
     - ``δ`` equals a brute-force search over the four levels
   * - ``test_bps_estimate_of_static_phase``
     - BPS ``Φ`` within 8 of the phase of clean 16QAM
   * - ``test_bps_ties_take_the_least_index``
     - zero words give coarse and fine index 0
   * - ``test_bps_ramp_unwrapped_continuously``
     - 16QAM ramps of 4 degrees per group at both sizes are decided without
       a symbol error. The ramps of 6 degrees per group (133 MHz at
       32 GBd), which the nine-group window followed, are strict expected
       failures, because the 13-group window then reaches 36 degrees from
       its centre
   * - ``test_bps_window_against_formulas``
     - at both sizes with HB = 6, at P = 16 with HB = 4 and at P = 160 with
       HB = 9, on noisy 16QAM with a random-walk phase, 20 % invalid words
       and a change of ``d`` at a block boundary, every BPS ``θ`` equals an
       estimate written with plain integers from the formulas of ``cpr.rst``
       (tables, rotation, distance, ``C``, ``M``, ``F``, the shared ``FS``)
       over the whole group stream, and some words hold groups with
       different coarse winners
   * - ``test_bps_window_constants``
     - HB = 6, DB of 3 and 1, D of 7 and 1, the latencies of 42 and 30
       words at the two sizes, and the largest window metric of 422,656
   * - ``test_bps_matches_float_search_on_clean_phase``
     - the fixed-point and floating-point searches agree within 0.03 rad
   * - ``test_gain_leaves_qpsk_unscaled``
     - QPSK words with a gain shift set leave as they do with the gain held
   * - ``test_gain_update_lands_five_ticks_later``
     - one word of known symbols moves the accumulator by ``e >> S``,
       computed by hand, at the fifth tick and not before
   * - ``test_gain_brings_16qam_to_grid_power``
     - at both sizes the gain is within 3 % of the ratio to 10·d² and the
       output power within 5 % of it
   * - ``test_gain_saturates_and_holds``
     - a tiny input drives the accumulator to its top and a shift of 0 holds
       it there

``dv/tests/test_cpr_track.py`` checks the slip track of one polarization
alone.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``test_track_returns_after_one_wild_word``
     - a word 4/3 or 4/5 of a turn away right after the seed word, then a
       still phase: the slope limit acts, and over words 2000 to 2999 no slip
       is counted and every ``dm`` is within 256
   * - ``test_spread_slip_counted_once``
     - a quarter turn spread over 1 to 120 groups (six words) at P = 160 and
       over 1 to 20 groups at P = 16, in both directions, starting on the
       first, a middle and the last group of a word, at 0, 150 and −200 per
       word (up to 20 MHz at P = 160), with noise of 8, ``K`` = 3 and 4: one
       slip, the slope limit never acts and ``O`` stays set for fewer than 64
       words in a row
   * - ``test_spread_slip_right_after_seed``
     - the first group of 128 words a turn away keeps ``O`` set (one slip),
       the 128th word seeds the phase again, and a quarter turn spread over
       one, three or six words starts one, two or four words later: the
       track equals the plain-integer track, which seeded at that word, and
       the quarter turn is one more slip
   * - ``test_outside_one_word_short_of_seed``
     - 127 words in a row with ``O`` set seed nothing, 128 seed once

Floating-point chain
--------------------

``dv/dsc_model/floatchain.py`` also contains the equalizer and carrier
algorithms in double precision, per symbol and without the decimations of the
hardware: the 2x2 butterfly of 15-tap T/2 FIRs with CMA, radius-directed
(RDE) and decision-directed (DD-LMS) updates once per symbol, the
fourth-power frequency estimate and NCO, Viterbi-Viterbi over a centred
window, the two-stage BPS (16 coarse and 8 fine trials, every fine trial
scored over the whole window at one phase), and max-log LLRs.
``dv/tests/test_floatchain_eq.py`` checks them against known answers.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``test_cma_undoes_known_rotation``
     - for three random Jones matrices, the least-squares mixing from sent
       symbols to outputs has one term of magnitude 1 ± 0.1 per output, on
       different polarizations, and cross terms below 0.1
   * - ``test_dd_lms_reaches_channel_snr``
     - after CMA, DD-LMS at a known carrier phase reaches a decision SNR
       within 1 dB of Es/N0 = 16 dB
   * - ``test_rde_undoes_known_rotation_on_16qam``
     - as for CMA, on 16QAM after RDE
   * - ``test_fourth_power_offset``
     - 150 MHz, −1.1 GHz and ±3 GHz estimated within 2e−4 of a turn per
       symbol, and nothing left after the NCO
   * - ``test_viterbi_viterbi_recovers_known_phase``
     - mean error below 0.005 rad and rms error below 0.05 rad at 15 dB
   * - ``test_viterbi_viterbi_follows_laser_phase_without_slip``
     - two 100 kHz lasers and 5 MHz offset over 50,000 symbols, error within
       π/8 of a fixed quarter turn
   * - ``test_blind_phase_search_recovers_known_phase``
     - mean error within half a fine step and rms error below 0.03 rad
   * - ``test_blind_phase_search_follows_ramp``
     - 16QAM on a 2 MHz ramp, bit error rate below 1e−3 at 24 dB
   * - ``test_maxlog_llrs``
     - QPSK LLRs equal ``4·a·r/σ²``, and the LLR signs of both formats equal
       the nearest-point decisions
   * - ``test_viterbi_viterbi_qpsk_slip_rate_at_one_db_above_threshold``
     - at 8.07 dB, 1.6·10^7 QPSK symbols over pure AWGN through
       Viterbi-Viterbi with the 28-, 60- and 116-symbol windows of
       ``VV_WINDOW`` 0, 1 and 2, the 99 % lower bound of the slip rate must not exceed one per
       10^7 symbols. A slip is a lasting change of the quadrant of the median
       phase of blocks of 256 symbols. The 28-symbol window fails with 13
       slips and is an expected failure (see Known issues). The 60- and
       116-symbol windows pass.
   * - ``test_float_qpsk_ber_matches_theory``
     - at 4, 7 and 9 dB, 800,000 bits each, Q(√(Es/N0)) inside the
       Clopper-Pearson 99 % interval of the measured BER

QPSK bit error rate
-------------------

``dv/tests/test_ber_qpsk.py`` sends QPSK over pure AWGN through
``FoeModel`` (F = 0), ``CprModel`` and ``DemapModel`` at P = 160, 2000 words
of 80 symbols per polarization, at an amplitude of 128 per component and a
``DEMAP_SCALE`` of 1.0 so that every sign of the symbol reaches the LLR. Bits
are decided from the LLR signs, a zero LLR by a fair coin, and the first and
last 400 symbols of each polarization are not counted (636,800 bits). The
interval is the two-sided Clopper-Pearson 99 % interval of the measured rate.

.. list-table:: ``CPR_CTRL`` with the 29-group window (``VV_WINDOW`` 2)
   :header-rows: 1

   * - Es/N0 (dB)
     - Errors
     - Measured BER
     - 99 % interval
     - Q(√(Es/N0))
     - Float chain BER
   * - 9.0
     - 1575
     - 2.473e−3
     - 2.316e−3 to 2.638e−3
     - 2.413e−3
     - 2.465e−3
   * - 10.0
     - 473
     - 7.428e−4
     - 6.578e−4 to 8.353e−4
     - 7.827e−4
     - 7.553e−4
   * - 11.0
     - 135
     - 2.120e−4
     - 1.680e−4 to 2.637e−4
     - 1.940e−4
     - 2.120e−4
   * - 8.07
     - 3701
     - 5.812e−3
     - 5.569e−3 to 6.062e−3
     - 5.667e−3
     - 5.831e−3

With the window of 29 groups (116 symbols) theory lies inside the
interval at every point. ``test_carrier_path_qpsk_ber_matches_theory`` runs
the 15- and the 29-group window on seeds 1 to 3 at 9, 10 and 11 dB. Seed 1
keeps the noise and data of the table above, and seeds 2 and 3 draw new
ones.

.. list-table:: Carrier path, BER divided by theory, seeds 1 / 2 / 3 (an asterisk marks theory outside the 99 % interval)
   :header-rows: 1

   * - Window
     - 9 dB
     - 10 dB
     - 11 dB
     - Pooled, 9 / 10 / 11 dB
     - Predicted (``cpr.rst``)
   * - 15 groups
     - 1.08* / 1.08* / 1.06
     - 1.01 / 1.12* / 1.05
     - 1.17 / 1.15 / 0.98
     - 1.07 / 1.06 / 1.10
     - 1.07 / 1.08 / 1.09
   * - 29 groups
     - 1.02 / 1.05 / 1.03
     - 0.95 / 1.07 / 1.00
     - 1.09 / 1.07 / 0.93
     - 1.04 / 1.01 / 1.03
     - 1.04 / 1.04 / 1.05

The 29-group window meets theory at all nine points. The 15-group window
misses it at 9 dB on seeds 1 and 2 and at 10 dB on seed 2, and those three
points are expected failures. The predicted factor is the average of the
QPSK bit error rate over the Gaussian phase error of ``cpr.rst`` (Window
length), ``window_cost`` in the test module. The slow
``test_window_cost_follows_the_estimate_variance`` checks at 9 dB, pooled
over the three seeds (1,910,400 bits), that theory times that factor lies in
the 99 % interval, for both windows.

With the 28-symbol window of ``VV_WINDOW`` 0 the BER was
2.803e−3 at 9 dB (1.16 times theory, outside the interval), 8.574e−4 at
10 dB and 2.293e−4 at 11 dB. The float chain runs Viterbi-Viterbi over the
symbols of the reset window, centred on every symbol, and
``test_carrier_path_qpsk_ber_matches_float_chain`` checks that it lies
inside the interval of the bit-accurate BER, which it does at all three
points. ``test_carrier_path_qpsk_slips_at_one_db_above_threshold`` runs at
8.07 dB (1 dB above the QPSK Es/N0 of the 1.2e−2 threshold) and found no
slip in 320,000 symbols, which cannot show the rate of one per 10^7 symbols
met. The figures above come from the functions of the test module.

``dv/tests/test_ber_16qam.py`` sends 16QAM with ``d`` = 80 over AWGN through
``CprModel`` in the 16QAM format and ``DemapModel`` at P = 160, 600 words
(377,600 bits counted), and checks at 14 and 16 dB that the float chain with
the two-stage search, on the same samples, lies inside the 99 % interval of
the bit-accurate BER. Both pass.

``dv/tests/test_ber_chain.py`` sends QPSK over pure AWGN through the whole
bit-accurate chain model at P = 16 and N = 256 and compares the BER of the
LLR signs with theory at 9, 10 and 11 dB. Its set-up, results and the
decision SNR of every stage are given in ``verification_eq.rst``. The slow ``test_top_qpsk_ber_matches_theory`` runs the same stimulus at the
LLR port of ``dsc_top``.

Window length
-------------

The reset value of ``CPR_CTRL.VV_WINDOW`` was chosen from the models in
QPSK. 16QAM runs the phase search and does not use the field. ``make
vv-window`` runs ``scripts/vv_window.py``, which measures the BER over pure
AWGN for every window length, and ``scripts/targets_slips.py --modulation
qpsk --window W``, which counts slips on the carrier path over 10^7 symbols
at 8.07 dB (1 dB above the QPSK Es/N0 of the 1.2·10⁻² threshold).

The carrier-path BER (``vv_window.py --carrier``) takes QPSK at an
amplitude of 128 per component with complex white noise, the
Viterbi-Viterbi estimate and the rotation of ``CprModel`` in vector form
and the decisions of the rotated symbols, 10^6 bits per point. The
slip count takes the same path on a carrier with Wiener phase noise of
200 kHz combined linewidth and a residual offset of 1 MHz (or 20 MHz),
counts the lasting quarter-turn changes of the estimate against the true
carrier phase and reports the ``CPR_SLIP`` count of the model's slip track
beside it. Both scripts first check that the vector form equals
``CprModel`` word by word over 400 words at full size.

.. list-table:: Carrier path, BER divided by theory (an asterisk marks theory outside the 99 % interval)
   :header-rows: 1

   * - Window
     - Seed 1, 9 / 10 / 11 dB
     - Seed 2
     - Seed 3
     - Slips in 10^7 symbols, 1 MHz (``CPR_SLIP``)
     - The same at 20 MHz
   * - 7 groups (code 0)
     - 1.13* / 1.16* / 1.32*
     - 1.17* / 1.18* / 1.24*
     - 1.17* / 1.19* / 1.23*
     - 6 (11), BER 6.56·10⁻³
     - 6 (55)
   * - 15 groups (code 1)
     - 1.05 / 1.09 / 1.23*
     - 1.09* / 1.06 / 1.11
     - 1.10* / 1.08 / 1.09
     - 0 (1), BER 6.07·10⁻³
     - 0 (8)
   * - 29 groups (code 2)
     - 1.01 / 1.06 / 1.19
     - 1.04 / 1.03 / 1.05
     - 1.06* / 1.03 / 1.08
     - 0 (0), BER 5.90·10⁻³
     - 0 (3)

Theory is 5.67·10⁻³ at 8.07 dB. Over the three seeds the 29-group window
is 1.04, 1.04 and 1.11 times theory at 9, 10 and 11 dB, the 15-group window
1.08, 1.08 and 1.14 and the 7-group window 1.15, 1.18 and 1.26. The
variance of ``cpr.rst`` predicts 1.04, 1.04 and 1.05, 1.07, 1.08 and 1.09,
and 1.16, 1.17 and 1.20, so the cost of the shorter windows is the noise of
the estimate itself. At 9 dB the 99 % interval of 636,800 bits spans about
±6.6 % of theory. A 15-group window, at 7 %, therefore misses it on about
every other seed, and the 29-group window, at 3.6 %, on about one seed in
eight. ``VV_WINDOW`` resets to 2 (29 groups) for this reason.

Residual offset
~~~~~~~~~~~~~~~

The slip count grows steadily with the residual offset, as the fall of the
window sum in ``cpr.rst`` predicts (zero sum at 69 MHz for 29 groups and
133 MHz for 15 groups). Each entry below is the count over 2·10^6 symbols at
8.07 dB on seeds 1 and 2, with the ``CPR_SLIP`` count in parentheses
(``scripts/targets_slips.py --modulation qpsk --window W --offset F
--symbols 2e6 --seed S``).

.. list-table:: Lasting slips in 2·10^6 symbols, seed 1 / seed 2
   :header-rows: 1

   * - Offset (MHz)
     - 29 groups
     - 15 groups
   * - 20
     - 0 (1) / 0 (1)
     - 0 (1) / 0 (2)
   * - 30
     - 0 (47) / 0 (54)
     - 0 (67) / 0 (72)
   * - 35
     - 3 (223) / 1 (227)
     - 0 (226) / 0 (220)
   * - 40
     - 31 (437) / 27 (439)
     - 0 (373) / 0 (357)
   * - 45
     - 237 (493) / 233 (489)
     - 0 (200) / 1 (233)
   * - 50
     - 1,161 (785) / 1,179 (836)
     - 1 (76) / 1 (77)
   * - 55
     - 4,103 (871) / 4,108 (858)
     - 6 (21) / 9 (26)
   * - 60
     - 9,089 (1,089) / 9,147 (1,076)
     - 29 (14) / 15 (8)

The 29-group window keeps the slip figure up to about 30 MHz, where the sum
falls to 0.72 of its value, and the 15-group window up to about 45 MHz
(0.82). Over 10^7 symbols at 50 MHz on seed 1 the 29-group window counts
5,878 slips (4,062 ``CPR_SLIP``), the 15-group window 8 (363) and the
7-group window 36 (458). An earlier version of this section gave 36 for the
29-group window and 5,878 for the 7-group window at 50 MHz. Those were the
same two runs with their windows exchanged, which made the count appear to
fall with the offset. The ``CPR_SLIP`` count of the 15-group window falls
above 40 MHz while the lasting slips rise, so the detector under-counts at
such offsets. Its cause was not examined further.

Singularity re-seed
~~~~~~~~~~~~~~~~~~~

In the top-level case ``cma_singular_reseed`` (``test_top_llr.py``) both
outputs are locked onto X by tap writes, the singularity check re-seeds Y,
and block 40 commits DD with ``FOE_CTRL`` = 0x0A01 (``TRACK`` set, ``AVG``
10, ``SMOOTH`` 0) after a provisioning set of 0x0602 (``TRACK`` clear,
``AVG`` 6, ``PRELOAD`` of the exact offset). ``scripts/reseed_trace.py``
runs the same ADC words, commits and tap commands through the chain model
and traces, per eight LLR words, the NCO frequency, the phase of the EQ
output and of the carrier output against the sent symbols, the SNR of the
carrier output and the window sums.

Before the rule of ``foe.rst`` that an estimate moves ``F`` only if its
window was taken with ``TRACK`` set, the 29-group window lost the carrier
on seed 1 (symbol error rates 0.40 in X and 0.34 in Y) and seed 2 (0.033 in
Y), and the 7- and 15-group windows recovered on seeds 1 to 3, as in the
top-level runs. The re-seed is not the cause. Without the tap writes the
29-group window lost the carrier on the same two seeds (0.36 and 0.41 on
seed 1, 0.38 and 0.38 on seed 2). The estimate of the last 64-word window
of the provisioning fields was in flight when the DD commit set ``TRACK``,
and it reached ``F`` whole at tick 479 because ``SMOOTH`` was 0. It took
``F`` from the exact 4,915 to 2,556 on seed 1 (72 MHz below the offset)
and 6,864 on seed 2 (59 MHz above it). ``AVG`` 10 brings no further
estimate within the 700 words. Over 116 symbols the fourth power then
turns by 1.04 and 0.86 of a turn, and the mean window sum per group fell
from 866 to 56 on seed 1 and from 843 to 143 on seed 2 (0.06 and 0.17 of
its value, where the window-sum factor predicts 0.04 and 0.16). The 15-group window
kept 0.53 and 0.68 of its sum (predicted 0.58 and 0.70) and followed. In
the same set-up the estimates of single 64-word windows at P = 16 lie 50
to 70 MHz rms from the offset (38 estimates per seed, at most 156 MHz), so
the 15-group window recovers on these three seeds by their draw, not by a
margin.

With the rule, ``F`` keeps the preload through the run, and every window
decodes both polarizations without a symbol error from 100 words after the
re-seed on seeds 1 to 3 (``test_reseed_model.py``). Run to 2,600 words, two
tracked estimates of 1024 words step ``F`` by up to 1,089 (33 MHz) with
``SMOOTH`` 0, and the 29-group window still decodes both polarizations
without error on seeds 1 to 3.

Loss of lock by phase jumps
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``scripts/lol_jump.py`` runs the top-level sequencer case
``loss_of_lock_by_jump`` with six phase jumps of 3π/8, 500 words apart from
word 9,000, through the acquisition model. With the 15-group window it
repeats the top-level result: loss of lock at word 12,544, 3,544 words after
the first jump where the case allows 3,000, and lock again at 17,664. With
the 29-group window no loss of lock is declared within 18,000 words. A
field phase jump of 3π/8 reaches the fourth-power estimate as a step of
−π/8 (−256 in ``Φ``) together with a quarter turn of the data that no blind
estimator can see, and the slip detector counts only distances beyond 512.
The monitor windows therefore show a slip only when the transient of the
decision-directed equalizer and the carrier loop after a jump produces
one. With 15 groups these slips fell into the windows ending at words
11,513 and 12,537, two bad windows in a row as ``SEQ_LOL.WINDOWS`` requires.
With 29 groups three slips fell into the window ending at 10,490 and none
into the next. The case thus rests on chance slips, not on a rule of
``sequencer.rst``, and no window length makes such a jump visible.

Acquisition
~~~~~~~~~~~

With ``CPR_CTRL`` = 0x203 the acquisition model locks QPSK with the CD
provisioned at 16/256 at 18,688 cycles on each of seeds 1 to 3, 10 cycles
later than with the 15-group window (``scripts/targets_acq.py --case
qpsk:provisioned --seeds 1 2 3 --set CPR_CTRL=0x203``). The sweep cases and
the full size were not run with it.

Through the chain model at 16/256 (``vv_window.py``, the set-up of
``test_ber_chain.py``, 504,736 bits per point) the 29-group window gave
1.18, 1.18 and 0.91 times theory at 9, 10 and 11 dB on seed 1, where the
7-group window had given 1.53, 1.79 and 1.36 (37,856 bits,
``verification_eq.rst``). The 15-group window gave 1.14 and 1.12 at 9 and
10 dB on seed 1 (213,536 bits). The chain runs of the other seeds and of
the 7-group window at 500,000 bits were not made.

Mutants
-------

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
     - Killed by
   * - ``dsc_cpr``
     - M23, M45 (M48 is equivalent, see the waivers)
     - ``test_cpr.py::test_cpr_16``
   * - ``dsc_cpr``
     - M47
     - ``test_cpr.py::test_cpr_vv_128``
   * - ``dsc_foe``
     - M24
     - ``test_foe.py::test_foe_16``
   * - ``dsc_demap``
     - M25 (M26 is equivalent, see the waivers)
     - ``test_demap.py::test_demap_16``

The draw labelled M22 as control and M23 as datapath, in draw order. By
its line M23 is in the quadrant register (control). M22, in the group sums,
left the table when the window sums became differences of running sums, and
M45 replaces it. M46 and M47 were drawn from ``dsc_cpr_vv.v`` for the window
length field. M46 survived: it changed the reset mask of the newer operand of
a window difference, which can act only on words that are not valid. The
mask was removed as redundant, so M46 left the table with its line, and M48
replaces it. M48 widens a sign replication that is cut back to the same
bits, and is proved equivalent. M47 is in the prefix levels across blocks of
eight groups, which exist only where a word holds more than eight groups.
Its test is ``test_cpr_vv_128``, which runs ``dsc_cpr_vv`` alone at 64
symbols a word (P = 128, 16 groups) and compares every group's estimate
with the model's window sums and arctangent (``estimate`` of the carrier
model) on full-range, edge, small and QPSK words, with every window code,
gaps, invalid words and resets in traffic. The whole ``dsc_cpr`` at 160
samples (``test_cpr_160``, in ``make test-slow``) took its place before and
ran past the 30-minute limit of a mutant run on a loaded machine.
``scripts/mutants.py run M47`` killed M47 in 40 s with the new test, whose
first mismatch was on groups 5 to 11 of the first word (window code 0), and
the unmutated bench passed with ``dsc_cpr_vv.v`` at 66 of 66 lines and 44
of 44 branches from its own run.

Known issues
------------

- With ``VV_WINDOW`` 0 (28 symbols) the QPSK BER over AWGN through the
  carrier path lies 15 to 26 % above theory, and Viterbi-Viterbi slips
  about 6·10^−7 per symbol at 1 dB above the threshold (8·10^−7 in the
  floating-point test), above the limit of one per 10^7 symbols. The
  29-group window meets both. In 16QAM the
  bit-accurate search meets the limit at 1 dB above its threshold (``make
  targets-slips``, ``cpr.rst``), but at the threshold itself or with a
  residual offset of 20 MHz it slips more often than the limit.
- ``targets-slips`` scales its symbols as the converged gain would and does
  not run the gain loop, the equalizer or the FOE.
- With the 15-group window the carrier path misses theory at 9 dB on seeds
  1 and 2 and at 10 dB on seed 2 (``test_ber_qpsk.py`` expected failures),
  because the estimate over 60 symbols costs about 7 %.
- The 29-group window tolerates a residual offset up to about 30 MHz at
  1 dB above the threshold (31 slips in 2·10^6 symbols at 40 MHz), so the
  frequency recovery must keep ``SMOOTH`` set while ``TRACK`` is.
- A phase jump of the field is not shown to be detected as a loss of lock
  (see Loss of lock by phase jumps).
- The 13-group phase search follows a 16QAM phase ramp of 4 degrees per
  group (89 MHz at 32 GBd) but not one of 6 degrees per group (133 MHz),
  which the nine-group window followed (``test_bps_ramp_unwrapped_continuously``,
  strict expected failures).
- With the 13-group window a 16QAM quarter turn spread over 12 to 16 groups
  reaches the unwrapped phase spread over 25 to 29 groups, which the slip
  track can follow without passing the slip limit at the reduced size. The
  staircase of ``slip_counted_once`` on seed 1 (``K`` = 4) and the
  excursion of ``quarter_turn_counted_once`` at symbol 2404 in Y (``K`` = 3)
  count no slip, in the RTL and in the model alike, where the nine-group
  window counted one (``test_cpr_bps.py`` and ``test_cpr_smoke.py``,
  strict expected failures). The carrier has then turned by a quarter turn
  that the detector does not report.

Not tested
----------

- The slip counts are not driven to their 16-bit wrap.
- ``TRACK_SHIFT`` values of 0 and above 4, which ``cpr.rst`` advises against, are
  loaded only through resets and random field words, never with a test of
  their own.
- A tick while ``rst`` is high is not driven.

Running
-------

.. code-block:: text

   python3 -m pytest dv/tests/test_cpr_model.py dv/tests/test_floatchain_eq.py dv/tests/test_ber_qpsk.py dv/tests/test_ber_16qam.py dv/tests/test_ber_chain.py
   python3 -m pytest -n 2 dv/tests/test_cpr.py
   python3 -m pytest -m slow dv/tests/test_cpr.py dv/tests/test_ber_chain.py
   make targets-slips
   make vv-window
   python3 scripts/reseed_trace.py --seeds 1 2 3 --cpr-ctrl 0x003 0x103 0x203
   python3 scripts/lol_jump.py --cpr-ctrl 0x203
