Design review
=============

The plan was reviewed before design work by working concrete cases through it.
Each row gives the failing case, its severity, the fix, and the test or run
that covers it. Tests named ``tb_regs`` run from ``test_regs.py``: on
``dsc_ctrl`` (``test_regs_ctrl``) and on ``dsc_top`` (``test_regs_top``) at
16/256 in ``make test``, and on ``dsc_top`` at 160/2048
(``test_regs_top_full``) in ``make test-slow``.

The status column names the target that runs each test and what is known of
its result on the present tree. A test is said to pass only where it was run
on this tree and passed; a row marked not re-run names the last result
known, from before the matched filter moved into the CD coefficients.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 22 10

   * - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - The reference writes H_CD in the physics sign convention. Multiplied in
       numpy.fft's convention it adds the fibre's dispersion, so a +25,000
       ps/nm link provisioned as +25,000 ends at 50,000 and never locks.
     - high
     - The convention is stated once in ``cd.rst``. The receiver multiplies by
       exp(−jπDLλ²f²/c), and the channel generator and both models follow.
     - ``test_top_channel.py::test_cd_sign``: provisioned +D cancels a fibre
       of +D and −D doubles it
     - not re-run, at 16/256 (``make test``) or 160/2048 (``make
       test-slow``)
   * - At 25,000 ps/nm and 3 GHz offset the clock tone leaves a fixed bin
       range and the CD response shifts by about 38 samples, so clock lock
       and the sweep fail before the FOE runs.
     - high
     - A coarse offset δ re-centres H_CD at f − δ (``CD_DELTA``), shifts the
       tone bins and preloads the NCO.
     - coefficient test with δ ≠ 0 (``test_coef.py``); acquisition from reset
       at +3 GHz (``test_top_seq_acquisition[qpsk:provisioned:3e9-1]``, and
       −3 GHz in ``make test-slow``); ``frequency_offset_edge`` of
       ``test_top_llr``; cover points ``c_offset_edge_positive`` and
       ``c_offset_edge_negative``
     - ``test_coef_reduced[1]`` and ``test_coef_full`` pass; the top-level
       cases of ``make test`` and the −3 GHz case of ``make test-slow`` not
       re-run. The coarse offset is not shown to be within one bin at the full
       size (known issue, ``test_top_tone_full`` expected failures at
       ±3 GHz)
   * - History (overlap, transform delay lines, FIR history, previous symbols)
       fed stale or unknown values into loop state after reset.
     - high
     - History counts as zero until refilled after reset, and all loop state
       is reset.
     - ``test_top_cd.py``, ``tb_regs`` (``resets_in_mid_traffic``) and the
       reset cases of ``test_top_llr`` and ``test_top_16qam`` from random
       initial state with each reset in mid-traffic, exact against the
       model; cover points ``c_hard_reset_in_traffic`` and
       ``c_soft_reset_in_traffic``; gate-level reset from unknown state in
       Icarus (``make gate-reset``)
     - ``resets_in_mid_traffic`` passes on ``dsc_ctrl``
       (``test_regs_ctrl[1]``); the ``dsc_top`` cases run in ``make test``.
       At gate level nine units and submodules leave reset with every
       control output known (``make gate-units``, Layout and gate level,
       Gate level); the sideband registers of ``dsc_frontend``, ``dsc_mimo``
       and ``dsc_cd_deframer`` that failed there are now reset and not run
       again, and ``dsc_top`` has no netlist within 12 GB (known issue)
   * - A soft reset with a commit in flight left the tracker waiting for a
       block that no longer existed and units split between two
       configurations.
     - high
     - The soft reset clears the tracker, copies a pending commit into the
       committed set, and every unit loads the committed set as epoch 0 on
       release.
     - ``tb_regs`` (``soft_reset_commit_in_flight``): soft reset during a
       commit, then a commit in the first cycle after release; cover point
       ``c_commit_meets_soft_reset``
     - passes on ``dsc_ctrl`` (``test_regs_ctrl[1]``); ``test_regs_top``
       and the cover point not re-run
   * - Units loaded from live shadow registers up to several blocks after the
       commit, so a later shadow write leaked into downstream units, and a
       firmware commit during the sweep replaced the candidate CD.
     - medium
     - Shadow, pending and committed sets; the committed set is frozen until
       the last unit has loaded it. The sequencer's fields are committed
       from its own registers, and firmware values of owned bits are
       deferred until the sequencer gives them up.
     - ``tb_regs`` (``shadow_write_after_commit``) under traffic;
       ``tb_regs`` (``owned_fields``) on ``dsc_ctrl``;
       ``test_top_seq_firmware_commit``; cover points
       ``c_shadow_write_meets_commit`` and ``c_shadow_write_at_latch``
     - ``shadow_write_after_commit`` and ``owned_fields`` pass on
       ``dsc_ctrl`` (``test_regs_ctrl[1]``); ``test_regs_top``,
       ``test_top_seq_firmware_commit`` and the cover points not re-run
   * - Tap preload, snapshot, counter and commit accesses were accepted while
       their logic was held in soft reset.
     - medium
     - Such accesses complete with PSLVERR during the soft reset; shadow
       registers stay writable.
     - ``tb_regs`` (``soft_reset_access_rules``): every datapath-backed access
       during the soft reset and in the first cycle after it
     - passes on ``dsc_ctrl`` (``test_regs_ctrl[1]``); ``test_regs_top``
       not re-run
   * - A commit latched after rows 0 and 1 of a block had left the framer
       split the block between two epochs.
     - medium
     - The commit is latched on the word that brings the block's first
       sample (word 10b − lead).
     - ``tb_regs`` (``commit_positions``, ``datapath_after_commits``) and
       ``test_top_cd.py``: commits at every word position of a hop at both
       sizes, datapath words exact against the model
     - ``commit_positions`` passes on ``dsc_ctrl`` (``test_regs_ctrl[1]``);
       the ``dsc_top`` cases not re-run at either size
   * - A row term shared by all lanes misses the cross term 16·β·m·r, which
       is 56° in lane 100 at 25,000 ps/nm.
     - medium
     - Per-lane base and slope, and a shared row term only for β·r².
     - ``test_coef.py``: every bin against the formula at both sizes, ±25,000
       ps/nm and δ ≠ 0
     - ``test_coef_reduced[1]`` (``make test``) and ``test_coef_full``
       (``make test-slow``) pass
   * - The LLR port was twice as wide as the chain's output.
     - medium
     - P symbols per word, P/2 per polarization, order fixed in
       ``interface.rst``.
     - every LLR word of ``test_top_llr`` and ``test_top_16qam``, symbol
       order included, against the model
     - not re-run (``make test``)
   * - Rows of two blocks complete in the same word, so rows cannot leave as
       soon as complete; at the reduced size a row is exactly two words.
     - medium
     - One row per tick in order, each cut from a window of the last few
       words, which holds every row that waits. The framer is tested at a
       size where N/P is not an integer.
     - ``test_framer.py`` at 16/256 and 20/256 (``make test``) and 160/2048
       (``make test-slow``) with valid gaps; formal proof at a small size
     - ``test_framer`` passes on seed 1 at 16/256, 20/256 and 160/2048, and
       ``make formal`` proves the framing unbounded (PDR) at P/N = 8/128 and
       10/128. The proof connects the framer directly to the deframer
       (known weakness).
   * - The reduced size is several million cells (Layout and gate level), which
       the flow cannot route whole on this machine.
     - high
     - ``make pnr`` lays out each unit at the reduced size; ``make synth``
       runs the full size unit by unit.
     - ``make synth``, ``make pnr``
     - Every unit of ``syn/units.tsv`` has a row in Synthesis and timing
       that meets 2.5 ns, the least slack +169.1 ps in ``dsc_adapt``, from
       one whole run and the changed rows run again. ``make pnr`` has a
       complete run of 17 of its 39 rows on their present RTL, all passing,
       and the other 22 rows have none (known issue)
   * - With fine BPS phases centred per group, the fine stage costs more than
       the MIMO datapath.
     - medium
     - The fine stage is bounded to the group and one neighbour each side.
     - area of the phase search in ``make synth`` (``doc/synthesis.rst``),
       penalty of the carrier recovery and of the trial entries in ``make
       width-study``
     - measured, not re-run: 1.07 mm² scaled to full size
       (``synthesis.rst``), 0.12 dB of a 0.15 dB share (``width_study.rst``)
   * - A bounded proof of sequencer progress is impossible with timeouts of
       hundreds of blocks and unbounded ADC gaps.
     - medium
     - Timeouts are parameters set to a few blocks in the formal build, with
       a bounded-gap assumption.
     - ``make formal`` on the sequencer
     - passes (``make formal``, unbounded, at three blocks and two idle
       cycles)
   * - The sweep time was added up wrongly (70 candidates at 2,000 cycles is
       140,000).
     - low
     - Corrected in the plan.
     - sweep time at full size on the model (``scripts/sweep_time.py --size
       full``, ``scripts/targets_acq.py --size full``); the full-size RTL
       sweep (``test_top_sweep_full``)
     - model, not re-run: 49,470 cycles against a budget of 160,000
       (``verification_acq.rst``); the full-size RTL sweep has never run
       (known issue)
   * - LLR valid and the clock-step command held high between ticks would
       deliver one word or step several times across an ADC gap.
     - high
     - ``m_llr_valid`` and ``m_clk_step_valid`` are asserted for one cycle per
       word, from free-clock registers qualified by the tick; event pulses
       into the register file are treated the same way.
     - one-cycle valid checks of ``rtl/sva/dsc_demap_chk.sv`` and
       ``rtl/sva/dsc_timing_chk.sv`` and the event checks of
       ``rtl/sva/dsc_ctrl_chk.sv`` in every top-level test; every clock step
       of ``test_top_seq`` under random gaps against the model
     - not re-run (``make test``)
   * - With the commit decided at the framer, a front end of more than lead
       stages has already processed word 10b with the old fields, which only
       the full size shows.
     - high
     - The latch point is decided at the root, before the front end. The
       epoch rides with the words and each front-end stage loads its fields
       when word 10b reaches it.
     - ``tb_regs`` (``frontend_commit_word``) at 160/2048 against the model
     - in ``make test-slow`` only (``test_regs_top_full``); no run on the
       present RTL is recorded (known issue)
   * - Firmware shadow writes made while a second commit waits leak into
       that commit, because there is only one committed set.
     - medium
     - A ``COMMIT`` write captures the shadow set into a pending set; a
       further ``COMMIT`` while it is occupied completes with PSLVERR.
     - ``tb_regs`` (``commit_pending_and_refused``): commits A, B and a
       partly written C, datapath exactly A then B
     - passes on ``dsc_ctrl`` (``test_regs_ctrl[1]``); ``test_regs_top``
       not re-run

Matched filter in the frequency domain
--------------------------------------

Two checks of the specification missed for reasons of structure, so the
receive matched filter moved from the equalizer's start taps into the H_CD
coefficients and the phase-search window grew. The change was reviewed by
working cases through the whole chain with the numbers. The cases that held:
δ one bin off costs 0.001 dB or less after adaptation, the overlap error at
25,000 ps/nm falls from −22.5 dB to −35 dB, and the tone and CD cost weighting
widens the fine-pass lobe about 1.33 times, which leaves the step sizes on the
safe side.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 22 10

   * - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - A 15-tap T/2 equalizer cannot realize the root-raised-cosine receive
       filter of a 0.1 roll-off, so QPSK over pure AWGN through the whole
       chain lay 1.18 to 1.44 times above theory.
     - high
     - The coefficient row carries the root-raised-cosine magnitude centred on
       δ, from a constant table in the lanes that the roll-off band can reach
       (``cd.rst``, Receive matched filter), and the equalizer starts from a
       centre spike.
     - ``test_coef.py`` (every bin against the formula at both sizes, the lane
       rule beyond the δ range); ``test_ber_chain.py`` (9, 10 and 11 dB on
       seeds 1 to 3)
     - ``test_coef.py`` passes at both sizes (model tests, and ``tb_coef`` on
       seeds 1 and 2 at 16/256); ``test_ber_chain.py``: theory inside the
       interval at 4 of 9 points, 1.06 to 1.31 times theory (known issue)
   * - The nine-group phase search slips twice in 10,004,480 16QAM symbols
       through the whole chain at 1 dB above threshold, on noise events of
       the search.
     - high
     - The window is 2·HB + 1 groups from one parameter, 13 groups.
     - ``make targets-slips-chain``; ``test_cpr_bps.py``, ``test_cpr_model.py``
     - the carrier benches pass at 13 groups on seeds 1 and 2, with two
       slip-count cases now expected failures; ``make targets-slips-chain``
       not re-run (known issue)
   * - The power centroid taken after the multiply sees A² centred on the
       present δ, so from δ = 0 with the carrier at +3 GHz it reads 48 bins
       instead of 96 at full size, and the tone range, the filter and the NCO
       preload all sit 1.5 GHz off.
     - high
     - The centroid is taken from the forward-transform rows before the
       multiply (``m_fwd_*`` of ``dsc_cd``).
     - ``test_acq_model.py`` (coarse offset from δ = 0 at ±3 GHz at both
       sizes, within one bin); ``tb_tone`` (blocks whose forward and
       multiplied rows differ)
     - ``tb_tone`` passes on seeds 1 and 2; ``test_acq_model.py``: within
       one bin in 6 of 8 cases, two bins off in two (expected failures)
   * - A is 0 over about 45 % of the band that reaches each T/2 filter, so
       five eigenvalues of the input correlation fall to the rounding floor,
       and update rounding lets those tap directions wander (about 1,100 LSB
       rms over 10^7 words) into tap saturation and wrong DGD and PDL readings.
     - medium
     - Every update leaks each tap towards zero by ``EQ_STEP.LEAK`` (reset 16).
     - ``test_adapt_drift.py`` (closed loop of the MIMO and adaptation
       models, out-of-band tap norm bounded with the leak and exceeded
       without it); ``tb_adapt`` (``leak_shifts``)
     - ``leak_shifts`` passes on seeds 1 and 2; ``make leak-study``: norm
       149 at the reset shift against 944 without the leak after 2^17
       words, for 0.003 dB of output SNR

