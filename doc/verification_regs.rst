Register file verification
==========================

The register file, the commit path and the resets are checked by one cocotb
bench, ``dv/tests/tb_regs.py``, against a cycle model written from
``interface.rst``, ``dv/dsc_model/regs.py``. The same tests run on
``dsc_top`` and on ``dsc_ctrl`` alone. Every run starts from random initial
state (``+verilator+rand+reset+2``) with assertions compiled in.

Bench
-----

The bench drives the clock, ``rst``, the ADC valid and data and the APB3 port
through ``dv/dsc_tb/apb.py``. The APB3 master drives a setup and an access
phase, waits for PREADY for at most 64 cycles, returns PRDATA and PSLVERR, and
runs queued transfers back to back.

A scoreboard runs in the read-only phase of every cycle. It passes what
happened at the pins to the register model: the access phase that completes,
the ADC valid, the events on the ``events`` port of ``dsc_ctrl`` and the
status words on ``stat_words`` and the tap read data on ``tap_rdata``, which
``EQ_TAP_RRE`` and ``EQ_TAP_RIM`` return. It then compares the following with
the model.

.. list-table::
   :header-rows: 1

   * - Signal
     - Check
   * - PRDATA, PSLVERR
     - equal to the model for every completed transfer, a read taking the
       register as it was in the setup cycle, or in its last wait state
   * - PREADY
     - low in every cycle with ``rst`` high; in an access cycle low only
       for a *dp* access set up in the first two cycles after the write
       that clears ``SRST``, which must complete exactly in the fourth cycle
       after that write, and high otherwise
   * - ``irq``
     - high exactly when a bit is set in both ``IRQ_STATUS`` and
       ``IRQ_ENABLE``
   * - ``cfg_committed``
     - equal to the committed set of the model outside the soft reset,
       compared after every change in the model and every eighth cycle
   * - ``srst``, ``root_first``, ``root_epoch``
     - equal to ``CTRL.SRST``, the hop position and the epoch of the model
       (``dsc_ctrl`` alone)
   * - ``tap_addr``, ``tap_wdata``
     - equal to ``EQ_TAP_ADDR`` and to ``EQ_TAP_WIM`` above ``EQ_TAP_WRE``
   * - ``tap_cmd_valid``, ``tap_cmd``
     - one pulse carrying the command bits in the cycle after a write of
       ``EQ_TAP_CMD`` with any of bits [2:0] set, none after a refused write
       (``EQ_STATUS.TAP_BUSY`` set in the access cycle) or a write of 0
   * - ``done_*``
     - the last unit has shown the first word of the new epoch before the
       model releases the commit

On ``dsc_top`` the bench also collects the FE and CD buses (``u_fe.m_fe_*``,
``u_cd.m_cd_*``) on their unit ticks, restarting a bus in every cycle in which
the reset of its unit is asserted. It compares ``first`` and ``epoch`` of
every word with the block schedule of the model, and the data words exactly
with ``dsc_model.chain``, run on the ADC words accepted since the last reset
and the committed sets that the register model recorded for each block.

On ``dsc_ctrl`` alone the bench stands in for ``dsc_tick``, the chain and the
units' status. The root tick and the root reset follow the ADC valid and
``rst | srst`` by one cycle, and the done inputs carry the output register of
a last unit with latency ``CHAIN_LATENCY``, two cycles after the root tick.
The status words and the tap read data hold their reset values, or random
values while APB traffic runs in the reset tests.

Register model
--------------

The table holds every register of the map with its address, access type,
reset value at the built N, the bits that can be nonzero, and whether it is a
shadow or a datapath-backed register (``EQ_STEP``, for example, resets to
0x0010_0203 with the writable mask 0x001F_1F1F, ``LEAK`` in bits 20 to 16).
The model keeps the shadow, pending and
committed sets, ``STATUS``, the epoch, the root word count and the interrupt
state, and advances one clock per call. Within a cycle an APB write is ordered
before the root tick, as ``interface.rst`` requires for a commit in the cycle
of a latch point.

The model also keeps the committed copy of the sequencer's owned words. The
bench sets the sequencer's owned bus in the model and on ``dsc_ctrl`` in the
same cycle, only while no ADC words arrive, and the model latches the copy at a
latch point at which the bus differs from it. ``cfg_committed`` is compared
with the committed set overlaid with the owned bits.

A commit accepted before the root tick of word w takes effect at block
b = max(1, ceil((w + lead)/10)) when no commit is in flight. It is latched on
word 10b − lead, and the committed set is recorded as ``configs[b]``, the form
that ``dsc_model.chain`` takes. The commit stays in flight until the root tick
of word 10b + ``CHAIN_LATENCY`` + 4. There ``BUSY`` clears, ``COMMIT_DONE`` is
raised, and a waiting commit can be latched in the same tick.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``reset_values``
     - hardware reset from random state
     - every register reads its reset value at the built P and N
   * - ``access_types``
     - all ones, zero and two random words written to every register and
       read back
     - RW bits follow the writable mask and reserved bits read zero, RO
       registers refuse writes with PSLVERR and keep their value, W1C reads
       zero after clearing, ``COMMIT`` reads zero and GO = 0 requests nothing
   * - ``unmapped_and_unaligned``
     - a read and a write to every unmapped word address and to the three
       unaligned addresses of every register
     - PSLVERR with zero read data, and every register unchanged afterwards
   * - ``pready_during_reset``
     - a read started during ``rst``, and a write whose access phase is the
       first cycle after ``rst``
     - PREADY low during ``rst``, completion one cycle after release with the
       reset value, the write takes effect
   * - ``read_held_across_reset``
     - reads whose setup cycle falls in or just before ``rst``, back to back
       or not
     - the read returns the value the register takes at the reset
   * - ``interrupt``
     - ``IRQ_ENABLE`` and ``IRQ_STATUS`` writes, then W1C writes repeated
       under full-rate words until they meet a ``COMMIT_DONE`` twice and
       each other event (bits 1 to 3, 6 and 7 on ``dsc_ctrl``) once in the
       same cycle
     - only bits 7, 6 and 3 to 0 are implemented, ``irq`` follows status and
       enable, a
       W1C clears only the bits written with 1, and an event in the cycle of
       its clear leaves the bit set
   * - ``commit_positions``
     - a commit at every word position of a hop, once in the cycle of the
       root tick of that word and once in the cycle before it, with a new
       random shadow set each time
     - the latch word and block of the formula above, ``COMMIT_BLOCK``,
       ``EPOCH``, ``STATUS`` and ``COMMIT_DONE``, and on ``dsc_top`` the FE
       and CD words of all twenty commits
   * - ``commit_pending_and_refused``
     - set A committed, set B written and committed while A is in flight, a
       third ``COMMIT`` while B is pending, then set C written while B waits
     - B is accepted as pending with ``BUSY`` set, the third ``COMMIT`` gets
       PSLVERR, the units get exactly A then B (``cfg_committed`` never shows
       C, and on ``dsc_top`` the FE and CD words match the chain model), and
       the shadow registers read C
   * - ``shadow_write_after_commit``
     - under random gaps, ``COMMIT`` followed back to back by a write of a
       whole new shadow set, six times
     - the committed set is the one before the writes
   * - ``soft_reset_access_rules``
     - a pending commit when ``SRST`` is set, accesses during the soft
       reset, then a burst that starts with the write that clears ``SRST``
     - ``SRST_APPLIED`` set and ``PENDING`` clear, every read and write of
       a *dp* register and ``COMMIT`` refused during the reset, shadow writes
       accepted, every *dp* register read and written without error from the
       first transfer after release (read with its reset value on
       ``dsc_top``, and ``FOE_FREQ`` with the committed ``FOE_NCO.FREQ``), and the commit in that burst latched at word 10 − lead
   * - ``soft_reset_wait_states``
     - the soft reset set and cleared nine times, each followed by one
       access with its setup one, two or three cycles after the write that
       clears ``SRST``: reads of ``SEQ_STATE``, ``SEQ_TIMEOUT_COUNT``,
       ``MON_SLIP_COUNT`` and ``HOP_COUNT``, a write of ``EQ_TAP_ADDR``, and
       ``STATUS``, ``IRQ_ENABLE`` and ``ID`` as registers that are not *dp*
     - two wait states for a *dp* access set up in the first cycle, one in
       the second and none in the third or for any other register, the
       reset value read on ``dsc_top``, one read strobe per status read, the
       write kept; the scoreboard also flags any wait state outside this
       window in every other test
   * - ``id_register``
     - reads of ``ID``, writes of four values, and the same during the soft
       reset
     - ``ID`` reads the model's value (``BLOCK`` 0x445343, ``VERSION`` 0x02)
       every time and every write completes with PSLVERR
   * - ``soft_reset_commit_in_flight``
     - ``SRST`` set while a commit is between the front end and the last
       unit, then ``COMMIT`` in the first transfer after release, three times
     - the tracker is cleared (``EPOCH`` and ``COMMIT_BLOCK`` read 0), the
       units run the committed set as epoch 0, and the new commit takes
       effect at block 1
   * - ``resets_in_mid_traffic``
     - hardware and soft resets alone with ADC words and APB transfers
       running, a write held through the hardware reset, and accesses in the
       first cycle after each reset
     - no mismatch with the model, and the FE and CD words restart at word 0
       and match the chain model exactly
   * - ``owned_fields``
     - the owned bus set to all six words, a firmware commit that includes
       ``CD_VALUE``, the CD word given back, a firmware commit and an owned
       change at one latch point, then a soft reset (``dsc_ctrl`` only)
     - each owned change is a commit of its own with a new epoch and
       ``PENDING`` clear, ``own_in_force`` follows, the firmware's CD value is
       deferred until the word is given back while the rest of its commit
       applies, the shared latch is one commit, and after the soft reset the
       units see the firmware's set
   * - ``format_levels``
     - five commits under random gaps: ``DEMAP_CTRL.FORMAT`` 1 alone, a
       ``DEMAP_LEVEL`` of 0x50, ``FORMAT`` 0 alone, ``DEMAP_LEVEL`` 0 with an
       ``EQ_DD_LEVEL`` of 0x1FF, then ``FORMAT`` 1 with ``EQ_DD_LEVEL`` 0
     - the three level registers read 0 after reset and read back as
       written; on the committed bus each level of 0 is the level of the
       committed format and every other value is used as written, the model's
       committed set agrees, and the format and the levels change together
       as one step per commit, in the cycle of its latch, so no block sees
       a new format with the old levels
   * - ``tap_snapshot_reset``
     - reads of ``EQ_TAP_RRE`` and ``EQ_TAP_RIM`` after the hardware reset
     - both read their reset value 0
   * - ``datapath_after_commits``
     - four random front-end and CD sets, the front end in manual gain,
       committed at random times under random gaps (``dsc_top`` only)
     - FE and CD words exactly equal to the chain model
   * - ``frontend_commit_word``
     - one front-end gain commit under full-rate words (``dsc_top`` only, run
       at full size)
     - the FE output matches the chain model with the commit at block b and
       differs from it with the commit at block b − 1 or b + 1, so the front
       end changes exactly at word 10b

Assertions
----------

Besides the scoreboard, the bound checker ``rtl/sva/dsc_ctrl_chk.sv`` runs in
every simulation of ``dsc_ctrl``. For the soft reset it checks that PREADY is
low only during ``rst`` and in the wait states after the release, that no
*dp* access completes with its read data taken in the first two cycles after
the write that clears ``SRST``, and that an access set up in the first or the
second of those cycles has exactly two or one wait states. It also checks
that every read of ``ID`` returns ``DSC_ID_VALUE`` without an error, and
that each level word on ``cfg_committed`` is the committed value, or for a
committed 0 the level of the committed format.

Running
-------

``python3 -m pytest dv/tests/test_regs.py`` runs the model checks and the
bench on ``dsc_ctrl`` and on ``dsc_top`` at P = 16 and N = 256. The model
checks include a comparison of the register table with the register map of
``interface.rst`` (address, name, access, reset and field bits) and with the
addresses and reset values of ``sw/include/dsc_regs.h``, the levels in use
of the model against the table of ``interface.rst`` for each format and for
a written level, and a check that the set of ``make targets-acq`` changes no
field but ``SEQ_CTRL``, ``SEQ_CD`` and ``DEMAP_CTRL`` and gives the units the
levels of its format. The
full-size run on ``dsc_top`` (``reset_values``, ``commit_positions``,
``commit_pending_and_refused`` and ``frontend_commit_word``) is marked slow
and runs with ``-m slow``. With the whole chain built, neither size releases
a commit on a latch point (the release is at word 10b + 126 at full size and
10b + 121 at the reduced size), so a waiting commit always takes the next
latch point after the release. The case of a release on a latch point is
checked on the model only (``test_model_release_word``). A test
whose failure is a known issue is listed in ``test_regs.py`` with its reason
and runs apart as a strict expected failure.
