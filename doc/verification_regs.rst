Register file verification
==========================

The register file, the commit path and the resets are checked by one cocotb
bench, ``tb_regs``, against a cycle model of the register file written from
Interface, ``dv/dsc_model/regs.py``. The same cases run on ``dsc_ctrl`` alone
(``test_regs_ctrl``) and on ``dsc_top`` (``test_regs_top``).

Register model
--------------

The model holds every register of the map with its address, access type,
reset value at the built N, writable bits, and whether it is a shadow or a
datapath-backed (*dp*) register. It keeps the shadow, pending and committed
sets, ``STATUS``, the epoch, the root word count and the interrupt state, and
advances one clock per call. Within a cycle an APB write is ordered before the
root tick, as Interface, Configuration and commits requires for a commit in
the cycle of a latch point. It also keeps the committed copy of the
sequencer's owned words, latched at a latch point at which the owned bus
differs from it.

A commit accepted before the root tick of word w takes effect at block
b = max(1, ceil((w + lead)/10)) when no commit is in flight. It is latched on
word 10b − lead, and the committed set is recorded as ``configs[b]`` for the
chain model. The commit stays in flight until the root tick of word
10b + ``CHAIN_LATENCY`` + 4, where ``BUSY`` clears, ``COMMIT_DONE`` is raised
and a waiting commit can be latched in the same tick.

Model checks in ``test_regs.py`` compare the register table with the map of
Interface, Register map and with ``sw/include/dsc_regs.h``, the levels in use
against Interface, Levels of the format, and the firmware set of ``make
targets-acq`` (it changes only ``SEQ_CTRL``, ``SEQ_CD`` and ``DEMAP_CTRL``
and gives the units the levels of its format). ``test_model_release_word``
checks the release of a commit on a latch point, which no build reaches.

Bench
-----

The APB3 master of ``dv/dsc_tb/apb.py`` drives a setup and an access phase,
waits for PREADY for at most 64 cycles and runs queued transfers back to
back. A scoreboard runs in the read-only phase of every cycle, passes what
happened at the pins to the model and compares:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Check
   * - PRDATA, PSLVERR
     - equal to the model for every completed transfer
   * - PREADY
     - low while ``rst`` is high; in an access low only for a *dp* access
       sampled in the last ``rst`` cycle or set up in the first two cycles
       after it, or set up in the first two cycles after the write that clears
       ``SRST``, which completes exactly in the fourth cycle after that ``rst``
       cycle or write
   * - ``irq``
     - high exactly when a bit is set in both ``IRQ_STATUS`` and
       ``IRQ_ENABLE``
   * - ``cfg_committed``
     - the model's committed set overlaid with the owned bits, outside the
       soft reset
   * - ``srst``, ``root_first``, ``root_epoch``, tap command outputs
     - equal to the model (``dsc_ctrl`` alone)
   * - ``done_*``
     - the last unit has shown the first word of the new epoch before the
       model releases the commit

On ``dsc_top`` the bench also collects the FE and CD buses and compares
``first`` and ``epoch`` with the block schedule and the data exactly with the
chain model, run on the words accepted since the last reset and the sets
that the register model recorded per block. On ``dsc_ctrl`` alone the bench
stands in for the tick tree, the chain and the units' status.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Stimulus and check
   * - ``reset_values``
     - every register reads its reset value after a hardware reset from
       random state
   * - ``access_types``
     - all ones, zero and random words to every register: writable masks,
       reserved bits, RO writes refused with PSLVERR, W1C, ``COMMIT``
   * - ``unmapped_and_unaligned``
     - every unmapped and unaligned address completes with PSLVERR and zero
       data and changes nothing
   * - ``pready_during_reset``, ``read_held_across_reset``
     - transfers set up in, just before and in the first cycle after
       ``rst``
   * - ``hw_reset_wait_states``
     - resets of 1 to 6 cycles, each with one transfer held through ``rst``
       or set up in its last cycle or one of the three after it: three,
       three, two, one and no wait states for a *dp* register, all completing
       in the fourth cycle after ``rst``, none for any other register, and
       every write kept. Reads of ``SEQ_TIMEOUT_COUNT``, ``MON_LOL_COUNT``
       and ``MON_TAP`` held or set up up to two cycles after ``rst`` give
       exactly one read strobe after ``rst``, in its third cycle, read 0 and
       leave the ``MON_TAP`` pointer at 1 (values on ``dsc_top`` only).
       Unmapped and unaligned addresses of the status and direct windows held
       or set up in the last cycle complete with PSLVERR and no wait states
   * - ``interrupt``
     - enable and W1C writes meeting events in the same cycle; an event in
       the cycle of its clear leaves the bit set
   * - ``commit_positions``
     - a commit at every word position of a hop, in the root tick's cycle and
       the one before: latch word and block, ``COMMIT_BLOCK``, ``EPOCH``,
       ``STATUS``, ``COMMIT_DONE``, and on ``dsc_top`` the FE and CD words
   * - ``commit_pending_and_refused``
     - A committed, B committed while A is in flight, a third ``COMMIT``
       refused with PSLVERR, C written while B waits: the units get exactly
       A then B and the shadow reads C
   * - ``shadow_write_after_commit``
     - a whole shadow set written right after ``COMMIT`` under gaps never
       reaches the committed set
   * - ``soft_reset_access_rules``
     - every *dp* access and ``COMMIT`` refused during the soft reset, shadow
       writes accepted, a pending commit applied (``SRST_APPLIED``), every
       *dp* register accessible from the first transfer after release
   * - ``soft_reset_wait_states``
     - accesses set up one, two and three cycles after the write that
       clears ``SRST``: two, one and no wait states for a *dp* register,
       none for any other
   * - ``soft_reset_commit_in_flight``
     - ``SRST`` while a commit is between the front end and the last unit,
       then ``COMMIT`` in the first transfer after release: the units run the
       committed set as epoch 0 and the new commit takes effect at block 1
   * - ``resets_in_mid_traffic``
     - hardware and soft resets alone under ADC words and APB traffic, with
       accesses in the first cycle after each
   * - ``owned_fields``
     - firmware and sequencer changes of owned words at one latch point, a
       deferred firmware ``CD_VALUE``, a soft reset (``dsc_ctrl`` only)
   * - ``format_levels``
     - five commits of format and level words: a level of 0 is the level of
       the committed format, and format and levels change together
   * - ``id_register``, ``tap_snapshot_reset``
     - ``ID`` reads ``BLOCK`` 0x445343 and ``VERSION`` 0x02 and refuses
       writes; the tap read registers reset to 0
   * - ``tap_busy_after_command``
     - ``SNAP``, ``WRITE``, ``INIT`` and two more ``SNAP`` commands without
       words, each followed by back-to-back ``EQ_STATUS`` reads, with the tick
       of a word in the cycle after the write (which must not execute the
       command), two cycles after it, and later: ``TAP_BUSY`` in every read
       against Interface, Direct datapath access, and the snapshot of every
       tap address against the adaptation model (``dsc_top`` only)
   * - ``tap_command_at_reset_end``
     - after words, resets of 1 to 6 cycles with ``SNAP`` held through
       ``rst`` and set up in its last cycle and the three after it, and
       ``WRITE`` and ``INIT`` held and set up in the last cycle, then no
       words until the command has completed: the wait states, ``TAP_BUSY``
       until the tick of the next word, and snapshot taps 7, 52, 0 and 22
       against the adaptation model, the first two at the start setting
       (``dsc_top`` only). After a one-cycle reset each command is also held
       through ``rst`` after a ``SNAP`` that left ``TAP_BUSY`` set without
       words, and must be accepted and executed as above
   * - ``stat_read_after_short_reset``
     - ``FE_STAT_CTRL`` = 0 committed, words flowing, resets of one and two
       cycles with an ``FE_STAT_COUNT`` read held through ``rst`` or set up
       in its last cycle or the three after it: the read returns 0 with the
       wait states above (``dsc_top`` only)
   * - ``datapath_after_commits``
     - four random front-end and CD sets committed under gaps: FE and CD
       words equal to the chain model (``dsc_top`` only)
   * - ``frontend_commit_word``
     - one gain commit at full rate: the FE output matches the model with the
       commit at block b and differs at b ± 1 (``dsc_top`` at full size
       only, ``test_regs_top_full``)

``rtl/sva/dsc_ctrl_chk.sv`` checks the wait states after either reset, the
``ID`` value and the level words on ``cfg_committed`` in every simulation.
With the whole chain built no commit is released on a latch point (the
release is at word 10b + 126 at full size and 10b + 121 at the reduced size),
so that case is checked on the model only.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 36 20 44

   * - Test
     - Target
     - Result
   * - ``test_regs_ctrl`` seeds 1 and 2, model checks
     - ``make test``
     - every case equal to the model; no expected failure
   * - ``test_regs_top`` seed 1
     - ``make test``
     - every case equal to the model and the chain model
   * - ``test_regs_top_full`` (``reset_values``, ``commit_positions``,
       ``commit_pending_and_refused``, ``frontend_commit_word``)
     - ``make test-slow``
     - not run on the present RTL
