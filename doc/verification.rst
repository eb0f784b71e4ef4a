Verification
============

The block is checked against one transaction-level reference model, the
bit-accurate NumPy model of ``dv/dsc_model``. It works on whole words, knows
nothing of cycles or gaps, covers the whole chain including the sequencer's
decisions and runs at either size. Beside it stand a floating-point chain
that implements the same algorithms in double precision without the hardware
decimations, and a channel generator that implements the formula of every
impairment. All three are written from the specification. Expected values
come from them, from ``numpy.fft`` or from a closed formula, never from the
design.

Every simulation runs on Verilator through cocotb from random initial state
(``--x-initial unique``, ``--x-assign unique`` and
``+verilator+rand+reset+2``), with the bound checkers of ``rtl/sva`` compiled
in (``--assert``). The runner (``dv/dsc_tb/runner.py``) builds each distinct
configuration once and shares it among the tests that use it. The model's
hot code is compiled at ``-O1``, and every build goes through one ``ccache``
under ``build/ccache``. Verilator is given every source relative to the
folder above ``rtl/`` and runs from there, so the source names in assertions
and coverage points are the same in ``rtl/`` and in a mutant copy, and a
mutant's unchanged objects come from the cache. ``dsc_top`` is built with
``-fno-inline`` at both sizes, so the repeated MIMO, transform and
adaptation instances share their code. ``make test`` distributes tests with
``--dist loadgroup``, so the tests of a file that share a cached result or a
module fixture run on one worker. The benches build with ``-Wno-fatal``, so a checker bound
to a signal that no longer exists becomes an implicit net with a warning, and
its assertion then checks nothing.

Test plan
---------

The table names every test file of ``dv/tests`` with its cocotb bench and
the document that gives what it checks, its stimulus, the source of its
expected values and its cover points.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Document
     - Test files (benches)
   * - Front end and CD verification
     - ``test_fft.py`` (``tb_fft``), ``test_framer.py`` (``tb_framer``),
       ``test_coef.py`` (``tb_coef``), ``test_skew_table.py``,
       ``test_top_cd.py`` (``tb_top_cd``)
   * - Register file verification
     - ``test_regs.py`` (``tb_regs``)
   * - Channel model and floating-point chain
     - ``test_channel.py``, ``test_top_channel.py`` (``tb_top_channel``)
   * - Equalizer, frequency recovery and demapper verification
     - ``test_mimo.py`` (``tb_mimo``), ``test_adapt.py`` (``tb_adapt``),
       ``test_foe.py`` (``tb_foe``), ``test_demap.py`` (``tb_demap``),
       ``test_eq_models.py``, ``test_adapt_model.py``,
       ``test_adapt_drift.py``, ``test_ber_chain.py`` (``tb_top_ber``)
   * - Carrier recovery verification
     - ``test_cpr.py`` (``tb_cpr``, ``tb_cpr_vv``), ``test_cpr_model.py``,
       ``test_cpr_track.py``, ``test_cpr_smoke.py`` (``tb_cpr_smoke``),
       ``test_floatchain_eq.py``, ``test_ber_qpsk.py``,
       ``test_ber_16qam.py``, ``test_reseed_model.py``
   * - Top-level LLR verification
     - ``test_eqchain_model.py``, ``test_top_llr.py`` (``tb_top_llr``),
       ``test_top_smoke.py`` (``tb_top_smoke``), ``test_top_full.py``
   * - 16QAM path verification
     - ``test_top_16qam.py`` (``tb_top_16qam``), ``test_cpr_bps.py``
       (``tb_cpr_bps``)
   * - Acquisition front verification
     - ``test_tone.py`` (``tb_tone``), ``test_timing.py`` (``tb_timing``),
       ``test_cd_est.py`` (``tb_cd_est``), ``test_timing_clock.py``,
       ``test_timing_loop.py``, ``test_acq_model.py``,
       ``test_acq_smoke.py`` (``tb_tone_smoke``, ``tb_timing_smoke``,
       ``tb_cd_est_smoke``, ``tb_top_tone``), ``test_top_acq.py``
       (``tb_top_acq``)
   * - Sequencer and monitor verification
     - ``test_seq_model.py`` (``tb_seq_model``), ``test_mon_model.py``
       (``tb_mon_model``), ``test_seq.py`` (``tb_seq``), ``test_mon.py``
       (``tb_mon``), ``test_top_seq.py`` (``tb_top_seq``),
       ``test_top_wiring.py`` (``tb_top_wiring``)
   * - Width study
     - ``test_widths.py``
   * - Layout and gate level
     - ``tb_gate_reset`` (``make gate-reset``, ``make gate-units``)

``dv/tests/hdl`` holds the harnesses that only tests instantiate (the framer
pair and the gate-level wrappers), and ``dv/tests/cases`` the inputs that the
project writes for its tests.

Make targets
------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - What it runs
   * - ``make lint``
     - Verilator ``-Wall`` and slang on ``dsc_top`` at both sizes
   * - ``make elab``
     - Yosys reads ``dsc_top`` at 16/256 and fails on a latch, a
       combinational loop, an undriven or a multiply driven net
   * - ``make test``
     - every test not marked ``slow``, in parallel, with coverage data
       written to an emptied ``build/coverage``
   * - ``make test-slow``
     - only the tests marked ``slow``: the full-size builds, further seeds,
       the long acquisition, sweep and bit error rate runs
   * - ``make coverage``
     - merges the data of the last ``make test`` (Coverage below)
   * - ``make formal``
     - the framing proof (Front end and CD verification, Framing proof) and
       the sequencer's progress proof (Acquisition sequencer, Progress
       proof); a failed or undecided task fails the target
   * - ``make mutants``
     - every row of ``dv/mutants/table.tsv`` against its test (Mutants
       below)
   * - ``make targets-acq``
     - carrier lock from reset on the acquisition model (Sequencer and
       monitor verification, Acquisition targets)
   * - ``make sweep-error``
     - the blind CD sweep on the acquisition model at 16/256 over links
       across its reach (Acquisition front verification, Results)
   * - ``make targets-16qam``
     - the 16QAM penalty against the floating-point chain (Top-level LLR
       verification, 16QAM penalty)
   * - ``make targets-slips-chain``
     - cycle slips through the whole chain model at full size (Top-level LLR
       verification, Slips through the chain)
   * - ``make targets-slips``
     - cycle slips of the carrier path alone (Carrier recovery verification,
       Slips and window length)
   * - ``make vv-window``
     - QPSK bit error rate and slips for every Viterbi-Viterbi window length
       (Carrier recovery verification, Slips and window length)
   * - ``make chain-loss``
     - decision SNR of every stage of the QPSK chain model (Equalizer,
       frequency recovery and demapper verification, Bit error rate through
       the chain)
   * - ``make leak-study``
     - out-of-band tap norm per leak shift (Equalizer, frequency recovery and
       demapper verification, Tap drift and leak)
   * - ``make width-study``
     - width sweeps (Width study)
   * - ``make synth``, ``make synth-<unit>``
     - full-size synthesis and slow-corner timing (Synthesis and timing)
   * - ``make pnr``, ``make gate-synth``, ``make gate-reset``,
       ``make gate-units``, ``make gate-llr``
     - layout at 16/256 and the gate-level runs (Layout and gate level)

Each ``targets-*`` target fails while its target is missed. ``.ci/run``
installs the Python packages and ``ccache`` and runs ``make lint``, ``make
elab``, ``make test``, ``make coverage``, ``make formal`` and ``make
mutants`` in that order, every step even after a failure, and fails if any
step failed. Each step takes its parallelism from ``nproc``, and the script
prints the wall-clock and CPU time of each step. The time of ``.ci/run`` on
two cores has not been measured on a quiet machine.

``make test`` and ``make test-slow`` print the 20 longest tests and the 40
that took the most CPU time. The tests of ``dsc_top`` (every test with "top"
in its file or test name) share one build per size, so
``dv/tests/conftest.py`` runs the first of them before every other test and
the rest after the unit tests.

Seeds
-----

A random test takes its seed from ``DSC_SEED`` and derives every stream of
stimulus, gaps and channel noise from it, so a run is repeated exactly by its
seed. ``dv/dsc_tb/seeds.py`` holds the seeds.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Tests
     - ``make test``
     - ``make test-slow``
   * - unit benches (``test_adapt``, ``test_cd_est``, ``test_coef``,
       ``test_cpr``, ``test_cpr_bps``, ``test_demap``, ``test_fft``,
       ``test_foe``, ``test_framer``, ``test_mimo``, ``test_mon``,
       ``test_mon_model``, ``test_seq``, ``test_seq_model``, ``test_timing``,
       ``test_tone``, ``test_regs_ctrl``)
     - 1, 2
     - 3 to 6
   * - ``test_top_llr``, ``test_top_16qam``, ``test_top_cd``,
       ``test_top_smoke``
     - 1
     - 2 to 5
   * - ``test_regs_top``
     - 1
     - 2, 3
   * - ``test_top_seq``
     - 1
     - 2, the sweep cases and the 0 Hz and −3 GHz acquisitions
   * - ``test_top_acq``, ``test_top_channel``, ``test_top_wiring``,
       ``test_acq_smoke``, ``test_cpr_smoke``
     - the seed of the case, and one case each of ``test_top_tone``,
       ``test_top_clock_lock`` and ``test_top_sweep``
     - the other cases and the full-size variants

An expected failure on a seed of ``make test-slow`` stays in ``make test``
(``test_cpr_16_known`` on seed 3).
``tb_regs`` keeps a stream per case, and a seed other than 1 moves every
stream by 1,000 times the seed less one.

Expected failures
-----------------

A failing case stays in as an expected failure with its reason, and so does
a seed on which a test fails. A strict one fails the run when it passes, and
a non-strict one is reported as an unexpected pass. Three tests call
``pytest.xfail`` at run time, and only when the known failure occurs. In
``test_top_tone_full`` and ``test_top_seq_loss_of_lock_jump`` a checker error
fails the test first, and the failure text must match a check that the bench
makes only after every word has equalled the model. The second is strict and
fails when the case passes. The table lists every expected failure of
``dv/tests``.

.. list-table::
   :header-rows: 1
   :widths: 34 12 8 46

   * - Test
     - Target
     - Strict
     - Reason
   * - ``test_cpr_16_known[3-back_to_back_slips]``
     - ``make test``
     - yes
     - the stimulus of seed 3 slips X and Y on the same word, so one pair of
       slip events is seen where the case asks for two; every output equals
       the model
   * - ``test_nco_steps_raise_no_slip[16-2000]`` (``test_cpr_model.py``)
     - ``make test``
     - yes
     - at P = 16 the 29-group window spans 14.5 words and bends the estimate
       before an NCO step of 61 MHz, so the track counts a slip that the
       feed-forward cannot remove
   * - the 6° per group cases of ``test_bps_ramp_unwrapped_continuously``
       (``test_cpr_model.py``)
     - ``make test``
     - yes
     - a ramp of 133 MHz leaves the edges of the 13-group window 36° off,
       which the search does not follow
   * - ``test_cpr_bps_known[16-1-slip_counted_once]``
     - ``make test``
     - yes
     - the 13-group window spreads the 16QAM staircase over about 25 groups
       of the unwrapped phase, which the slip track follows without passing
       its limit; every output equals the model
   * - ``test_cpr_quarter_turn_counted_once[1-2404]`` (``test_cpr_smoke.py``)
     - ``make test``
     - yes
     - the same spreading of a 16QAM quarter turn in Y; the model counts the
       same
   * - ``test_viterbi_viterbi_qpsk_slip_rate_at_one_db_above_threshold[0]``
       (``test_floatchain_eq.py``)
     - ``make test``
     - no
     - the 28-symbol window of ``VV_WINDOW`` 0 slips about 8·10⁻⁷ per symbol
       at 1 dB above the threshold
   * - ``test_carrier_path_qpsk_ber_matches_theory`` at ``9.0-15-seed1``,
       ``9.0-15-seed2`` and ``10.0-15-seed2`` (``test_ber_qpsk.py``)
     - ``make test``
     - no
     - the 15-group window costs about 7 %, at the edge of the 99 % interval
   * - ``test_chain_qpsk_ber_matches_theory`` at ``seed1-9dB``,
       ``seed2-9dB``, ``seed2-10dB``, ``seed2-11dB`` and ``seed3-9dB``
       (``test_ber_chain.py``)
     - ``make test-slow``
     - no
     - the chain model is 1.08 to 1.31 times theory there; the fixed-point
       adaptation and carrier loop add about 6 % to the floating-point chain
   * - ``test_top_qpsk_ber_matches_theory`` (``test_ber_chain.py``)
     - ``make test-slow``
     - at run time
     - the same loss at the LLR port, after every LLR word has equalled the
       chain model
   * - ``test_top_seq_loss_of_lock_jump[phase-1]``; ``[phase-2]``
     - ``make test``; ``make test-slow``
     - yes, at run time
     - with the 29-group window of the reset ``CPR_CTRL`` no loss of lock is
       declared in 18,000 words after six jumps of 3π/8, and the receiver
       stays in ``TRACK`` from word 6,394. Every word equals the model, which
       declares none either. A jump of 3π/8 reaches the fourth-power estimate
       as −π/8, which the slip detector does not count
   * - ``test_coarse_offset_within_one_bin_at_capture_edge`` at
       ``16_256_+3GHz_seed2`` and ``160_2048_-3GHz_seed2``
       (``test_acq_model.py``)
     - ``make test``
     - yes
     - one window of the reset length scatters by about a bin rms, and these
       two estimates land two bins from the offset
   * - ``test_full_size_gains_hold_lock_reduced`` (``test_timing_loop.py``)
     - ``make test``
     - no
     - the full-size loop gains lost lock at 16/256 after about 2,400 words,
       so the reduced size resets to gains of its own; with the tone taken
       after the matched filter it passes, and it stays marked until it has
       passed on more seeds
   * - ``test_top_tone_full[minus_3ghz]`` and ``[plus_3ghz]``
       (``test_top_full.py``)
     - ``make test-slow``
     - at run time
     - the tone estimate at ±3 GHz is more than one bin from the
       floating-point centroid of its blocks, after every matrix and estimate
       has equalled the model
   * - ``test_cd_copy_equals_model`` (``test_widths.py``)
     - ``make test``
     - yes
     - the width study's copy of the CD unit has no matched-filter magnitude

Coverage
--------

Every Verilator build of ``make test`` carries line, branch and user coverage
(``--coverage-line --coverage-user``), apart from the full-size ``dsc_top``.
Each simulation writes its counts to a file of its own under
``build/coverage`` and records the pytest test that started it beside it.
``make coverage`` merges the files with ``verilator_coverage`` and prints the
lines and branches of every design file of ``rtl/``, then every cover point
with its hits and the first test that hit it. It fails when a run left a
record without its data, a data line does not parse, no data exists, a
design file has no data and no exclusion, the lines or the branches are
below 90 %, or a ``cover property`` was in no build or never hit.

A line is a line that ``verilator_coverage`` lists in its lcov output, and a
branch is each arm of an ``if``, ``case`` or ``?:``. Code that no build
elaborates has no points. The checkers and the harnesses of ``dv/tests/hdl``
are not counted. Mutant runs are built with coverage too, so that they take
their objects from the compiler cache, and write their data under their own
build folder.

.. list-table:: ``make coverage`` after ``make test``
   :header-rows: 1

   * - Design files of ``rtl/``
     - Lines
     - Branches
     - Cover points
   * - all
     - 4,165 of 4,308 (96.7 %)
     - 1,462 of 1,484 (98.5 %)
     - every point hit

Among the lines and branches not reached are twelve entries of the skew tap table
whose codes no test programs, the clamp of the 16QAM gain accumulator at
zero, the default arms of full case statements that no index reaches, the
timeout floor of 1 for a ``SEQ_TIMEOUT_*`` field of 0, the saturation of
``SEQ_LOCK_WORDS`` and of the good-window count of the clock recovery, and
arms of conditions on parameters that are constant within a build. Counter
saturation is tested at the unit level only.

``dv/coverage_exclusions.tsv`` lists what is left out of the figure.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - File and lines
     - Reason
   * - constant functions: ``dsc_fft.v`` (``stage_kind``, ``stage_width``),
       ``dsc_fft_row.v`` (``stage_radix``, ``stage_group``, ``bin_of``,
       ``bin_order``), ``dsc_fft_row_stage.v`` (``stage_coefficients``),
       ``dsc_fft_twiddle.v`` (``lane_coefficients``), ``dsc_cd_framer.v``
       (``row_start``, ``row_done``, ``row_emit``, ``window_depth``,
       ``row_base``, ``emit_phases``), ``dsc_ctrl_cfg.v`` (``cfg_mask``,
       ``cfg_reset``, ``own_bits``, ``own_word``),
       ``include/dsc_cpr_bps_table.vh`` (``dsc_cpr_bps_fine``)
     - only parameters and generate loops call them, so they run during
       elaboration and never in simulation, although Verilator gives their
       lines points
   * - ``dsc_cpr_atan_table.v``, lines 28 to 36
     - generated entries 16 to 23 and the default, which no CORDIC addresses
       because every instance runs at most 16 iterations
   * - ``dsc_ifft.v``
     - a wrapper that instantiates ``dsc_fft`` with ``INVERSE`` set and has
       no statement to count
   * - ``dsc_fft_stage.v``
     - a wrapper that selects the kind of a transform stage and has no
       statement to count

Cover points
------------

Every corner case of the requirements and of the test plan is a named
``cover property`` in a bound checker, counted in every build that contains
the checker.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Cover point
     - Checker
     - Corner case and the tests that reach it
   * - ``c_cma_singular_reseed``, ``c_reseed_recovered``
     - ``dsc_adapt_chk``
     - both outputs on one polarization, re-seeded in CMA and recovered at a
       later check (``test_adapt_16``, ``cma_singular_reseed`` of
       ``test_top_llr``)
   * - ``c_slip_inside_word``, ``c_slip_between_words``,
       ``c_slip_not_counted_twice``
     - ``dsc_cpr_slip_chk``
     - a quarter-turn slip between two groups of a word, between two words,
       and a word still outside the band after it (``test_cpr_16``,
       ``test_cpr_bps_16``, ``test_cpr_quarter_turn_counted_once``)
   * - ``c_slope_limited``, ``c_lost_seed``
     - ``dsc_cpr_slip_chk``
     - a word whose slope meets the limit, and the 128th word in a row
       outside (``ramp_past_slope_limit`` of ``test_cpr_16``)
   * - ``c_offset_edge_positive``, ``c_offset_edge_negative``
     - ``dsc_foe_chk``
     - an estimate within 4,096 of ±98,304, that is ±3 GHz (``test_foe_16``;
       the corner itself is ``frequency_offset_edge`` of ``test_top_llr``)
   * - ``c_timeout_coarse`` to ``c_timeout_carrier`` (seven points)
     - ``dsc_ctrl_seq_chk``
     - every timed state left by its timeout (``test_seq_16``,
       ``test_seq_model_16``, ``test_top_seq_timeouts``,
       ``test_top_seq_timeout_retry``)
   * - ``c_fallback_sweep_to_track``, ``c_sweep_aborted``
     - ``dsc_ctrl_seq_chk``
     - a provisioned CD on which the clock never locks (as with the wrong
       sign) falls back to the sweep and reaches ``TRACK``; a sweep left by
       a timeout (``test_seq_16``, ``test_seq_model_16``)
   * - ``c_loss_of_lock``, ``c_reacquired_after_loss``
     - ``dsc_ctrl_seq_chk``
     - loss of lock in ``TRACK`` and the next ``TRACK``
       (``test_seq_16``, ``test_top_seq_loss_of_lock``)
   * - ``c_loss_of_lock_interrupt``, ``c_timeout_interrupt``
     - ``dsc_ctrl_chk``
     - ``irq`` from an enabled event (``test_regs_ctrl``,
       ``test_top_seq_loss_of_lock``, ``test_top_seq_timeouts``)
   * - ``c_hard_reset_in_traffic``, ``c_soft_reset_in_traffic``
     - ``dsc_ctrl_chk``
     - a reset within 16 cycles of a root word (``test_regs_ctrl``, the reset
       cases of ``test_top_llr``, ``test_top_16qam`` and ``test_top_cd``)
   * - ``c_access_after_hard_reset``, ``c_access_after_soft_reset``
     - ``dsc_ctrl_chk``
     - an APB setup in the first cycle after a reset (``test_regs_ctrl``)
   * - ``c_commit_meets_soft_reset``, ``c_shadow_write_meets_commit``,
       ``c_shadow_write_at_latch``
     - ``dsc_ctrl_chk``
     - a soft reset or a shadow write while a commit is pending or in
       flight, and a shadow write in the latch cycle (``test_regs_ctrl``)
   * - ``c_level_default_16qam``
     - ``dsc_ctrl_chk``
     - a 16QAM commit with every level word at 0 (``format_levels`` of
       ``test_regs``, ``test_top_16qam``)
   * - ``c_mode_qpsk_to_16qam``, ``c_mode_16qam_to_qpsk``
     - ``dsc_demap_chk``
     - a format switch through the shadow registers under traffic with a gap
       in the block before (``test_demap_16``, ``qpsk_16qam_round_trip`` and
       ``round_trip_differential`` of ``test_top_16qam``)

The wrong-sign corner case is split in two: ``test_cd_sign`` shows at the top
level that the wrong sign doubles the dispersion, and the sequencer benches
show the timeout and the fallback sweep to ``TRACK``. No top-level run goes
from a wrong-sign CD through the sweep to carrier lock.

Formal proofs
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Proof
     - Property
     - Depth
   * - framing, P/N = 8/128 and 10/128
     - the framer and deframer, connected directly, lose and duplicate no
       sample and keep the epoch of every block
     - unbounded (PDR)
   * - sequencer progress, ``TIMEOUT_MAX`` = 3, at most two idle cycles
       between ticks
     - every state but ``IDLE`` and ``TRACK`` is left within its timeout,
       and a reset returns to ``IDLE`` owning nothing
     - unbounded (PDR)

Each proof has a cover task that shows its assumptions leave the paths open,
and each property is also a concurrent assertion of a bound checker. The
framing proof does not include the inverse transform, so the deframer's input
timing is checked in simulation only.

Mutants
-------

A mutant is a deliberate test bug: a one-line fault applied to a copy of
``rtl/`` under ``build/mutants`` and run against the test that must fail on
it. Each row of ``dv/mutants/table.tsv`` gives the unit, the kind (control or
datapath), the file and line, the old and new text and that test. The
lines of a unit are drawn with ``shuf`` from a seeded source when the unit's
own tests first pass, and each fault is picked from a fixed list of
operators. A mutant whose build fails or whose line is gone is no kill and
fails ``make mutants``, and such a row leaves the table. A run past 30
minutes is no kill either. ``make mutants`` runs the unit mutants side by
side and the ``dsc_top`` mutants one after the other.

``dv/mutants/allocation.tsv`` gives every unit its share, 48 in all, 28 of
them in control logic, and later features (the window length, the start taps,
the wait states, the slip track) received shares of their own. The table holds
51 rows, because the radius error of the adaptation has three rows for a share
of one and the 16QAM demapper two, added until a test killed one of each.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Unit
     - Rows
     - Test
   * - transforms
     - M01 to M03
     - ``test_fft_reduced``
   * - framer and deframer
     - M04 to M06
     - ``test_framer``
   * - coefficients, H multiply
     - M07, M44
     - ``test_coef_reduced``, ``test_top_cd_reduced``
   * - tick tree, front end
     - M09, M10, M11
     - ``test_top_cd_reduced``
   * - register file
     - M12 to M17, M52, M58, M59
     - ``test_regs_ctrl``
   * - adaptation
     - M18, M19, M32, M39, M41, M49, M50
     - ``test_adapt_16[1]``
   * - MIMO
     - M20, M21
     - ``test_mimo_16[1]``
   * - frequency recovery
     - M55, M56
     - ``test_foe_16``
   * - carrier recovery
     - M23, M45, M48, M54, M57; M31; M47
     - ``test_cpr_16``; ``test_cpr_bps_16[1]``; ``test_cpr_vv_128``
   * - demapper
     - M25, M26, M33, M42
     - ``test_demap_16``
   * - sequencer
     - M27 to M29, M37
     - ``test_seq_16[1]``, ``test_seq_model_16[1]``
   * - monitor
     - M30, M38
     - ``test_mon_16[1]``, ``test_mon_model_16[1]``
   * - tone, clock recovery, CD estimator
     - M34, M35, M43
     - ``test_tone_16[1]``, ``test_timing[1]``, ``test_cd_est[1]``

``dv/mutants/waivers.tsv`` waives eight rows as equivalent. M19, M26, M32,
M33, M39 and M48 are proved equivalent by ``eqy`` or Yosys ``equiv_*``
scripts in ``dv/mutants``. M06 and M28 are waived by argument: each changes
a register value that no output can observe before it is rewritten. An
equivalent row names seed 1 of its bench alone, so its run shows only that
the fault applies and the copy builds. ``test_cpr_vv_128`` runs
``dsc_cpr_vv`` alone at P = 128, where a word holds 16 groups and the prefix
levels of M47 exist. The labels of M49 and M50 still say start taps, which
the centre spike has replaced. A row is run alone when its line changes, and
no whole run of ``make mutants`` on the present RTL is recorded.
