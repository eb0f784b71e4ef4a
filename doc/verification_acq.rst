Acquisition front verification
==============================

The spectral tone (``dsc_tone``), the clock recovery (``dsc_timing``) and the
CD estimator (``dsc_cd_est``) each have a bit-accurate model in
``dv/dsc_model``, written from Spectral tone, Clock recovery, CD estimator,
Interface and Architecture. A unit bench compares every output of each unit
with its model tick by tick, and top-level benches compare the same units
inside ``dsc_top`` with the models fed by the CD model. The ADC clock
synthesizer is a testbench model that moves the sampling instant by the steps
that leave the block.

Reference models
----------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - File
     - Content
   * - ``dsc_model/tone.py``
     - ``ToneModel``: the narrow and wide ranges around c = N/4 + δ, the
       12-bit rounding, the exact matrices from the H multiply output, the
       centroid from the forward rows with its rotating quarter of the
       lanes, the windows of 2^A blocks, the limited quotient and the status;
       ``block_rows`` forms both row streams from the CD model
   * - ``dsc_model/timing.py``
     - ``TimingModel``: block scaling, the exact determinant, its scaling and
       CORDIC, θ, the integrator with its frequency term, the lock detector,
       the control sum, the step decision, the hold and the field loads
   * - ``dsc_model/cd_est.py``
     - ``CdEstModel``: the fields captured at a start, the candidates of both
       passes saturated to 18 bits, the acknowledgement, the flush by block
       index, the energy of 2^ACC blocks, the comparison that keeps the
       earlier of equal energies, the vertex refinement, the abort and the
       status
   * - ``dsc_model/channel.py``
     - ``AdcClock``: the channel record resampled with a 48-tap
       Kaiser-windowed sinc at the instants of a clock with a static offset
       in ppm, a random initial phase and the net count of steps, each step
       1/``DSC_CLK_STEP_DIV`` of a symbol applied ``DSC_CLK_STEP_LATENCY``
       words after its word
   * - ``dsc_model/clock_loop.py``
     - ``ClockLoop``: the ADC clock, the CD spectra, the tone and the clock
       recovery stepped by root word, the matrix of block b taken on the
       tick of root word 10b + 52 (10b + 56 at full size)

Where a document can be read two ways the models take this reading:

- the θ field of ``TIMING_STATUS`` is written with I and ``LOCK`` one tick
  after the θ register;
- ``CDEST_STATUS.FINE`` is set with the last coarse comparison, one tick
  before the first fine request;
- ``CDEST_RESULT`` keeps the coarse winner until the first fine candidate is
  scored.

Unit tests
----------

Each bench drives the unit's ports with ticks at a density of 0.7 to 0.9,
samples every output in every cycle and checks that nothing changes without a
tick.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test (bench)
     - Stimulus
     - Checks
   * - ``test_tone.py`` (``tb_tone``)
     - spectrum rows in the hardware order and forward rows of the same bins
       two ticks earlier, each with its own band of extra power; silent
       forward rows under loud multiplied rows and the reverse; random
       fields and δ at new epochs, half-widths past the limit, δ that clamps
       the window, ``AVG`` 0 and 9; full-scale and silent blocks; resets in
       mid-block
     - every matrix, block, epoch, estimate, ``m_delta_freq`` and status
       word equal to the model on its tick; results in flight dropped at a
       reset; both limits and a zero estimate reached
   * - ``test_tone.py``, estimate tests
     - the tone model on the forward rows of the reference channel at
       ±3 GHz: 16 windows at 16/256 and 20 dB; 12 windows at full size and
       14 dB (slow)
     - each estimate of the right sign, between the float centroid and that
       centroid scaled by S/(S + N), within 0.6 bin; the scatter below 1.5
       times B/√(12·M) of Spectral tone
   * - ``test_timing.py`` (``tb_timing``)
     - a matrix every ten ticks whose phase follows ±20 ppm and the steps
       issued nine blocks earlier; random holds, enables, gains and lock
       fields; full-scale, tiny and zero matrices; a reset in traffic
     - steps, lock event and status after every tick equal to the model;
       lock within the last 50 of 250 blocks at ±20 ppm
   * - ``test_cd_est.py`` (``tb_cd_est``)
     - the bench plays the sequencer; energies that follow sinc curves with
       nulls at 7,350 and 1,210 ps/nm around a random link; short
       accumulations, a wrapping block count, equal energies, candidates past
       18 bits, an abort, a restart, a reset in mid-sweep, links between fine
       candidates, vertices beyond a step
     - every request, value, status word and event equal to the model; the
       result within 125 ps/nm of the link, within 50 ps/nm between
       candidates; the vertex clamped to one step
   * - ``test_timing_clock.py``
     - the ADC clock model alone
     - integer instants give the record exactly; a fractional phase matches
       a frequency-domain delay within 5·10⁻³ LSB rms; 64 steps move words
       from the stated latency on by exactly one sample
   * - ``test_timing_loop.py``
     - ``ClockLoop`` on the reference impairments (5,300 ps/nm at 16/256),
       three polarization states, 20 dB, ±20 ppm, 3,000 words
     - lock declared and held; sampling phase within the lock threshold; net
       steps equal to the drift; at most one step per word
   * - ``test_acq_model.py``
     - ``AcqModel`` from reset with δ = 0 at ±3 GHz, both sizes, seeds 1 and
       2, QPSK at 20 dB; with the sequencer off every LLR word equals
       ``ChainModel``
     - the ``CD_DELTA`` committed on leaving ``COARSE`` within one bin of
       the offset
   * - ``test_acq_smoke.py`` (``tb_tone_smoke``, ``tb_timing_smoke``,
       ``tb_cd_est_smoke``, ``tb_top_tone``)
     - one bin pair on both tone ports; steps following a fixed phase, lock,
       reset; a sweep to its peak, abort and restart; the tone centroid of
       ``dsc_top`` at +2 and −3 GHz
     - closed-form results of Spectral tone, Clock recovery and CD estimator

``TIMING_CTRL`` and ``TIMING_LOCK`` reset by size, because at 16/256 a block
holds 80 symbols and the detector scatters by about 5,500 units of θ per block
against 1,000 to 1,500 at full size. ``test_timing_loop.py`` checks that the
full-size threshold is never met sixteen blocks in a row at the reduced size.

Top-level tests
---------------

``tb_top_acq`` drives ``dsc_top`` through ``dv/dsc_tb/env.py`` with the set
under test committed before traffic and applied with ``CTRL.SRST``.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Test
     - Stimulus
     - Checks
   * - ``test_top_tone``
     - QPSK, 20 ps DGD, rotating polarization, 100 kHz, 20 dB, ±5,300 ps/nm
       provisioned, offsets of −3, 0 and +3 GHz, random gaps
     - every matrix and estimate of ``u_tone`` equal to the model on the FE
       and CD models' spectra; each estimate within one bin of the float
       centroid of its blocks and within three bins of the offset
   * - ``test_top_clock_lock``
     - the channel of ``test_timing_loop.py`` through ``AdcClock``, moved by
       the steps at the port, ±20 ppm at three polarization states
     - each step on the model's tick, three cycles after its ADC word, at
       most one per word; lock and wander as in the model test
   * - ``test_top_sweep``
     - the sweep at +5,300, −5,300, 0 and a random link with accumulations
       of 3
     - ``u_cd_est`` equal to its model at every tick; ``CDEST_STATUS`` done,
       ``SEQ_SWEEP_CD`` and the ``CDEST_DONE`` event
   * - ``test_top_sweep_reset_fields`` (slow)
     - the four links with the reset estimator fields
     - as above, the result within 125 ps/nm of the link and within 160,000
       cycles
   * - ``test_top_sweep_soft_reset``
     - ``CTRL.SRST`` after eight requests
     - status and result 0, no done event, a new sweep to its end
   * - ``test_top_sweep_firmware_commit``
     - a firmware commit of ``CD_VALUE`` after six requests
     - only the candidates reach ``u_cd`` while the sweep runs

``make test`` runs +3 GHz, +20 ppm on the first state, the random link, the
soft reset and the firmware commit, and ``make test-slow`` runs the rest and the
full-size variants. With eight blocks a candidate the narrow cost of the
reduced size is too noisy to rank the coarse candidates, so accuracy is
checked with the reset accumulations only.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Result
   * - ``test_tone.py``, 16/256
     - every output equal to the model on seeds 1 and 2; estimate means of
       −11.50 and 11.81 bins against ±12, scatter 1.22 and 0.95 bins (bound
       1.35)
   * - ``test_tone.py``, 160/2048 (slow)
     - every output equal to the model; means of −89.75 and 90.50 bins
       against ±96 (88.92 after the noise share), scatter 1.79 and 1.71 bins
       (bound 1.90)
   * - ``test_timing.py``, ``test_timing_clock.py``, ``test_timing_loop.py``
     - pass; ``test_full_size_gains_hold_lock_reduced`` passes where it is
       marked as an expected failure
   * - ``test_cd_est.py``
     - every output equal to the model on seeds 1 and 2
   * - ``test_top_acq.py``, 16/256
     - the five cases of ``make test`` and the four of
       ``test_top_sweep_reset_fields`` pass on the present tree; every
       matrix, estimate, step and estimator output equal to the model in all
       17 reduced-size cases before the matched filter moved into the CD
       coefficients, and the other eight cases of ``make test-slow`` not run
       since

.. list-table:: ``make test`` (``test_acq_model.py``), coarse offset from δ = 0, 20 dB
   :header-rows: 1

   * - Size
     - Offset
     - Seed 1
     - Seed 2
   * - 16/256
     - +12 bins (+3 GHz)
     - 13
     - 10 (expected failure)
   * - 16/256
     - −12 bins
     - −11
     - −13
   * - 160/2048
     - +96 bins
     - 95
     - 96
   * - 160/2048
     - −96 bins
     - −95
     - −94 (expected failure)

At lower Es/N0 the noise share pulls the full-size estimate towards zero: on
the model with seed 1 it reads ±90 bins at 14 dB and ±92 at 16 dB.

The sweep on the closed-loop model (``scripts/sweep_time.py``) runs from the
entry into ``SWEEP`` to the entry into ``CLOCK`` on the reference channel with
QPSK at 14 dB and the reset estimator fields, against the budget of 160,000
words (Acquisition sequencer, Acquisition time). ``make sweep-error`` runs the
reduced size over eleven links across its reach with seeds 1 to 8 and fails
while a result lies beyond 125 ps/nm of its link.

.. list-table:: Sweep on the chain model
   :header-rows: 1

   * - Size
     - Link (ps/nm)
     - Error (ps/nm)
     - Sweep (words)
   * - 160/2048, seeds 1 to 3
     - +25,000, −25,000, 0, +20,170, −10,160
     - −17 to +1
     - 49,470
   * - 16/256, seeds 1 to 8 (``make sweep-error``)
     - −5,300, −4,000, −2,500, −1,500, −500, 0, +500, +1,500, +2,500,
       +4,000, +5,300
     - −215 to +250, 82 of 88 within 125
     - 41,140 to 41,260

The full-size row was measured before the matched filter moved into the CD
coefficients and not since. At 16/256 six of the 88 sweeps end beyond the
125 ps/nm of CD estimator, Step sizes. That size scores 13 bins of the wide
range against 103 at full size, so its fine energies are flat within about
±500 ps/nm of the link and scatter as much as they fall there. With the link
at −4,000 ps/nm and seed 3 the fine candidates at −4,250, −4,000 and
−3,500 ps/nm kept 99.9, 99.7 and 100 % of the greatest energy, the best landed
two steps from the link, and the vertex, which moves the result by one step at
most, ended a whole step away. With the link at +2,500 ps/nm and seed 4 the
best candidate was the link itself, and the fit over its uneven neighbours
moved the result 215 ps/nm away.
