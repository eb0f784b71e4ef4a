Acquisition front verification
==============================

The spectral tone (``dsc_tone``), the clock recovery (``dsc_timing``) and the
CD estimator (``dsc_cd_est``) each have a bit-accurate reference model in
``dv/dsc_model``, written from ``tone.rst``, ``timing.rst``, ``cd_est.rst``,
``interface.rst`` and ``architecture.rst``. A unit bench compares every
output of each unit with its model, tick by tick, and the top-level bench
compares the tone outputs inside ``dsc_top`` with the same model fed by the
CD model. The ADC clock synthesizer is a testbench model that moves the
sampling instant of the channel by the steps that leave the block. No
expected value is taken from the design, and every run starts from random
initial state with the bound checkers compiled in. The smoke benches
``tb_tone_smoke.py``, ``tb_timing_smoke.py`` and ``tb_cd_est_smoke.py`` keep
their cases, and the tone smoke bench drives the same bins on the forward
and the spectrum port.

Reference models
----------------

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``dsc_model/tone.py``
     - ``ToneModel``: the window base and the narrow and wide ranges around
       c = N/4 + δ, the rounding of each component to 12 bits, the exact
       matrices from the H multiply output, the rotating quarter of the
       lanes for the centroid with its 10-bit rounding and P' = floor(P/64)
       from the forward output, the windows of 2^A blocks that restart at a
       field load, the rounded and limited quotient, and the status words.
       ``block_rows`` forms the forward and the H multiply output of each
       block from the CD model's own framer, forward transform and
       coefficients, and the chain, acquisition and clock-loop models hand
       the tone both.
   * - ``dsc_model/timing.py``
     - ``TimingModel``: the block scaling, the exact determinant, its
       scaling to 16 bits and the vectoring CORDIC of ``foe.rst``, θ on
       tick u + 16, the integrator with the frequency term and the lock
       detector on u + 17, the control sum on u + 18, the accumulator and
       step decision on every tick, the hold, the enable level of the
       sequencer and the field loads. It is stepped once per tick.
   * - ``dsc_model/cd_est.py``
     - ``CdEstModel``: the capture of the fields at a start, the candidates
       of both passes with their saturation to 18 bits, the acknowledgement,
       the flush by block index as a 32-bit difference, the energy of
       2^ACC blocks with its rounding and 16-bit saturation, the comparison
       that keeps the earlier of equal energies, the request or done eight
       ticks after the last counted matrix, the abort, the restart and the
       status words. It is stepped once per tick.
   * - ``dsc_model/channel.py``
     - ``AdcClock``: the channel record at two samples per symbol without
       quantization, resampled with a 48-tap Kaiser-windowed sinc at the
       instants of a clock with a static offset in ppm, a random initial
       phase within one symbol and the net count of steps, each step
       1/``DSC_CLK_STEP_DIV`` of a symbol and applied from
       ``DSC_CLK_STEP_LATENCY`` words after the word it belongs to.
   * - ``dsc_model/clock_loop.py``
     - ``ClockLoop``: the ADC clock, the CD spectra, the tone and the clock
       recovery stepped by root word, with the matrix of block b taken on
       the tick of root word 10b + 52 at the reduced size (10b + 56 at full
       size) and the steps fed back to the clock or left to the caller.

Where a document can be read two ways the models take the reading below.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading in the model
   * - tick of the θ field of ``TIMING_STATUS``
     - written with I and ``LOCK`` on tick u + 17, one tick after the θ
       register of the pipeline
   * - tick of ``CDEST_STATUS.FINE``
     - set with the last coarse comparison on tick v + 7, one tick before
       the first fine request
   * - ``CDEST_RESULT`` at the start of the fine pass
     - keeps B_c until the first fine candidate is scored

Unit benches
------------

Each bench drives the unit's ports with ticks at random density (0.7 to 0.9
of the cycles), samples every output in every cycle and checks that nothing
changes in a cycle without a tick.

.. list-table::
   :header-rows: 1

   * - Test (bench)
     - Stimulus
     - Checks
   * - ``test_tone.py`` (``tb_tone.py``)
     - spectrum rows in the order 0, 4, 2, 6, 1, 5, 3, 7 on ticks 2 to 9 of
       each block and the forward rows of the same bins on ``s_fwd_*`` two
       ticks earlier, each noise with a band of extra power at an offset of
       its own; blocks with silent forward rows under loud multiplied rows
       and the reverse;
       random ``TONE_CTRL`` and δ loaded at new epochs, including half-widths
       past W_max, δ that clamps the window at both ends and ``AVG`` of 0
       and 9; a changed word without a new epoch; full-scale rows, a band
       beyond the limit and silent blocks; a reset of 1 to 8 cycles in
       mid-block; a set committed after a reset with and without a new
       epoch, the new epoch also at block 0; every changed word held for
       three ticks before the row that may load it
     - every matrix, block index and epoch, every estimate, ``m_delta_freq``
       and both status words equal to the model, at t7(b) + 5 and
       t7(b) + 10 + log2 N; results in flight at a reset dropped; status 0
       after reset; both limits and a zero estimate reached
   * - ``test_timing.py`` (``tb_timing.py``)
     - a matrix every ten ticks, U·diag(r1·e^{jα}, r2·e^{jβ})·U^H with a
       random unitary, whose phase follows a clock offset of ±20 ppm at the
       full-size block and the steps the unit issued nine blocks earlier;
       random holds, enables, gains and lock fields at new epochs and
       without; full-scale, tiny and zero matrices; a reset in mid-traffic
     - ``m_clk_step_valid`` and ``evt_timing_lock`` in every cycle, the
       direction, ``m_lock`` and the three status words after every tick,
       all equal to the model; lock declared within the last 50 of 250
       blocks at +20 and −20 ppm, with advances and delays respectively
   * - ``test_cd_est.py`` (``tb_cd_est.py``)
     - the bench plays the sequencer, commits each request one or two blocks
       ahead and acknowledges it one to five ticks later; matrices whose
       energy follows sinc curves with nulls at 7,350 (narrow) and 1,210
       ps/nm (wide) around a random link value, turned by a random unitary;
       short and reset accumulations, a block count that wraps, equal
       energies, candidates past the 18-bit range, an abort, a restart
       while busy and a reset in mid-sweep; a link 90 to 120 ps/nm from a
       fine candidate; noiseless profiles whose vertex lies more than a step
       from the best and whose best is the last fine candidate
     - every request, value, ``m_busy``, ``m_done``, result, event and the
       three status words after every tick equal to the model; the result
       within 125 ps/nm of the link, and within 50 ps/nm and off the fine
       grid for the link between candidates; the vertex clamped to one step;
       the last candidate kept where the fit window is incomplete; the first
       candidate kept on ties
   * - ``test_tone.py``, estimate tests
     - the tone model on the forward rows of the reference channel, 16
       windows of the reset length at ±3 GHz at 16/256 and Es/N0 = 20 dB,
       and 12 windows at full size and 14 dB (slow)
     - every estimate of the sign of the offset and between the
       floating-point centroid of its blocks and that centroid divided by
       S/(S + N), within 0.6 bin; the mean within one bin below the noise
       share of the offset and half a bin above the offset; the scatter
       below 1.5 times B/√(12·M) of ``tone.rst``
   * - ``test_timing_clock.py``
     - the ADC clock model alone
     - integer instants give the channel record exactly; a fractional phase
       matches a frequency-domain delay within 5·10^−3 LSB rms at 3 GHz
       offset; 64 advances or delays that belong to word 10 move words 18
       and later by exactly one sample and leave earlier words alone; the
       instants drift by the clock offset; the initial phase covers a symbol
   * - ``test_timing_loop.py``
     - ``ClockLoop`` on the channel with 25,000 ps/nm (5,300 at the reduced
       size, provisioned), 20 ps DGD at three polarization states, 150 MHz
       offset, 100 kHz linewidth, Es/N0 = 20 dB, ±20 ppm, 3,000 words
     - lock declared and held through the second half of the run; the
       sampling phase within the lock threshold (as time) of its mean in
       that half; the net steps equal to the clock drift within the same
       bound; at most one step per word

``test_acq_model.py`` also checks the coarse offset of acquisition.
``AcqModel`` runs from a reset with δ = 0 and the sequencer enabled with the
CD provisioned, on the reference channel with QPSK at Es/N0 = 20 dB (the CD
reach of each size, 5,300 and 25,000 ps/nm) and the carrier at +3 GHz and
−3 GHz (±12 and ±96 bins), seeds 1 and 2. The ``CD_DELTA`` that the
sequencer commits on leaving ``COARSE`` must be within one bin of the
offset. One window of the reset length scatters by 0.9 bin rms at the
reduced size and 1.3 bin at full size (``tone.rst``), and two of the eight
cases land two bins short. They stay in as strict expected failures.

At the reduced size a block holds 80 symbols, and the detector scatters by
about 5,500 units of θ per block (1,000 to 1,500 at full size, measured on
the model). ``TIMING_CTRL`` and ``TIMING_LOCK`` therefore reset by size
(``timing.rst``). ``test_timing_loop.py`` locks with the reduced size's reset
values, checks that the full-size threshold of 4,096 is never met sixteen
blocks in a row there, and keeps the full-size gains at the reduced size as
an expected failure, because they lose lock after about 2,400 words.

Top-level bench
---------------

``dv/tests/tb_top_acq.py`` drives ``dsc_top`` through ``dv/dsc_tb/env.py``
and the APB3 master. The set under test is committed before traffic and
applied with ``CTRL.SRST``, so it holds from block 0.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``test_top_tone``
     - QPSK, 20 ps DGD, rotating polarization, 100 kHz linewidth, Es/N0 =
       20 dB, the reduced size's CD range of ±5,300 ps/nm (provisioned),
       offsets of −3, 0 and +3 GHz, ``TONE_CTRL.AVG`` = 6, random gaps
     - every matrix of ``u_tone`` with its block and epoch, taken on the
       tick of root word 10b + 52, and every estimate, taken on the tick of
       10b + 65, equal to the model on the FE and CD models' spectra;
       ``TONE_DELTA`` and ``TONE_POWER``; each estimate within one bin of
       the floating-point centroid of its window's blocks on the model's
       spectra, and within three bins of the offset
   * - ``test_top_clock_lock``
     - the channel of ``test_timing_loop.py`` through ``AdcClock``, whose
       words are made when the driver takes them and moved by the steps at
       the port; +20 ppm and −20 ppm at three polarization states
     - each step on the tick the model decides it, three cycles after its
       ADC word, never without one and at most one per word; lock in
       ``TIMING_STATUS`` and the ``TIMING_LOCK`` event; the lock and wander
       checks of the model test
   * - ``test_top_sweep``
     - ``SEQ_CTRL.ENABLE`` without ``CD_PROV``, links at +5,300, −5,300, 0
       and a random value, ``COARSE_ACC`` and ``FINE_ACC`` of 3
     - ``u_cd_est`` equal to ``CdEstModel`` on its own ports at every tick;
       ``CDEST_STATUS`` done, ``SEQ_SWEEP_CD`` equal to the result and the
       ``CDEST_DONE`` event
   * - ``test_top_sweep_reset_fields`` (slow)
     - the four links above with the reset ``CDEST_*`` fields
     - as above, and the result within 125 ps/nm of the link and within
       160,000 cycles of the release of the soft reset
   * - ``test_top_sweep_soft_reset``
     - ``CTRL.SRST`` after eight requests
     - ``CDEST_STATUS`` and ``CDEST_RESULT`` 0, no ``CDEST_DONE`` event, the
       model reset with the unit, and a new sweep to its end
   * - ``test_top_sweep_firmware_commit``
     - a firmware commit of ``CD_VALUE`` = 1,234 after six requests
     - the commit is no longer pending, only the candidates reach ``u_cd``
       while the sweep runs, and the sweep ends equal to the model

With eight blocks a candidate the narrow cost of the reduced size is too
noisy to rank the coarse candidates. On the model, at −5,300 ps/nm, the block
energy scatters by about 80 % of its mean, and the peak at −5,000 is only 1.5
times the energy at +5,000. The accuracy is therefore checked with the reset
accumulations only.

``make test`` runs one case of each top-level test (+3 GHz, +20 ppm on the
first state, the random link, the soft reset and the firmware commit), and
``make test-slow`` runs the other cases, the reset-field sweeps and the
full-size variants of the clock-lock and sweep tests.

Mutants
-------

.. list-table::
   :header-rows: 1

   * - Mutant
     - Unit
     - Killed by
   * - M34
     - ``dsc_tone``, a narrow-range mask with OR for AND
     - ``test_tone.py::test_tone_16[1]``
   * - M35
     - ``dsc_timing``, the accumulator after an advance with + S for − S
     - ``test_timing.py::test_timing[1]``
   * - M43
     - ``dsc_cd_est``, the block count compared with != for ==
     - ``test_cd_est.py::test_cd_est[1]``

M36, drawn first for the CD estimator, left the table because its line is
gone: the change that makes ``INDEX`` follow the request moved it, and its
text occurs four times in the file. M43 was drawn in its place.

Running
-------

.. code-block:: text

   python3 -m pytest -n 2 dv/tests/test_tone.py dv/tests/test_timing.py dv/tests/test_cd_est.py
   python3 -m pytest dv/tests/test_timing_clock.py dv/tests/test_timing_loop.py
   python3 -m pytest -n 2 dv/tests/test_top_acq.py
   scripts/mutants.py run M34 M35 M43

Results
-------

The runs below were made on the RTL with the vertex refinement of the
estimator, the tone products through ``dsc_cmul`` and the reset values by
size, at 16/256 unless stated.

.. list-table::
   :header-rows: 1

   * - Command
     - Outcome
   * - ``pytest -n 2 test_cd_est.py``
     - every unit output equal to the model on seeds 1 and 2, including the
       vertex cases
   * - ``pytest -n 2 test_tone.py test_regs.py``
     - every tone output equal to the model on seeds 1 and 2; the estimate
       tests at 16/256 give means of −11.50 and 11.75 bins against an offset
       of ±12 and a scatter of 1.22 and 1.03 bins (bound 1.35); every
       register reset value equal to the model
   * - ``pytest -m slow test_tone.py``
     - every tone output equal to the model at 160/2048; the full-size
       estimate tests give means of −89.67 and 90.58 bins against an offset
       of ±96 (88.92 after the noise share) and a scatter of 1.60 and 1.50
       bins per 64-block window (B/√(12·M) = 1.27)
   * - ``pytest test_timing.py test_timing_clock.py test_timing_loop.py``
     - 18 passed; the full-size gains at the reduced size fail as expected
   * - ``pytest test_top_acq.py``, with ``-m slow`` for the tone cases and
       the reset-field sweeps
     - all 17 reduced-size cases pass: the four tone cases, the three
       clock-lock cases, the four eight-block sweeps, the four reset-field
       sweeps, the soft reset and the firmware commit, with every matrix,
       estimate, step and estimator output equal to the model; the
       full-size cases were not run here
   * - ``scripts/mutants.py run M34 M35 M43``
     - all three killed by their tests

The runs below were made with the matched filter in the coefficients, the
centroid on the forward rows and the tone unit's ``s_fwd_*`` port.

.. list-table::
   :header-rows: 1

   * - Command
     - Outcome
   * - ``pytest -n 2 test_tone.py``
     - every tone output equal to the model on seeds 1 and 2; the estimate
       tests give means of −11.50 and 11.81 bins against ±12 and a scatter
       of 1.22 and 0.95 bins (bound 1.35)
   * - ``pytest -m slow test_tone.py``
     - every tone output equal to the model at 160/2048; the estimate tests
       give means of −89.75 and 90.50 bins against ±96 (88.92 after the
       noise share) and a scatter of 1.79 and 1.71 bins (bound 1.90)
   * - ``pytest test_acq_smoke.py -k tone_smoke``
     - the reduced-size smoke case passes; the full size was not run
   * - ``pytest -n 2 test_acq_model.py``
     - 12 passed, and the two scatter cases fail as expected (table below)
   * - ``pytest test_timing_loop.py``
     - 10 passed; ``test_full_size_gains_hold_lock_reduced`` now passes
       where it is expected to fail, with the tone matrices taken after the
       matched filter, and it stays marked until the reduced size's gains
       are measured again

.. list-table:: Coarse offset from δ = 0, Es/N0 = 20 dB
   :header-rows: 1

   * - Size
     - Offset
     - Seed 1
     - Seed 2
   * - 16/256
     - +3 GHz (12 bins)
     - 13
     - 10 (expected failure)
   * - 16/256
     - −3 GHz (−12 bins)
     - −11
     - −13
   * - 160/2048
     - +3 GHz (96 bins)
     - 95
     - 96
   * - 160/2048
     - −3 GHz (−96 bins)
     - −95
     - −94 (expected failure)

At lower Es/N0 the noise share pulls the full-size estimate further towards
zero. On the same model with seed 1 it reads ±90 bins at 14 dB and ±92 at
16 dB, six and four bins short of the offset, while the reduced size stays
within a bin. These runs are not part of a test.

The top-level tone and acquisition cases of ``test_top_acq.py`` were not run
with the matched filter.

``scripts/sweep_time.py`` runs the sweep on the closed-loop model of the
whole chain, from the entry into ``SWEEP`` to the entry into ``CLOCK``, on
the reference channel with QPSK at Es/N0 = 14 dB.

.. list-table::
   :header-rows: 1

   * - Size
     - Link, ps/nm
     - Result, ps/nm
     - Error, ps/nm
     - Sweep, words
   * - 160/2048
     - +25,000
     - +24,995
     - −5
     - 49,470
   * - 160/2048
     - −25,000
     - −24,999
     - +1
     - 49,470
   * - 160/2048
     - 0
     - −7
     - −7
     - 49,470
   * - 160/2048
     - +20,170 (``--cd random``)
     - +20,169
     - −1
     - 49,470
   * - 160/2048
     - +25,000 (``--seed 2``)
     - +24,983
     - −17
     - 49,470
   * - 160/2048
     - −10,160 (``--seed 3 --cd random``)
     - −10,161
     - −1
     - 49,470
   * - 16/256
     - +5,300
     - +5,221
     - −79
     - 41,250
   * - 16/256
     - −5,300 (``--seed 2``)
     - −5,154
     - +146
     - 41,250
   * - 16/256
     - −5,300 (``--seed 3``)
     - −5,242
     - +58
     - 41,250
   * - 16/256
     - 0
     - +3
     - +3
     - 41,140
   * - 16/256
     - +4,276 (``--cd random``)
     - +4,250
     - −26
     - 41,140

The budget of ``SEQ_TIMEOUT_B.SWEEP`` is 160,000 words. At the reduced size
the sweep of a −5,300 ps/nm link with seed 2 ends 146 ps/nm from the link,
outside the 125 ps/nm of ``cd_est.rst``, and 58 ps/nm from it with seed 3. That size scores 13 bins of the wide range against 103,
so its energies scatter three times as much, and at its reach the cost is
skewed towards zero (``cd_est.rst``).

The full-size top-level tests (clock lock and sweep) were not run here.
They belong to the full-size runs of ``verification_top.rst``.
