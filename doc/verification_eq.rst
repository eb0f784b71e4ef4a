Equalizer, frequency recovery and demapper verification
=======================================================

The MIMO equalizer datapath (``dsc_mimo``), its adaptation (``dsc_adapt``),
the frequency recovery (``dsc_foe``) and the demapper (``dsc_demap``) each
have a unit testbench that drives the unit alone through the ports that
``mimo.rst``, ``adapt.rst``, ``foe.rst`` and ``demap.rst`` give. Each
testbench compares every output word exactly with a bit-accurate NumPy model
written from those documents,
``interface.rst`` and ``architecture.rst``. No expected value is
taken from the design. Every run starts from random initial state
(``+verilator+rand+reset+2``) with the bound checkers compiled in
(``--assert``).

Reference models
----------------

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``dsc_model/mimo.py``
     - ``MimoModel``: the four complex 15-tap T/2 FIRs with 2:1 decimation,
       14 samples of history per polarization that only valid words
       replace, exact products and sums, ``clamp((acc + 512) >> 10, −512,
       511)``, and the tap bus layout. ``direct`` is a plain convolution of
       whole streams used to cross-check the word-by-word model.
   * - ``dsc_model/adapt.py``
     - ``AdaptModel``: the bank of 60 taps at 24 bits and its broadcast
       copy, the chosen positions and their input windows with 14 samples
       of history, the CMA, RDE and DD errors with the 256-entry table
       computed from its formula, the exact gradient sums over the middles
       of the 6-bit window samples, the rounded step, the leak of
       ``EQ_STEP.LEAK`` and the saturating add, the centre-spike start
       setting, the delays from the CD, EQ and phase words to the
       update, the check counter, the metric of the bank six ticks old, the
       re-seed with its discard window and CMA forcing, the tap commands and
       the snapshot, and the loading of the five ``EQ_*`` fields. It is
       stepped once per tick, and its docstring gives the interface that
       the chain model uses.
   * - ``dsc_model/foe.py``
     - ``FoeModel``: the NCO angles and accumulator, the cosine and sine
       table computed from its formula, the rotation, the fourth-power
       estimator with its previous symbols, the window of ``2^M`` valid
       words, the scaling to 16 bits, the vectoring CORDIC, the estimate
       written to ``FOE_ESTIMATE`` 21 ticks and to ``F`` 22 ticks after the
       last word of a window, and the loading of ``FOE_CTRL`` and ``FOE_NCO``.
   * - ``dsc_model/demap.py``
     - ``DemapModel``: QPSK and 16QAM metrics, differential decoding with the
       previous symbol carried across words, the per-polarization scale and
       the clamp to −15 to +15, the LLR word layout, and the loading of
       ``DEMAP_CTRL``, ``DEMAP_SCALE`` and ``DEMAP_LEVEL`` on a valid first
       word with a new epoch and continuously in reset.

The models work on one word at a time. The testbenches add the cycle
behaviour, which is the tick, the pipeline latency, the tap broadcast delay
and the reset. Field words in the frequency recovery and demapper tests carry
random bits outside their fields in about a third of the loads.

Testbench method
----------------

The three testbenches drive the unit once per clock cycle. The outputs are sampled
on the falling edge, and the inputs for the next rising edge are applied right
after. A tick is a cycle with ``tick`` high, and ticks are numbered from 0
after every reset. The tick pattern is random with a stated density, and some
ticks carry a word with ``valid`` low. ``tick`` is held low while ``rst`` is
high, as in the chain.

In every cycle the testbenches check the following.

- In the cycle after a reset cycle the output valid is low.
- After a cycle without a tick no output has changed (``m_eq_*`` for the MIMO,
  ``m_foe_*`` and ``stat_foe`` for the frequency recovery, ``m_demap_*`` for
  the demapper, whose ``m_llr_valid`` is then low).
- ``m_llr_data`` and ``m_llr_mode`` change only in a cycle in which
  ``m_llr_valid`` is high.

The data of a word is compared only when its valid is set. In the MIMO tests
``m_eq_first`` and ``m_eq_epoch`` are compared for every word, because
``mimo.rst`` makes them delayed copies of the input. The other units'
``first`` and ``epoch`` are compared for valid words only.

MIMO tests
----------

``dv/tests/test_mimo.py`` runs ``tb_mimo`` on ``dsc_mimo`` at P = 16 with
seeds 1 and 2. At tick ``t`` the testbench expects on ``m_eq_*`` the word
taken at tick ``t − 6``, filtered with the taps that were on ``s_tap`` at tick
``t − 7``, and ``m_eq_valid`` low for ticks 0 to 5 after a reset. ``s_tap``
is changed at random in cycles with and without a tick, so a design that
takes the taps outside the tick or with another delay fails. The word taken
at tick 0 after a reset is filtered with unknown taps, so its data is not
compared, but its samples enter the history of the words that follow.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the model comparison
   * - ``center_spike``
     - unit taps on XX and YY, 40 words at 70 % density
     - the model output is input sample ``2·k − 7`` and equals the direct
       convolution of the whole stream
   * - ``random_taps_and_gaps``
     - 300 words at 60 % density with 10 % invalid words, then 60 words
       back to back, random first (also on invalid words) and epoch, tap sets that are small
       perturbations of a spike, full-range random, or 0.5 on the center
       (rounding ties), changed before about one cycle in three
     - at least 300 words compared
   * - ``saturation``
     - constant and alternating full-scale samples (−512 and 511) with taps
       at −2048 or 2047 and full-range random taps, then random samples
     - both clamp limits are reached
   * - ``reset_in_traffic``
     - four resets of 3, 1, 5 and 2 cycles with words in flight, each
       followed by a tick in the first cycle after the reset. After the
       resets of odd length that tick carries a valid word. After the others
       it carries an invalid word, so the next valid word, whose taps are
       known, is filtered against the zero history.
     - no word from before a reset appears, and history restarts from zero

A 160-sample build (``test_mimo_160``) runs the same module. Its build and
run take about four minutes, so it is marked ``slow``.

Frequency recovery tests
------------------------

``dv/tests/test_foe.py`` runs ``tb_foe`` on ``dsc_foe`` at P = 16 (E = 2)
with seeds 1 and 2. At tick ``t`` the testbench expects on ``m_foe_*`` the
word taken at tick ``t − 7`` with the ``A`` and ``F`` that rotated it, and on
``stat_foe`` the model's ``FOE_ESTIMATE`` and ``F`` after tick ``t − 1``
(after the reset for tick 0). Blocks, first words and epochs are formed as in
the demapper tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the model comparison
   * - ``nco_rotation``
     - full-range random symbols, 250 words at 60 % density with 8 %
       invalid words, ``TRACK`` clear, loads at 60 % of the first words with
       random ``PRELOAD``, ``AVG`` of 0 to 3 and ``FREQ`` over the whole range
     - at least ten estimates made
   * - ``tracking``
     - QPSK at a frequency offset of 41000 (2^−20 turn per symbol) with
       Gaussian noise of 4 LSB, ``TRACK`` set, windows of 8 words, no load
     - at least 20 estimates, and the final ``F`` within 4000 of the offset
   * - ``smoothed_tracking``
     - ``SMOOTH`` = 2 with windows of 2 words, ``F`` preloaded to 30000 and
       an offset of −20000, then an offset of 35000 with loads at 80 % of
       the first words that take every ``SMOOTH`` value from 0 to 15 in
       random order, ``PRELOAD`` in a fifth of them
     - at least 80 estimates and ``F`` within 4000 of −20000 after the first
       part, every shift loaded, at least 500 words compared
   * - ``reset_in_traffic``
     - resets of 2 and 4 cycles that load new fields, each followed by a
       valid word in the first cycle after the reset
     - NCO, window and previous symbols restart from their reset values
   * - ``track_with_loads``
     - windows of 1 to 4 words at an offset of 9000, loads with ``PRELOAD``
       set on 70 % of the first words, ``TRACK`` set in three loads of four
     - at least three loads fall on a tick that would write an estimate to
       ``F``, and ``TRACK`` is taken from the fields held before the load
   * - ``capture_edge``
     - QPSK at −98304 and then +98304 (−3 GHz and +3 GHz at 32 Gbaud),
       with a reset between them, ``TRACK`` set, windows of 8 words
     - at least ten estimates each, and the final ``F`` within 4000 of the
       offset
   * - ``longest_window``
     - ``AVG`` = 15, 4125 valid words at 90 % density
     - no estimate after 4095 words, exactly one after 4096, and bit 31 of
       ``FOE_ESTIMATE`` set at the stated tick
   * - ``load_meets_estimate``
     - as ``track_with_loads`` with ``PRELOAD`` clear in every load
     - a load with ``PRELOAD`` clear does not stop the estimate from being
       written at that tick, and at least three loads meet an estimate

Demapper tests
--------------

``dv/tests/test_demap.py`` runs ``tb_demap`` on ``dsc_demap`` at P = 16 with
seeds 1 and 2. The words are grouped in blocks of ten ticks, and the first
valid word of a block carries ``first``. At such a word a new epoch is
started at random, together with new committed words that the model loads at
that tick. Between loads the committed words are also changed at random
without a new epoch, and the unit must keep the fields it holds. For the word
taken at tick ``t`` the testbench expects ``m_llr_valid`` high in the cycle
after tick ``t + 5`` (and in no other cycle), with ``m_llr_data`` and
``m_llr_mode`` equal to the model, and ``m_demap_*`` at tick ``t + 6``
carrying the sideband of that word.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the model comparison
   * - ``qpsk_llrs``
     - QPSK without differential decoding, scales below 1500, 200 words
     - only mode 0 seen
   * - ``qam16_llrs``
     - 16QAM with levels of 20 to 199, symbols on the constellation, at
       ``±2·d`` and ``±2·d ± 1``, at −512 and 511, and full range
     - mode 1 seen
   * - ``differential_qpsk``
     - differential decoding with scales up to 4095 and small symbols (so
       the rounding of ``w`` reaches the LLR), a 2-cycle reset that loads new
       fields, and a valid word in the first cycle after it
     - history across positions, across words and from zero after reset
   * - ``mode_switch``
     - 400 words mixing 16QAM, QPSK and differential QPSK, new epochs on 70 %
       of the first words, field changes without an epoch in 15 % of cycles
     - both modes seen
   * - ``port_rule_and_saturation``
     - 80 words back to back, 80 words at 40 % density, a 3-cycle reset in
       traffic and a word right after it, then 80 words at 80 %, scales up
       to 4095
     - both LLR limits (−15 and +15) are reached, ``m_llr_valid`` is high in
       consecutive cycles for consecutive words

The 160-sample builds of the frequency recovery and the demapper
(``test_foe_160`` and ``test_demap_160``, E = 8 for the estimator) run the
same modules with seed 1 and are marked ``slow``.

Adaptation tests
----------------

``dv/tests/test_adapt.py`` runs ``tb_adapt`` on ``dsc_adapt`` at P = 16
(G = 2) with seeds 1 and 2 and the ``PH_DELAY`` of 49 that ``dsc_top`` uses
at this size, and with seed 3 and the module default of 12. Unlike the other
testbenches it compares every output in every cycle, including cycles
without a tick, with the model state after the ticks taken so far:

.. list-table::
   :header-rows: 1

   * - Output
     - Expected value
   * - ``m_tap``
     - ``T(B[n−2])`` in the cycle of tick ``n``, the center-spike setting
       in the cycles after a reset cycle
   * - ``stat_eq``
     - the three status words after the last tick, ``TAP_BUSY`` as below
   * - ``evt_eq_reinit``
     - high in exactly the cycle after a tick that re-seeds
   * - ``tap_busy``
     - high from the cycle after ``tap_cmd_valid`` to the cycle of the
       executing tick, both included
   * - ``tap_rdata``
     - the snapshot tap selected by ``tap_addr`` in the same cycle, zero at
       60 to 63

The stimulus follows the chain. The EQ word of tick ``t`` carries the
valid, first and epoch of the CD word of tick ``t − 6``, and the phase word
of tick ``t + PH_DELAY`` is valid when that EQ word is, apart from a dropped
fraction (5 % unless stated). Every tenth valid word is a first word. A load
advances the epoch, and the committed words take the new fields at the tick
at which the EQ word with that epoch is taken. Between loads the committed
words are also changed at random, and a third of the random loads carry
random bits outside the fields. In cycles without a tick every data, valid,
first and epoch input is random, and ``tap_addr``, ``tap_wdata`` and
``tap_cmd`` are random in every cycle. A command is issued only while
``tap_busy`` is low, as the register file does.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the model comparison
   * - ``modes_by_epoch``
     - 720 ticks at 70 % density with 10 % invalid words (with random first
       and epoch), full-range, QPSK-like, 16QAM-like and small symbols,
       loads at 70 % of the first words with random mode (0 to 3), step
       shifts, radius, level, threshold and ``PERIOD`` of 0 to 3
     - effective modes HOLD, CMA, DD and RDE seen, at least 20 loads, 100
       updates and 3 checks, and a check with the counter past
       ``10·PERIOD − 1`` after a load that lowered ``PERIOD``
   * - ``step_shifts``
     - each step shift from 0 to 31 loaded once, alternating CMA and DD, 20
       ticks each, INIT after every eighth
     - at least 250 updates
   * - ``bank_saturation``
     - step shifts of 0 and 1, full-scale CD samples, EQ symbols within ±24
       and at full scale, INIT between phases of 60 ticks, up to nine phases
     - the clamp acts in at least 10 ticks, and both bank limits are reached
   * - ``tap_commands``
     - 300 ticks at 50 % density with a command in 40 % of the cycles in
       which none is held, every bit pattern of ``tap_cmd``, addresses 0 to
       63, staged values at both limits, then 100 ticks back to back
     - each command executed at least 10 times, at least 5 issued in a cycle
       with a tick, at least 20 reads at addresses 60 to 63
   * - ``forced_singularity``
     - WRITE commands set XX equal to YX and XY equal to YY (center 1.0 and
       −2^23·(1 + j), plus one off-center tap) under HOLD with ``PERIOD`` =
       1, then a DD load, SNAP and a read of all 64 addresses, a second DD
       load, INIT and the same preload under DD
     - no re-seed under HOLD although checks run, a re-seed of each singular
       preload, ``CMA_FORCED`` set by the re-seed and cleared by the next
       load, ``EQ_REINIT_COUNT`` equal to the number of re-seeds, and the
       re-seed negates −2^23 to 2^23 − 1
   * - ``reseed_storm``
     - ``THRESHOLD`` of 0xFFFF, above the metric of the center spike, so every
       check of a CMA or DD word re-seeds, ``PERIOD`` = 1, 15 % invalid
       words, loads at 90 % of the first words, 30 % of the phase words
       dropped, in rounds of 100 ticks until the checks are met (at most 80)
     - at least 15 re-seeds, at least one at the tick that captures a word
       that loaded fields, and a forced DD word without a valid phase
   * - ``rde_levels``
     - eight loads of RDE (two in three) or CMA with inner levels of 40, 1,
       70, 128, 0, 170, 511 and 23 and step shifts of 4 to 13, 50 ticks
       each, 16QAM symbols of the loaded level with uniform noise of up to
       one level
     - RDE words updated, at least 250 updates
   * - ``reset_in_traffic``
     - five resets of 3, 1, 5, 2 and 4 cycles with words in flight, a held
       command before three of them and new committed words during each,
       then a command in the first cycle after each reset, with a tick in
       four of those cycles
     - at least 400 cycles compared
   * - ``closed_loop``
     - EQ words computed by ``MimoModel`` with the unit's own ``m_tap`` from
       QPSK whose polarizations are mixed by a rotation of 0.6 rad with a
       phase of 0.9 rad, a carrier drift reported on the phase bus and
       noise of 4 LSB, 1400 ticks of CMA and then 800 of DD
     - DD words updated, no re-seed, and a final metric above 3000
   * - ``start_setting``
     - SNAP at the first tick after reset and after INIT, with and without
       a tick, following WRITE commands over random taps, and a read of
       all 64 addresses after each
     - the reset bank is the centre spike
   * - ``leak_shifts``
     - 150 ticks at the reset ``EQ_STEP`` (``LEAK`` 16), then zero EQ
       outputs, whose CMA and RDE errors are zero, over ten taps preloaded
       with random values and the limits, 400 ticks each under CMA with
       ``LEAK`` 4, CMA with ``LEAK`` 0, HOLD with ``LEAK`` 4 and RDE with
       ``LEAK`` 1, then QPSK-like words with ``LEAK`` 31, 12, 2, 16, 0 and
       24 and the reset word at new epochs
     - with a leak every part ends within ``2^(L−1)`` of zero after 300
       updates, and without one (``LEAK`` 0 or HOLD) the bank is unchanged

``test_adapt_160`` runs ``modes_by_epoch``, ``tap_commands``,
``start_setting``, ``leak_shifts``, ``forced_singularity``, ``rde_levels``,
``qam_dd_levels`` and ``reset_in_traffic`` on a P = 160
build (G = 4) with ``PH_DELAY`` = 37 and seed 1 and is marked ``slow``.

The mutants of the adaptation and the MIMO equalizer (``dv/mutants/table.tsv``)
were run with ``scripts/mutants.py run``.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Fault
     - Test
     - Result
   * - M18
     - reset of ``hist_x_reg`` to ones instead of zeros (``dsc_adapt.v``)
     - ``test_adapt_16[1]``
     - killed
   * - M19
     - ``value <= SUM_MIN`` instead of ``value < SUM_MIN`` in the clamp of
       the tap update (``dsc_adapt.v``)
     - ``test_adapt_16[1]``
     - survived, proved equivalent by ``dv/mutants/M19.ys`` and waived
   * - M20
     - ``k1 + k3`` instead of ``k1 − k3`` in the first real pair sum
       (``dsc_mimo_fir.v``)
     - ``test_mimo_16[1]``
     - killed
   * - M21
     - ``t <= PAIRS`` instead of ``t < PAIRS`` (``dsc_mimo_fir.v``)
     - ``test_mimo_16[1]``
     - killed

Where ``adapt.rst`` leaves the order of two events open, the model takes the
following choices, and the design agrees with them in the tests above.

- A re-seed at the tick that captures a word which loaded new fields leaves
  ``CMA_FORCED`` set, because the flag is set after the capture has cleared
  it.
- A DD word whose phase word is not valid is forced to CMA while
  ``CMA_FORCED`` is set, because the forcing looks at ``EQ_CTRL.MODE``.
- With a ``PERIOD`` of 0 the check counter is held at 0 only at ticks at
  which the update stage holds a valid word. No test tells this apart from
  holding it at every tick.

Model checks
------------

``dv/tests/test_eq_models.py`` checks the models against independent
formulas, without simulation.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``test_mimo_words_match_direct_convolution``
     - twelve words through ``MimoModel`` equal the whole-stream convolution
   * - ``test_mimo_invalid_word_keeps_history``
     - an invalid word between two valid ones changes nothing
   * - ``test_demap_16qam_metric_is_max_log``
     - ``4·d`` times each 16QAM metric equals the max-log distance
       difference over the four levels, for every input and six levels
   * - ``test_demap_differential_follows_phase_step``
     - the signs of ``wr`` and ``wi`` give the Gray bits of the quarter-turn
       step
   * - ``test_demap_llr_never_minus_16``
     - the clamp keeps every LLR in −15 to +15 for the whole metric range
   * - ``test_foe_table_has_no_ties_and_matches_quarter_wave``
     - no table entry is a rounding tie, and the table has quarter-wave
       symmetry
   * - ``test_foe_rotation_is_counter_rotation``
     - the rotation is within 1.6 LSB of ``y·exp(−j·2π·a/1024)·511/512``
   * - ``test_foe_cordic_angle``
     - the CORDIC angle is within 64 (2^20 per turn) of ``atan2`` for inputs
       scaled as the estimator scales them
   * - ``test_foe_estimate_of_clean_offset``
     - the estimate of a clean tone is within 8 of its offset

``dv/tests/test_adapt_model.py`` checks ``AdaptModel`` in the same way.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``test_adapt_table_has_no_ties``
     - no entry of the 256-entry table is a rounding tie
   * - ``test_adapt_error_ranges``
     - the DD error stays within −1232 to 1233 for 200,000 random and all
       extreme symbols at four levels, the CMA error reaches both clamp
       limits, and a symbol on the radius has no error
   * - ``test_adapt_dd_decision_is_nearest_rotated_point``
     - ``y + e`` of the DD error is within 2.5 LSB of the nearest QPSK point
       rotated by the rounded phase, away from the axes
   * - ``test_adapt_rde_target_is_nearest_radius``
     - the RDE error equals the CMA form with the ring whose square is
       nearest to ``p``, for six levels, and a symbol on a ring has no error
   * - ``test_adapt_window_samples_are_interval_middles``
     - over all 1,024 codes the window sample equals ``16·⌊s/16⌋ + 8``
       computed in floating point, the middle of its 16-code interval, 64
       odd multiples of 8 from −504 to 504, and the conjugate formed from
       the stored 6-bit parts and the complement of the imaginary part
       equals the conjugate of the middle for all 4,096 pairs
   * - ``test_adapt_gradient_is_error_times_conjugate_input``
     - the gradient equals the complex sum of the error times the conjugate
       of the window sample's middle, computed in floating point
   * - ``test_adapt_step_rounding``
     - rounding half up for shifts of 0, 1 and 24, and no update for 25 and
       more
   * - ``test_adapt_reseed_of_singular_bank_is_regular``
     - a re-seeded singular bank has the metric of 1.0, and negation
       saturates
   * - ``test_adapt_cma_separates_rotated_polarizations``
     - ``MimoModel`` and ``AdaptModel`` in a closed loop with the chain's
       delays separate mixed polarizations under CMA and keep them under DD
   * - ``test_adapt_singular_preload_is_reseeded``
     - a singular preload re-seeds at the first check, at tick 36 after
       reset with ``PERIOD`` = 1
   * - ``test_adapt_start_setting_is_centre_spike``
     - reset and INIT give real parts of 2^22 at XX and YY tap 7 and zero
       elsewhere, 1024 on ``m_tap``, and a singularity metric of 4,096
   * - ``test_adapt_leak_rounds_half_up``
     - the leak of every shift from 1 to 31 equals ``B·2^−L`` rounded half
       up with exact fractions, at both bank limits and 400 random values,
       and a shift of 0 gives none
   * - ``test_adapt_leak_field_and_reset``
     - ``LEAK`` is bits 20 to 16, 16 in the reset word 0x0010_0203
   * - ``test_adapt_leak_applied_with_each_update``
     - with zero errors, preloaded taps (the limits among them) follow
       ``B ← B − round(B·2^−L)`` once per update, for shifts of 1, 4, 16
       and 24, and the other taps stay zero
   * - ``test_adapt_no_leak_without_update_or_with_leak_off``
     - HOLD words, DD words without a phase word and ``LEAK`` 0 leave a
       preloaded bank as written
   * - ``test_adapt_leak_with_zero_step_and_clamp_after_sum``
     - the clamp takes ``B + u − k`` (not the clamped ``B + u`` less ``k``),
       which differs in more than 20 parts, and a step shift of 25 or more
       still leaks

Tap drift and leak
------------------

``dv/tests/test_adapt_drift.py`` runs ``MimoModel`` and ``AdaptModel`` in a
closed loop at P = 16 with the ``PH_DELAY`` of 49 that ``dsc_top`` uses, on
CD words built without the rest of the chain. Two 16QAM polarizations pass
the raised-cosine response (the transmit RRC times the magnitude A of the
H_CD coefficients, roll-off 0.1), 20 ps of DGD and a fixed rotation of
0.5 rad with a phase of 0.9 rad, and noise passes A, at the 16QAM threshold
of 14.25 dB and an inner level of 57. The words are quantized to 10 bits,
so about 45 % of the band holds rounding only. Of the 15 eigenvalues of the
window correlation of each input, five lie more than 25 dB below the
largest (−56, −56, −54, −43 and −31 dB on seed 1), and their eigenvectors
are the undriven directions. The loop starts from the centre spike under
CMA (``R`` 42,886, ``MU_CMA`` 3) and switches to RDE with ``QAM_DD`` at
word 3,000 with phase words of zero, ``MU_DD`` 2. The undriven norm is the
norm of the taps of all four filters (1.0 = 1024) in the undriven
directions of their inputs. The centre spike alone has about 975 there,
which the input never tests and no gradient removes. The output SNR is
taken from a least-squares fit of the EQ outputs to the sent symbols of
both polarizations over the second half of the run, and the worse output
is given.

.. list-table:: 2^17 words, seed 1, the same words for every LEAK
   :header-rows: 1

   * - ``LEAK``
     - Undriven norm at the end
     - Output SNR (dB)
   * - 0
     - 943.8, and the change since word 5,000 grows from 30.6 at 2^15 words
       to 88.7 at 2^17
     - 13.994
   * - 12
     - 15.8, settled from word 24,576 on
     - 13.832
   * - 14
     - 34.4, settled from word 98,304 on
     - 13.958
   * - 16
     - 148.8, still falling by ``e^(−n/2^16)``
     - 13.991
   * - 18
     - 579.4, still falling
     - 13.995
   * - 20
     - 849.0, still falling
     - 13.994

The table is printed by ``python3 dv/tests/test_adapt_drift.py --table``,
which has no make target. No saturation occurred in any run. The settled
norms of 12 and 14 grow as ``2^(L/2)``, as a random walk held by a leak of
time constant ``2^L`` updates does, with about 0.35 per update. At that rate
the settled norm is about 64 at 16, 128 at 18 and 256 at 20, which these
runs were too short to reach. Without the leak the same walk reaches about
1,100 after 10^7 words, and the growth measured from 2^15 to 2^17 words
(2.9 times for 4 times the words) is faster than that of a random walk, so
the figure is a lower estimate. The cost of the leak is 0.16 dB at 12,
0.036 dB at 14 and 0.003 dB at 16 against no leak. ``LEAK`` 16 therefore
holds the undriven taps near 64 at a cost of a few thousandths of a dB, and
16 is the reset value. ``MU_DD`` of 1 (with ``MU_CMA`` 2) and of 0 (with
``MU_CMA`` 1) made the loop unstable on this stimulus, with an output SNR
below 0 dB and, at 0, a saturated bank, so the runs cannot be shortened by a
larger step.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``test_undriven_directions_of_the_matched_filter``
     - five of the 15 eigenvalues of each input lie more than 25 dB below
       the largest and the sixth above
   * - ``test_leak_bounds_undriven_taps`` (``slow``)
     - over 2^17 words the undriven norm ends below 256 (a quarter of the
       centre tap) with ``LEAK`` 16, and above it without the leak, whose
       change since word 5,000 also grows by more than half over the last
       three quarters of the run
   * - ``test_leak_bounds_undriven_taps_short``
     - the same bound over 2^13 words with ``LEAK`` 12, whose time constant
       is 16 times shorter, and without the leak

The short test scales the leak but not the walk, because the step cannot
grow. Neither test runs the whole chain, the rotating polarization of the
reference channel, a carrier offset that moves the band within the
equalizer input, or the full size (G = 4).

Bit error rate through the chain
--------------------------------

``dv/tests/test_ber_chain.py`` sends QPSK over pure AWGN (8-bit ADC, no
other impairment) through ``eqchain.ChainModel`` at P = 16 and N = 256,
17,100 words at each of 9, 10 and 11 dB with each of seeds 1, 2 and 3. The
point of seed 1 at 10 dB runs in ``make test`` and the other eight are
marked ``slow``. ``CPR_CTRL`` keeps its reset value, a Viterbi-Viterbi
window of 29 groups. The registers and tap commands are those that firmware
sets before traffic:

.. list-table::
   :header-rows: 1

   * - When
     - Setting
   * - from reset
     - ``CD_VALUE`` 0, ``CD_DELTA`` 0, ``FOE_NCO`` 0, ``FOE_CTRL`` 0x0602,
       ``FE_GAIN_X`` and ``FE_GAIN_Y`` 0x2000, ``DEMAP_SCALE``
       0x0400_0400, every other register at its reset value (CMA,
       ``EQ_STEP`` 0x0403)
   * - ticks 0 to 29
     - one WRITE command per tick loads the start filter into taps 0 to 14
       (XX) and then 45 to 59 (YY)
   * - block 60
     - ``EQ_CTRL`` 2 (DD-LMS) and ``FOE_CTRL`` 0x4A01 (tracking over
       windows of 1024 words with ``SMOOTH`` = 4)

The start filter is the receive matched filter at T/2, cut to 15 taps. The
figures of this section were measured while the bank reset to it. The
matched filter has since moved into the H_CD coefficients and the bank
resets to the centre spike (``adapt.rst``), and the section has not been
run since. The filter is

.. code-block:: text

   h[j] = round(2^22 · r((j − 7)/2) / 2),   j = 0 .. 14

where ``r(t)`` is the root-raised-cosine pulse of roll-off 0.1 with unit
energy per symbol period and ``t`` is in symbol periods. Its center tap is
2,154,454 (0.514) and its taps sum to 0.958. The other 30 taps keep their
reset value of zero. A ``DEMAP_SCALE`` of 1.0 keeps the sign of every LLR,
so the count measures the decisions and not the rounding of the scale. At
the reset scale of 0x40, 0.3 % of the LLRs are zero at 10 dB and 1.7 % at
7 dB, and each of them counts as a fair coin.

Bits are decided from the LLR signs and counted from word 1200, at the
symbol lag and quarter turn with the fewest errors, 504,736 bits per point.
The test passes when Q(√(Es/N0)) lies in the 99 % Clopper-Pearson interval
of the measured BER and at least 500,000 bits were counted.

Beside the model the test runs the floating-point chain of ``floatchain.py``
with the same 15 T/2 taps on the same ADC words: no front-end correction,
the same start filter, CMA (step 10⁻³) up to block 60 and DD-LMS (step
10⁻⁴) after it, per symbol, with the phase that a first pass under CMA found
over the same 116-symbol window, then Viterbi-Viterbi over 116 symbols and
the signs. Its BER is printed with the model's and states the loss of the
equalizer of 15 taps without the fixed-point loop.

.. list-table:: Reset window, 504,736 bits per point, BER divided by theory (99 % interval), floating-point chain and least-squares 15-tap bound beside it
   :header-rows: 1

   * - Seed
     - Es/N0
     - Errors
     - Model
     - Float chain, 15 taps
     - Least-squares 15 taps
   * - 1
     - 9 dB
     - 1438
     - 1.18 (1.10 to 1.26)
     - 1.12
     - 1.05
   * - 1
     - 10 dB
     - 466
     - 1.18 (1.04 to 1.33)
     - 1.10
     - 1.09
   * - 1
     - 11 dB
     - 89
     - 0.91 (0.68 to 1.19)
     - 0.91
     - 0.90
   * - 2
     - 9 dB
     - 1440
     - 1.18 (1.10 to 1.26)
     - 1.13
     - 1.08
   * - 2
     - 10 dB
     - 481
     - 1.22 (1.08 to 1.37)
     - 1.14
     - 1.14
   * - 2
     - 11 dB
     - 141
     - 1.44 (1.15 to 1.78)
     - 1.31
     - 1.21
   * - 3
     - 9 dB
     - 1465
     - 1.20 (1.12 to 1.29)
     - 1.11
     - 1.03
   * - 3
     - 10 dB
     - 474
     - 1.20 (1.06 to 1.35)
     - 1.06
     - 1.01
   * - 3
     - 11 dB
     - 136
     - 1.39 (1.10 to 1.73)
     - 1.26
     - 1.25

Theory lies inside the interval at one point (seed 1, 11 dB) and below it at
the other eight, which stay in the test as expected failures with these
figures. The model column is ``scripts/vv_window.py --window 2`` (``make
vv-window``), the same records and set-up as the test, and the test of seed
1 at 10 dB gave the same 466 errors. The least-squares column is
``scripts/vv_window.py --bound 15`` on the same records: the best 15-tap T/2
filter from the ADC samples to the known symbols, 547,080 bits. With 63 taps
the same bound gave 0.98, 0.92 and 0.74 on seed 1.

The loss was traced on these records. The cut of the matched filter to 15
taps, which the requirements fix, costs 1 to 25 % of BER by itself (the
least-squares column), and theory already lies outside the bound's own
interval at seed 2 at 9 and 10 dB. The floating-point chain with the same
taps adds the noise of its adaptation and its carrier estimate and lies
6 to 31 % above theory. The fixed-point chain has 6 % more errors than the
floating-point chain on average (−1 to 13 % per point). The
Viterbi-Viterbi window costs little at its reset length: through the carrier
path alone it is 1.04, 1.04 and 1.11 times theory over the three seeds
(``verification_cpr.rst``), against 1.15, 1.18 and 1.26 with the seven-group
window. The DD-LMS step and the frequency tracking were varied at 9 dB on
seed 1 with 8,000 words (213,536 bits, ``vv_window.py --words 8000
--no-float --mu-dd M`` and ``--foe-ctrl 0x0602``): ``MU_DD`` of 4 (reset),
5 and 6 gave 1.14, 1.12 and 1.15 times theory, and tracking off gave 1.13,
so neither the step, nor the misadjustment that a smaller step would
remove, nor the tracking is a measurable part of the loss.

``test_top_qpsk_ber_matches_theory`` (marked ``slow``) sends 2500 words of
the 10 dB stimulus of seed 1 to ``dsc_top`` through the top-level LLR harness with random gaps
at 80 % density. It provisions the same registers under the soft reset,
issues the 30 WRITE commands one word apart from word 0 and commits DD-LMS
for block 60. Every LLR word must equal the chain model before the bits are
counted. It ran with seed 11 and the seven-group window before, when every
LLR word equalled the chain model and theory lay within the interval. It
has not run with seed 1 and the reset window.

Decision SNR by stage
~~~~~~~~~~~~~~~~~~~~~

``scripts/chain_loss.py`` (``make chain-loss``) runs the 2500-word stimulus and
measures the SNR of every stage against the sent symbols, with a complex
gain fitted by least squares, from word 1200. The ADC, front-end and CD
samples first pass the floating-point matched filter, so their rows give the
best SNR that the stage still allows. The 15-tap bound is the least-squares
15-tap T/2 filter from the CD samples to the known symbols. The float-chain
row runs ``floatchain.Equalizer`` with CMA at a step of 10^−3 at every
symbol from the center spike on the floating-point front end. The last column
is the BER of the hard decisions over the fitted gain, or of the LLR signs,
divided by theory, for both polarizations together.

.. list-table:: 10 dB, seed 11, X and Y
   :header-rows: 1

   * - Stage
     - Center-spike start (dB)
     - BER / theory
     - Start filter (dB)
     - BER / theory
   * - ADC, front end, CD
     - 10.00, 10.03
     - 1.07
     - 10.00, 10.03
     - 1.07
   * - 15-tap bound
     - 9.92, 9.97
     - 1.17
     - 9.92, 9.97
     - 1.17
   * - float-chain equalizer, CMA from the center spike
     - 9.59, 9.65
     - 1.78
     - 9.59, 9.65
     - 1.78
   * - equalizer
     - 8.28, 8.37
     - 5.60
     - 9.85, 9.89
     - 1.25
   * - carrier recovery
     - 8.29, 8.38
     - 6.82
     - 9.89, 9.93
     - 1.32
   * - LLR signs
     -
     - 6.95
     -
     - 1.28

The front end and the CD compensation lose nothing measurable. At the CD
output the SNR is within 0.01 dB of that of the ADC samples. With the
center-spike start the loss arises in the equalizer. That setting passes
the whole sampled band, so the noise between 17.6 and 32 GHz, 45 % of the
noise power, reaches the decisions. The tap directions that would reject it
see only noise, so LMS moves along them at a rate that the noise power alone
sets. The time constant is about 2^(μ+22)/(G·σ²) words, where σ² is the
noise power of one CD sample in LSB² (about 6,500 at 10 dB with a gain of
1.0). At P = 16 (G = 2) this is about 2,600 words under CMA (μ = 3) and
5,100 words under DD (μ = 4), and a smaller DD step makes it longer. The
equalizer output rises from 4.2 dB over the first 250 words to 8.3 dB over
words 1200 to 2500 and reaches 9.85 dB (X) and 9.82 dB (Y) over words
10,000 to 12,000. The float-chain equalizer updates at every symbol instead
of once per word from G positions, so it converges several times faster in
words. At P = 160 (G = 4) the time constant in words is half as long. The
adaptation loop delay of ``PH_DELAY`` + 18 words bounds the step, so a
larger step is not a substitute for the start filter.

With the start filter the equalizer output is within 0.15 dB of the
matched filter from word 1200 on. Of this, 0.05 to 0.08 dB is the cut to
15 taps (the 15-tap bound), and the rest is the noise of the adaptation.
The carrier recovery leaves the SNR unchanged, but the phase noise of the
28-symbol Viterbi-Viterbi window raised the BER, by 16 % at 9 dB through
the carrier path alone (``verification_cpr.rst``). The figures of this
subsection were measured with that window, before ``VV_WINDOW``, and have
not been repeated with the reset window.

.. list-table:: Start filter, seven-group window, 37,856 bits, LLR-sign BER divided by theory (99 % interval)
   :header-rows: 1

   * - Seed
     - 9 dB
     - 10 dB
     - 11 dB
   * - 11
     - 1.25 (0.97 to 1.58)
     - 1.28 (0.81 to 1.92)
     - 1.77 (0.76 to 3.47)
   * - 1
     - 1.53 (1.22 to 1.90)
     - 1.79 (1.22 to 2.52)
     - 1.36 (0.51 to 2.91)
   * - 2
     - 1.47 (1.16 to 1.83)
     - 1.48 (0.97 to 2.16)
     - 1.63 (0.67 to 3.29)
   * - 3
     - 1.42 (1.12 to 1.78)
     - 1.45 (0.94 to 2.12)
     - 1.23 (0.43 to 2.72)

On seed 11, which the test used then, theory lay within the interval at
every point. On seeds 1 to 3 it lay below the interval at four of the nine
points. The BER is 1.2 to 1.8 times theory at every point, about 0.25 dB of
Es/N0 at 10 dB. No count shows a quarter-turn slip in the counted words,
and ``FOE_FREQ`` stays within 300 of zero in these runs.

``SMOOTH`` is needed here. With ``SMOOTH`` = 0 each window's estimate
replaces ``F``, and at 16/256 a window of 1024 words gives
the estimator only 4,096 differences. In the seed 1 run at 9 dB the first
estimate then sets ``FOE_FREQ`` to −4516 (2^−20 turn per symbol, about
138 MHz) on this channel without offset, the carrier recovery slips, and
the BER is 65 times theory (``make chain-loss``, last run).

The following remain known issues of the chain at 16/256:

- With the reset window the BER of the LLR signs lies 18 to 44 % above
  theory at eight of the nine points of seeds 1 to 3 (``test_ber_chain.py``,
  expected failures). The cut to 15 taps is the largest part, and the
  fixed-point loop adds about 6 %.
- With ``TRACK`` set and ``SMOOTH`` = 0 a single estimate at 9 dB can
  leave a residual offset of over 100 MHz at 16/256, after which the
  carrier recovery slips. ``SMOOTH`` resets to 4, and a commit must not
  clear it while ``TRACK`` is set. The full size, with ten times the
  symbols per window, has not been run.
- From the center-spike start the equalizer needs about 10,000 words at
  10 dB to come within 0.2 dB of the matched filter, so firmware must load
  the start filter before traffic, and the acquisition sequencer does not
  do so.

Running
-------

.. code-block:: text

   python3 -m pytest dv/tests/test_eq_models.py dv/tests/test_mimo.py dv/tests/test_foe.py dv/tests/test_demap.py
   python3 -m pytest dv/tests/test_adapt_model.py dv/tests/test_adapt.py
   python3 -m pytest -m slow dv/tests/test_mimo.py dv/tests/test_foe.py dv/tests/test_demap.py dv/tests/test_adapt.py
   python3 -m pytest dv/tests/test_ber_chain.py
   python3 -m pytest -m slow dv/tests/test_ber_chain.py
   make chain-loss

Not yet tested
--------------

- The carrier recovery has no unit test here.
- The adaptation bench drives no tap command during a reset, because the
  register file refuses them there. It runs ``PH_DELAY`` values of 12, 37
  and 49 only.
- The units are not yet tested in the chain. The check that the demapper
  loads the fields at the first LLR word of a block after a commit through
  the register file waits for the top level.
- The data of the first MIMO word after a reset is not compared, because its
  taps are unknown.
- A tick while ``rst`` is high is not driven.
