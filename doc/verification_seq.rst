Sequencer and monitor verification
==================================

The acquisition sequencer and the monitor each have a reference model in
``dv/dsc_model``, written from ``sequencer.rst``, ``monitor.rst`` and
``interface.rst``. Each model is compared with its unit in every clock cycle
by a cocotb bench of its own. The smoke benches ``tb_seq.py`` and
``tb_mon.py`` stay as they are and use closed formulas instead of the models.

Sequencer model
---------------

``dv/dsc_model/seq.py`` holds ``SeqModel``. It counts the unit's ticks from
the end of a reset and acts at the step tick of every hop, in the order of
the step tick in ``sequencer.rst``. Between step ticks it only collects the
strobes, the newest monitor window and the re-seed. ``tick()`` takes the
committed words on ``cfg_*`` and the inputs of one tick and returns every
output as it is after that clock edge. ``idle()`` stands for a cycle without
a tick. Either call can carry a read of ``SEQ_TIMEOUT_COUNT``.

Where the document leaves a choice the model and the bench take the reading
below.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading in the model
   * - a candidate while the last one is not acknowledged
     - not driven, because the estimator must not send one
   * - ``sweep_abort`` on leaving ``SWEEP`` before ``sweep_start``
     - raised, as for any timeout or ``ENABLE`` cleared there
   * - owned values of words that are not owned
     - not compared

Monitor model
-------------

``dv/dsc_model/monitor.py`` holds ``MonitorModel``. It keeps the window
sums, the counters, the snapshot and its read pointer, and it writes the
window results at tick ``t + 128`` and the tap figures at tick ``t + 320``
as a list of scheduled writes. The fields are loaded on a valid first word
with a new epoch, so each word is measured with the fields of its block.
``tick()`` returns the eleven status words and the ``m_mon_*`` outputs after
the clock edge, and ``idle()`` stands for a cycle without a tick. A read of
``MON_SLIP_COUNT``, ``MON_LOL_COUNT`` or ``MON_TAP`` acts in its setup
cycle, in or between ticks.

Acquisition model
-----------------

``dv/dsc_model/acq.py`` holds ``AcqModel``, the whole chain under the
sequencer, composed from the unit models. Every unit is stepped once per root
word and reads the registered outputs of the others as they were after the
previous tick, so a strobe registered on tick ``t`` is taken on tick
``t + 1``. The commit tracker of the owned fields is modelled beside the
committed set. At each latch point it copies the sequencer's owned words when
they differ from its copy and no commit is in flight, adds the overlaid set
to the block schedule, and stays busy for ``COMMIT_HOLD`` words. While the
committed set has ``SEQ_CTRL.ENABLE`` and the sequencer owns nothing, the
owned words are taken as ``DEMAP_SCALE`` at 0, and the reset leaves the copy
at that value, so the LLRs are zero from block 0. The chain
after the CD compensation is stepped as in ``ChainModel`` of ``eqchain.py``.
The CD compensation is computed block by block with the set of each block,
and the output of its H multiply goes to the tone model on the tick of the
block's last row (``t7`` of ``tone.rst`` plus the ten words of the front
end). The clock recovery and the CD estimator take the tone matrices six
ticks later, and the monitor takes the carrier output word on the tick on
which the demapper takes it.

The ADC words come from the synthesizer model ``channel.AdcClock``, and every
step of the clock recovery is handed back to it, so the sampling instant of
word ``w + 8`` and later moves. The front end runs word by word, which is
exact only with its corrections off (the reset ``FE_CTRL``), and the model
refuses any other setting.

``dv/tests/test_acq_model.py`` checks the composition. With ``SEQ_CTRL``
clear every LLR word and mode tag equals ``ChainModel`` on the same ADC
words. With the sequencer enabled the path runs through ``COARSE``,
``CD_SET`` and ``CLOCK``, and every LLR word is zero.

Benches
-------

Both benches drive the unit from random initial state with its bound checker
compiled in. After every clock edge they compare every output with the model
and stop at the first difference, which is reported with the cycle, the word
and the model's recent state changes.

``dv/tests/tb_seq_model.py`` keeps the inputs of each tick on the pins
through the gap cycles before it, as the registers of the other units do.
A bench tracker stands in for the commit tracker of ``dsc_ctrl``. At each
latch point it copies the owned words when they differ from its copy or a
firmware commit is pending, stays busy for ``COMMIT_HOLD`` words and drives
``own_in_force`` from its copy. Between step ticks ``own_in_force`` is
random, because the unit must not look at it there.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks beyond the comparison
   * - ``timeout_in_each_state``
     - the input that each of ``COARSE`` to ``CARRIER`` waits for is
       withheld, so it times out exactly 10·T words after its entry and
       starts again from ``COARSE``, with ``SEQ_TIMEOUT_COUNT`` and the
       event counting every timeout; with ``FALLBACK`` set a timeout in
       ``CLOCK`` sets the fallback flag, every later acquisition sweeps, and
       clearing ``ENABLE`` clears the flag
   * - ``reset_in_each_state``
     - ``rst`` for 1 to 5 cycles at a random point of each state from
       ``COARSE`` to ``TRACK`` and in ``SWEEP``, then a tick with a coarse
       estimate and a read of ``SEQ_TIMEOUT_COUNT`` in the first cycle
       after the reset
   * - ``firmware_commits_during_acquisition``
     - firmware commits pending at 40 % of the latch points keep the
       tracker busy, so the owned values of a new state take effect late;
       the path reaches ``TRACK`` in 16QAM with mode 3 and at least one
       state waits more than one hop to settle
   * - ``random_traffic``
     - 12,000 ticks of random strobes, windows, re-seeds, lock changes,
       configuration changes, firmware commits, reads in and between ticks
       and resets, in calm and stormy stretches of 600 ticks; every state
       must be visited
   * - ``timeout_lowered_in_state``
     - a commit lowers the ``CLOCK`` timeout below the age of the state;
       the state must time out at the next step tick
   * - ``fallback_from_each_state``
     - with ``CD_PROV`` and ``FALLBACK`` set, each of ``COARSE``,
       ``CD_SET``, ``CLOCK``, ``CMA``, ``DD``, ``CARRIER`` and ``SWEEP``
       times out as above; the fallback flag must be set and the retry must
       go from ``COARSE`` to ``SWEEP``, and clearing ``ENABLE`` must clear
       the flag before the next state
   * - ``reset_in_idle``
     - ``rst`` for 1 to 5 cycles in ``IDLE`` with ``ENABLE`` clear, then
       ``ENABLE`` and a read of ``SEQ_TIMEOUT_COUNT`` at the first tick
       after the reset; the acquisition must start and reach ``CD_SET``
   * - ``timeout_count_saturates``
     - a ``COARSE`` timeout of one step tick times out at every step tick;
       ``SEQ_TIMEOUT_COUNT`` must stop at 0xFFFF while the event goes on, a
       read at a step tick with a timeout must return 0xFFFF and leave 1,
       and a read between ticks must leave 0 (``-m slow``)

``dv/tests/tb_mon_model.py`` builds each CPR word with random components at
every position, so positions that the monitor does not measure are covered.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks beyond the comparison
   * - ``snr_and_evm_at_three_levels``
     - windows of 4,096 words of QPSK at Es/N0 of 10, 15 and 20 dB (Y with
       1.25 times the noise of X), then 16QAM at 20 dB before and after the
       epoch that loads the format
   * - ``dgd_and_pdl_of_known_taps``
     - first-order PMD of 2, 4 and 6 half symbols and a PDL of 6 dB and
       2 dB, each under random unitary rotations
   * - ``snapshot_while_taps_update``
     - the taps change on every tick; a readout of the 60 taps that spans a
       window end returns the taps of the tick that took the snapshot, the
       next window end takes a new one, and a read in the cycle of a window
       end keeps the old one
   * - ``counters_fields_and_resets``
     - 9,000 ticks of slip counter changes, loss-of-lock strobes, reads in
       and between ticks, new fields (window size, gains, levels, format, CD)
       with new epochs, and resets with a read in the first cycle after them
   * - ``counters_saturate_and_clear``
     - 65,576 ticks with both halves of ``cpr_slip_count`` changing and
       ``lol`` high at every tick; both slip counts and the loss-of-lock
       count must stop at 0xFFFF, a read with an event in its cycle must
       return 0xFFFF and leave 1, a read without one must leave 0, and a
       change of one half must count in that half alone

The SNR and EVM checks beyond the model use the expected window result for
rounded Gaussian noise, summed over every input level, so the decision
errors at low SNR are included. The SNR of each window must lie within four
standard errors of that expectation (0.27 dB for 16,384 components) and
within 0.1 dB more of the channel's Es/N0. ``monitor.rst`` states no
accuracy, so these bounds come from the statistics of the window, not from
the specification. DGD must give the delay within 5 %, and PDL within
0.3 dB, which is the resolution of the tap sums after the shift by four at
the amplitudes used.

States
------

Every state is left by a timeout, with the retry from ``COARSE``, and by a
reset in the tests below. At the unit level the bench's ``rst`` stands for
both resets, because ``dsc_ctrl`` holds the sequencer in reset for
``CTRL.SRST`` as for ``rst``. The top-level tests use the soft reset.
``IDLE`` and ``TRACK`` have no timeout.

.. list-table::
   :header-rows: 1

   * - State
     - Timeout and retry
     - Timeout with fallback to the sweep
     - Reset
     - Top level
   * - ``IDLE``
     - none
     - none
     - ``reset_in_idle``
     -
   * - ``COARSE``
     - ``timeout_in_each_state``
     - ``fallback_from_each_state``
     - ``reset_in_each_state``
     -
   * - ``CD_SET``
     - ``timeout_in_each_state``
     - ``fallback_from_each_state``
     - ``reset_in_each_state``
     -
   * - ``SWEEP``
     - ``timeout_in_each_state``
     - ``fallback_from_each_state``
     - ``reset_in_each_state``
     - timeout, ``test_top_seq_timeouts``
   * - ``CLOCK``
     - ``timeout_in_each_state``
     - ``timeout_in_each_state``, ``fallback_from_each_state``
     - ``reset_in_each_state``
     - timeout with fallback, ``test_top_seq_timeouts``; soft reset,
       ``test_top_seq_soft_reset``
   * - ``CMA``
     - ``timeout_in_each_state``
     - ``fallback_from_each_state``
     - ``reset_in_each_state``
     - timeout with retry to lock, ``test_top_seq_timeout_retry``
   * - ``DD``
     - ``timeout_in_each_state``
     - ``fallback_from_each_state``
     - ``reset_in_each_state``
     -
   * - ``CARRIER``
     - ``timeout_in_each_state``
     - ``fallback_from_each_state``
     - ``reset_in_each_state``
     -
   * - ``TRACK``
     - none
     - none
     - ``reset_in_each_state``
     - soft reset, ``test_top_seq_soft_reset``

The unit tests are those of ``tb_seq_model.py``, run by
``test_seq_model.py::test_seq_model_16`` with seeds 1 and 2.

Mutants
-------

.. list-table::
   :header-rows: 1

   * - Mutant
     - Line
     - Test
   * - M37
     - ``dsc_ctrl_seq.v``, the sweep result flag cleared at every tick but
       the step tick
     - ``test_seq_model.py::test_seq_model_16[1]``
   * - M38
     - ``dsc_monitor_sym.v``, the error taken as the sum of the component
       and its decision
     - ``test_mon_model.py::test_mon_model_16[1]``

Running
-------

.. code-block:: text

   python3 -m pytest dv/tests/test_seq_model.py dv/tests/test_mon_model.py
   python3 -m pytest -m slow dv/tests/test_seq_model.py dv/tests/test_mon_model.py
   python3 -m pytest dv/tests/test_top_seq.py
   python3 -m pytest -m slow dv/tests/test_top_seq.py
   scripts/mutants.py run M37 M38

Results
-------

At 16/256 both seeds of both benches match their model in every cycle, and
so do the full-size variants (``-m slow``, seed 1). The sequencer bench takes
about 10 s per seed and the monitor bench about 50 s at 16/256, and 90 s each
at full size.

``test_seq_model_timeout_lowered`` failed in an earlier tree on the checker
assertion ``a_age_below_timeout``, in the cycle after the lower timeout
arrived, although the unit timed out at the next step tick as the model does.
It passes on the current tree.

The tests added later were run once each on the current tree, at 16/256:

.. list-table::
   :header-rows: 1

   * - Run
     - Outcome
     - Wall time
   * - ``test_seq_model.py::test_seq_model_16`` (seeds 1 and 2, with
       ``fallback_from_each_state`` and ``reset_in_idle``)
     - passed
     - 24 s for both
   * - ``test_seq_model.py::test_seq_model_timeout_lowered``
     - passed
     - 5 s
   * - ``test_seq_model.py::test_seq_model_timeout_count_saturates``
       (``-m slow``)
     - passed
     - 1,115 s with the build, 1,051 s of simulation
   * - ``test_mon_model.py::test_mon_model_saturation``
     - passed
     - 388 s with the build, 310 s of simulation
   * - ``test_seq_model.py::test_seq_model_160`` and
       ``test_mon_model.py::test_mon_model_160`` (``-m slow``, full size,
       with the added sequencer cases)
     - passed
     - 147 s for both

The wall times were taken on a machine shared with other simulations and
syntheses.

Top-level acquisition
---------------------

``dv/tests/tb_top_seq.py`` runs ``dsc_top`` from reset. Firmware commits the
sequencer fields before traffic and applies them with the soft reset. The ADC
words come from ``channel.AdcClock``, and every step on
``m_clk_step_valid`` is handed back to it as belonging to the word presented
``PORT_TO_LLR_CYCLES`` cycles earlier, so the DUT moves its own sampling
instant. The bench records the words it presents, every step, the status
words of ``u_seq`` and ``u_monitor`` at every tick of those units, every LLR
word and ``irq``. It then runs ``AcqModel`` on the recorded words and
compares the steps, every sequencer status word after every tick, every
monitor status word after every tick, and every LLR word and mode tag.

The runs use the reduced size and the reference channel at 5,300 ps/nm,
with random gaps at a density of 0.8. Seed 1 runs in ``make test`` and seed 2
of the acquisition cases in ``make test-slow``. To keep the runs within reach
of simulation ``SEQ_DWELL`` is 0x0040_0100 (CMA 256 and DD 64 step ticks).
The front-end gains are 2.0, so ``EQ_STEP`` is 0x0403 to keep the step of
the earlier reset value relative to the level, and ``FOE_CTRL`` is 0x4603,
because the 512-word frequency window of the reset value settles over about
8,000 words and the short dwells end long before. With the reset values of
both fields these cases did not declare carrier lock within their runs.
The acquisition from reset values alone is ``test_top_seq_reset_values``.
The clock loop uses the reduced-size settings above, and ``SEQ_LOCK.SLIPS``
is 255 because the carrier recovery slipped in every window at this size
when these tests were written (see the acquisition targets). The jump tests
keep ``SEQ_LOCK`` at its reset value, so a window with a slip is bad.

A soft reset in a test holds the stream, writes ``CTRL.SRST`` to 1 and to 0,
and reads ``SEQ_STATE`` back to back with the write that clears it. The read
must return 0 after the two wait states that ``interface.rst`` gives for a
*dp* register in that cycle. Words are counted from 0 again after the reset, so each
stretch between resets is compared with its own run of ``AcqModel`` from the
committed set.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks beyond the comparison
   * - ``test_top_seq_acquisition``
     - QPSK with the CD provisioned at 150 MHz, 0, +3 GHz and −3 GHz, QPSK
       with the sweep, and 16QAM with either, 9,000 words (50,000 with the
       sweep); carrier lock must be declared, and every LLR word from the
       block of the first owned commit up to the block at which the scale of
       ``TRACK`` takes effect must be zero
   * - ``test_top_seq_firmware_commit``
     - QPSK, provisioned; with the stream held at word 2,000 (in ``CMA``)
       firmware writes ``CD_VALUE`` = 1,234, which the sequencer owns, and
       ``EQ_STEP`` = 0x0302, and commits; in the model the commit is pending
       from that word, and the set it brings keeps the owned CD while
       ``EQ_STEP`` applies; the shadow ``CD_VALUE`` reads back 1,234
   * - ``test_top_seq_loss_of_lock``
     - QPSK, provisioned, the ADC words zero from word 9,000 for 3,000 words;
       lock before the drop, loss of lock within it, lock again after it,
       ``irq`` high, ``IRQ_STATUS`` bit 7 set and cleared by a write of 1
       with ``irq`` falling and the bit reading 0, ``MON_LOL_COUNT`` equal to
       the number of losses and ``MON_SLIP_COUNT`` equal to the model's, both
       0 at a second read, and zero LLR words from the block of the zero
       scale to the new lock
   * - ``test_top_seq_loss_of_lock_jump[polarization-1]``, seed 2 with
       ``-m slow``
     - QPSK, provisioned, 18,000 words; the field of every ADC word from word
       9,000 on turned by a real rotation of 90° (``channel.field_jump``);
       the checks of ``test_top_seq_loss_of_lock``, with the loss within
       3,000 words of the jump
   * - ``test_top_seq_loss_of_lock_jump[phase-1]``, seed 2 with ``-m slow``
     - QPSK, provisioned, 16,000 words; six phase jumps of 3π/8, 500 words
       apart from word 9,000 on; the same checks
   * - ``test_top_seq_timeouts``
     - QPSK, provisioned with ``FALLBACK``, 3,000 words, ``SEQ_TIMEOUT_B``
       of 2 step ticks for ``CLOCK`` and 30 for ``SWEEP``; the first timeout
       in ``CLOCK``, every later one in ``SWEEP``, at least three, every
       retry through ``SWEEP`` and none through ``CD_SET``, no ``TRACK`` and
       every LLR word zero; ``SEQ_STATE`` with the fallback flag,
       ``SEQ_TIMEOUT_COUNT`` equal to the number of timeouts and 0 at a
       second read, and ``IRQ_STATUS`` bit 6 with ``irq`` cleared by a write
   * - ``test_top_seq_timeout_retry``
     - QPSK, provisioned, 12,000 words, a ``CMA`` timeout of 100 step ticks
       against a dwell of 256; once ``SEQ_STATE`` reads ``CLOCK`` after the
       timeout, firmware commits the reset ``SEQ_TIMEOUT_C`` with the stream
       held; exactly one timeout, in ``CMA``, a retry through ``COARSE``,
       ``CD_SET`` and ``CLOCK``, carrier lock after it, ``SEQ_TIMEOUT_COUNT``
       1, the fallback flag clear, ``IRQ_STATUS`` bit 6 with ``irq`` high,
       and every LLR word zero up to the lock
   * - ``test_top_seq_reset_values[qpsk]``, ``[16qam]``
     - CD provisioned at 150 MHz, words back to back on the channel record
       of ``make targets-acq`` (20,000 and 26,000 words); firmware commits
       only ``SEQ_CTRL.ENABLE`` and ``CD_PROV``, ``SEQ_CD`` and, for 16QAM,
       ``DEMAP_CTRL.FORMAT``, and the bench fails if the targets set holds
       any other field; the levels stay 0, so they follow the format;
       every other field, the equalizer start taps included, is at its
       reset value; carrier lock must be declared and the LLR words before
       it must be zero
   * - ``test_top_seq_qam_dd_commit[off]``
     - 16QAM with the sequencer disabled, ``CD_VALUE`` provisioned and the
       reset ``EQ_CTRL`` (CMA), 4,000 words; with the stream held at word
       1,500 firmware commits ``EQ_CTRL`` = 0x7 (RDE with ``QAM_DD``) long
       before the CMA has converged; the set latched must carry 0x7, and the
       sequencer stays in ``IDLE``
   * - ``test_top_seq_qam_dd_commit[on]``
     - 16QAM, provisioned, 9,000 words; 200 words after ``SEQ_STATE`` reads
       ``CMA`` firmware commits ``EQ_CTRL`` = 0x7 with the stream held; the
       commit is latched before ``DD``, the set it brings keeps the owned
       ``EQ_CTRL`` of 1 (CMA, ``QAM_DD`` clear), the sequencer sets 0x7 at
       ``DD``, carrier lock is declared, and the shadow reads back 0x7
   * - ``test_top_seq_soft_reset_wait_states``
     - QPSK, provisioned; three soft resets in ``CLOCK`` followed by a read
       of ``SEQ_STATE`` whose setup is one, two and three cycles after the
       write that clears ``SRST``, which must read 0 after 2, 1 and 0 wait
       states; then reads of ``STATUS`` and ``ID`` back to back with that
       write, which must complete without wait states, ``ID`` reading
       0x4453_4302
   * - ``test_top_seq_soft_reset``
     - QPSK, provisioned, up to 14,000 words; ``SEQ_STATE`` read every 50
       words until it reads ``CLOCK``, a soft reset there, then read every
       200 words until ``TRACK``, a soft reset there, and 1,000 words more;
       each of the three stretches must start in ``IDLE``, the second must
       reach ``TRACK`` and the third must leave ``IDLE`` for ``COARSE``

Results
~~~~~~~

These runs were made on a copy of the tree in which ``dsc_top`` first
contained the sequencer, the monitor and the CD estimator, with the bench
files of this document, one case per simulation (``python3 -m pytest -s``
per case). Every run matched the model in every step, status word and LLR
word.

.. list-table::
   :header-rows: 1

   * - Case
     - Words
     - Clock steps
     - ``TRACK`` at word
     - Outcome
   * - QPSK, provisioned, 150 MHz
     - 9,000
     - 95
     - 4,254 ``CARRIER``, no ``TRACK`` (``SEQ_LOCK`` at reset)
     - failed its lock check, equal to the model
   * - QPSK, provisioned, 150 MHz
     - 9,000
     - not printed
     - reached
     - passed
   * - QPSK, provisioned, 0
     - 9,000
     - 92
     - 5,364
     - passed
   * - QPSK, provisioned, +3 GHz
     - 9,000
     - 51
     - 5,364
     - passed
   * - QPSK, provisioned, −3 GHz
     - 9,000
     - 94
     - 5,364
     - passed
   * - QPSK, sweep, 150 MHz
     - 50,000
     - 80
     - 47,344 (sweep from 244 to 41,474)
     - passed
   * - 16QAM, provisioned, 150 MHz
     - 9,000
     - 85
     - 7,414, lost at 7,764 and back to ``CMA`` at 8,614
     - passed (marked as an expected failure)
   * - 16QAM, sweep, 150 MHz
     - 50,000
     - 50
     - none (sweep from 244 to 41,364, then ``CMA`` and ``DD`` in turn on
       re-seeds)
     - failed its lock check (expected failure), equal to the model
   * - loss of lock, QPSK
     - 20,000
     - not printed
     - before and after the drop
     - passed

The first row is the first run, with ``SEQ_LOCK`` at its reset value, before
the bench raised ``SEQ_LOCK.SLIPS``. The second row and the loss-of-lock run
passed without ``-s``, so their state traces were not printed.

After ``dsc_ctrl`` took the zero LLR scale from the block that enables the
sequencer, two cases were run again on the new tree. QPSK provisioned at
150 MHz passed with every LLR word zero from word 0 to the block at which the
scale of ``TRACK`` took effect (95 steps, ``TRACK`` at word 5,364), and
``test_top_seq_firmware_commit`` passed with the same state trace.
``test_top_seq_loss_of_lock`` passed with ``TRACK`` at word 5,364, the loss of
lock at 9,234 (the drop starts at 9,000), ``COARSE`` again, ``TRACK`` at
17,654, and 564 clock steps, because the loop followed the dropped signal. Each
pytest run took 15 to 16 minutes of wall time on a loaded machine, most of
it the shared ``dsc_top`` build.

Loss of lock by jumps and the other added tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests below were run once each, with seed 1 where the name has no
seed, one pytest run per line. With the current models the carrier recovery counts no slip in
the lock windows of seed 1 once the equalizer has converged, so carrier lock
is declared with ``SEQ_LOCK`` at its reset value, at the same word as with
``SLIPS`` at 255.

.. list-table::
   :header-rows: 1

   * - Test
     - State trace (word of entry)
     - Outcome
   * - ``test_top_seq_loss_of_lock_jump[polarization-1]``
     - ``TRACK`` 5,364, ``COARSE`` 9,544 on the loss, ``CLOCK`` 9,844,
       ``TRACK`` 15,604; 255 clock steps
     - passed, every step, status word and LLR word equal to the model
   * - ``test_top_seq_loss_of_lock_jump[phase-1]``
     - ``TRACK`` 5,364, ``COARSE`` 10,484 on the loss, ``CLOCK`` 10,514,
       ``TRACK`` 15,604; 184 clock steps
     - passed, equal to the model
   * - ``test_top_seq_loss_of_lock_jump[polarization-2]``
     - ``TRACK`` 5,364, ``COARSE`` 10,484 on the loss, ``CLOCK`` 10,514,
       ``TRACK`` 15,604; 206 clock steps
     - passed, equal to the model
   * - ``test_top_seq_loss_of_lock_jump[phase-2]``
     - ``TRACK`` 5,364, ``COARSE`` 10,484 on the loss, ``CLOCK`` 10,624,
       ``TRACK`` 15,604; 177 clock steps
     - passed, equal to the model
   * - ``test_top_seq_timeouts``
     - ``CLOCK`` 254, timeout to ``COARSE`` 274, ``SWEEP`` 614, then
       ``SWEEP`` timeouts at 914, 1,334, 1,874, 2,194 and 2,734, each
       followed by ``SWEEP`` again
     - passed, equal to the model
   * - ``test_top_seq_timeout_retry``
     - ``CMA`` 1,124, timeout to ``COARSE`` 2,124, ``CD_SET`` 2,164,
       ``CLOCK`` 2,174, ``CMA`` 2,484, ``TRACK`` 7,414; 141 clock steps
     - passed, equal to the model
   * - ``test_top_seq_soft_reset``
     - soft reset in ``CLOCK`` at word 300; ``TRACK`` at word 5,364 of the
       second stretch and a soft reset at word 5,400; ``CMA`` at word 954 of
       the third stretch, which ends at word 1,000; 2, 71 and 13 clock steps
     - every stretch equal to the model; the first access failed (expected
       failure, below)

The acquisition cases with the CD provisioned were run with both seeds. Every one declared carrier lock and matched the model in
every step, status word and LLR word over 9,000 words.

.. list-table::
   :header-rows: 1

   * - Case
     - Seed
     - ``CMA`` at word
     - ``TRACK`` at word
     - Clock steps
   * - QPSK, 150 MHz
     - 1
     - 1,054
     - 5,364
     - 95
   * - 16QAM, 150 MHz
     - 1
     - 484
     - 5,364
     - 64
   * - QPSK, +3 GHz
     - 1
     - 484
     - 5,364
     - 51
   * - QPSK, 150 MHz
     - 2
     - 994
     - 5,364
     - 96
   * - 16QAM, 150 MHz
     - 2
     - 504
     - 5,364
     - 59
   * - QPSK, +3 GHz
     - 2
     - 764
     - 5,364
     - 74

QPSK with the sweep, seed 2 (``-m slow``), passed over 50,000 words with
``SWEEP`` at word 244, ``CLOCK`` at 41,364, ``TRACK`` at 46,324 and 75 clock
steps, equal to the model. On the final tree 16QAM with the sweep, seed 2,
declared carrier lock (``CLOCK`` at 41,494, ``TRACK`` at 46,324, 59 clock
steps) and matched the model, and so did seed 1 (``CLOCK`` at 41,384,
``TRACK`` at 46,324, 47 clock steps). Both were unexpected passes of the
case then marked as an expected failure, so the mark was removed. ``test_top_seq_loss_of_lock`` and
``test_top_seq_firmware_commit`` passed again with the state traces given
above. Seed 1 of the QPSK sweep and the provisioned cases at 0 and −3 GHz were not
run again.

After the later changes to the transforms, the adaptation, the phase search
and the CD estimator, ``python3 -m pytest -n 2 dv/tests/test_top_seq.py``
was run again on the final tree: nine tests passed and
``test_top_seq_soft_reset`` reported its expected failure. That run did not
print the state traces, so the words above are those of the earlier runs.

``SEQ_STATE`` read in the first cycle after the write that clears
``CTRL.SRST`` returned 0xa4 after the reset in ``CLOCK`` and 0xa8 after the
reset in ``TRACK``, the values from before the reset, where ``interface.rst``
gives the reset value 0. The sequencer itself was reset, because every later
status word matched the model from ``IDLE``. The case
``soft_reset_first_access`` checks these reads, and
``test_top_seq_soft_reset`` reports an expected failure when it fails and
the stretches match.

After the polarization jump the monitor's EVM rose from 0.22 to 0.34 in the
window of the jump, with 16 slips in X and 17 in Y. The loss of lock was
declared at word 9,544, before the next window ended, and no equalizer
re-seed was recorded, so it was declared by ``timing_lock`` falling. With
seed 2 the loss was declared at word 10,484, at the step tick that collected
the second window after the jump.

Each phase jump of 3π/8 moves the carrier phase by a quarter turn less
22.5°, which the fourth-power estimate cannot tell from −22.5°, so the
decided symbols turn by a quarter turn. The carrier recovery counted one slip per polarization in
the window of the first jump and one in the next, which made two bad windows
in a row. A single jump makes one bad window only, so by ``SEQ_LOL.WINDOWS``
at its reset value of 2 it is counted as a slip and does not declare a loss
of lock. A phase jump of exactly π/4 (run on the model alone, with
``SEQ_LOCK.SLIPS`` at 255) changed neither the slip count nor the EVM of any
window.

Acquisition targets
-------------------

``make targets-acq`` runs ``scripts/targets_acq.py`` on seeds 1, 2 and 3.
It counts the cycles from the release of the reset to the first cycle in
which ``SEQ_STATE`` reads ``TRACK``, on ``AcqModel``, for QPSK and 16QAM with
the CD provisioned (target 40,000 cycles) and with the blind sweep (target
200,000 cycles). Firmware commits only what a user provisions before
traffic: ``SEQ_CTRL.ENABLE``, ``SEQ_CTRL.CD_PROV`` and ``SEQ_CD`` for the
provisioned path, and for 16QAM ``DEMAP_CTRL.FORMAT``. Every other field
keeps its reset value. The level registers are therefore 0 and the units
get the levels of the format from ``interface.rst`` (in 16QAM
``EQ_CMA_RADIUS`` 42,886, ``EQ_DD_LEVEL`` and ``DEMAP_LEVEL`` 57). The
front-end gains are 1.0, the equalizer starts from the matched-filter start
setting of the reset, the sequencer owns ``QAM_DD`` and ``SCALE_AUTO`` is
clear. Words arrive back to back, so a word is a
cycle, and the three cycles from the ADC port to the unit tick are added.
Each run stops at ``TRACK`` or at the target, and ``make targets-acq``
fails while any case misses its target. ``--set NAME=VALUE``,
``--foe-smooth`` and ``--lock-slips`` change a field for a diagnosis, and
the script then exits with a failure whatever the result. So does
``--stop W``, which ends the model at word ``W`` on the record of the full
length. ``--trace FILE`` records the states, every change of the NCO
frequency and every frequency estimate, each track distance above 256, and
the SNR, EVM, slip count and tap sums of every monitor window.

The channel is the reference channel with its random sampling phase and
polarization state, QPSK at an Es/N0 of 14 dB and 16QAM at 20 dB. At the
reduced size the CD is 5,300 ps/nm, the largest that fits the reduced
overlap.

Results at the reduced size
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the matched filter in the CD coefficients, the centre-spike start, the
leak and the 13-group phase search, the twelve cases of ``make targets-acq``
were run as parallel processes of ``scripts/targets_acq.py`` at the reset
values (``FOE_CTRL`` 0x4903, ``EQ_STEP`` 0x0010_0203, ``CPR_CTRL`` 0x203),
firmware writing only the format, the CD value or the sweep, and the enable.
Every case locked within its target:

.. list-table::
   :header-rows: 1

   * - case
     - seed 1
     - seed 2
     - seed 3
     - target
   * - QPSK, CD provisioned
     - 18,688
     - 17,668
     - 19,718
     - 40,000
   * - 16QAM, CD provisioned
     - 18,688
     - 18,688
     - 18,688
     - 40,000
   * - QPSK, blind sweep
     - 59,648
     - 59,648
     - 60,678
     - 200,000
   * - 16QAM, blind sweep
     - 64,768
     - 59,648
     - 59,648
     - 200,000

At the full size the six CD-provisioned cases, run the same way with
``--size full``, locked at 19,711 cycles (QPSK, seeds 1 to 3) and at 19,711,
24,831 and 19,711 cycles (16QAM, seeds 1 to 3). The blind-sweep cases have
not been run at the full size since the change.

The rest of this section describes the run before that change.
``make targets-acq`` was run whole with the reset values of that time
(``FOE_CTRL`` 0x4903, ``EQ_STEP`` 0x0203, ``CPR_CTRL`` 0x203) and
the 6-bit adaptation windows of ``adapt.rst``. Every case locked within its
target, and ``make targets-acq`` exited with success. It took 2 h 37 min of wall time on a loaded
machine, 290 to 410 s of model time for a provisioned case and 1,070 to
1,370 s for a sweep case, with a peak of 0.74 GB.

.. list-table::
   :header-rows: 1

   * - Case
     - Seed
     - Carrier lock, cycles
     - Target
     - States (word of entry)
   * - QPSK, CD provisioned
     - 1
     - 18,688
     - 40,000
     - ``CD_SET`` 244, ``CLOCK`` 254, ``CMA`` 1,324, ``DD`` 13,324, ``CARRIER`` 17,324, ``TRACK`` 18,684
   * - QPSK, CD provisioned
     - 2
     - 18,688
     - 40,000
     - ``CD_SET`` 244, ``CLOCK`` 254, ``CMA`` 634, ``DD`` 12,634, ``CARRIER`` 16,634, ``TRACK`` 18,684
   * - QPSK, CD provisioned
     - 3
     - 18,688
     - 40,000
     - ``CD_SET`` 244, ``CLOCK`` 254, ``CMA`` 774, ``DD`` 12,774, ``CARRIER`` 16,774, ``TRACK`` 18,684
   * - 16QAM, CD provisioned
     - 1
     - 18,688
     - 40,000
     - ``CD_SET`` 244, ``CLOCK`` 254, ``CMA`` 894, ``DD`` 12,894, ``CARRIER`` 16,894, ``TRACK`` 18,684
   * - 16QAM, CD provisioned
     - 2
     - 18,688
     - 40,000
     - ``CD_SET`` 244, ``CLOCK`` 254, ``CMA`` 664, ``DD`` 12,664, ``CARRIER`` 16,664, ``TRACK`` 18,684
   * - 16QAM, CD provisioned
     - 3
     - 17,668
     - 40,000
     - ``CD_SET`` 244, ``CLOCK`` 254, ``CMA`` 484, ``DD`` 12,484, ``CARRIER`` 16,484, ``TRACK`` 17,664
   * - QPSK, blind sweep
     - 1
     - 59,648
     - 200,000
     - ``SWEEP`` 244, ``CLOCK`` 41,504, ``CMA`` 42,074, ``DD`` 54,074, ``CARRIER`` 58,074, ``TRACK`` 59,644
   * - QPSK, blind sweep
     - 2
     - 59,648
     - 200,000
     - ``SWEEP`` 244, ``CLOCK`` 41,504, ``CMA`` 42,514, ``DD`` 54,514, ``CARRIER`` 58,514, ``TRACK`` 59,644
   * - QPSK, blind sweep
     - 3
     - 60,678
     - 200,000
     - ``SWEEP`` 244, ``CLOCK`` 41,504, ``CMA`` 42,844, ``DD`` 54,844, ``CARRIER`` 58,844, ``TRACK`` 60,674
   * - 16QAM, blind sweep
     - 1
     - 61,698
     - 200,000
     - ``SWEEP`` 244, ``CLOCK`` 41,504, ``CMA`` 41,874, ``DD`` 53,874, ``CARRIER`` 57,874, ``TRACK`` 61,694
   * - 16QAM, blind sweep
     - 2
     - 59,648
     - 200,000
     - ``SWEEP`` 244, ``CLOCK`` 41,504, ``CMA`` 42,204, ``DD`` 54,204, ``CARRIER`` 58,204, ``TRACK`` 59,644
   * - 16QAM, blind sweep
     - 3
     - 59,648
     - 200,000
     - ``SWEEP`` 244, ``CLOCK`` 41,384, ``CMA`` 41,624, ``DD`` 53,624, ``CARRIER`` 57,624, ``TRACK`` 59,644

Against the tables below, 16QAM with the CD provisioned and seed 3 now
locks, at the 17,668 cycles that the proposed set gave it. Of the sweep
cases, 16QAM locks 3,070 cycles earlier with seed 1 and 4,090 cycles
earlier with seed 3 (against its run before the feed-forward), and QPSK
with seed 3 locks 1,040 cycles later than before the feed-forward. The
other cases lock at the same cycle as there, or ten cycles later than
before the feed-forward.

The runs above were made while firmware still wrote the 16QAM levels with
the format. The level registers now reset to 0 and follow the format, so
the targets set of 16QAM writes ``DEMAP_CTRL`` alone. The units get the
same committed set as before in all four cases at both sizes, which
``test_targets_firmware_commits_format_alone`` of ``test_regs.py`` checks
for the levels, so the model runs are unchanged. With the model and script
of 335fc6d the 16QAM cases were started with ``scripts/targets_acq.py --seeds 1 2 3 --case
16qam:provisioned --case 16qam:sweep`` on a heavily loaded machine, and the
provisioned case of seed 1 locked at 18,688 cycles with the states of the
table. The run was stopped for the machine time before the other cases,
and the QPSK cases were not run on that tree.

The tables below give the runs at the earlier reset values (``FOE_CTRL``
0x4603, ``EQ_STEP`` 0x0403, ``CPR_CTRL`` 0x103), with the slip track's
feed-forward in the model. Three cases of seed 1 ran in ``make
targets-acq``, which was stopped during the fourth for the machine time.
The other provisioned cases ran with the same script (``--seeds S --case
M:provisioned``, and ``--trace`` for 16QAM with seed 3, which only records
and does not change the run), and so did 16QAM with the sweep on seed 1
(``--seeds 1 --case 16qam:sweep``) and QPSK with the sweep on seed 2. The
other sweep cases were not run again after the feed-forward, and the second
table gives their figures of the earlier tree.

.. list-table::
   :header-rows: 1

   * - Case
     - Seed
     - Carrier lock, cycles
     - Target
     - States (word of entry)
   * - QPSK, CD provisioned
     - 1
     - 18,688
     - 40,000
     - ``CD_SET`` 244, ``CLOCK`` 254, ``CMA`` 1,324, ``DD`` 13,324, ``CARRIER`` 17,324, ``TRACK`` 18,684
   * - QPSK, CD provisioned
     - 2
     - 18,688
     - 40,000
     - ``CD_SET`` 244, ``CLOCK`` 254, ``CMA`` 634, ``DD`` 12,634, ``CARRIER`` 16,634, ``TRACK`` 18,684
   * - QPSK, CD provisioned
     - 3
     - 18,688
     - 40,000
     - ``CD_SET`` 244, ``CLOCK`` 254, ``CMA`` 774, ``DD`` 12,774, ``CARRIER`` 16,774, ``TRACK`` 18,684
   * - 16QAM, CD provisioned
     - 1
     - 18,688
     - 40,000
     - ``CD_SET`` 244, ``CLOCK`` 254, ``CMA`` 894, ``DD`` 12,894, ``CARRIER`` 16,894, ``TRACK`` 18,684
   * - 16QAM, CD provisioned
     - 2
     - 18,688
     - 40,000
     - ``CD_SET`` 244, ``CLOCK`` 254, ``CMA`` 664, ``DD`` 12,664, ``CARRIER`` 16,664, ``TRACK`` 18,684
   * - 16QAM, CD provisioned
     - 3
     - not declared in 40,000 (missed)
     - 40,000
     - ``CD_SET`` 244, ``CLOCK`` 254, ``CMA`` 484, ``DD`` 12,484, ``CARRIER`` 16,484, timeout to ``COARSE`` 24,484, ``CD_SET`` 24,564, ``CLOCK`` 24,634, ``CMA`` 25,094, ``DD`` 37,094
   * - QPSK, blind sweep
     - 1
     - 59,648
     - 200,000
     - ``SWEEP`` 244, ``CLOCK`` 41,504, ``CMA`` 42,074, ``DD`` 54,074, ``CARRIER`` 58,074, ``TRACK`` 59,644
   * - QPSK, blind sweep
     - 2
     - 59,648
     - 200,000
     - ``SWEEP`` 244, ``CLOCK`` 41,504, ``CMA`` 42,514, ``DD`` 54,514, ``CARRIER`` 58,514, ``TRACK`` 59,644
   * - 16QAM, blind sweep
     - 1
     - 64,768
     - 200,000
     - ``SWEEP`` 244, ``CLOCK`` 41,504, ``CMA`` 41,874, ``DD`` 53,874, ``CARRIER`` 57,874, ``TRACK`` 64,764

.. list-table::
   :header-rows: 1

   * - Case not run again
     - Seed
     - Carrier lock before the feed-forward, cycles
   * - QPSK, blind sweep
     - 3
     - 59,638
   * - 16QAM, blind sweep
     - 2 and 3
     - 59,638 and 63,738

The cases that ran again enter ``TRACK`` ten words later than before the
feed-forward. The QPSK sweep enters ``CLOCK`` ten words later as well,
before the carrier recovery has any say, so the shift comes from the
changes of the tree between the two runs and not from the feed-forward.
The dwells of ``CMA`` and ``DD`` are fixed and lock is declared at the step
tick that collects a monitor window, so carrier lock takes one of a few
values and the figures of different cases coincide.

At those reset values 16QAM with the CD provisioned and seed 3 missed, so
``make targets-acq`` failed. ``CARRIER`` timed out after 800 step ticks
and the retry had not locked by 40,000 cycles. Earlier diagnosis runs of this case
on the tree before the feed-forward declared carrier lock at 17,658 cycles
with ``--lock-slips 255`` and with ``--set FOE_CTRL=0x4903``, so the
equalizer had converged and only the slip counts of ``CARRIER`` kept the
lock criterion from being met.

The trace of the run (``--trace``) shows that these are slips of the phase
search against the carrier rather than false counts of the track. In
``CARRIER`` (words 16,484 to 24,484) the track declared 147 slips on 143
words, and X and Y slipped at different words on all but four of them,
where a false count after an NCO step falls on both at once. The frequency loop had lost the offset
there. The NCO frequency moved in 125 steps of 23.5 MHz rms (largest
88.5 MHz) between −54.6 and 159.4 MHz, 59 MHz on average, against the
150 MHz of the channel, so the residual offset reached 200 MHz. In ``DD``
it had averaged 156 MHz (86 MHz rms from the offset).

The frequency and carrier recovery models alone at P = 16
(``scripts/track_slips.py --size 16 --modulation 16qam --seed 3``) show the
same. With the reset ``FOE_CTRL`` the NCO steps were 28.5 MHz rms (largest
155 MHz), and over words 2,000 to 20,000 the carrier recovery slipped 222
times in X and 235 times in Y against the true carrier, while the track
counted 129 in each. With the NCO held (``--foe-ctrl 0x4602``) at a
residual offset of 150 MHz it slipped 238 and 211 times against the carrier
in 8,000 words, and at 100 and 50 MHz not once. The nine-group window of
the phase search (36 symbols) spans 0.17 turn of phase at 150 MHz, and
the estimate no longer holds the quadrant.

The cause is the scatter of the frequency estimate at the reduced size in
16QAM. The estimator takes two positions per word below P = 80
(``foe.rst``), so the 64-word reset window holds a quarter of the
differences that it holds at full size, and the fourth power of 16QAM adds
self-noise. With ``SMOOTH`` 4 the NCO then wanders by about 100 MHz. Two
fixes act at the cause: a longer estimator window in 16QAM (``FOE_CTRL``
0x4903, which locked this case at 17,658 cycles before the feed-forward),
or more estimator positions per word at the reduced size, which is a
change of ``dsc_foe``. The first is the present reset value, and the
first table above gives the case with it. The second is not made. A larger
``SEQ_LOCK.SLIPS`` would hide real slips and is not proposed.

Results at full size
~~~~~~~~~~~~~~~~~~~~

The full-size cases were run with the firmware set above and the slip track
of ``cpr.rst`` with the NCO frequency fed forward, by

.. code-block:: text

   scripts/targets_acq.py --size full --seed S --case M:provisioned --stop 26600 [--set NAME=VALUE ...] [--trace FILE]

``--stop`` ends the model at word 26,600 on the channel record of the full
40,000 words, so each case sees the same record as without it. A case that
has not entered ``TRACK`` when ``CARRIER`` times out, 8,000 words after
its entry and by word 26,167 in every run here, cannot lock within 40,000
cycles, because the retry passes ``COARSE``, ``CD_SET`` and ``CLOCK`` again
and then dwells 16,000 words in ``CMA`` and ``DD`` (``SEQ_DWELL``). Such a
case is counted as missed. The runs at the earlier reset values took 280
to 450 s of model time each.

On 09631fe, with the present reset values and the 6-bit adaptation windows
of ``adapt.rst``, every case declared carrier lock within 40,000 cycles.
Each run entered ``CD_SET`` at word 727 and ``CLOCK`` at word 737, and took
530 to 620 s of model time and 660 to 760 s of wall time on a loaded
machine, with a peak of 1.4 GB.

.. list-table::
   :header-rows: 1

   * - Case
     - Seed
     - Carrier lock, cycles
     - States (word of entry)
   * - QPSK
     - 1
     - 19,711
     - ``CMA`` 2,147, ``DD`` 14,147, ``CARRIER`` 18,147, ``TRACK`` 19,707
   * - QPSK
     - 2
     - 19,711
     - ``CMA`` 2,167, ``DD`` 14,167, ``CARRIER`` 18,167, ``TRACK`` 19,707
   * - QPSK
     - 3
     - 19,711
     - ``CMA`` 1,817, ``DD`` 13,817, ``CARRIER`` 17,817, ``TRACK`` 19,707
   * - 16QAM
     - 1
     - 19,711
     - ``CMA`` 1,897, ``DD`` 13,897, ``CARRIER`` 17,897, ``TRACK`` 19,707
   * - 16QAM
     - 2
     - 19,711
     - ``CMA`` 1,957, ``DD`` 13,957, ``CARRIER`` 17,957, ``TRACK`` 19,707
   * - 16QAM
     - 3
     - 21,761
     - ``CMA`` 2,117, ``DD`` 14,117, ``CARRIER`` 18,117, ``TRACK`` 21,757

Up to ``CARRIER`` every case entered each state at the same word as in the
runs below with ``FOE_CTRL`` 0x4903 and ``EQ_STEP`` 0x0203, made before the
29-group window and the 6-bit windows, and all but 16QAM with seed 3
locked at the same cycle. That case entered ``TRACK`` 2,050 words later.
Its monitor windows were not traced, so the criterion that its first
``CARRIER`` windows missed is not known.

At the earlier reset values (``FOE_CTRL`` 0x4603, ``EQ_STEP`` 0x0403,
``CPR_CTRL`` 0x103), four of the six cases declared carrier lock within
40,000 cycles and two missed it.

.. list-table::
   :header-rows: 1

   * - Case
     - Seed
     - Carrier lock, cycles
     - States (word of entry)
   * - QPSK
     - 1
     - 20,731
     - ``CMA`` 2,147, ``DD`` 14,147, ``CARRIER`` 18,147, ``TRACK`` 20,727
   * - QPSK
     - 2
     - missed
     - ``CMA`` 2,167, ``DD`` 14,167, ``CARRIER`` 18,167, timeout to ``COARSE`` 26,167
   * - QPSK
     - 3
     - 19,711
     - ``CMA`` 1,817, ``DD`` 13,817, ``CARRIER`` 17,817, ``TRACK`` 19,707
   * - 16QAM
     - 1
     - missed
     - ``CMA`` 1,897, ``DD`` 13,897, ``CARRIER`` 17,897, timeout to ``COARSE`` 25,897
   * - 16QAM
     - 2
     - 19,711
     - ``CMA`` 1,957, ``DD`` 13,957, ``CARRIER`` 17,957, ``TRACK`` 19,707
   * - 16QAM
     - 3
     - 19,711
     - ``CMA`` 2,117, ``DD`` 14,117, ``CARRIER`` 18,117, ``TRACK`` 19,707

Every run entered ``CD_SET`` at word 727 and ``CLOCK`` at word 737. With
``FOE_CTRL`` 0x4903 and ``EQ_STEP`` 0x0203 (``--set FOE_CTRL=0x4903 --set
EQ_STEP=0x0203``), the set that is proposed below and became the reset
values of both fields, and ``CPR_CTRL`` still 0x103, every case of seeds 1
to 3 locked. Seeds 4 and 5 are reported with the false
lock of the track below.

.. list-table::
   :header-rows: 1

   * - Case
     - Seed
     - Carrier lock, cycles
     - States (word of entry)
   * - QPSK
     - 1
     - 19,711
     - ``CMA`` 2,147, ``DD`` 14,147, ``CARRIER`` 18,147, ``TRACK`` 19,707
   * - QPSK
     - 2
     - 19,711
     - ``CMA`` 2,167, ``DD`` 14,167, ``CARRIER`` 18,167, ``TRACK`` 19,707
   * - QPSK
     - 3
     - 19,711
     - ``CMA`` 1,817, ``DD`` 13,817, ``CARRIER`` 17,817, ``TRACK`` 19,707
   * - 16QAM
     - 1
     - 19,711
     - ``CMA`` 1,897, ``DD`` 13,897, ``CARRIER`` 17,897, ``TRACK`` 19,707
   * - 16QAM
     - 2
     - 19,711
     - ``CMA`` 1,957, ``DD`` 13,957, ``CARRIER`` 17,957, ``TRACK`` 19,707
   * - 16QAM
     - 3
     - 19,711
     - ``CMA`` 2,117, ``DD`` 14,117, ``CARRIER`` 18,117, ``TRACK`` 19,707

The monitor windows of these runs (``--trace``) show what separates the two
sets. The figures are the monitor's SNR of both polarizations and the NCO
frequency ``F`` between the entry into ``DD`` and the end of the run.

.. list-table::
   :header-rows: 1

   * - Case
     - Set
     - SNR at the end of ``CMA``, dB
     - SNR in ``CARRIER``, dB
     - ``F`` in ``DD`` and ``CARRIER``, MHz
   * - QPSK, seed 1
     - reset
     - 13.7, 13.8
     - 12.9 to 13.1
     - 129 to 167
   * - QPSK, seed 1
     - proposed
     - 13.7, 13.8
     - 13.8 to 13.9
     - 156 to 163
   * - QPSK, seed 2
     - reset
     - 13.8, 13.9
     - 13.2 to 13.4
     - 133 to 167
   * - QPSK, seed 2
     - proposed
     - 13.8, 13.9
     - 14.0
     - 150 to 154
   * - QPSK, seed 3
     - reset
     - 13.7, 13.8
     - 12.6 to 12.7
     - 145 to 182
   * - QPSK, seed 3
     - proposed
     - 13.7, 13.8
     - 13.8 to 13.9
     - 145 to 150
   * - 16QAM, seed 1
     - reset
     - 17.6, 17.8
     - 10.3 to 14.5
     - −272 to 828
   * - 16QAM, seed 1
     - proposed
     - 17.6, 17.8
     - 18.9 to 19.1
     - 129 to 156
   * - 16QAM, seed 2
     - reset
     - 17.6, 17.9
     - 14.5 to 14.9
     - 56 to 203
   * - 16QAM, seed 2
     - proposed
     - 17.7, 18.0
     - 18.9 to 19.1
     - 142 to 162
   * - 16QAM, seed 3
     - reset
     - 17.5, 17.5
     - 14.6 to 14.9
     - 52 to 207
   * - 16QAM, seed 3
     - proposed
     - 17.4, 17.5
     - 18.8 to 18.9
     - 146 to 164

Lost frequency offset of 16QAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

16QAM with seed 1, the case that lost its offset, was run with the fields
below in place of their reset values (``--set``). Every other field kept
its reset value.

.. list-table::
   :header-rows: 1

   * - Change from the reset values
     - Carrier lock, cycles
     - SNR in ``DD`` and ``CARRIER``, dB
     - ``F`` in ``CARRIER``, MHz
     - Slips in the ``CARRIER`` windows
   * - none
     - missed
     - 15.1 to 17.6, 10.3 to 14.5
     - −272 to 828
     - 7, 4, 57, 77, 18, 9, 4, 6
   * - ``FOE_CTRL`` 0x4903
     - 19,711
     - 15.3 to 17.5, 14.8 to 15.2
     - 149 to 165
     - 0, 0
   * - ``EQ_STEP`` 0x0202
     - missed
     - 17.3 to 19.0, 18.7 to 19.1
     - 82 to 239
     - 8, 7, 8, 6, 0, 2, 9, 4
   * - ``FOE_CTRL`` 0x4903, ``EQ_STEP`` 0x0203
     - 19,711
     - 17.8 to 19.0, 18.9 to 19.1
     - 150 to 157
     - 0, 0
   * - ``FOE_CTRL`` 0x4703, ``EQ_STEP`` 0x0203
     - missed
     - 17.8 to 19.0, 18.8 to 19.1
     - 110 to 207
     - 5, 4, 8, 2, 6, 0, 5, 1
   * - ``FOE_CTRL`` 0x4803, ``EQ_STEP`` 0x0203
     - 22,781
     - 17.9 to 19.0, 18.8 to 19.1
     - 155 to 185
     - 0, 4, 4, 0, 0
   * - ``FOE_CTRL`` 0x4A03, ``EQ_STEP`` 0x0203
     - 19,711
     - 17.9 to 19.1, 18.9 to 19.1
     - 153 to 156
     - 0, 0
   * - ``FOE_CTRL`` 0x4903, ``EQ_STEP`` 0x0303
     - 19,711
     - 17.6 to 18.0, 17.8 to 18.1
     - 150 to 159
     - 0, 0
   * - ``FOE_CTRL`` 0x4903, ``EQ_STEP`` 0x0405, ``FE_GAIN_X`` and ``FE_GAIN_Y`` 0x2000
     - 19,711
     - 17.7 to 19.0, 18.9 to 19.1
     - 152 to 158
     - 0, 0
   * - ``FOE_CTRL`` 0x6603 (``SMOOTH`` 6), ``EQ_STEP`` 0x0203
     - 22,781
     - 17.8 to 19.0, 18.8 to 19.1
     - 153 to 187
     - 2, 3, 3, 0, 0

The equalizer has converged when ``DD`` begins. The CMA reaches an SNR of
17 dB by word 6,300 and holds 17.4 to 18.0 dB up to the commit of ``DD``
(EVM 0.13). From there two effects feed each other.

- At the reset gain of 1.0 the DD step (``MU_DD`` 4) is a quarter of the
  step of the earlier firmware set (gain 2.0, ``MU_DD`` 4) relative to the
  taps (``adapt.rst``). In every 16QAM run with ``MU_DD`` 4 the SNR fell by
  2.0 to 2.4 dB over the 4,000 words of ``DD``, whatever ``FOE_CTRL`` was,
  while with ``MU_DD`` 3 it held 17.6 to 18.1 dB and with ``MU_DD`` 2 it
  rose to 19 dB. This points to a grid update that lags the rotating
  polarization of the reference channel. A run without the rotation was not
  made. QPSK loses less in the same way (13.7 to 12.6 dB on seed 3).
- The 64-word estimates of the frequency loop (``AVG`` 6) scatter by 170 to
  240 MHz rms about the offset in ``DD``, mostly the self-noise of the
  fourth power of 16QAM (50 to 60 MHz in QPSK). With ``SMOOTH`` 4 the NCO
  then wanders up to about 100 MHz from the offset. The track of ``cpr.rst``
  predicts the phase of the last group of a word, so a residual offset
  spreads the distances of the earlier groups (195 at 20 MHz), and above
  about 50 MHz that spread with the noise passes the slip limit. With
  ``MU_DD`` 2 and ``AVG`` 6 the equalizer held 19 dB, but ``F`` moved
  between 82 and 239 MHz and seven of the eight ``CARRIER`` windows counted
  slips, at a median residual of 44 MHz at the slip words against 25 MHz
  over all words of ``CARRIER``.

With both at their reset values the equalizer's SNR on seed 1 had fallen to
15.1 dB by the end of ``DD``, the estimator's input degraded with
it, and the frequency loop ran away. In ``CARRIER`` 54 of the 125 estimates
lay more than 500 MHz from the offset, ``F`` moved between −272 and
828 MHz, and the SNR fell to 10.3 dB. The tracking update only follows the
estimates, so the averaging window and the equalizer's input decide the
outcome. Seeds 2 and 3 started the same way (``F`` between 52 and 207 MHz,
SNR 14.5 to 14.9 dB) and locked in the first two windows of ``CARRIER``, so
their lock at the reset values rests on a thin margin.

The single change that fixes the case is ``FOE_CTRL.AVG`` 9 (0x4903). It
lowers the estimate scatter in ``DD`` to about 60 MHz rms and the NCO steps
to a few megahertz, and it also locked seeds 2 and 3 of 16QAM with the
reset ``EQ_STEP`` (19,711 cycles each, SNR 14.8 to 15.2 dB at lock). The
equalizer still loses SNR in ``DD`` at the reset step, which ``MU_DD`` 2
removes, so both fields are proposed.

On seed 1 with ``MU_DD`` 2, ``AVG`` 7 missed, ``AVG`` 8 locked three
windows later after two windows with slips, and ``AVG`` 9 and 10 locked in
the first two windows. ``SMOOTH`` 6 with ``AVG`` 6, whose loop time
constant is 4,096 words against 8,192 words for ``AVG`` 9 with ``SMOOTH``
4, locked three windows later after three windows with slips. ``MU_DD`` 3
and 2 both locked with ``AVG`` 9. The front-end gain is not the cause,
because gain 2.0 with ``EQ_STEP`` 0x0405 (the same step relative to the
taps as ``MU_DD`` 2 at 1.0) and ``AVG`` 9 locked in the same way. With
``MU_DD`` 2, ``AVG`` 8 and 10 also locked 16QAM with seeds 2 and 3 at
19,711 cycles, and QPSK with seed 2 locked with ``AVG`` 10 as with 9.
The other settings of the table were run on 16QAM with seed 1 only.

At the reduced size the six provisioned cases with the proposed set
(``scripts/targets_acq.py --seeds 1 2 3 --case qpsk:provisioned --case
16qam:provisioned --set FOE_CTRL=0x4903 --set EQ_STEP=0x0203``) locked at
18,688 cycles, and 16QAM with seed 3, which missed with the reset values in
the table above, at 17,668 cycles. The reduced-size sweep cases were not
run with the proposed set.

Track held off its phase
~~~~~~~~~~~~~~~~~~~~~~~~

QPSK with seed 2 missed with the reset values for another reason. From word
3,321 in ``CMA`` to the end of the run the track of one polarization
counted a slip every 5 words, about 200 per monitor window, with distances
of 3,700 to 7,200 repeating every five words, while the other polarization
counted 4 slips in ``CARRIER``. The track's slope was off by about 4/5 of
the 4-turn range of ``T`` per word. The error ``e`` of ``cpr.rst`` is taken
modulo 2^22, so over the five words of that cycle its values sum to about
zero and the second-order loop keeps the wrong slope. Without the
feed-forward the steps of the NCO frequency moved the track, and the
earlier run of this case counted one slip in every second window.
``dv/tests/test_cpr_track.py`` shows the same on the track model alone. A
single word after the seed word carries a phase of 4/m of the range, and
every later word a constant phase with noise. For m = 5 the track counts a
slip every 5 words, and for m = 3 it stays more than 256 from the phase
without counting at all, so it would also miss true slips. Both cases were
expected failures against the earlier rule of ``cpr.rst``, and they passed
when the track seeded itself again after a declared slip. ``cpr.rst`` now
limits the slope of the track to an eighth of a turn per word, well inside
the slope error that the loop pulls in, and seeds the phase of the track
again after 128 words in a row outside. Both cases pass with that rule.

As a diagnosis the track was patched to seed itself again, as at words 0
and 1, at every word that declares a slip. With that patch and the reset
values QPSK with seed 2 declared carrier lock at 19,711 cycles (``CARRIER``
18,167, ``TRACK`` 19,707). With the proposed set and no patch the same case
did not fall into the false lock and locked at 19,711 cycles, but nothing
in the proposed set prevents it.

The proposed set was also run on seeds 4 and 5. 16QAM locked at 19,711
cycles with both seeds and QPSK with seed 4 at 18,681 cycles, but QPSK with
seed 5 missed (``CMA`` 2,107, ``DD`` 14,107, ``CARRIER`` 18,107, timeout to
``COARSE`` 26,107). The SNR held 13.8 to 14.0 dB and ``F`` stayed between
151 and 155 MHz in ``CARRIER``, yet six of its eight windows counted slips.
Both tracks had fallen into the false lock of m = 3 by word 2,476 in
``CMA``: their distances cycled through about 480, 5,700 and 5,200 for the
rest of the run, and a slip was counted whenever the smallest of them
dropped below 256 and the next one passed 512. With the track patched as
above the same case declared carrier lock at 19,711 cycles (``CARRIER``
18,107, ``TRACK`` 19,707). With the slope limit and the lost-track seed of
``cpr.rst`` and the reset values, QPSK with seed 5 declared carrier lock at
19,711 cycles (``CMA`` 2,107, ``DD`` 14,107, ``CARRIER`` 18,107, ``TRACK``
19,707; ``scripts/targets_acq.py --size full --seed 5 --case
qpsk:provisioned --stop 40000``). With the same rule seed 1 in both formats
and seed 2 in QPSK declared carrier lock at 19,711 cycles, as before it
(``--stop 26600``). Seed 3 and seed 2 in 16QAM were not run again.

Blind sweep at full size
~~~~~~~~~~~~~~~~~~~~~~~~

The sweep cases were run whole, on the record of the full 200,000 words,
with

.. code-block:: text

   scripts/targets_acq.py --size full --seed S --case M:sweep --stop 200000

On 09631fe, with the present reset values and the 6-bit adaptation windows,
every case that was run declared carrier lock within 200,000 cycles. Each
run took 1,100 to 2,130 s of model time and 1,490 to 2,610 s of wall time
on a loaded machine, with a peak of 3.4 GB. QPSK with seed 3 and 16QAM
with seeds 2 and 3 were not run for the machine time.

.. list-table::
   :header-rows: 1

   * - Case
     - Seed
     - Carrier lock, cycles
     - States (word of entry)
   * - QPSK
     - 1
     - 68,861
     - ``SWEEP`` 727, ``CLOCK`` 50,197, ``CMA`` 51,407, ``DD`` 63,407, ``CARRIER`` 67,407, ``TRACK`` 68,857
   * - QPSK
     - 2
     - 68,861
     - ``SWEEP`` 727, ``CLOCK`` 50,197, ``CMA`` 51,657, ``DD`` 63,657, ``CARRIER`` 67,657, ``TRACK`` 68,857
   * - 16QAM
     - 1
     - 68,861
     - ``SWEEP`` 727, ``CLOCK`` 50,197, ``CMA`` 51,427, ``DD`` 63,427, ``CARRIER`` 67,427, ``TRACK`` 68,857

The cases of seed 1 entered every state at the same word as with the
proposed set below.

At the earlier reset values the QPSK sweep case with seed 1 declared
carrier lock at 73,981 cycles (target 200,000), with ``SWEEP`` 727,
``CLOCK`` 50,197, ``CMA`` 51,407, ``DD`` 63,407, ``CARRIER`` 67,407 and
``TRACK`` 73,977. Four of the first five ``CARRIER`` windows counted one
to three slips at an SNR of 12.4 to 12.7 dB, against 13.7 to 14.0 dB in
the same case with the proposed set below. The record peaked at 3.4 GB and
the run took 1,126 s of model time.

With the proposed set (``--set FOE_CTRL=0x4903 --set EQ_STEP=0x0203``) and
``CPR_CTRL`` still 0x103 the QPSK and the 16QAM sweep cases with seed 1
both declared carrier lock at 68,861 cycles, in the first two ``CARRIER``
windows, with ``SWEEP`` 727,
``CLOCK`` 50,197, ``CMA`` 51,407 (16QAM 51,427), ``DD`` 63,407 (63,427),
``CARRIER`` 67,407 (67,427) and ``TRACK`` 68,857. In 16QAM ``F`` was still
14 to 28 MHz below the offset in ``DD`` and ``CARRIER``. The sweep cases of seeds 2 and 3 were not
run with that set.

RTL match at full size
~~~~~~~~~~~~~~~~~~~~~~

``test_top_seq_targets_full`` (``verification_top.rst``) runs the full-size
RTL on the first 20,000 cycles of the seed 1 runs of ``targets_acq.py``,
with the channel record and the firmware set of the script. On 09631fe
every clock step, sequencer and monitor status word and LLR word of all
four cases equalled the model. With the CD provisioned both formats
entered ``TRACK`` at word 19,707, which is carrier lock at 19,711 cycles
by the count of ``targets_acq.py``, 16QAM after 68 clock steps and QPSK
after 117. With the blind sweep both formats were still in ``SWEEP`` at
cycle 20,000, with no clock step and every LLR word zero. The rest of the
sweep, the clock lock and carrier lock after it and the other seeds were
run on the model only. The slope limit and the lost-track seed of the
slip track came after 09631fe. With them (1bb26f1) both cases of
``test_top_seq_full`` matched the model over their 20,000 cycles, and so
did the two CD-provisioned cases of ``test_top_seq_targets_full``, both
entering ``TRACK`` at word 19,707 as before. Its blind-sweep cases had not
finished on 1bb26f1 when this was written.

Slip counts at full size
~~~~~~~~~~~~~~~~~~~~~~~~

Before the feed-forward of ``cpr.rst`` was specified, the slips that kept
``CARRIER`` from declaring lock at full size were counted by the slip track,
not made by the carrier recovery. The track predicts the unwrapped phase of
the next word from its slope, and its gains act once per word. Every
tracking update of the frequency recovery moves the NCO frequency in one
step (``foe.rst``), which changes the slope of the unwrapped phase by
(P/2)·ΔF per word at once. Without the feed-forward the track follows that
change only over several words, and the distance of the phase from the
prediction grows meanwhile. With ``TRACK_SHIFT`` 3 the smallest step of the
NCO frequency that then passes the slip limit is 9 MHz at P = 160 (16 MHz
with ``TRACK_SHIFT`` 2, 5 MHz with 4) and 89 MHz at P = 16, because a word
holds ten times more symbols at full size. Both polarizations see the same
NCO, so they count such a slip at the same word. The feed-forward lowers the
track's phase and slope by ``c = (P/2)·(F − F')`` at the word whose NCO
frequency changed, and the model of ``dv/dsc_model/cpr.py`` contains it.
With the feed-forward in the RTL and the model, ``test_cpr.py`` (seeds 1
to 3, with the NCO step cases), ``test_cpr_bps.py`` (P = 16 with seeds 1
to 3, and P = 32) and ``test_cpr_smoke.py`` passed, every output equal to
the model. ``test_top_seq.py`` and ``test_top_acq.py`` have not
been run with it, because their ``dsc_top`` build did not finish in the
machine time available.

``scripts/track_slips.py`` runs the bit-accurate frequency and carrier
recovery models alone at P = 160 on 20,000 words of symbols with the
reference offset of 150 MHz, 2 × 100 kHz linewidth and an NCO started
31 MHz below the offset, with ``TRACK_SHIFT`` 3. It counts the words after
word 2,000 at which the track declares a slip in either polarization, once
with the feed-forward and once on the same unwrapped phases with the NCO
frequency held, which is the track without it. It also counts the
quarter-turn changes of the carrier recovery's phase against the true
carrier, taken as in ``make targets-slips``. The script fails if the track
with the feed-forward counts a slip, and also if that count differs from the
slip count of ``CprModel`` itself.

.. list-table::
   :header-rows: 1

   * - Format, Es/N0
     - ``FOE_CTRL``
     - Seed, words
     - NCO steps, rms and largest
     - Words with a track slip, with the feed-forward (X, Y)
     - The same without it (X, Y)
     - Slips against the carrier (X, Y)
   * - 16QAM, 20 dB
     - reset (``AVG`` 6, ``SMOOTH`` 4)
     - 1, 12,000
     - 10.3 and 35.3 MHz
     - 16 (10, 11)
     - 98 (79, 80)
     - 0, 0
   * - 16QAM, 20 dB
     - reset
     - 2, 20,000
     - 10.5 and 35.0 MHz
     - 39 (27, 21)
     - 160 (127, 124)
     - 0, 0
   * - 16QAM, 20 dB
     - 0x4903 (``AVG`` 9)
     - 1, 20,000
     - 4.1 and 8.9 MHz
     - 0
     - 5 (4, 5)
     - 0, 0
   * - QPSK, 14 dB
     - reset
     - 1, 20,000
     - 2.6 and 8.1 MHz
     - 1 (1, 1)
     - 6 (3, 3)
     - 0, 0
   * - QPSK, 14 dB
     - reset
     - 2, 20,000
     - 2.6 and 7.5 MHz
     - 0
     - 4 (3, 3)
     - 0, 0

The rows were run with ``scripts/track_slips.py --modulation M --seed S``
(``--words 12000`` for the first, ``--foe-ctrl 0x4903`` for the third). No
slip against the true carrier occurred, so every count is a false slip of
the track. The feed-forward removes 76 to 100 % of them, but not all, so the
first, second and fourth runs fail. QPSK with seed 3 and the runs with
``TRACK_SHIFT`` 2 were not repeated with the feed-forward.

The counts that remain do not come from the word of an NCO step. At that
word the feed-forward lowers ``T`` by ``c`` at once, while each group is
turned by the new frequency only from its own position on, so the first
groups of the word lie up to ``c`` above the track (``c`` = 512 for a step
of 50 MHz at P = 160). In the first run of the table, however, none of the
10 words with a slip in X and one of the 11 in Y was the word of a step
(``Polarization`` of the model run again on the recorded phases, outside
the script), and leaving ``O`` as it was at the words of a step removed one
count. They come from the spread of the distances inside a word at a residual
offset (``cpr.rst`` gives 195 at 20 MHz against the limit of 512). In the
same run every word that still counted a slip had a residual offset of
31 to 48 MHz after the NCO, reached 0 to 57 words after the last step,
with a largest distance of 514 to 600, while only 19 % of the counted words
had a residual offset above 30 MHz and 5 % above 40 MHz (residual offset
taken as 150 MHz less the NCO frequency). The frequency loop of the reset
window in 16QAM therefore leaves the NCO far enough from the offset for the
single prediction per word to reach the limit. The 512-word window
(``FOE_CTRL`` 0x4903) counted none, and a distance taken from the track at
each group's own position would remove the spread, but neither is changed
here.

Before the feed-forward was specified, the full-size acquisition was run
with a feed-forward patched into the model and the firmware set above.
QPSK with seed 2 then declared carrier lock at 19,711 cycles (``CARRIER``
18,167, ``TRACK`` 19,707), where it had missed. 16QAM with seed 1 still
missed (``CARRIER`` 17,897, timeout at 25,897), as the lost offset
described above leads one to expect. The full-size acquisition with the
specified feed-forward is under Results at full size.

Sweep alone at full size
~~~~~~~~~~~~~~~~~~~~~~~~

Before a sweep case was run whole (above), the sweep alone was timed with ``scripts/sweep_time.py --modulation qpsk`` and
``--modulation 16qam``, each also with ``--seed 2``. The script runs the
sweep case for 52,000 words on a 26,000-word record repeated once. The
sequencer holds the clock loop until the sweep ends, so no clock step moves
the sampling instant before ``CLOCK``. The run is therefore exact up to
``CLOCK`` apart from the join, which falls in the blocks scored for one fine
candidate (block 2,600).

.. list-table::
   :header-rows: 1

   * - Case
     - Seed
     - Sweep, words
     - Budget (``SEQ_TIMEOUT_B.SWEEP``)
     - Result, ps/nm
   * - QPSK
     - 1
     - 49,450
     - 160,000
     - 24,750
   * - QPSK
     - 2
     - 49,450
     - 160,000
     - 25,250
   * - 16QAM
     - 1
     - 49,450
     - 160,000
     - 25,000
   * - 16QAM
     - 2
     - 49,450
     - 160,000
     - 25,000

The length agrees with the count that follows from ``cd_est.rst`` and
``sequencer.rst``. The first candidate takes effect 143 words after the entry
into ``SWEEP``, because the commit of the owned values written at the entry
(δ and the NCO preload) holds the tracker for 129 words. Every candidate
then lasts 137 blocks, the F + 2^ACC = 130 blocks that are flushed or counted
and 7 more up to the block at which the next candidate takes effect.
``CLOCK`` is entered 1,357 words after the block of the last candidate, so
the 36 candidates take 143 + 35 · 1,370 + 1,357 = 49,450 words. The same
count, with the commit hold and latch word of the reduced size, gives the
41,230 words measured there.

Both QPSK results lie one fine step (250 ps/nm) from the link, on either
side, where ``cd_est.rst`` expects the best fine candidate within 125 ps/nm.
The energies of the other fine candidates were not recorded, so it is not
known whether the cost is flat near its peak or biased. With the CD
provisioned at each sweep's result (``targets_acq.py --size full --case
qpsk:provisioned --seq-cd 24750``, and ``--seed 2 --seq-cd 25250``), QPSK
declared carrier lock 18,330 and 19,350 words after its entry into
``CLOCK``. Added to the entry into ``CLOCK`` after the sweep (word 50,817)
this puts the QPSK lock with the blind sweep at about 69,150 and 70,170
cycles, within 200,000. This is an estimate from two runs per seed, not a
run of the case. 16QAM with the sweep is expected to fail for the slips
found with the CD provisioned.

Not covered
-----------

- Saturation of ``SEQ_TIMEOUT_COUNT``, ``MON_SLIP_COUNT`` and
  ``MON_LOL_COUNT`` at the top level, which needs 65,535 events per run.
  It is tested at the unit level only.
- An event in the same cycle as the write that clears its bit of
  ``IRQ_STATUS``.
- A change of ``SCALE_AUTO`` while in ``TRACK``.
- The top-level cases at full size other than those of
  ``verification_top.rst``, the full-size RTL match of the acquisition
  model beyond the first 20,000 cycles of the seed 1 runs of
  ``targets_acq.py``, the full-size RTL with the slope limit of the slip
  track, and the sweep cases at full size run to carrier lock apart from
  seeds 1 and 2 of QPSK and seed 1 of 16QAM on the model.
- Gaps other than random at a density of 0.8 at the top level, and seed 2 of
  the loss-of-lock, timeout and soft-reset tests.
