Design review
=============

The plan was reviewed before design work by working concrete cases through
it, and the move of the receive matched filter into the H_CD coefficients was
reviewed the same way. Each row gives the failing case, its severity, the fix
or the reason for none, the test or run that covers it, and its result as it
stands. ``tb_regs`` runs on ``dsc_ctrl`` (``test_regs_ctrl``) and on
``dsc_top`` at 16/256 (``test_regs_top``) in ``make test``, and on ``dsc_top``
at 160/2048 (``test_regs_top_full``) in ``make test-slow``. "Passes" means
that the test passes on the present RTL.

Plan
----

.. list-table::
   :header-rows: 1
   :widths: 26 7 25 24 18

   * - Failing case
     - Severity
     - Fix
     - Test or run
     - Result
   * - The reference writes H_CD in the physics convention. Multiplied in
       the convention of ``numpy.fft`` it adds the fibre's dispersion, so a
       +25,000 ps/nm link provisioned as +25,000 ends at 50,000 and never
       locks.
     - high
     - The convention is stated once (CD compensation, Sign convention); the
       receiver multiplies by exp(−jπDLλ²f²/c), and the channel generator and
       models follow.
     - ``test_cd_sign`` of ``test_top_channel.py``: provisioned +D cancels a
       fibre of +D, −D doubles it
     - passes at 16/256; full size not run on the present RTL
   * - At 25,000 ps/nm and 3 GHz the clock tone leaves a fixed bin range and
       the CD response shifts by about 38 samples, so clock lock and the
       sweep fail before the FOE runs.
     - high
     - A coarse offset δ re-centres H_CD at f − δ, shifts the tone bins and
       preloads the NCO.
     - ``test_coef.py`` with δ ≠ 0; ``test_top_seq_acquisition`` at ±3 GHz;
       ``frequency_offset_edge`` of ``test_top_llr``; ``test_acq_model.py``
     - ``test_coef.py`` and the make-test cases pass; the coarse offset is
       within one bin in 6 of 8 model cases and two bins off in two
       (expected failures)
   * - History (overlap, transform delay lines, FIR history, previous
       symbols) fed stale or unknown values into loop state after reset.
     - high
     - History counts as zero until refilled, and all loop state is reset.
     - each reset in mid-traffic from random state, exact against the model
       (``test_top_cd.py``, ``resets_in_mid_traffic``, the reset cases of
       ``test_top_llr`` and ``test_top_16qam``); gate-level reset from
       unknown state (``make gate-units``)
     - passes at 16/256, with both reset cover points hit; at gate level
       nine units leave reset with every control output known, and three
       whose sideband registers are now reset were not run again
   * - A soft reset with a commit in flight left the tracker waiting for a
       block that no longer existed and units split between two
       configurations.
     - high
     - The soft reset clears the tracker, applies a pending commit to the
       committed set, and every unit loads that set as epoch 0 on release.
     - ``soft_reset_commit_in_flight`` of ``tb_regs``: soft reset during a
       commit, then a commit in the first cycle after release
     - passes on ``dsc_ctrl`` and ``dsc_top``;
       ``c_commit_meets_soft_reset`` hit
   * - Units loaded live shadow registers up to several blocks after the
       commit, so a later write leaked downstream, and a firmware commit
       during the sweep replaced the candidate CD.
     - medium
     - Shadow, pending and committed sets, the committed set frozen until
       the last unit has loaded it; sequencer-owned fields in its own
       registers, firmware values of owned bits deferred.
     - ``shadow_write_after_commit`` and ``owned_fields`` of ``tb_regs``;
       ``test_top_seq_firmware_commit``;
       ``test_top_sweep_firmware_commit``
     - passes; ``c_shadow_write_meets_commit`` and
       ``c_shadow_write_at_latch`` hit
   * - Tap preload, snapshot, counter and commit accesses were accepted while
       their logic was held in soft reset.
     - medium
     - They complete with PSLVERR during the soft reset, and shadow
       registers stay writable.
     - ``soft_reset_access_rules`` and ``soft_reset_wait_states`` of
       ``tb_regs``; ``test_top_seq_soft_reset_wait_states``
     - passes
   * - A commit latched after rows 0 and 1 of a block had left the framer
       split the block between two epochs.
     - medium
     - The commit is latched on the word that brings the block's first
       sample (word 10b − lead).
     - ``commit_positions`` and ``datapath_after_commits`` of ``tb_regs``,
       ``test_top_cd.py``: commits at every word position, datapath exact
     - passes at 16/256; the full-size runs not made on the present RTL
   * - A row term shared by all lanes misses the cross term 16·β·m·r, 56° in
       lane 100 at 25,000 ps/nm.
     - medium
     - Per-lane base and slope, a shared row term only for β·r².
     - ``test_coef.py``: every bin against the formula at both sizes,
       ±25,000 ps/nm and δ ≠ 0
     - passes at both sizes
   * - The LLR port was twice as wide as the chain's output.
     - medium
     - P symbols per word, P/2 per polarization, in the order of Interface,
       LLR word.
     - every LLR word of ``test_top_llr`` and ``test_top_16qam`` against the
       model, symbol order included
     - passes at 16/256
   * - Rows of two blocks complete in the same word, so rows cannot leave as
       soon as complete, and at the reduced size a row is exactly two words.
     - medium
     - One row per tick in order from a window of the last words; the framer
       is tested where N/P is not an integer.
     - ``test_framer.py`` at 16/256, 20/256 and 160/2048 with gaps; the
       framing proof
     - passes; the proof is unbounded (PDR) at P/N = 8/128 and 10/128 and
       connects the framer directly to the deframer
   * - The reduced size is several hundred thousand cells, which the flow
       cannot route whole on one machine.
     - high
     - ``make pnr`` lays out each unit at 16/256 from one config and SDC;
       ``make synth`` runs the full size unit by unit.
     - ``make synth``, ``make pnr``
     - every row of Synthesis and timing meets 2.5 ns, least slack +218.7 ps
       in ``dsc_fe_dc``; ``make pnr`` has a complete run of 26 of its 39 rows
       on their present RTL, all clean, and the other 13 have none
   * - With fine phases centred per group the fine stage of the phase search
       costs more than the MIMO datapath.
     - medium
     - The fine stage is bounded to the group and one neighbour each side,
       sharing metrics among groups with the same coarse winner.
     - area of ``dsc_cpr_bps`` in ``make synth``; the penalty of the carrier
       path in ``make width-study``
     - 1.05 mm² at full size, below the MIMO's 1.39 mm²; the carrier
       penalty of the width study was not measured again with the present
       trims
   * - A bounded progress proof of the sequencer is impossible with timeouts
       of hundreds of blocks and unbounded ADC gaps.
     - medium
     - Timeouts are parameters set to a few blocks in the formal build, with
       a bounded-gap assumption.
     - ``make formal`` on the sequencer
     - proved unbounded (PDR) at ``TIMEOUT_MAX`` = 3 and two idle cycles
   * - The sweep time was added up wrongly (70 candidates at 2,000 cycles is
       140,000).
     - low
     - Corrected in the plan.
     - the sweep on the model at full size (``sweep_time.py``, ``make
       targets-acq`` with ``--size full``); ``test_top_sweep_full``
     - 49,470 words against a budget of 160,000, measured before the matched
       filter and not since; the full-size RTL sweep has not run
   * - LLR valid and the clock-step command held high between ticks would
       deliver one word or step several times across an ADC gap.
     - high
     - Both valids are high for one cycle per word, from registers qualified
       by the tick; event pulses into the register file likewise.
     - one-cycle checks of ``dsc_demap_chk``, ``dsc_timing_chk`` and
       ``dsc_ctrl_chk``; the port monitor of ``tb_top_llr``; every step of
       ``test_top_seq`` under gaps
     - passes at 16/256
   * - With the commit decided at the framer, a front end deeper than the
       lead has already processed word 10b with the old fields, which only
       the full size shows.
     - high
     - The latch point is decided at the root; the epoch rides with the words
       and each front-end stage loads its fields when word 10b reaches it.
     - ``frontend_commit_word`` of ``tb_regs`` at 160/2048
     - in ``make test-slow`` only; not run on the present RTL
   * - Shadow writes made while a second commit waits leak into it, because
       there is only one committed set.
     - medium
     - ``COMMIT`` captures the shadow set into a pending set, and a further
       ``COMMIT`` while it is occupied completes with PSLVERR.
     - ``commit_pending_and_refused`` of ``tb_regs``: the datapath gets
       exactly A then B
     - passes

Matched filter in the frequency domain
--------------------------------------

The review of the move worked cases through the whole chain with the numbers.
These cases held: δ one bin off costs 0.001 dB or less after adaptation, the
overlap error at 25,000 ps/nm falls from −22.5 dB to −35 dB, about 74 of 256
lanes need A, and the tone and CD cost weighting widens the fine-pass lobe
about 1.33 times, which leaves the step sizes on the safe side.

.. list-table::
   :header-rows: 1
   :widths: 26 7 25 24 18

   * - Failing case
     - Severity
     - Fix
     - Test or run
     - Result
   * - A 15-tap T/2 equalizer cannot realize the root-raised-cosine receive
       filter of a 0.1 roll-off, so QPSK over pure AWGN through the chain lay
       1.18 to 1.44 times above theory.
     - high
     - The coefficient row carries the root-raised-cosine magnitude centred
       on δ from a constant table (CD compensation, Receive matched filter),
       and the equalizer starts from a centre spike.
     - ``test_coef.py``; ``test_ber_chain.py`` at 9, 10 and 11 dB on seeds 1
       to 3
     - ``test_coef.py`` passes; theory inside the interval at 4 of 9 points,
       1.06 to 1.31 times theory (expected failures)
   * - The nine-group phase search slipped twice in 10,004,480 16QAM symbols
       through the chain at 1 dB above threshold, on noise events of the
       search.
     - high
     - The window is 2·HB + 1 groups from one parameter, 13 groups.
     - ``make targets-slips-chain``; ``test_cpr_bps.py``,
       ``test_cpr_model.py``
     - the carrier benches pass with two slip-count cases as expected
       failures; 0 slips in 10,004,480 symbols in each format through the
       chain at full size
   * - The power centroid taken after the multiply sees A² centred on the
       present δ, so from δ = 0 at +3 GHz it reads 48 bins instead of 96 at
       full size, and the tone range, the filter and the NCO preload sit
       1.5 GHz off.
     - high
     - The centroid is taken from the forward-transform rows before the
       multiply, over the power above a floor of one eighth of the mean of
       the block two back, so the noise outside the band no longer pulls it
       towards zero, and the reset windows grow to 256 and 64 blocks
       (Spectral tone, Centroid and offset estimate).
     - ``test_acq_model.py`` from δ = 0 at ±3 GHz at both sizes, within one
       bin; ``tb_tone`` with differing forward and multiplied rows;
       ``test_tone.py`` scatter over many windows; the full-size penalty at
       +3 GHz
     - ``tb_tone`` and the scatter tests pass; 8 of 8 model cases within one
       bin; the penalty at +3 GHz not measured
   * - A is 0 over about 45 % of the band at each T/2 filter, so five
       eigenvalues of the input correlation fall to the rounding floor and
       update rounding lets those tap directions wander (about 1,100 LSB rms
       over 10⁷ words) into saturation and wrong DGD and PDL readings.
     - medium
     - Every update leaks each tap towards zero by ``EQ_STEP.LEAK``
       (reset 16).
     - ``test_adapt_drift.py`` (``make leak-study``); ``leak_shifts`` of
       ``tb_adapt``
     - passes; out-of-band norm 149 at the reset shift against 944 without
       the leak after 2^17 words, for 0.003 dB of output SNR
   * - A 20-bit tap bank, a width-study trim within the adaptation's share
       on its own, widens the leak's dead band sixteen-fold, and the
       undriven taps then stay at a norm of 353 at the reset shift.
     - medium
     - The bank keeps 24 bits, and the error and gradient keep their widths
       (Width study, Trims).
     - ``test_leak_bounds_undriven_taps`` of ``test_adapt_drift.py``
       (``make test-slow``)
     - passes with the 24-bit bank
   * - The gate-level runs from unknown state found the row, tag, first and
       epoch registers beside the valids of the transforms, the coefficient
       answer, the H multiply, the tone, the frequency recovery and the
       carrier recovery unreset, so their outputs were unknown for up to 63
       cycles after reset.
     - medium
     - Every such register is reset.
     - ``make gate-units``
     - every such unit or control cone passes
