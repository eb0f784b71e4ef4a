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

Where the document can be read two ways the model takes the reading below.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading in the model
   * - loss of lock in ``TRACK`` before the state is settled
     - a re-seed or ``timing_lock`` low is a loss of lock at any step tick
       in ``TRACK``, and only the window count waits for the state to settle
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

The SNR and EVM checks beyond the model use the expected window result for
rounded Gaussian noise, summed over every input level, so the decision
errors at low SNR are included. The SNR of each window must lie within four
standard errors of that expectation (0.27 dB for 16,384 components) and
within 0.1 dB more of the channel's Es/N0. ``monitor.rst`` states no
accuracy, so these bounds come from the statistics of the window, not from
the specification. DGD must give the delay within 5 %, and PDL within
0.3 dB, which is the resolution of the tap sums after the shift by four at
the amplitudes used.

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
   scripts/mutants.py run M37 M38

Results
-------

At 16/256 both seeds of both benches match their model in every cycle. The
sequencer bench takes about 10 s per seed and the monitor bench about 50 s.
The full-size variants (marked slow) were not run.

``test_seq_model_timeout_lowered`` is an expected failure. The unit times out
at the next step tick as the model does (checked once with the checker left
out), but the checker assertion ``a_age_below_timeout`` fails in the cycle
after the lower timeout arrives.

Not covered
-----------

- Saturation of ``SEQ_TIMEOUT_COUNT``, ``MON_SLIP_COUNT`` and
  ``MON_LOL_COUNT`` at 0xFFFF, which needs 65,535 events per run.
- A change of ``SCALE_AUTO`` while in ``TRACK``.
- The sequencer and monitor inside ``dsc_top``, with the commit tracker of
  ``dsc_ctrl`` in place of the bench tracker.
