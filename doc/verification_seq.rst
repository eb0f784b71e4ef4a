Sequencer and monitor verification
==================================

The acquisition sequencer and the monitor each have a reference model in
``dv/dsc_model`` written from Acquisition sequencer, Monitor and Interface,
and a cocotb bench that compares the unit with its model in every clock
cycle. The acquisition model composes every unit model under the sequencer
and is compared with ``dsc_top`` from reset to carrier lock. It also measures
the acquisition targets.

Models
------

``SeqModel`` (``dsc_model/seq.py``) counts the unit's ticks from the end of a
reset and acts at the step tick of every hop in the order of Acquisition
sequencer, Step tick. Between step ticks it collects the strobes, the newest
monitor window and the re-seed. ``tick()`` takes the committed words and the
inputs of one tick and returns every output after the clock edge, and
``idle()`` stands for a cycle without a tick. Where the document leaves a
choice, the model does not drive a candidate while the last one is
unacknowledged, raises ``sweep_abort`` on leaving ``SWEEP`` before
``sweep_start``, and compares no owned value of a word that is not owned.

``MonitorModel`` (``dsc_model/monitor.py``) keeps the window sums, the
counters, the snapshot and its read pointer, and writes the window results at
tick t + 128 and the tap figures at tick t + 320. Fields load on a valid first
word with a new epoch. A read of ``MON_SLIP_COUNT``, ``MON_LOL_COUNT`` or
``MON_TAP`` acts in its setup cycle.

``AcqModel`` (``dsc_model/acq.py``) is the whole chain under the sequencer.
Every unit is stepped once per root word and reads the registered outputs of
the others as they were after the previous tick. The commit tracker of the
owned fields is modelled beside the committed set: at each latch point it
copies the sequencer's owned words when they differ from its copy and no
commit is in flight, and stays busy for ``COMMIT_HOLD`` words. While
``SEQ_CTRL.ENABLE`` is committed and nothing is owned, the owned
``DEMAP_SCALE`` is 0, so the LLRs are zero from block 0. The CD compensation
runs block by block with the set of each block, its spectra go to the tone
model, and the clock recovery and CD estimator take the tone matrices six
ticks later. The ADC words come from ``AdcClock``, and every step is handed
back to it. The front end runs word by word, which is exact only with its
corrections off (the reset ``FE_CTRL``), and the model refuses any other
setting. ``test_acq_model.py`` checks the composition: with ``SEQ_CTRL``
clear every LLR word equals ``ChainModel``, and with the sequencer enabled the
path runs through ``COARSE``, ``CD_SET`` and ``CLOCK`` with every LLR word
zero.

Unit benches
------------

Both model benches start from random initial state, compare every output with
the model after every clock edge and stop at the first difference. The
sequencer bench holds the inputs of each tick through the gap cycles before
it and stands in for the commit tracker, driving ``own_in_force`` at random
between step ticks, where the unit must not look at it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case (``tb_seq_model``)
     - Stimulus and check beyond the comparison
   * - ``timeout_in_each_state``
     - the input each of ``COARSE`` to ``CARRIER`` waits for is withheld: a
       timeout exactly 10·T words after entry, a retry from ``COARSE``, the
       count and event; with ``FALLBACK`` a ``CLOCK`` timeout makes every
       later acquisition sweep until ``ENABLE`` is cleared
   * - ``fallback_from_each_state``
     - with ``CD_PROV`` and ``FALLBACK`` each timed state times out, and the
       retry goes from ``COARSE`` to ``SWEEP``
   * - ``reset_in_each_state``, ``reset_in_idle``
     - ``rst`` for 1 to 5 cycles in every state, then a tick and a read in
       the first cycle after it
   * - ``firmware_commits_during_acquisition``
     - firmware commits at 40 % of the latch points delay the owned values;
       16QAM still reaches ``TRACK`` with mode 3
   * - ``random_traffic``
     - 12,000 ticks of random strobes, windows, re-seeds, field changes,
       commits, reads and resets; every state visited
   * - ``timeout_lowered_in_state``
     - a commit lowers the ``CLOCK`` timeout below the age of the state,
       which times out at the next step tick
   * - ``timeout_count_saturates`` (slow)
     - ``SEQ_TIMEOUT_COUNT`` stops at 0xFFFF; a read with a timeout in its
       cycle returns 0xFFFF and leaves 1

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case (``tb_mon_model``)
     - Stimulus and check beyond the comparison
   * - ``snr_and_evm_at_three_levels``
     - 4,096-word windows of QPSK at 10, 15 and 20 dB (Y with 1.25 times
       the noise of X) and 16QAM at 20 dB across the format load; each SNR
       within four standard errors (0.27 dB) of the expectation for rounded
       Gaussian noise and within 0.1 dB more of the channel's Es/N0
   * - ``dgd_and_pdl_of_known_taps``
     - first-order PMD of 2, 4 and 6 half symbols and PDL of 6 and 2 dB under
       random rotations; DGD within 5 %, PDL within 0.3 dB
   * - ``snapshot_while_taps_update``
     - taps changing every tick; a readout that spans a window end returns
       the snapshot's taps
   * - ``counters_fields_and_resets``
     - 9,000 ticks of slip changes, loss-of-lock strobes, reads, field loads
       and resets with a read in the first cycle after each
   * - ``counters_saturate_and_clear``
     - 65,576 ticks with events on every tick; every counter stops at 0xFFFF
       and a read with an event in its cycle leaves 1

Monitor states no accuracy, so the SNR, DGD and PDL bounds come from the
statistics of the window and the resolution of the tap sums. ``test_seq_model.py``
and ``test_mon_model.py`` run the benches at 16/256 on seeds 1 and 2 and at
full size in ``make test-slow``. The smoke benches ``tb_seq`` (``test_seq.py``)
and ``tb_mon`` (``test_mon.py``) check closed results of the two documents:
the provisioned path, timeouts with fallback, the sweep handshake, loss of
lock, a reset in each state and the owned ``QAM_DD`` for the sequencer, and the
window results of QPSK and 16QAM, the tap figures and readout and the
counters for the monitor.

Every state is left by a timeout and by a reset in these benches. The
bench's ``rst`` stands for both resets, because the register file holds the
sequencer in reset for ``CTRL.SRST`` as for ``rst``. At the top level
``test_top_seq_timeouts`` times out ``CLOCK`` with fallback and ``SWEEP``,
``test_top_seq_timeout_retry`` times out ``CMA`` and locks on the retry, and
``test_top_seq_soft_reset`` resets in ``CLOCK`` and ``TRACK``.

Top-level acquisition
---------------------

``tb_top_seq`` runs ``dsc_top`` from reset with the sequencer fields
committed before traffic and applied with the soft reset. The ADC words come
from ``AdcClock``, and every step on ``m_clk_step_valid`` is handed back to it
as belonging to the word presented three cycles earlier, so the design moves
its own sampling instant. The bench records the words, every step, the status
words of ``u_seq`` and ``u_monitor`` at every tick, every LLR word and
``irq``, runs ``AcqModel`` on the recorded words and compares all of them.
Each stretch between soft resets is compared with its own model run.

The runs use 16/256 and the reference channel at 5,300 ps/nm with random gaps
at a density of 0.8. To keep them short the firmware set has ``SEQ_DWELL``
0x0040_0100, front-end gains of 2.0 with ``EQ_STEP`` 0x0403, ``FOE_CTRL``
0x4603 and ``SEQ_LOCK.SLIPS`` 255. ``test_top_seq_reset_values`` is the
acquisition from reset values. The jump cases keep ``SEQ_LOCK`` at reset, so
a window with a slip is bad.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and check beyond the comparison
   * - ``test_top_seq_acquisition``
     - QPSK provisioned at 150 MHz, 0 and ±3 GHz, QPSK with the sweep, and
       16QAM with either, 9,000 words (50,000 with the sweep); carrier lock
       declared and every LLR word zero until the scale of ``TRACK`` applies
   * - ``test_top_seq_reset_values``
     - QPSK and 16QAM provisioned, words back to back on the record of
       ``make targets-acq``, firmware writing only ``SEQ_CTRL``, ``SEQ_CD``
       and for 16QAM the format; carrier lock declared, zero LLRs before it
   * - ``test_top_seq_firmware_commit``
     - in ``CMA`` firmware commits ``CD_VALUE``, which the sequencer owns,
       and ``EQ_STEP``; the set keeps the owned CD while ``EQ_STEP`` applies,
       and the shadow reads back the firmware value
   * - ``test_top_seq_loss_of_lock``
     - the ADC words zero for 3,000 words from word 9,000: loss of lock, the
       interrupt and its clear, ``MON_LOL_COUNT`` and ``MON_SLIP_COUNT``, lock
       again
   * - ``test_top_seq_loss_of_lock_jump``
     - a 90° rotation of the field, or six phase jumps of 3π/8 500 words
       apart, from word 9,000; loss within 3,000 words of the jump and lock
       again
   * - ``test_top_seq_timeouts``
     - a ``CLOCK`` timeout of 2 step ticks with ``FALLBACK``, then ``SWEEP``
       timeouts; no ``TRACK``, zero LLRs, the fallback flag, the count and
       the interrupt
   * - ``test_top_seq_timeout_retry``
     - a ``CMA`` timeout below the dwell, then the reset timeout committed;
       one timeout, a retry through ``COARSE``, carrier lock
   * - ``test_top_seq_qam_dd_commit``
     - a firmware commit of ``EQ_CTRL`` 7 in ``CMA``: with the sequencer off
       it is latched as written; with it on the owned ``EQ_CTRL`` stays 1
       until ``DD`` sets 7
   * - ``test_top_seq_soft_reset_wait_states``
     - soft resets in ``CLOCK`` with a ``SEQ_STATE`` read set up one, two
       and three cycles after the clearing write: 2, 1 and 0 wait states
       and the reset value; ``STATUS`` and ``ID`` without wait states
   * - ``test_top_seq_soft_reset``
     - soft resets in ``CLOCK`` and in ``TRACK``; each stretch starts in
       ``IDLE`` and the first access after each reset reads 0

``test_top_wiring.py`` runs ``tb_top_wiring`` with closed checks: ``ID``,
the block idle after reset, a provisioned acquisition reaching ``TRACK`` and
a started sweep.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Result
   * - ``test_seq_model.py``, ``test_mon_model.py``, ``test_seq.py``,
       ``test_mon.py`` at both sizes
     - every cycle equal to the model; the smoke checks pass
   * - ``test_top_seq.py`` seed 1 (``make test``)
     - every step, status word and LLR word equal to the model; the phase
       jump case is an expected failure
   * - ``test_top_seq_acquisition``, sweep cases and seed 2 (``make
       test-slow``)
     - QPSK and 16QAM with the sweep locked (``CLOCK`` near word 41,400,
       ``TRACK`` at 46,324 on seed 2), equal to the model; not run with the
       matched filter in the CD coefficients

Acquisition targets
-------------------

``make targets-acq`` counts the cycles from the release of the reset to the
first cycle in which ``SEQ_STATE`` reads ``TRACK`` on ``AcqModel``, for QPSK
at 14 dB and 16QAM at 20 dB on the reference channel (5,300 ps/nm at 16/256),
with the CD provisioned (target 40,000 cycles) and with the blind sweep
(target 200,000 cycles), on seeds 1 to 3. Firmware commits only what a user
provisions before traffic: ``SEQ_CTRL.ENABLE``, ``SEQ_CTRL.CD_PROV`` and
``SEQ_CD``, and for 16QAM ``DEMAP_CTRL.FORMAT``. Every other field keeps its
reset value, so the levels follow the format, the equalizer starts from the
centre spike and the sequencer owns ``QAM_DD``. Words arrive back to back, and
the three cycles from the ADC port to the unit tick are added. Each run stops
at ``TRACK`` or at the target, and the target fails while any case misses.
``targets_acq.py --set NAME=VALUE``, ``--lock-slips`` or ``--stop`` change a
field or the record for a diagnosis and then always exit with a failure.
``--size full`` runs the full size on a record of the full length.

.. list-table:: ``make targets-acq``, carrier lock from reset in cycles, seeds 1 / 2 / 3
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - Measured
     - Target
   * - 16/256, QPSK, CD provisioned
     - 18,688 / 17,668 / 19,718
     - 40,000
   * - 16/256, 16QAM, CD provisioned
     - 18,688 / 18,688 / 18,688
     - 40,000
   * - 16/256, QPSK, blind sweep
     - 59,648 / 59,648 / 60,678
     - 200,000
   * - 16/256, 16QAM, blind sweep
     - 64,768 / 59,648 / 59,648
     - 200,000
   * - 160/2048, QPSK, CD provisioned
     - 19,711 / 19,711 / 19,711
     - 40,000
   * - 160/2048, 16QAM, CD provisioned
     - 19,711 / 24,831 / 19,711
     - 40,000
   * - 160/2048, QPSK, blind sweep
     - 68,861 / 68,861 / not run
     - 200,000
   * - 160/2048, 16QAM, blind sweep
     - 68,861 / not run / not run
     - 200,000

The full-size rows ran as ``targets_acq.py --size full`` with the same cases.
The full-size blind-sweep rows were measured before the matched filter moved
into the CD coefficients and are being measured again. Because the dwells of
``CMA`` and ``DD`` are fixed and lock is declared at the step tick that
collects a monitor window, lock takes one of a few values, and the figures of
different cases coincide. ``test_top_seq_targets_full`` (Top-level LLR
verification, Full-size runs) compares the full-size RTL with the model over
the first 20,000 cycles of the seed 1 runs.

Three findings set reset values. In 16QAM at full size the 64-word frequency
estimates scattered enough for the NCO to wander about 100 MHz and the phase
search to slip in ``CARRIER``, so ``FOE_CTRL.AVG`` resets to 9 (512 words).
A slip track whose slope was off by 4/m of its range averaged to no error and
kept counting false slips, so the track limits its slope to an eighth of a
turn per word and seeds its phase again after 128 words outside (Carrier
recovery, Slip detection). Every NCO frequency step moved the unwrapped
phase's slope at once, so the track takes the step as a feed-forward.

Not covered
-----------

- Counter saturation of ``SEQ_TIMEOUT_COUNT``, ``MON_SLIP_COUNT`` and
  ``MON_LOL_COUNT`` at the top level, which needs 65,535 events. It is tested
  at the unit level only.
- An event in the same cycle as the write that clears its ``IRQ_STATUS`` bit
  at the top level, and a change of ``SCALE_AUTO`` in ``TRACK``.
- The wrong-sign CD through the fallback sweep to carrier lock at the top
  level.
- Gaps other than random at a density of 0.8 at the top level, and seed 2 of
  the loss-of-lock, timeout and soft-reset tests.
- The full-size RTL beyond the first 20,000 cycles of an acquisition.
