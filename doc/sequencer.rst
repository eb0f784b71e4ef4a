Acquisition sequencer
=====================

``dsc_ctrl_seq`` brings the receiver from reset to tracking without firmware
and takes it back to the start when lock is lost. It walks through the coarse
offset estimate, CD set or blind sweep, clock lock, CMA, decision-directed
adaptation and the carrier lock decision. The fields that these steps change
(the CD value in use, the offset δ, the NCO preload, the adaptation mode and
the LLR scale) are owned by the sequencer. It holds them in its own registers,
and ``dsc_ctrl`` commits them through the block-boundary path that carries
firmware commits, so every unit changes them at the same block as any other
field.

The sequencer is a datapath unit. It has its own tick and reset from
``dsc_tick``, it is held in reset by ``rst`` and by ``CTRL.SRST``, and every
register of it changes only on its tick, apart from the clear-on-read counter
and the two event pulses. Its inputs from the other units are registers that
change on their ticks, which come in the same cycle as its own. Its decisions
are therefore a function of the word sequence alone, and the reference model
computes them word by word.

Step ticks
----------

Words are counted from 0 after the end of each reset, as in
``interface.rst``. The sequencer acts once per hop, at the tick of the latch
word of each hop, word ``10k + 10 − lead`` (word position 7 at full size and
4 at the reduced size). This tick is called a step tick below. At every other
tick it only collects its inputs.

Acting on the latch word keeps the owned fields in step with the commit
tracker. Values that the sequencer writes at the step tick of word ``w`` are
first seen by the tracker at the latch point of word ``w + 10``. The
committed set and the tracker state that the sequencer reads at the step tick
of word ``w`` include the latch at word ``w`` itself.

Owned fields
------------

.. list-table::
   :header-rows: 1

   * - Owned word
     - Register
     - Owned bits
     - Value set by the sequencer
   * - 0
     - ``CD_VALUE``
     - [17:0]
     - CD in use: 0 after reset, ``SEQ_CD.CD`` in ``CD_SET``, the candidates
       and the result of the sweep in ``SWEEP``, kept otherwise
   * - 1
     - ``CD_DELTA``
     - [11:0]
     - 0 in ``COARSE``, δ from the step tick that leaves ``COARSE``
   * - 2
     - ``EQ_CTRL``
     - [2:0]
     - ``MODE`` 0 (hold) up to ``CLOCK``, 1 (CMA) in ``CMA``, from ``DD`` on 2
       (DD) when ``DEMAP_CTRL.FORMAT`` is 0 and 3 (RDE) when it is 1;
       ``QAM_DD`` 1 from ``DD`` on when ``FORMAT`` is 1, 0 otherwise
   * - 3
     - ``FOE_CTRL``
     - [1] ``PRELOAD``
     - 1 up to ``CMA``, 0 from ``DD`` on
   * - 4
     - ``FOE_NCO``
     - [19:0]
     - 0 in ``COARSE``, ``nco(δ)`` from the step tick that leaves ``COARSE``
   * - 5
     - ``DEMAP_SCALE``
     - [27:16], [11:0]
     - 0 in every state but ``TRACK``; in ``TRACK`` the monitor's scale when
       ``SEQ_CTRL.SCALE_AUTO`` is set, and not owned when it is clear

with ``nco(δ) = clamp(δ·2^(21 − log2 N), −2^19, 2^19 − 1)``, which turns the
offset in FFT bins into the NCO frequency in 2^−20 turn per symbol.

The 16QAM grid decisions of the equalizer (``QAM_DD``) are switched on with
mode 3, at the step tick that enters ``DD``, so they start once the CMA has
opened the constellation and the carrier recovery follows its phase. Both
bits take ``FORMAT`` as it is at that step tick and keep it through
``CARRIER`` and ``TRACK``. In every other state, and in QPSK, the owned
``QAM_DD`` is 0.

In ``IDLE`` the sequencer owns no word. In every other state it owns words 0
to 4, and word 5 as stated. In ``IDLE`` the firmware's committed ``EQ_CTRL``
applies whole, which is how firmware runs the equalizer modes, ``QAM_DD``
included, by hand. A firmware commit of ``EQ_CTRL`` while the sequencer owns
word 2 is deferred like that of every owned bit. Because the sequencer leaves ``IDLE`` only at the
step tick after the commit that enables it, ``dsc_ctrl`` closes the gap. While
``SEQ_CTRL.ENABLE`` is set in the committed set and the sequencer owns no word,
the register file treats word 5 as owned with the value 0, in the commit that
sets ``ENABLE`` and after a reset that leaves it set. The LLRs are therefore
zero from the block of that commit. The sequencer's own values take over at
the next owned commit. The owned value of a word takes the place of the
owned bits of the firmware's committed word, and the other bits of the word
still come from firmware. A scale of 0 makes every LLR zero, which is how the
LLRs are held at zero until carrier lock is declared while the mode tag
follows ``DEMAP_CTRL.FORMAT``. No gate at the LLR port is needed.

Commit of owned fields
~~~~~~~~~~~~~~~~~~~~~~

``dsc_ctrl`` keeps a committed copy of the owned words and of the set of
owned words. At a latch point, the tracker latches a commit when no commit is
in flight (or one is released at that tick) and either a firmware commit is
pending or the sequencer's owned words or values differ from the committed
copy. Such a latch copies the sequencer's words into the committed copy and,
if a firmware commit is pending, the pending set into the committed set. It is
one commit with one epoch and one ``COMMIT_BLOCK``, and ``BUSY``, the release
and ``COMMIT_DONE`` follow ``interface.rst`` as for a firmware commit.

The rule for firmware is that owned bits are deferred. A firmware commit is
accepted as usual and applies every bit that the sequencer does not own. The
firmware values of owned bits are kept in the committed set but hidden from the
units until the sequencer gives the word up. Because a firmware commit and an
owned change are latched together, a block never sees a part of either.

``own_in_force`` is a register of ``dsc_ctrl`` that is set when the committed
copy equals the sequencer's current owned words and values. The state machine
reads it at step ticks only. A state is settled at the first step tick,
after the one that entered it, at which ``own_in_force`` is set, and stays
settled until it is left.

The hardware reset and the soft reset clear the committed copy to no owned
words, which is also the sequencer's reset state, apart from the scale gate
above when the committed set keeps ``ENABLE`` through a soft reset.

States
------

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - Leaves when settled and
   * - 0
     - ``IDLE``
     - ``SEQ_CTRL.ENABLE`` is set (no need to be settled)
   * - 1
     - ``COARSE``
     - a coarse estimate of δ has arrived, to ``CD_SET`` or ``SWEEP``
   * - 2
     - ``CD_SET``
     - at once, to ``CLOCK``
   * - 3
     - ``SWEEP``
     - the CD estimator reports its result, to ``CLOCK``
   * - 4
     - ``CLOCK``
     - ``timing_lock`` is high, to ``CMA``
   * - 5
     - ``CMA``
     - the CMA dwell has passed, to ``DD``
   * - 6
     - ``DD``
     - the DD dwell has passed, to ``CARRIER``
   * - 7
     - ``CARRIER``
     - enough good monitor windows in a row, to ``TRACK``
   * - 8
     - ``TRACK``
     - loss of lock (see Dwell and lock, settled or not), to ``COARSE``

``COARSE`` goes to ``CD_SET`` when ``SEQ_CTRL.CD_PROV`` is set and the
fallback flag is clear, and to ``SWEEP`` otherwise.

The sequencer runs the clock loop of ``dsc_timing`` through two levels that
bypass the commit path. ``timing_enable`` is high in every state other than
``IDLE`` and enables the loop whatever ``TIMING_CTRL.ENABLE`` holds.
``timing_hold`` is high in ``COARSE``, ``CD_SET`` and ``SWEEP``, so the loop
is held until the CD is known. Both are set at the step tick that enters the
state and are low after reset and in ``IDLE``.

Step tick
~~~~~~~~~

The sequencer keeps the state, the age (step ticks since entry), the settled
flag, a dwell count, a window count, the fallback flag, δ and the owned values.
At every tick it collects:

- ``tone_valid`` with ``tone_delta`` (the newest value is kept);
- ``cand_valid`` with ``cand_cd`` and ``sweep_done`` with ``sweep_cd``;
- ``mon_valid`` with ``mon_evm_x``, ``mon_evm_y``, ``mon_slips`` and
  ``mon_scale``;
- a re-seed, which is a tick at which ``eq_reinit_count`` differs from its
  value at the previous tick.

Each collected input is a flag that is set at a tick and cleared at the next
step tick after it is used. The inputs present at a step tick are collected
before the step acts on them. At a step tick, in this order:

1. The sequencer's fields are loaded from the committed set (``SEQ_*`` and
   ``DEMAP_CTRL``), and ``own_in_force`` and ``timing_lock`` are sampled.
2. If ``ENABLE`` is clear the next state is ``IDLE``, the fallback flag is
   cleared, and neither δ nor a sweep result collected at the same step tick
   is taken. Otherwise, with ``settled`` = settled flag or ``own_in_force``
   (always false at the entry step itself), the transition of the table is
   taken if its condition holds. Flags that arrive before the state is
   settled are dropped.
3. If no transition was taken in a state other than ``IDLE`` and ``TRACK``,
   the age is incremented, and when it reaches ``T`` the state times out.
4. A state that is entered (also ``COARSE`` from ``COARSE`` after a timeout)
   starts with age 0, not settled, dwell 0 and window count 0, and the owned
   values of the new state are written.
5. Every collected flag is cleared.

``T`` is ``min(max(t, 1), TIMEOUT_MAX)``, where ``t`` is the state's field of
``SEQ_TIMEOUT_*`` and ``TIMEOUT_MAX`` is a parameter (65535, and 3 in the
formal build). A state other than ``IDLE`` and ``TRACK`` entered at step tick
``s`` is therefore left at step tick ``s + T`` at the latest.

Dwell and lock
~~~~~~~~~~~~~~

In ``CMA`` and ``DD`` the dwell count is incremented at every step tick at
which the state is settled, and the state is left at the step tick at which
the count reaches ``max(1, SEQ_DWELL.CMA)`` or ``max(1, SEQ_DWELL.DD)``. A
re-seed collected in ``DD`` or ``CARRIER`` (settled or not) sends the
sequencer back to ``CMA`` instead. The mode of ``DD`` is chosen from
``DEMAP_CTRL.FORMAT`` when the state is entered.

A monitor window is good when ``mon_evm_x`` and ``mon_evm_y`` are at most
``SEQ_LOCK.EVM`` and ``mon_slips`` is at most ``SEQ_LOCK.SLIPS``. In
``CARRIER`` each window collected while settled increments the window count
if it is good and clears it otherwise, and the sequencer goes to ``TRACK``
when the count reaches ``max(1, SEQ_LOCK.WINDOWS)``.

A window is bad when ``mon_evm_x`` or ``mon_evm_y`` is above
``SEQ_LOL.EVM`` or ``mon_slips`` is above ``SEQ_LOCK.SLIPS``. In ``TRACK``
each window collected while settled increments the window count if it is bad
and clears it otherwise. Loss of lock is declared at a step tick in ``TRACK``
at which the count reaches ``max(1, SEQ_LOL.WINDOWS)``, a re-seed has been
collected, or ``timing_lock`` is low. A re-seed or a low ``timing_lock``
declares it whether or not ``TRACK`` is settled, because the clock was locked
when ``TRACK`` was entered and either event means the lock has been lost. Only
the window count waits for the state to be settled. ``TRACK`` writes the
``mon_scale`` of the newest window collected (in any state) as the owned
scale when it is entered and at every step tick that collects a window. The
value is kept while ``SCALE_AUTO`` is clear, when word 5 is not owned, so a
``SCALE_AUTO`` set again in ``TRACK`` brings the newest scale at once.

Timeout, fallback and loss of lock
----------------------------------

A timeout raises ``SEQ_TIMEOUT`` (event bit 6), increments
``SEQ_TIMEOUT_COUNT`` and sends the sequencer to ``COARSE``, which starts the
acquisition again. If ``SEQ_CTRL.CD_PROV`` and ``SEQ_CTRL.FALLBACK`` are both
set at that step tick, the fallback flag is set, and every later acquisition
takes the sweep until ``ENABLE`` is cleared or a reset.

A loss of lock raises ``LOSS_OF_LOCK`` (event bit 7), increments
``MON_LOL_COUNT`` in the monitor through ``lol`` and sends the sequencer to
``COARSE``. The owned scale returns to 0 at once, so the LLRs are zero from the
block at which that change is latched. Both events are one-cycle pulses in the
cycle after the step tick, and they set their bits of ``IRQ_STATUS``.

``SEQ_LOCK_WORDS`` records how long the last acquisition took, counted in
words from the step tick that left ``IDLE``, or that declared a loss of lock,
to the step tick that entered ``TRACK``. Timeouts in between do not restart
the count.

Sweep handshake
---------------

The CD estimator ``dsc_cd_est`` steps candidate CD values through the owned
CD word. Its ports ``s_start``, ``s_abort``, ``m_req_valid``,
``m_req_value``, ``s_ack_valid``, ``s_ack_block``, ``m_done`` and
``m_result`` connect to the signals below in that order. All handshake signals are registers that change on the tick, and a
strobe is high for exactly one tick.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``sweep_start``
     - to the estimator
     - strobe at the step tick at which ``SWEEP`` is first settled; the
       estimator starts a new sweep
   * - ``cand_valid``, ``cand_cd``
     - from the estimator
     - strobe with the next candidate in ps/nm
   * - ``cand_applied``, ``cand_block``
     - to the estimator
     - strobe at the step tick of the latch word ``10b − lead`` of the block
       ``b`` from which the candidate is in use, with ``b`` (32 bits)
   * - ``sweep_abort``
     - to the estimator
     - strobe at the step tick that leaves ``SWEEP`` without a result
   * - ``sweep_done``, ``sweep_cd``
     - from the estimator
     - strobe with the CD of the lowest cost

A candidate collected at a step tick in ``SWEEP`` after ``sweep_start`` is
written to the owned CD at that step tick. The step ticks that follow sample ``own_in_force``, and the
first one that finds it set raises ``cand_applied``. The estimator counts its
flush from block ``b``. It must not send a new candidate before
``cand_applied``. ``sweep_done`` after ``sweep_start``, collected while settled, writes
``sweep_cd`` to the owned CD, records it in ``SEQ_SWEEP_CD`` and leaves for
``CLOCK``, and a candidate at the same step tick is ignored. A timeout in
``SWEEP``, or ``ENABLE`` cleared there, raises ``sweep_abort``, and the
estimator is restarted by the next ``sweep_start``.

The result of a sweep is the CD in use (the owned ``CD_VALUE``, reported in
``SEQ_OWN_CD`` and ``MON_CD``) until the sequencer sets another. It is never
written to ``SEQ_CD`` or to the firmware's ``CD_VALUE``. An acquisition after
a loss of lock or a timeout passes through ``COARSE`` again and then sweeps
again, unless ``SEQ_CTRL.CD_PROV`` is set and the fallback flag is clear, in
which case it takes ``SEQ_CD``. When ``ENABLE`` is cleared the sequencer gives
the CD word up and the units return to the firmware's ``CD_VALUE``, so
firmware that wants to keep a swept value copies ``SEQ_SWEEP_CD`` into
``CD_VALUE`` first.

Acquisition settings
--------------------

The sequencer leaves every field that it does not own to firmware, and some
of those fields decide whether the lock criterion can be met. Their reset
values are chosen so that acquisition in either format needs nothing from
firmware but the format, the CD value or the sweep, and the enable:
``FOE_CTRL`` resets to 0x4903 (``AVG`` 9, ``SMOOTH`` 4, ``TRACK``),
``EQ_STEP`` to 0x0010_0203 (``MU_DD`` 2, ``LEAK`` 16) and ``CPR_CTRL`` to
0x203 (the 29-group window of the carrier recovery specification, Window
length).

A 64-word frequency window gives the fourth-power estimator 1,024
differences at the full size. With 16QAM each estimate then scatters by
170 to 240 MHz rms, and with ``SMOOTH`` 4 the NCO wanders up to about
100 MHz from the offset. The 512-word window of ``AVG`` 9 lowers the
scatter to about 60 MHz and the NCO steps to a few megahertz, and narrows
the frequency loop to a time constant of about 8,000 words, which the NCO
preload of ``COARSE`` and the 16,000 words of ``CMA`` and ``DD``
accommodate. With ``MU_DD`` 4 at the front-end gain of 1.0 the equalizer
lost about 2 dB of SNR during ``DD`` under the rotating polarization of the
reference channel, and ``MU_DD`` 2 holds it. The runs behind both values
are in ``verification_seq.rst``.

``SEQ_LOCK.SLIPS`` keeps its reset value of 0. At the specified rate of one
slip in 10^7 symbols a window of 163,840 symbols holds a slip with a
probability below 2 %, so a limit of one slip per window would accept a
receiver that slips many times faster than specified.

Acquisition time
----------------

The cycles from the release of reset to carrier lock were measured on the
closed-loop model under the reference channel (Es/N0 of 14 dB for QPSK and
20 dB for 16QAM, 25,000 ps/nm at the full size and 5,300 ps/nm at 16/256),
with every register at its reset value and firmware writing only the
format, the CD value or the sweep, and the enable. Carrier lock is the
entry into ``TRACK`` plus the three cycles from an ADC word at the port to
the tick that reads it. The runs were made on 09631fe, with the reset
values above and the 6-bit adaptation windows of ``adapt.rst``.

.. list-table::
   :header-rows: 1

   * - Size
     - Format, CD
     - Carrier lock, cycles, seeds 1 / 2 / 3
     - Target
     - Measured by
   * - 160/2048
     - QPSK, provisioned
     - 19,711 / 19,711 / 19,711
     - 40,000
     - ``scripts/targets_acq.py --size full --seed S --case qpsk:provisioned --stop 26600``
   * - 160/2048
     - 16QAM, provisioned
     - 19,711 / 19,711 / 21,761
     - 40,000
     - ``scripts/targets_acq.py --size full --seed S --case 16qam:provisioned --stop 26600``
   * - 160/2048
     - QPSK, blind sweep
     - 68,861 / 68,861 / not run
     - 200,000
     - ``scripts/targets_acq.py --size full --seed S --case qpsk:sweep --stop 200000``
   * - 160/2048
     - 16QAM, blind sweep
     - 68,861 / not run / not run
     - 200,000
     - ``scripts/targets_acq.py --size full --seed S --case 16qam:sweep --stop 200000``
   * - 16/256
     - QPSK, provisioned
     - 18,688 / 18,688 / 18,688
     - 40,000
     - ``make targets-acq``
   * - 16/256
     - 16QAM, provisioned
     - 18,688 / 18,688 / 17,668
     - 40,000
     - ``make targets-acq``
   * - 16/256
     - QPSK, blind sweep
     - 59,648 / 59,648 / 60,678
     - 200,000
     - ``make targets-acq``
   * - 16/256
     - 16QAM, blind sweep
     - 61,698 / 59,648 / 59,648
     - 200,000
     - ``make targets-acq``

The full-size provisioned runs stop at word 26,600 of the 40,000-word
channel record. A case that has not entered ``TRACK`` by then has timed out
of ``CARRIER`` and cannot lock within 40,000 cycles (``verification_seq.rst``),
so the stop does not change the outcome against the target, but it makes
the script exit with a failure whatever the result. The sweep runs at the full size stop at
word 200,000, the whole record. The full-size sweep cases of QPSK with
seed 3 and of 16QAM with seeds 2 and 3 were not run for the machine time.

The dwells of ``CMA`` and ``DD`` are fixed and lock is declared at the step
tick that collects a monitor window, so lock takes one of a few values and
the figures of different cases coincide. With the CD provisioned every
full-size case entered ``CD_SET`` at word 727, ``CLOCK`` at 737 and
``CARRIER`` by 18,167, and every case but 16QAM with seed 3 entered
``TRACK`` at 19,707. That case entered it at 21,757, 2,050 words later than
on the tree before the 29-group window and the 6-bit adaptation windows.
Its monitor windows were not traced, so the criterion that its first
``CARRIER`` window missed is not known. With the sweep every full-size case
entered ``CLOCK`` at word 50,197 and ``TRACK`` at 68,857.

The table was measured before the slope limit and the lost-track seed of the
slip track (``cpr.rst``). With them, the full-size provisioned runs of QPSK
with seeds 1 and 2 and of 16QAM with seed 1 declared carrier lock at the same
19,711 cycles, and QPSK with seed 5, which missed while the track could hold
a false slope, declared it at 19,711 cycles as well. The other cases were not
run again. ``verification_seq.rst`` has the state traces, the runs at the
earlier reset values and the cases that missed there.

Soft reset
----------

The soft reset holds the sequencer in ``IDLE`` with its counters cleared, and
clears the tracker and the committed copy of the owned words in
``dsc_ctrl``. No commit is in flight at the release, every unit loads the
firmware's committed set as epoch 0, and the sequencer starts again from
``IDLE`` at word 0. This holds whatever state the reset meets. A read of a
status word right after the release is held with wait states until the
sequencer is out of reset (see Resets in ``interface.rst``), so it returns the
reset value and never a state from before the reset.

Registers
---------

Configuration (shadow, committed as usual, read by the sequencer at step
ticks):

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x160
     - ``SEQ_CTRL``
     - 0
     - [0] ``ENABLE``, [1] ``CD_PROV``, [2] ``FALLBACK``, [3]
       ``SCALE_AUTO``
   * - 0x164
     - ``SEQ_CD``
     - 0
     - [17:0] ``CD``, provisioned CD in ps/nm, two's complement
   * - 0x168
     - ``SEQ_TIMEOUT_A``
     - 0x0064_00C8
     - [15:0] ``COARSE``, [31:16] ``CD_SET``, in step ticks
   * - 0x16C
     - ``SEQ_TIMEOUT_B``
     - 0x0578_3E80
     - [15:0] ``SWEEP``, [31:16] ``CLOCK``
   * - 0x170
     - ``SEQ_TIMEOUT_C``
     - 0x0640_0C80
     - [15:0] ``CMA``, [31:16] ``DD``
   * - 0x174
     - ``SEQ_TIMEOUT_D``
     - 0x320
     - [15:0] ``CARRIER``
   * - 0x178
     - ``SEQ_DWELL``
     - 0x0190_04B0
     - [15:0] ``CMA``, [31:16] ``DD``, in settled step ticks
   * - 0x17C
     - ``SEQ_LOCK``
     - 0x0002_6000
     - [15:0] ``EVM``, [23:16] ``WINDOWS``, [31:24] ``SLIPS``
   * - 0x18C
     - ``SEQ_LOL``
     - 0x0002_8000
     - [15:0] ``EVM``, [23:16] ``WINDOWS``

The EVM thresholds are in the units of ``MON_EVM``. The reset timeouts and
dwells follow the acquisition budget at full size, where a step tick is ten
words. ``SEQ_LOCK.SLIPS`` resets to 0, so a window with a cycle slip is never
good and counts as bad in ``TRACK``. A monitor window at full size holds
163,840 symbols, and at the specified rate of at most one slip per 10^7
symbols a locked receiver sees a slip in fewer than 2 % of its windows.

Status (read-only, *dp*):

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x2C0
     - ``SEQ_STATE``
     - 0
     - [3:0] state code, [4] fallback flag, [5] settled, [6]
       ``timing_hold``, [7] ``own_in_force`` at the last step tick
   * - 0x2C4
     - ``SEQ_TIMEOUT_COUNT``
     - 0
     - [15:0] timeouts, saturating at 0xFFFF, cleared by a read
   * - 0x2C8
     - ``SEQ_DELTA``
     - 0
     - [11:0] δ of the last coarse estimate taken, two's complement
   * - 0x2CC
     - ``SEQ_SWEEP_CD``
     - 0
     - [17:0] result of the last sweep, [31] a sweep has finished
   * - 0x2D0
     - ``SEQ_OWN_CD``
     - 0
     - [17:0] owned CD value
   * - 0x2D4
     - ``SEQ_LOCK_WORDS``
     - 0
     - [31:0] length of the last acquisition in words, 0 until the first

A status word changes only on the sequencer's tick, except that a read of
``SEQ_TIMEOUT_COUNT`` clears it in the setup cycle of the read. The read
returns the count before the clear, and a timeout at the step tick of that
cycle makes the new count 1.

Ports
-----

.. code-block:: verilog

   module dsc_ctrl_seq #(parameter P = 160, parameter N = 2048,
                         parameter TIMEOUT_MAX = 65535) (
     input          clk,
     input          rst,
     input          tick,
     input  [31:0]  cfg_seq_ctrl,
     input  [31:0]  cfg_seq_cd,
     input  [31:0]  cfg_seq_timeout_a,
     input  [31:0]  cfg_seq_timeout_b,
     input  [31:0]  cfg_seq_timeout_c,
     input  [31:0]  cfg_seq_timeout_d,
     input  [31:0]  cfg_seq_dwell,
     input  [31:0]  cfg_seq_lock,
     input  [31:0]  cfg_seq_lol,
     input  [31:0]  cfg_demap_ctrl,
     input          own_in_force,
     output [5:0]   own_words,
     output [191:0] own_value,
     input          tone_valid,
     input  [11:0]  tone_delta,
     output         sweep_start,
     input          cand_valid,
     input  [17:0]  cand_cd,
     output         cand_applied,
     output [31:0]  cand_block,
     output         sweep_abort,
     input          sweep_done,
     input  [17:0]  sweep_cd,
     input          timing_lock,
     output         timing_hold,
     output         timing_enable,
     input  [15:0]  eq_reinit_count,
     input          mon_valid,
     input  [15:0]  mon_evm_x,
     input  [15:0]  mon_evm_y,
     input  [7:0]   mon_slips,
     input  [23:0]  mon_scale,
     output         lol,
     input          stat_read_valid,
     input  [5:0]   stat_read_index,
     output [32*6-1:0] stat_seq,
     output         evt_seq_timeout,
     output         evt_loss_of_lock
   );

.. list-table::
   :header-rows: 1

   * - Port
     - Description
   * - ``cfg_*``
     - committed words 0x160 to 0x17C, 0x18C and 0x1E0
   * - ``own_words``, ``own_value``
     - owned words (bit ``k`` for owned word ``k``) and their values,
       ``own_value[32·k +: 32]`` in the layout of the register, to
       ``dsc_ctrl``
   * - ``own_in_force``
     - from ``dsc_ctrl``, see above
   * - ``tone_*``
     - coarse estimate of δ in FFT bins from ``dsc_tone``, a strobe
   * - ``sweep_*``, ``cand_*``
     - sweep handshake with ``dsc_cd_est``
   * - ``timing_lock``, ``timing_hold``, ``timing_enable``
     - lock level from ``dsc_timing``, and the hold and enable levels to it
   * - ``eq_reinit_count``
     - ``EQ_REINIT_COUNT`` from ``dsc_adapt``
   * - ``mon_*``
     - window results of ``dsc_monitor``, a strobe with its values
   * - ``lol``
     - strobe at the step tick that declares a loss of lock, to the monitor
   * - ``stat_read_*``
     - read strobe of a status word from ``dsc_ctrl``, for the clear on read
   * - ``stat_seq``
     - status words 0x2C0 to 0x2D4 in address order
   * - ``evt_*``
     - one-cycle pulses for event bits 6 and 7

Assertions
----------

``rtl/sva/dsc_ctrl_seq_chk.sv`` checks that the state is a defined code, that
every state other than ``IDLE`` and ``TRACK`` is left within ``T`` step ticks
of its entry, that the state and the owned values change only at step ticks,
that the scale is owned and zero outside ``TRACK`` while enabled, that the
owned ``QAM_DD`` is set exactly with mode 3, that the
sequencer owns nothing in ``IDLE``, that the strobes last one tick and that
the events are single pulses after a step tick.

Smoke tests
-----------

``dv/tests/test_seq.py`` runs ``dsc_ctrl_seq`` alone with its checker, at
both sizes and with and without gaps between ticks. The bench stands in for
the other units and checks the owned values of each state on the provisioned
path up to ``TRACK``, the lock count that a bad window clears,
``SEQ_LOCK_WORDS``, a timeout with the fallback to the sweep and the abort of
a timed-out sweep, the clear on read, the sweep handshake with an
acknowledgement held back until the candidate is in force, a loss of lock in
``TRACK``, and a reset in each acquisition state. These checks use the
bench's own expectations, and so does the 16QAM path, in which the owned
``EQ_CTRL`` is 0 up to ``CLOCK``, 1 in ``CMA`` and 7 (RDE with ``QAM_DD``)
in ``DD``, ``CARRIER`` and ``TRACK``, stays 7 when ``FORMAT`` changes in
``TRACK``, and returns to 0 after a loss of lock. ``dv/tests/test_seq_model.py`` compares every output
of ``dsc_ctrl_seq`` with the reference model ``dv/dsc_model/seq.py`` in every
cycle.

Progress proof
--------------

``make formal`` runs SymbiYosys on ``formal/dsc_ctrl_seq_formal.sv``, which
holds ``dsc_ctrl_seq`` at P = 16, N = 256 and ``TIMEOUT_MAX`` = 3 with every
input free, apart from the assumptions that ``rst`` is asserted in the first
cycle and that at most two cycles without a tick pass between ticks. The
``prove`` task uses the PDR engine, so the proof is unbounded. It shows that
every state other than ``IDLE`` and ``TRACK`` is left, or entered again by a
timeout, within 10·``TIMEOUT_MAX`` ticks and within 3·(10·``TIMEOUT_MAX`` +
1) cycles of its entry, that a reset returns the sequencer to ``IDLE``
owning no word, that the state code is defined, that the owned scale is
owned and zero outside ``TRACK`` and ``IDLE``, and that the owned
``QAM_DD`` is set exactly with mode 3 and only in ``DD``, ``CARRIER`` and
``TRACK``. The ``cover`` task reaches a
timeout and the ``CLOCK`` state within 40 cycles, which shows that the
assumptions leave those paths open. The target fails unless both tasks pass.
The same properties are concurrent assertions of the bound checker.
