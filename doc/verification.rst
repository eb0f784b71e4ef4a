Verification
============
The block is verified against one transaction-level reference model,
``dv/dsc_model``, a bit-accurate NumPy model that works on whole words and
knows nothing of cycles or gaps. The model, the floating-point chain and the
channel generator are written from the specification. Expected values come
from them, from ``numpy.fft`` or from a closed formula, never from the design.

Every simulation runs on Verilator through cocotb, from random initial state
(``--x-initial unique`` and ``+verilator+rand+reset+2``), with the bound
checkers of ``rtl/sva`` compiled in (``--assert``). ``dv/dsc_tb/runner.py``
builds each distinct configuration once and shares it among the tests that use
it. Tests run on fixed seeds (see Seeds below).

The runner compiles the model's hot code with ``-O1`` where Verilator's
makefile uses ``-Os`` (``OPT_FAST``). On the ``dsc_top`` model at 16/256 one
of its largest files compiled in 21 s of CPU time at ``-O1`` against 81 s at
``-Os``, and the ``qpsk_reference_channel`` case of ``tb_top_llr`` took 8 s of
CPU time against 9 s. Where ``ccache`` is installed (``.ci/run`` installs
it) every build goes through one cache in ``build/ccache``, shared by the
mutant copies, so the Verilator runtime library and the model files that a
mutant leaves unchanged are compiled once. Two mutants of ``dsc_ctrl`` run
one after the other took 46 s and 16 s.

The ``dsc_top`` build at 16/256 is the largest single item of ``make test``,
and the only build of ``dsc_top`` that it makes. Verilator writes 88 MB of
C++ that runs every cycle, compiled at ``-O1``, and 85 MB that runs once,
compiled at ``-O0``. Coverage adds 18 MB to the first part. Under a load of
about 28 on 8 cores each file of about 1.7 MB took about 2 minutes of CPU
time at ``-O1``. With ``-fno-inline`` Verilator writes 50 MB and 34 MB
instead, but the simulation speed of that build at 16/256 has not been
measured, so the build keeps the default inlining.

Test sets
---------

.. list-table::
   :header-rows: 1

   * - Document
     - Content
   * - ``verification_fe_cd.rst``
     - reference model of the front end and CD path, FFT and IFFT against
       numpy.fft, framer and deframer, coefficient generator, FE and CD words
       of ``dsc_top`` against the model
   * - ``verification_regs.rst``
     - APB3 master, register model, register, commit and reset tests
   * - ``verification_channel.rst``
     - channel generator, floating-point chain, CD sign, CD output against
       the floating-point filter, front-end correction from the statistics
       registers
   * - ``verification_eq.rst``
     - models and unit tests of the MIMO equalizer, the demapper and
       frequency recovery
   * - ``verification_cpr.rst``
     - reference model and unit tests of the carrier recovery, equalizer and
       carrier algorithms of the floating-point chain, bit error rate of the
       carrier path against theory and the floating-point chain
   * - ``verification_top.rst``
     - closed-loop model of the chain to the LLR words, every LLR word and
       mode tag of ``dsc_top`` against it under gaps, commits, each reset and
       the corner cases of the equalizer and carrier path
   * - ``verification_16qam.rst``
     - 16QAM LLR words and mode tags of ``dsc_top`` against the model under
       gaps, format commits and resets, and the phase-search unit cases
   * - ``verification_acq.rst``
     - models of the tone unit, clock recovery and CD estimator, the ADC
       clock model, clock lock and CD sweeps at the top level
   * - ``verification_seq.rst``
     - models of the sequencer and monitor, the closed-loop acquisition
       model, acquisition and loss of lock at the top level, ``make
       targets-acq``
   * - ``width_study.rst``
     - penalty of each width of the front end and CD compensation, and of
       every width and decimation of the equalizer, its adaptation, the
       frequency and carrier recovery and the demapper

``make formal`` runs two SymbiYosys proofs, each unbounded (PDR) and each
with a cover task: the progress of the acquisition sequencer
(``sequencer.rst``) and the framing of the CD compensation, which neither
loses nor duplicates a sample (``verification_fe_cd.rst``). An undecided or
failed task fails the target.

``make test`` runs every test not marked slow (``pytest.ini`` deselects
the ``slow`` marker). ``make test-slow`` runs only the tests marked slow:
the full-size tests, which take 10 to 20 minutes each because of the
Verilator build, the further seeds of the table below, and the longer
acquisition, sweep and bit error rate runs. Both print the 20 longest
tests and the 40 that took the most CPU time (user and system time of the
pytest worker and its child processes, so a Verilator build counts in the
test that ran it, and a test that waited for another worker's build shows
only its own simulation). The tests of ``dsc_top`` (every test
with "top" in its file or test name) share one build per size, so
``dv/tests/conftest.py`` runs the first of them before every other test and
the rest after all the unit tests. One worker then compiles ``dsc_top`` while
the others run the unit tests.

Seeds
-----

A random test takes its seed from ``DSC_SEED`` and derives every stream of
stimulus, gaps and channel noise from it, so a run is repeated exactly by its
seed. ``dv/dsc_tb/seeds.py`` holds the seeds.

.. list-table::
   :header-rows: 1

   * - Tests
     - ``make test``
     - ``make test-slow``
   * - unit benches: ``test_adapt``, ``test_cd_est``, ``test_coef``,
       ``test_cpr``, ``test_cpr_bps``, ``test_demap``, ``test_fft``,
       ``test_foe``, ``test_framer``, ``test_mimo``, ``test_mon``,
       ``test_seq``, ``test_seq_model``, ``test_mon_model``, ``test_timing``,
       ``test_tone``, ``test_regs_ctrl``
     - 1, 2
     - 3 to 6
   * - top level: ``test_top_llr``, ``test_top_16qam``, ``test_top_cd``,
       ``test_top_smoke``
     - 1, and the expected failure ``slip_differential`` on 3
     - 2 to 5
   * - top level: ``test_regs_top``
     - 1
     - 2, 3
   * - top level: ``test_top_seq`` (provisioned QPSK cases, loss of lock,
       timeouts, soft reset, firmware commit)
     - 1
     - 2, the sweep cases, and the 0 Hz and −3 GHz cases of
       ``test_top_seq_acquisition``
   * - acquisition and smoke benches: ``test_top_acq``, ``test_top_channel``,
       ``test_top_wiring``, ``test_acq_smoke``, ``test_cpr_smoke``
     - the seed named in the case; of ``test_top_acq`` one case each of
       ``test_top_tone`` (``plus_3ghz``), ``test_top_clock_lock``
       (``plus_20ppm_state1``) and ``test_top_sweep`` (``random``)
     - the full-size cases, and the other tone, clock-lock and sweep cases
       of ``test_top_acq``

Seeds 2 and 3 of ``test_top_llr``, ``test_top_16qam``, ``test_top_cd`` and
``test_top_smoke`` run in ``make test-slow`` to keep ``.ci/run`` within
60 minutes on two cores. They are 37 simulations of ``dsc_top`` (the
nineteen of seed 3, run together before the move, took 132 s on two
workers, 6 to 31 s each). A case that
is an expected failure on seed 2 or 3 stays in ``make test``. The longer
top-level acquisition cases keep their second seed in ``make test-slow`` for
the same reason. The unit benches of the table ran seeds 1 to 3 in
``make test`` until their third seed moved to ``make test-slow``, also for
the CI budget. Seed 3 is a further random stream through the same cases of
each bench, and the cover points of those benches were hit by each of seeds
1 to 3 in the coverage run of Results. The expected failure of
``test_cpr_16`` on seed 3 stays in ``make test``. ``tb_regs`` keeps a
stream per case, and a seed other than 1 moves every stream by 1,000 times
the seed less one.

Expected failures
-----------------

A test case that fails stays in as an expected failure (``xfail``) with its
reason, and so does a seed on which a test fails. A strict expected failure
fails the run when it passes. A non-strict one does not fail the run
either way, and a pass of it is reported as an unexpected pass. Two tests
call ``pytest.xfail`` at run time, and only when the known failure occurs.
These are every expected failure of ``dv/tests``.

.. list-table::
   :header-rows: 1
   :widths: 34 12 10 44

   * - Test
     - Target
     - Strict
     - Reason
   * - ``test_cpr_16_known[3-back_to_back_slips]``
     - ``make test``
     - yes
     - the stimulus of seed 3 makes the second staircase slip X and Y on the
       same word, so the bench sees one pair of slip events on consecutive
       ticks where it asks for two; every output equals the model
   * - ``test_track_returns_after_one_wild_word[3]`` and ``[5]``
       (``test_cpr_track.py``)
     - ``make test``
     - yes
     - a track slope off by 4/m of the track's range averages to no error
       modulo the range and is kept (false lock, ``cpr.rst``)
   * - ``test_nco_steps_raise_no_slip[16-2000]`` (``test_cpr_model.py``)
     - ``make test``
     - yes
     - at P = 16 the 29-group window spans 14.5 words and bends the
       estimate before an NCO step of 2,000 (61 MHz), so the track counts a
       slip that the feed-forward cannot remove
   * - ``test_top_llr[slip_differential-3]``; ``-4`` and ``-5``
     - ``make test``; ``make test-slow``
     - no
     - one or two symbol errors lie more than 32 symbols from a carrier step
       at 20 dB with the 29-group window (symbols 3,364 and 5,124; 2,525
       and 2,969; 4,079), where the case allows none; every LLR word equals
       the model
   * - ``test_top_llr[frequency_offset_edge-5]``
     - ``make test-slow``
     - yes
     - ``FOE_ESTIMATE`` at −3 GHz is −102,784, which is 4,480 from −98,304
       where the case allows 4,000; the case stops at that check, so its LLR
       words are not compared with the model
   * - ``test_top_seq_loss_of_lock_jump[phase-1]``; ``[phase-2]``
     - ``make test``; ``make test-slow``
     - no
     - a field jump of 3π/8 reaches the fourth-power estimate as a step of
       −π/8, which the slip detector does not count, so the loss of lock
       rests on chance slips of the transient. With the 15-group window it
       was declared 3,544 words after the first jump where the case allows
       3,000, and with the 29-group window the model declares none in
       18,000 words. Every word equals the model.
   * - ``test_full_size_gains_hold_lock_reduced`` (``test_timing_loop.py``)
     - ``make test``
     - no
     - the full-size loop gains slipped on the detector scatter at 16/256
       and the loop ran off after about 2,400 words, so the reduced size
       resets to gains of its own; with the tone taken after the matched
       filter the case passed (reported as an unexpected pass), and it stays
       non-strict until it has passed on more seeds
   * - ``test_viterbi_viterbi_qpsk_slip_rate_at_one_db_above_threshold[0]``
       (``test_floatchain_eq.py``)
     - ``make test``
     - no
     - the 28-symbol window of ``VV_WINDOW`` 0 slips about 8·10⁻⁷ per symbol
       in QPSK at 1 dB above the threshold
   * - ``test_carrier_path_qpsk_ber_matches_theory`` at ``9.0-15-seed1``,
       ``9.0-15-seed2`` and ``10.0-15-seed2`` (``test_ber_qpsk.py``)
     - ``make test``
     - no
     - the 15-group window costs about 7 % (``cpr.rst``), at the edge of
       the 99 % interval: 1.08, 1.08 and 1.12 times theory
   * - ``test_chain_qpsk_ber_matches_theory`` at ``seed1-9dB``,
       ``seed2-9dB``, ``seed2-10dB``, ``seed2-11dB`` and ``seed3-9dB``
       (``test_ber_chain.py``)
     - ``make test-slow``
     - no
     - the chain model is 1.08 to 1.31 times theory at these points (1.12,
       1.08, 1.15, 1.31 and 1.10). With the matched filter in the CD
       coefficients the 15-tap bound reaches theory, and what remains is the
       fixed-point loop, about 6 % over the floating-point chain on average
   * - ``test_cpr_bps_known[16-1-slip_counted_once]`` (``test_cpr_bps.py``)
     - ``make test``
     - yes
     - the 13-group window spreads the 16QAM staircase at symbol 166 over
       about 25 groups of the unwrapped phase, which the slip track follows
       without passing its limit, so no slip is counted; every output equals
       the model
   * - ``test_cpr_quarter_turn_counted_once[1-2404]`` (``test_cpr_smoke.py``)
     - ``make test``
     - yes
     - the same spreading of a 16QAM quarter turn in Y; the model counts the
       same
   * - the 6° per group cases of ``test_bps_ramp_unwrapped_continuously``
       (``test_cpr_model.py``)
     - ``make test``
     - yes
     - a ramp of 6° per group (133 MHz) leaves the edges of the 13-group
       window 36° off, which the search does not follow; the nine-group
       window did
   * - ``test_coarse_offset_within_one_bin_at_capture_edge`` at
       ``16_256_+3GHz_seed2`` and ``160_2048_-3GHz_seed2``
       (``test_acq_model.py``)
     - ``make test``
     - yes
     - one window of the reset length scatters by 0.9 bin rms at 16/256 and
       1.3 bin at full size, and these two estimates land two bins from the
       true offset (10 of 12 and −94 of −96)
   * - ``test_cd_copy_equals_model`` (``test_widths.py``)
     - ``make test``
     - yes
     - the width study's copy of the CD unit has no matched-filter magnitude
       yet, so the width study predates the matched filter
   * - ``test_top_qpsk_ber_matches_theory`` (``test_ber_chain.py``)
     - ``make test-slow``
     - at run time
     - the same loss at the LLR port of ``dsc_top``, whose LLRs must first
       equal the chain model's; expected only when theory lies outside the
       interval
   * - ``test_top_tone_full[minus_3ghz]`` and ``[plus_3ghz]``
       (``test_top_full.py``)
     - ``make test-slow``
     - at run time
     - the tone estimate at ±3 GHz is more than one bin from the
       floating-point centroid of its blocks; expected only on that check,
       after every matrix and estimate has been compared with the model

Coverage
--------

Every Verilator build of ``make test`` carries line, branch and user coverage
(``--coverage-line --coverage-user``), apart from the full-size ``dsc_top``,
whose figure is not used. Each simulation writes its counts to a file of its
own under ``build/coverage``, named from its build folder and a hash of its
test module, cases, seed and environment, and records the pytest test that
started it in a ``.run`` file next to it. ``make test`` empties
``build/coverage`` first. ``make coverage`` runs
``scripts/coverage_report.py``, which merges the files with
``verilator_coverage`` (``--write`` and ``--write-info``) and prints the lines
and branches of every design file of ``rtl/`` and their totals, and then every
cover point of the checkers with its hits and the first test that hit it. It
fails when:

- a run left a ``.run`` record without its data file;
- a data file or a line of the merged lcov file does not parse;
- no data file exists, or no point of ``rtl/`` was merged;
- a design file of ``rtl/`` has no data from any run and no exclusion;
- the lines or the branches of ``rtl/`` are below 90 % in total;
- a ``cover property`` of ``rtl/sva`` was in no build or was never hit.

A line is a line of a design file that ``verilator_coverage`` lists in its
lcov output (``DA``), hit when its count is not zero. A branch is a branch
point of the merged data: each arm of an ``if``, ``case`` or ``?:`` counts
once. Code that no build elaborates (a generate branch of a parameter value
that no test uses) has no points and does not count. The checkers under
``rtl/sva`` and the harness under ``dv/tests/hdl`` are not design files and
are not counted. Mutant runs are built with coverage as well, so that they
take the objects of the builds of ``make test`` from the compiler cache
(see Mutants), and write their data under their own build folder.
``DSC_COVERAGE=0`` builds without coverage.

``dv/coverage_exclusions.tsv`` lists the lines and files left out of the
figure, each with its reason, and the table below repeats them.

.. list-table::
   :header-rows: 1

   * - File and lines
     - Reason
   * - ``rtl/dsc_fft.v`` (``stage_kind``, ``stage_width``),
       ``rtl/dsc_fft_row.v`` (``stage_radix``, ``stage_group``, ``bin_of``,
       ``bin_order``), ``rtl/dsc_fft_row_stage.v``
       (``stage_coefficients``), ``rtl/dsc_fft_twiddle.v``
       (``lane_coefficients``), ``rtl/dsc_cd_framer.v`` (``row_start``,
       ``row_done``, ``row_emit``, ``window_depth``, ``row_base``,
       ``emit_phases``), ``rtl/dsc_ctrl_cfg.v`` (``cfg_mask``, ``cfg_reset``,
       ``own_bits``, ``own_word``), ``rtl/include/dsc_cpr_bps_table.vh``
       (``dsc_cpr_bps_fine``)
     - constant functions that only parameters and generate loops call, so
       they run during elaboration and never in simulation, although
       Verilator gives their lines points
   * - ``rtl/dsc_cpr_atan_table.v``, lines 28 to 36
     - generated table entries 16 to 23 and the default, which no CORDIC
       addresses because every instance runs at most 16 iterations
   * - ``rtl/dsc_ifft.v``
     - a wrapper that only instantiates ``dsc_fft`` with ``INVERSE`` set, so
       it has no statement to count; the inverse transform is counted in
       the files of ``dsc_fft``
   * - ``rtl/dsc_fft_stage.v``
     - a wrapper that only selects the kind of a transform stage and
       instantiates it, so it has no statement to count; the stages are
       counted in their own files

Coverage costs simulation time. Three unit tests were each run three times
with and three times without coverage from a built model, and the CPU time
of each run (pytest, cocotb and the simulation) was recorded.

.. list-table::
   :header-rows: 1

   * - Test
     - With coverage
     - Without
   * - ``test_seq_16[1]``
     - 2.2, 2.4 and 5.0 s
     - 2.1, 2.1 and 2.3 s
   * - ``test_demap_16[1]``
     - 3.3, 3.4 and 4.0 s
     - 3.1, 3.7 and 4.0 s
   * - ``test_cpr_16[1]``
     - 14.6, 16.0 and 17.2 s
     - 12.9, 13.5 and 16.2 s

The mean of ``test_cpr_16[1]``, the longest, rises by 12 %. The runs shared
a heavily loaded machine, so the figures are rough, and the cost of coverage
for the ``dsc_top`` build and its runs was not measured.

Results
~~~~~~~

These figures are from ``make coverage`` after a ``make test`` of an
earlier tree, before the slip track's frequency feed-forward, the 6-bit
adaptation windows, the tracked-window rule of the frequency recovery and
the present reset values. It merged 129 runs (the runs of ``make test`` and
of the cases added to it while it ran) and passed, with every cover point
hit. No coverage figure of the present RTL is recorded.

.. list-table::
   :header-rows: 1

   * - Design files of ``rtl/``
     - Lines
     - Branches
   * - all 69 files
     - 4,050 of 4,066 (99.6 %)
     - 1,394 of 1,400 (99.6 %)
   * - ``rtl/include/dsc_skew_table.vh``
     - 56 of 68 (82.4 %)
     - none
   * - ``rtl/include/dsc_cpr_bps_table.vh``
     - 19 of 20 (95.0 %)
     - none
   * - ``rtl/dsc_cpr_gain.v``
     - 40 of 41 (97.6 %)
     - 8 of 8
   * - ``rtl/dsc_adapt_sincos.v``
     - 82 of 83 (98.8 %)
     - none
   * - ``rtl/dsc_foe_sin.v``
     - 265 of 266 (99.6 %)
     - 4 of 4
   * - ``rtl/dsc_adapt_grad.v``
     - 45 of 45
     - 5 of 6 (83.3 %)
   * - ``rtl/dsc_fft_round.v``
     - 13 of 13
     - 5 of 6 (83.3 %)
   * - ``rtl/dsc_foe_est.v``
     - 65 of 65
     - 19 of 20 (95.0 %)
   * - ``rtl/dsc_ctrl_seq.v``
     - 233 of 233
     - 94 of 96 (97.9 %)
   * - ``rtl/dsc_timing.v``
     - 139 of 139
     - 73 of 74 (98.6 %)

Every other design file is at 100 % of its lines and branches. The lines
and branches not reached are these:

- twelve entries of the skew tap table, whose skew codes no test programs;
- the clamp of the 16QAM gain accumulator at zero (``dsc_cpr_gain.v``);
- the default arms of full case statements in ``dsc_adapt_sincos.v``,
  ``dsc_foe_sin.v`` and ``dsc_cpr_bps_table.vh``, which no index reaches;
- the timeout floor of 1 for a ``SEQ_TIMEOUT_*`` field of 0 and the
  saturation of ``SEQ_LOCK_WORDS`` in ``dsc_ctrl_seq.v``, and the saturation
  of the good-window count in ``dsc_timing.v``;
- arms of conditions on parameters or loop constants (``SUBTRACT`` in
  ``dsc_fft_round.v``, the group and term bounds of ``dsc_adapt_grad.v`` and
  ``dsc_foe_est.v``), which are constant within a build.


Cover points
------------

Every corner case of the test plan is a named ``cover property`` in a bound
checker, and ``make coverage`` fails while one of them has no hit in
``make test``. A cover point is counted in every build that contains its
checker, unit benches included. The last column is from the coverage run
of Results above.

.. list-table::
   :header-rows: 1
   :widths: 28 18 32 22

   * - Cover point
     - Checker
     - Corner case
     - Runs of ``make test`` that hit it
   * - ``c_cma_singular_reseed``
     - ``dsc_adapt_chk.sv``
     - both outputs on one polarization, re-seeded by the determinant check
       in CMA
     - ``test_adapt_16`` (seeds 1 and 2), ``test_adapt_16_default_delay``,
       ``test_top_llr[cma_singular_reseed-*]``
   * - ``c_reseed_recovered``
     - ``dsc_adapt_chk.sv``
     - a later determinant check after the re-seed finds the metric at or
       above the threshold, so both outputs are recovered
     - ``test_adapt_16`` (seeds 1 and 2), ``test_adapt_16_default_delay``,
       ``test_top_llr[cma_singular_reseed-*]``
   * - ``c_slip_inside_word``
     - ``dsc_cpr_slip_chk.sv``
     - a quarter-turn slip whose step lies between two groups of one word
     - ``test_cpr_16``, ``test_cpr_bps_16`` and
       ``test_cpr_quarter_turn_counted_once``
   * - ``c_slip_between_words``
     - ``dsc_cpr_slip_chk.sv``
     - a slip whose step lies between two words (every group far)
     - ``test_cpr_16``, ``test_cpr_bps_16``
   * - ``c_slip_not_counted_twice``
     - ``dsc_cpr_slip_chk.sv``
     - a word still outside the band after a slip, not counted again
     - ``test_cpr_16``, ``test_cpr_bps_16`` and
       ``test_cpr_quarter_turn_counted_once``
   * - ``c_slope_limited``, ``c_lost_seed``
     - ``dsc_cpr_slip_chk.sv``
     - a tracked word whose slope meets the limit, and the 128th word in a
       row outside that seeds the phase of the track again
     - ``test_cpr_16`` (seeds 1 and 2, ``ramp_past_slope_limit``)
   * - ``c_offset_edge_positive``, ``c_offset_edge_negative``
     - ``dsc_foe_chk.sv``
     - a frequency estimate within 4,096 of +98,304 or −98,304 (±3 GHz)
     - ``test_foe_16`` (seeds 1 and 2); the points also fire in top-level
       runs whose channel offset is 150 MHz, so the corner case itself is
       shown by ``frequency_offset_edge`` of ``test_top_llr``, which checks
       ``FOE_ESTIMATE`` within 4,000 of ±98,304 with the channel at ±3 GHz
   * - ``c_timeout_coarse``, ``c_timeout_cd_set``, ``c_timeout_sweep``,
       ``c_timeout_clock``, ``c_timeout_cma``, ``c_timeout_dd``,
       ``c_timeout_carrier``
     - ``dsc_ctrl_seq_chk.sv``
     - every timed state of the sequencer left by its timeout
     - ``test_seq_16`` (seeds 1 and 2, ``timeout_in_every_state``),
       ``test_seq_160``, ``test_seq_model_16``; at the top level CLOCK and
       SWEEP in ``test_top_seq_timeouts``, CMA in
       ``test_top_seq_timeout_retry``
   * - ``c_fallback_sweep_to_track``
     - ``dsc_ctrl_seq_chk.sv``
     - a provisioned CD on which the clock never locks (as with the wrong
       sign) times out, the fallback sweeps, and the swept CD reaches
       ``TRACK``
     - ``test_seq_16`` (``provisioned_cd_falls_back_to_sweep``),
       ``test_seq_160``, ``test_seq_model_16``
   * - ``c_sweep_aborted``
     - ``dsc_ctrl_seq_chk.sv``
     - a started sweep left by a timeout, with ``sweep_abort``
     - ``test_seq_16``, ``test_seq_160``, ``test_seq_model_16``,
       ``test_top_seq_timeouts``
   * - ``c_loss_of_lock``, ``c_reacquired_after_loss``
     - ``dsc_ctrl_seq_chk.sv``
     - loss of lock in ``TRACK`` and the next entry into ``TRACK``
     - ``test_seq_16`` (``loss_of_lock``), ``test_seq_160``,
       ``test_top_seq_loss_of_lock``, ``test_top_seq_loss_of_lock_jump``
   * - ``c_loss_of_lock_interrupt``, ``c_timeout_interrupt``
     - ``dsc_ctrl_chk.sv``
     - ``irq`` raised by an enabled ``LOSS_OF_LOCK`` or ``SEQ_TIMEOUT``
     - ``test_regs_ctrl`` (``interrupt``), ``test_top_seq_loss_of_lock``,
       ``test_top_seq_loss_of_lock_jump``, ``test_top_seq_timeouts``,
       ``test_top_seq_timeout_retry``
   * - ``c_hard_reset_in_traffic``, ``c_soft_reset_in_traffic``
     - ``dsc_ctrl_chk.sv``
     - ``rst`` or ``CTRL.SRST`` raised within 16 cycles of a root word
     - ``test_regs_ctrl`` (seeds 1 and 2), the reset cases of
       ``test_top_llr``, ``test_top_16qam`` and ``test_top_cd``
   * - ``c_access_after_hard_reset``, ``c_access_after_soft_reset``
     - ``dsc_ctrl_chk.sv``
     - the setup cycle of an APB access in the first cycle after ``rst`` or
       ``CTRL.SRST`` falls
     - ``test_regs_ctrl`` (seeds 1 and 2)
   * - ``c_commit_meets_soft_reset``
     - ``dsc_ctrl_chk.sv``
     - the write that sets ``CTRL.SRST`` while a commit is pending or in
       flight
     - ``test_regs_ctrl`` (seeds 1 and 2)
   * - ``c_shadow_write_meets_commit``
     - ``dsc_ctrl_chk.sv``
     - a shadow write while a commit is pending or in flight
     - ``test_regs_ctrl`` (seeds 1 and 2)
   * - ``c_shadow_write_at_latch``
     - ``dsc_ctrl_chk.sv``
     - a shadow write in the cycle that latches a commit
     - ``test_regs_ctrl[2]`` only, once
   * - ``c_level_default_16qam``
     - ``dsc_ctrl_chk.sv``
     - a commit that brings 16QAM with all three level words at 0, so the
       units get the 16QAM levels from the format alone
     - ``test_regs_ctrl`` and ``test_regs_top`` (``format_levels``),
       ``test_top_seq_reset_values[16qam]``, ``test_top_16qam``
   * - ``c_mode_qpsk_to_16qam``, ``c_mode_16qam_to_qpsk``
     - ``dsc_demap_chk.sv``
     - the mode tag changes through a format commit, with a tick gap in the
       block before; ``mode_changes_on_first_word`` asserts that the tag
       changes only on the first word of a block
     - ``test_demap_16`` (seeds 1 and 2), ``qpsk_16qam_round_trip`` and
       ``round_trip_differential`` of ``test_top_16qam``

The top-level runs named in the table compare every LLR word with the model
as well. ``slip_differential`` of ``test_top_llr`` places quarter-turn
carrier steps on a group and a word boundary; the Viterbi-Viterbi estimator
does not see a quarter turn, so the slip points are hit by the staircases of
the carrier recovery bench, not by that case.

The top-level case of a CD provisioned with the wrong sign is split in two.
``test_top_channel.py::test_cd_sign`` shows that the wrong sign doubles the
dispersion, and the sequencer bench shows the timeout and the fallback sweep
to ``TRACK`` on a clock that never locks. No top-level run goes from a
wrong-sign CD through the sweep to carrier lock, because a sweep at 16/256
takes about 41,000 words.

Continuous integration
----------------------

``.ci/run`` runs ``make lint``, ``make elab``, ``make test``, ``make
coverage``, ``make formal`` and ``make mutants`` in that order, every step
even after a failure, and fails if any step failed. ``make coverage`` reads
the data of the ``make test`` of the same run, so the tests run once.
Every step takes its parallelism from the cores the run may use
(``nproc``), and the script prints the wall-clock and the CPU time of each
step, so a run on a shared machine can be compared by its CPU time. The
budget is 60 minutes on two cores (``taskset -c 0,1 .ci/run``).

Mutants
-------

``make mutants`` runs one-line faults that are deliberate test bugs. Each row
of ``dv/mutants/table.tsv`` gives the unit, the file and line, the old and the
new text and the test that must fail on it. ``scripts/mutants.py draw`` picks
the lines of a unit with ``shuf`` from a seeded random source and the fault of
each line from a fixed list of operators. ``scripts/mutants.py run`` applies
each fault to a copy of ``rtl/`` under ``build/mutants`` and runs the named
test there. A mutant that fails its test is killed. A mutant whose test passes
has survived and needs a new test, or a waiver with its reason in
``dv/mutants/waivers.tsv``. A mutant whose Verilator build fails (the runner
raises ``BuildError`` and leaves ``build_failed.txt``) is no kill, nor is
one whose line is gone. Either fails ``make mutants`` and is then taken out
of the table. A run that passes the 30-minute limit is no kill either.

A mutant's test runs with the selection of ``make test``, so a test
named without its parameters runs on the seeds and sizes of ``make test``
only, and ``-x`` stops it at the first failing case. A test that is slow as
a whole selects nothing that way and then runs with every case, but no row
names one. An equivalent mutant can only survive its test, so M26 and M48,
which are proved equivalent, name seed 1 of their bench alone
(``test_demap_16[1]``, ``test_cpr_16[1]``). Their run still shows that the
fault applies and that the mutant copy builds.

A mutant whose test is in a ``test_top_*.py`` file (M09 to M11 and M44)
needs a build of ``dsc_top`` of its own. The mutant copy is built with the
same options as ``make test``, coverage included, so under ``ccache`` the
build takes from the build of ``make test``, which runs first in CI, every
object whose generated C++ the fault leaves unchanged. A file that contains
an assertion or a coverage point embeds the path of its source file, which
differs in every mutant copy, so it is compiled again. This is about a
tenth of the C++ of the ``dsc_top`` build at 16/256. The ``dsc_top``
mutants run one after the other in one worker, and the unit mutants share
the other workers. With the builds of ``make test`` in the cache, the unit
mutants M01, M04, M07, M23, M24 (since taken out of the table) and M25 took 144 of their 194 objects from
it and were killed in 17 to 61 s each, two at a time on a machine under a
load of about 28 on 8 cores. ``scripts/mutants.py run
--scope unit`` or ``--scope top`` runs only one of the two kinds.

``dv/mutants/allocation.tsv`` gives each unit its share of mutants, 47 in
all, 27 of them in control logic. A unit's share is drawn when its own
tests first pass. The table holds 50 mutants, 27 of them in control logic,
because the radius error of ``dsc_adapt`` has three for a share of one and
the 16QAM demapper two for one. ``dv/mutants/waivers.tsv`` waives eight of
them as equivalent (M06, M19, M26, M28, M32, M33, M39 and M48).
