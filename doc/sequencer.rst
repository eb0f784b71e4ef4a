Acquisition sequencer
=====================

``dsc_ctrl_seq`` brings the receiver from reset to tracking without firmware
and takes it back to the start when lock is lost. It walks through the coarse
offset estimate, CD set or blind sweep, clock lock, CMA, decision-directed
adaptation and the carrier lock decision. The fields that these steps change
(the CD value in use, the offset δ, the NCO preload and frequency, the
adaptation mode and the LLR scale) are owned by the sequencer. It holds them
in its own registers, and ``dsc_ctrl`` commits them through the block-boundary
path that carries firmware commits (Interface, Sequencer-owned fields), so
every unit changes them at the same block as any other field.

The sequencer is a datapath unit with its own tick and reset, held in reset by
``rst`` and by ``CTRL.SRST``. Every register of it changes only on its tick,
apart from the clear-on-read counter and the two event pulses. Its inputs from
the other units are registers that change on their ticks, which come in the
same cycle as its own, so its decisions are a function of the word sequence
alone.

Step ticks
----------

The sequencer acts once per hop, at the tick of the latch word of each hop,
word ``10k + 10 − lead`` (word position 7 at full size and 4 at the reduced
size). This tick is called a step tick, and at every other tick the sequencer
only collects its inputs. Values that it writes at the step tick of word ``w``
are first seen by the commit tracker at the latch point of word ``w + 10``.
The committed set and the tracker state that it reads at the step tick of word
``w`` include the latch at word ``w`` itself.

Owned fields
------------

=====  =================  ================  ============================================================
Word   Register           Owned bits        Value set by the sequencer
=====  =================  ================  ============================================================
0      ``CD_VALUE``       [17:0]            CD in use: 0 after reset, ``SEQ_CD.CD`` in ``CD_SET``, the
                                            candidates and the result of the sweep in ``SWEEP``, kept
                                            otherwise
1      ``CD_DELTA``       [11:0]            0 in ``COARSE``, δ from the step tick that leaves ``COARSE``
2      ``EQ_CTRL``        [2:0]             ``MODE`` 0 (hold) up to ``CLOCK``, 1 (CMA) in ``CMA``, from
                                            ``DD`` on 2 (DD) when ``DEMAP_CTRL.FORMAT`` is 0 and 3 (RDE)
                                            when it is 1; ``QAM_DD`` 1 from ``DD`` on when ``FORMAT`` is
                                            1, 0 otherwise
3      ``FOE_CTRL``       [1] ``PRELOAD``   1 up to ``CMA``, 0 from ``DD`` on
4      ``FOE_NCO``        [19:0]            0 in ``COARSE``, ``nco(δ)`` from the step tick that leaves
                                            ``COARSE``
5      ``DEMAP_SCALE``    [27:16], [11:0]   0 in every state but ``TRACK``; in ``TRACK`` the monitor's
                                            scale when ``SEQ_CTRL.SCALE_AUTO`` is set, and not owned when
                                            it is clear
=====  =================  ================  ============================================================

Here ``nco(δ) = clamp(δ·2^(21 − log2 N), −2^19, 2^19 − 1)``, which turns the
offset in FFT bins into the NCO frequency in 2^−20 turn per symbol.

In ``IDLE`` the sequencer owns no word, and the firmware's committed
``EQ_CTRL`` applies whole, which is how firmware runs the equalizer modes,
``QAM_DD`` included, by hand. In every other state it owns words 0 to 4, and
word 5 as stated. The 16QAM grid decisions (``QAM_DD``) are switched on with
mode 3 at the step tick that enters ``DD``, once the CMA has opened the
constellation and the carrier recovery follows its phase. Both bits take
``FORMAT`` as it is at that step tick and keep it through ``CARRIER`` and
``TRACK``. A scale of 0 holds the LLRs at zero until carrier lock while the
mode tag follows ``DEMAP_CTRL.FORMAT``, so no gate at the LLR port is needed.
The register file holds the scale at zero from the commit that sets
``ENABLE`` until the sequencer's first owned commit (Interface, LLR scale and
lock).

A state is settled at the first step tick, after the one that entered it, at
which ``own_in_force`` is set, and stays settled until it is left.
``own_in_force`` is read at step ticks only.

States
------

====  ============  ===========================================================================
Code  State         Leaves when settled and
====  ============  ===========================================================================
0     ``IDLE``      ``SEQ_CTRL.ENABLE`` is set (no need to be settled)
1     ``COARSE``    a coarse estimate of δ has arrived, to ``CD_SET`` when ``SEQ_CTRL.CD_PROV``
                    is set and the fallback flag is clear, and to ``SWEEP`` otherwise
2     ``CD_SET``    at once, to ``CLOCK``
3     ``SWEEP``     the CD estimator reports its result, to ``CLOCK``
4     ``CLOCK``     ``timing_lock`` is high, to ``CMA``
5     ``CMA``       the CMA dwell has passed, to ``DD``
6     ``DD``        the DD dwell has passed, to ``CARRIER``
7     ``CARRIER``   enough good monitor windows in a row, to ``TRACK``
8     ``TRACK``     loss of lock (see Dwell and lock, settled or not), to ``COARSE``
====  ============  ===========================================================================

The sequencer runs the clock loop through two levels that bypass the commit
path. ``timing_enable`` is high in every state other than ``IDLE`` and enables
the loop whatever ``TIMING_CTRL.ENABLE`` holds. ``timing_hold`` is high in
``COARSE``, ``CD_SET`` and ``SWEEP``, so the loop is held until the CD is
known. Both are set at the step tick that enters the state and are low after
reset and in ``IDLE``.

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
   taken if its condition holds. Flags that arrive before the state is settled
   are dropped.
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
``CARRIER`` each window collected while settled increments the window count if
it is good and clears it otherwise, and the sequencer goes to ``TRACK`` when
the count reaches ``max(1, SEQ_LOCK.WINDOWS)``.

A window is bad when ``mon_evm_x`` or ``mon_evm_y`` is above ``SEQ_LOL.EVM``
or ``mon_slips`` is above ``SEQ_LOCK.SLIPS``. In ``TRACK`` each window
collected while settled increments the window count if it is bad and clears
it otherwise. Loss of lock is declared at a step tick in ``TRACK`` at which the
count reaches ``max(1, SEQ_LOL.WINDOWS)``, a re-seed has been collected, or
``timing_lock`` is low. A re-seed or a low ``timing_lock`` declares it whether
or not ``TRACK`` is settled, because the clock was locked when ``TRACK`` was
entered. Only the window count waits for the state to be settled.

``TRACK`` writes the ``mon_scale`` of the newest window collected (in any
state) as the owned scale when it is entered and at every step tick that
collects a window. The value is kept while ``SCALE_AUTO`` is clear, when word
5 is not owned, so a ``SCALE_AUTO`` set again in ``TRACK`` brings the newest
scale at once.

Timeout, fallback and loss of lock
----------------------------------

A timeout raises ``SEQ_TIMEOUT``, increments ``SEQ_TIMEOUT_COUNT`` and sends
the sequencer to ``COARSE``, which starts the acquisition again. If
``SEQ_CTRL.CD_PROV`` and ``SEQ_CTRL.FALLBACK`` are both set at that step tick,
the fallback flag is set, and every later acquisition takes the sweep until
``ENABLE`` is cleared or a reset.

A loss of lock raises ``LOSS_OF_LOCK``, increments ``MON_LOL_COUNT`` in the
monitor through ``lol`` and sends the sequencer to ``COARSE``. The owned scale
returns to 0 at once, so the LLRs are zero from the block at which that change
is latched. Both events are one-cycle pulses in the cycle after the step tick.

``SEQ_LOCK_WORDS`` records how long the last acquisition took, counted in
words from the step tick that left ``IDLE``, or that declared a loss of lock,
to the step tick that entered ``TRACK``. Timeouts in between do not restart
the count. ``SEQ_TIMEOUT_COUNT`` saturates at 0xFFFF, and a timeout at the
step tick in the setup cycle of its read makes the new count 1.

The soft reset holds the sequencer in ``IDLE`` with its counters cleared and
clears the committed copy of the owned words, so the units load the firmware's
committed set as epoch 0 and the sequencer starts again from ``IDLE`` at word
0, whatever state the reset meets.

Sweep handshake
---------------

The CD estimator steps candidate CD values through the owned CD word. Its
ports ``s_start``, ``s_abort``, ``m_req_valid``, ``m_req_value``,
``s_ack_valid``, ``s_ack_block``, ``m_done`` and ``m_result`` connect to the
signals below in that order. All handshake signals are registers that change
on the tick, and a strobe is high for exactly one tick.

=================================  ====  ================================================================
Signal                             Dir   Meaning
=================================  ====  ================================================================
``sweep_start``                    out   strobe at the step tick at which ``SWEEP`` is first settled; the
                                         estimator starts a new sweep
``cand_valid``, ``cand_cd``        in    strobe with the next candidate in ps/nm
``cand_applied``, ``cand_block``   out   strobe at the step tick of the latch word ``10b − lead`` of the
                                         block ``b`` from which the candidate is in use, with ``b`` (32
                                         bits)
``sweep_abort``                    out   strobe at the step tick that leaves ``SWEEP`` without a result
``sweep_done``, ``sweep_cd``       in    strobe with the CD of the lowest cost
=================================  ====  ================================================================

A candidate collected at a step tick in ``SWEEP`` after ``sweep_start`` is
written to the owned CD at that step tick. The step ticks that follow sample
``own_in_force``, and the first one that finds it set raises
``cand_applied``. The estimator counts its flush from block ``b`` and must not
send a new candidate before ``cand_applied``. ``sweep_done`` after
``sweep_start``, collected while settled, writes ``sweep_cd`` to the owned CD,
records it in ``SEQ_SWEEP_CD`` and leaves for ``CLOCK``, and a candidate at the
same step tick is ignored. A timeout in ``SWEEP``, or ``ENABLE`` cleared there,
raises ``sweep_abort``, and the estimator is restarted by the next
``sweep_start``.

The result of a sweep is the CD in use (the owned ``CD_VALUE``, reported in
``SEQ_OWN_CD`` and ``MON_CD``) until the sequencer sets another. It is never
written to ``SEQ_CD`` or to the firmware's ``CD_VALUE``. An acquisition after a
loss of lock or a timeout passes through ``COARSE`` again and then sweeps
again, unless ``SEQ_CTRL.CD_PROV`` is set and the fallback flag is clear, in
which case it takes ``SEQ_CD``. When ``ENABLE`` is cleared the sequencer gives
the CD word up and the units return to the firmware's ``CD_VALUE``, so
firmware that wants to keep a swept value copies ``SEQ_SWEEP_CD`` into
``CD_VALUE`` first.

Acquisition settings
--------------------

The sequencer leaves every field that it does not own to firmware, and some of
those fields decide whether the lock criterion can be met. Their reset values
are chosen so that acquisition in either format needs nothing from firmware
but the format, the CD value or the sweep, and the enable: ``FOE_CTRL``
resets to 0x4903 (``AVG`` 9, ``SMOOTH`` 4, ``TRACK``), ``EQ_STEP`` to
0x0010_0203 (``MU_DD`` 2, ``LEAK`` 16) and ``CPR_CTRL`` to 0x203 (the 29-group
window of Carrier recovery, Window length). The reset timeouts and dwells
follow the acquisition budget at full size, where a step tick is ten words.

A 64-word frequency window gives the fourth-power estimator 1,024 differences
at the full size. With 16QAM each estimate then scatters by 170 to 240 MHz
rms, and with ``SMOOTH`` 4 the NCO wanders up to about 100 MHz from the
offset. The 512-word window of ``AVG`` 9 lowers the scatter to about 60 MHz
and the NCO steps to a few megahertz, and narrows the frequency loop to a time
constant of about 8,000 words, which the NCO preload of ``COARSE`` and the
16,000 words of ``CMA`` and ``DD`` accommodate. ``MU_DD`` 2 holds the SNR of
the equalizer in ``DD`` under the rotating polarization of the reference
channel at the front-end gain of 1.0, where ``MU_DD`` 4 loses about 2 dB.

``SEQ_LOCK.SLIPS`` resets to 0, so a window with a cycle slip is never good
and counts as bad in ``TRACK``. A monitor window at full size holds 163,840
symbols, and at the specified rate of at most one slip per 10^7 symbols a
locked receiver sees a slip in fewer than 2 % of its windows, while a limit of
one slip per window would accept a receiver that slips many times faster than
specified.

Carrier lock from reset is measured against the targets of 40,000 cycles with
the CD provisioned and 200,000 with the blind sweep by ``make targets-acq``
(Sequencer and monitor verification, Acquisition targets).

Ports
-----

``dsc_ctrl_seq`` has the parameters ``P``, ``N`` and ``TIMEOUT_MAX``.

==========================================  ===  =======  ==========================================================
Port                                        Dir  Width    Description
==========================================  ===  =======  ==========================================================
``clk``, ``rst``                            in   1
``tick``                                    in   1        word-time enable
``cfg_seq_*``, ``cfg_demap_ctrl``           in   32 each  committed words 0x160 to 0x17C, 0x18C and 0x1E0
``own_in_force``                            in   1        from ``dsc_ctrl``
``own_words``                               out  6        owned words, bit ``k`` for owned word ``k``, to
                                                          ``dsc_ctrl``
``own_value``                               out  192      ``own_value[32·k +: 32]`` in the layout of the register
``tone_valid``, ``tone_delta``              in   1, 12    coarse estimate of δ in FFT bins, a strobe
``sweep_start``, ``sweep_abort``            out  1, 1     sweep handshake
``cand_valid``, ``cand_cd``                 in   1, 18    sweep handshake
``cand_applied``, ``cand_block``            out  1, 32    sweep handshake
``sweep_done``, ``sweep_cd``                in   1, 18    sweep handshake
``timing_lock``                             in   1        lock level from ``dsc_timing``
``timing_hold``, ``timing_enable``          out  1, 1     hold and enable levels to ``dsc_timing``
``eq_reinit_count``                         in   16       ``EQ_REINIT_COUNT`` from ``dsc_adapt``
``mon_valid``                               in   1        window result strobe of ``dsc_monitor``
``mon_evm_x``, ``mon_evm_y``                in   16, 16   with ``mon_valid``
``mon_slips``, ``mon_scale``                in   8, 24    with ``mon_valid``
``lol``                                     out  1        strobe at the step tick that declares a loss of lock
``stat_read_valid``, ``stat_read_index``    in   1, 6     read strobe of a status word, for the clear on read
``stat_seq``                                out  192      status words 0x2C0 to 0x2D4
``evt_seq_timeout``, ``evt_loss_of_lock``   out  1, 1     events 6 and 7
==========================================  ===  =======  ==========================================================

The bound checker (``dsc_ctrl_seq_chk``) asserts that the state is a defined
code, that every state other than ``IDLE`` and ``TRACK`` is left within ``T``
step ticks of its entry, that the state and the owned values change only at
step ticks, that the scale is owned and zero outside ``TRACK`` while enabled,
that the owned ``QAM_DD`` is set exactly with mode 3, that the sequencer owns
nothing in ``IDLE``, that the strobes last one tick and that the events are
single pulses after a step tick.

Progress proof
--------------

``make formal`` proves progress on ``dsc_ctrl_seq`` at P = 16, N = 256 and
``TIMEOUT_MAX`` = 3 with every input free, assuming only that ``rst`` is
asserted in the first cycle and that at most two cycles without a tick pass
between ticks. The proof is unbounded (PDR). It shows that every state other
than ``IDLE`` and ``TRACK`` is left, or entered again by a timeout, within
10·``TIMEOUT_MAX`` ticks and within 3·(10·``TIMEOUT_MAX`` + 1) cycles of its
entry, that a reset returns the sequencer to ``IDLE`` owning no word, that the
state code is defined, that the owned scale is owned and zero outside
``TRACK`` and ``IDLE``, and that the owned ``QAM_DD`` is set exactly with
mode 3 and only in ``DD``, ``CARRIER`` and ``TRACK``. A cover task reaches a
timeout and the ``CLOCK`` state within 40 cycles, which shows that the
assumptions leave those paths open, and the target fails unless both tasks
pass.
