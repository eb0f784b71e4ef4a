Interface
=========

Deschutes-DSP is the receive DSP of a dual-polarization coherent receiver. It
takes four ADC lanes (XI, XQ, YI, YQ) at 64 GSa/s as words of P samples per
lane on one 400 MHz clock and delivers max-log LLRs to an SD-FEC decoder.
Firmware configures it through a 32-bit APB3 register file whose changes take
effect at block boundaries. This document specifies what is seen at the ports
and through the registers. The units behind them are described in
Architecture.

Parameters
----------

The block is built at two sizes, and every other constant is derived from P
and N. A test-only size with P = 20 and N = 256, where N/P is not an integer,
is built up to the CD compensation.

======================================  =========  ============  ==============
Parameter                               Full size  Reduced size  Rule
======================================  =========  ============  ==============
``P``, samples per lane per word        160        16
``N``, FFT points                       2048       256
symbols per polarization per word       80         8             P/2
hop, new samples per block              1600       160           10·P
overlap                                 448        96            N − 10·P
samples per FFT row                     256        32            N/8
latch lead (``LEAD``), words            3          6             ceil(overlap/P)
======================================  =========  ============  ==============

Ports
-----

====================  ===  =======  ==============================================
Port                  Dir  Width    Description
====================  ===  =======  ==============================================
``clk``               in   1        the only clock, 400 MHz
``rst``               in   1        synchronous reset, active high
``s_adc_valid``       in   1        the ADC word on ``s_adc_data`` is valid in
                                    this cycle
``s_adc_data``        in   4·P·8    four lanes of P signed 8-bit samples
``m_llr_valid``       out  1        one LLR word, high for one cycle per word
``m_llr_mode``        out  2        modulation of the word: 0 QPSK, 1 16QAM
``m_llr_data``        out  P·4·5    P symbols of four signed 5-bit LLRs
``m_clk_step_valid``  out  1        one phase step of the ADC clock
                                    synthesizer, high for one cycle
``m_clk_step_dir``    out  1        1 advances the sampling instant, 0 delays it
``s_apb_psel``        in   1        APB3 select
``s_apb_penable``     in   1        APB3 enable
``s_apb_pwrite``      in   1        APB3 write
``s_apb_paddr``       in   12       APB3 byte address
``s_apb_pwdata``      in   32       APB3 write data
``s_apb_prdata``      out  32       APB3 read data
``s_apb_pready``      out  1        APB3 ready
``s_apb_pslverr``     out  1        APB3 error
``irq``               out  1        interrupt, level, active high
====================  ===  =======  ==============================================

ADC word
~~~~~~~~

Sample ``i`` (0 is the earliest) of lane ``l`` is at
``s_adc_data[(l·P + i)·8 +: 8]``, two's complement. Lanes 0 to 3 are XI, XQ,
YI and YQ. There is no ready, because the line cannot stall, and ADC words may
arrive with any pattern of invalid cycles between them.

LLR word
~~~~~~~~

Symbol ``s`` of the word holds the four LLRs ``m_llr_data[(4·s + j)·5 +: 5]``
for ``j`` = 0 to 3. Symbols 0 to P/2−1 are the X polarization in time order
and symbols P/2 to P−1 the Y polarization in time order. An LLR is two's
complement in −15 to +15 (−16 never occurs) and is positive when the bit is
more likely 0.

===  ================================  ===========================
LLR  QPSK                              16QAM
===  ================================  ===========================
0    bit of the in-phase component     in-phase sign bit
1    bit of the quadrature component   quadrature sign bit
2    0                                 in-phase amplitude bit
3    0                                 quadrature amplitude bit
===  ================================  ===========================

The mapping of bits to levels is Gray and separate per component. A sign bit
is 0 for a positive component. In 16QAM an amplitude bit is 0 for an inner
level, so the levels −3, −1, +1, +3 carry the bits (sign, amplitude) 11, 10,
00, 01. With differential decoding in QPSK the two bits are those of the
quarter-turn step from the previous symbol of the same polarization. The
arithmetic of each LLR is given in Demapper.

The carrier recovery does not resolve the absolute quadrant of the
constellation. Except with differential decoding in QPSK, the FEC decoder (or
its frame alignment) must resolve a rotation by a multiple of a quarter turn,
which can change at a cycle slip.

``m_llr_mode`` is the format with which the word was demapped (2 and 3 never
occur), and every symbol of a word has the same format. ``m_llr_mode`` and
``m_llr_data`` are valid while ``m_llr_valid`` is high. ``m_llr_mode`` is also
defined between LLR words from the end of the first reset on (see Resets).

Word time
---------

A tick is a cycle in which the registered ADC valid is set, so every valid ADC
word makes exactly one tick. Every datapath register changes only on a tick,
and a cycle without a tick changes no datapath state. The output of the block
is therefore a function of the sequence of ADC words and of the block index at
which each configuration change takes effect, whatever the pattern of gaps.

``m_llr_valid`` and ``m_clk_step_valid`` are high for exactly one clock cycle
per word that carries an LLR word or a step, in the cycle after the tick that
produced it, and low in every other cycle. The FEC decoder and the clock
synthesizer can take a word or a step in every cycle in which the valid is
high. ``m_llr_data`` and ``m_llr_mode`` hold until the next LLR word, except
that a reset loads ``m_llr_mode``.

Words, hops and blocks are counted from the first valid ADC word after the end
of the last reset, which is word 0. Hop ``b`` is words 10b to 10b+9. Block
``b`` of the CD compensation contains samples 10·P·b − overlap up to
10·P·b + 10·P − 1 of each polarization, where samples before word 0 count as
zero. The first sample of block ``b`` arrives in word 10b − lead.

LLR words and latency
~~~~~~~~~~~~~~~~~~~~~

LLR words are numbered from 0 from the end of the last reset. Every LLR word
that leaves the block is valid, and they leave in order without a gap in the
numbering. LLR word w holds the demapped symbols of output word w of the CD
compensation. Output word 10b + i (i = 0 to 9) holds the kept samples i·P to
i·P + P − 1 of block b, which are the middle 10·P samples of its N, so CD
output sample 10·P·b + t corresponds to input sample 10·P·b − overlap/2 + t.
Symbol k of each polarization is the equalizer output at CD output sample
P·w + 2·k (MIMO equalizer, Filter), and LLR word w belongs to block
floor(w/10).

LLR word w is completed by the tick of ADC word w + L, where L is the chain
latency (``CHAIN_LATENCY``, the sum of the unit latencies in Architecture,
Latency). When ADC word w + L is presented with ``s_adc_valid`` in cycle c,
LLR word w is on the port with ``m_llr_valid`` high in cycle c + 3.

==========  ==========  =====================
Size        L, words    ``COMMIT_HOLD``, words
==========  ==========  =====================
160/2048    122         129
16/256      127         137
==========  ==========  =====================

After k ADC words since the reset, k − L LLR words leave (none while
k ≤ L), and the last L words stay in the chain until later ADC words push them
out. The rule also holds when a reset begins within those three cycles,
because the reset follows the word down the tick tree. LLR words completed by
words presented before a reset can therefore still leave in the three cycles
from the first cycle with ``rst`` high, which outlast a reset of one or two
cycles, or in the three cycles after the access cycle of the write that sets
``SRST``.

The first LLR words after a reset are computed with history that counts as
zero (see Resets) and with the start taps of the equalizer (Equalizer
adaptation, Start setting).

APB3 slave
----------

The register file is a 32-bit APB3 slave with a 12-bit byte address. A
transfer completes in its first access cycle, with ``s_apb_pready`` high,
apart from an access to a *dp* register just after either reset (see Wait
states after a reset). While ``rst`` is asserted ``s_apb_pready`` is low and
no transfer completes. A transfer whose access phase is in progress when
``rst`` is released is held through the reset. It completes in the following
cycle, or for a *dp* register with the wait states after a reset. A transfer
whose setup cycle is the last cycle with ``rst`` high is handled as one held
through the reset.

The address is decoded and the read data is taken in the setup cycle (PSEL
high, PENABLE low) and presented in the access cycle, so a read returns the
register as it was in the setup cycle. A transfer with wait states is decoded
and its read data taken again in each wait state, and the last of them
decides. A read held through the hardware reset returns the value that the
register takes at the reset. ``s_apb_paddr`` and ``s_apb_pwrite`` must stay
stable from the setup cycle to the end of the access phase. A write takes
effect at the end of its access cycle. Whether it is refused is decided from
the address and, for ``COMMIT`` and ``EQ_TAP_CMD``, from ``PENDING``,
``SRST`` and ``TAP_BUSY`` in the access cycle.

A transfer completes with ``s_apb_pslverr`` high and changes nothing when it

- addresses no register, or an address that is not a multiple of four;
- writes a read-only register;
- reads or writes a register marked *dp* while the soft reset is asserted;
- writes 1 to ``COMMIT.GO`` while a commit is already pending, or while the
  soft reset is asserted;
- writes ``EQ_TAP_CMD`` while ``EQ_STATUS.TAP_BUSY`` is set.

A read with an error returns zero. A write-only register reads as zero without
an error. A read of ``SEQ_TIMEOUT_COUNT``, ``MON_SLIP_COUNT`` or
``MON_LOL_COUNT`` clears the counter, and a read of ``MON_TAP`` advances the
snapshot pointer. Both happen in the setup cycle of a read that completes
without error. Such a read in the cycle of an increment returns the count
before the clear, and the new count holds the increment. Reserved bits read as
zero and ignore writes. A signed field narrower than its register reads back
as written, without sign extension. A write of 0 to ``COMMIT.GO`` completes
without error and changes nothing, in every state.

Configuration and commits
-------------------------

Firmware writes configuration into shadow registers and then writes 1 to
``COMMIT.GO``. Shadow registers can be written and read at any time, including
during the soft reset, and a shadow write never changes what the datapath
uses. The commit path holds three sets of the configuration registers.

=========  ======================================  =============================
Set        Written by                              Read by
=========  ======================================  =============================
shadow     APB writes                              APB reads
pending    a ``COMMIT`` write, which copies the    the commit tracker
           whole shadow set in that cycle
committed  the commit tracker, from the pending    the units, each when it loads
           set, at a latch point
=========  ======================================  =============================

A ``COMMIT`` write sets ``STATUS.PENDING``. A second ``COMMIT`` write while
``PENDING`` is set is refused with PSLVERR, so the pending configuration is
exactly the shadow set at the time of the accepted write.

Latch points
~~~~~~~~~~~~

A latch point is the tick of ADC word 10b − lead for some b ≥ 1, the word that
brings the first sample of block ``b``. The commit tracker takes the pending
set at the next latch point at which no commit is in flight. At that tick the
pending set is copied into the committed set, ``PENDING`` is cleared,
``BUSY`` is set, the epoch is incremented (modulo 4) and ``COMMIT_BLOCK`` is
set to ``b``. The commit takes effect at block ``b``:

- the front end loads its fields on word 10b, the first word of hop ``b``, and
  processes that word and every later one with them;
- the CD compensation applies its fields to block ``b`` and every later block;
- every unit after the CD compensation loads its fields when the first word of
  block ``b`` reaches it, so every field, the mode tag included, changes at
  LLR word 10b.

Epochs and loading
~~~~~~~~~~~~~~~~~~

Every bus from the front end on carries an epoch with each word (Architecture,
Buses). The root word carries the new epoch from the latch point on. On the
ADC and FE buses the epoch is the one in force for blocks that begin in or
after that word, and after the CD compensation it is the epoch of the block
the word belongs to. The CD compensation assigns to block b the epoch of the
word that carries the first sample of block b.

A unit holds its own copy of the fields it uses and the epoch of that copy. It
loads the fields from the committed set on a word with ``valid`` and ``first``
whose epoch differs from its own, and processes that word and every later one
with them. A pipelined unit loads stage by stage, each stage when the word
reaches it. While its reset is asserted a unit loads the committed set
continuously and sets its epoch to 0. The acquisition units load at their own
points, stated in their documents.

Release
~~~~~~~

The committed set stays frozen until the last unit of the chain has loaded
it. The commit stays in flight for a fixed number of root words, so its
release does not depend on gaps between ADC words. A commit latched at the
tick of word 10b − lead is released at the tick of word
10b − lead + ``COMMIT_HOLD``, where ``COMMIT_HOLD`` = lead + L + 4, that is
at word 10b + L + 4. The demapper has written LLR word 10b by the tick of word
10b + L, so it has loaded block b's fields before the release. At the release
``BUSY`` is cleared and ``COMMIT_DONE`` is raised. When the same tick is a
latch point and a commit is pending, that commit is latched at that tick, so
``BUSY`` stays set and the epoch is incremented again. At most two epochs are
therefore in the chain at any time.

Sequencer-owned fields
~~~~~~~~~~~~~~~~~~~~~~

While the acquisition sequencer is enabled it owns a few fields (Acquisition
sequencer, Owned fields). The register file keeps a committed copy of the
owned words and of the set of owned words beside the committed set. Each unit
sees its committed word with the owned bits taken from that copy and the other
bits from the committed set.

A latch point at which no commit is in flight (or one is released at that
tick) also latches a commit when the sequencer's owned words or values differ
from the committed copy. The latch copies the sequencer's words into the copy
and, if a firmware commit is pending, the pending set into the committed set,
as one commit with one epoch and one ``COMMIT_BLOCK``. Such a commit sets
``BUSY``, ``EPOCH`` and ``COMMIT_BLOCK`` and raises ``COMMIT_DONE`` at its
release like a firmware commit, and it does not change ``PENDING``. A block
therefore never sees part of either change.

A firmware commit of an owned bit is deferred. It is accepted, the value goes
into the committed set, and the units see it from the commit that gives the
word back to firmware. The shadow register reads back as written.

``own_in_force`` is a register of the register file that is set when the
committed copy equals the sequencer's current owned words and values. Both
resets clear the committed copy to no owned words, so the units see the
firmware's values on release, except for the zero scale below. The sequencer
is disabled after reset (``SEQ_CTRL.ENABLE`` = 0) and then owns nothing.

LLR scale and lock
~~~~~~~~~~~~~~~~~~

The LLRs are zero from the block at which a commit that sets
``SEQ_CTRL.ENABLE`` takes effect until carrier lock is declared. The sequencer
leaves ``IDLE`` only at its step tick after that commit, so while the
committed set enables the sequencer and the sequencer owns no word, the
register file treats ``DEMAP_SCALE`` as owned with the value 0. This holds in
the commit that sets ``ENABLE`` and after a reset that leaves it committed.
From then on the sequencer owns ``DEMAP_SCALE`` with the value 0 in every
state other than ``TRACK``, and a scale of 0 makes every LLR 0 while
``m_llr_valid`` and ``m_llr_mode`` follow their usual rules.

In ``TRACK`` the scale of each polarization is ``MON_SCALE`` of the newest
monitor window when ``SEQ_CTRL.SCALE_AUTO`` is set. When ``SCALE_AUTO`` is
clear the sequencer does not own the scale in ``TRACK`` and the firmware's
``DEMAP_SCALE`` applies, which is how firmware overrides the measured value.
With the sequencer disabled the firmware's ``DEMAP_SCALE`` applies at all
times. A change of the owned scale takes effect at a block boundary like any
commit.

Levels of the format
~~~~~~~~~~~~~~~~~~~~

A value of 0 in ``EQ_CMA_RADIUS``, ``EQ_DD_LEVEL`` or ``DEMAP_LEVEL``, which
is the reset value, selects the level of the format in ``DEMAP_CTRL.FORMAT``,
so firmware sets the format alone. Any other value is used as written in
either format. The selection is made in the register file on the committed
set, so every unit receives the level in use and it changes at exactly the
block at which the format commit takes effect. The register reads back the
value written, 0 included.

=====================  ===============  ====================================
Field                  QPSK             16QAM
=====================  ===============  ====================================
``EQ_CMA_RADIUS.R``    0x8000 (32,768)  0xA786 (42,886, 13.2·57²)
``EQ_DD_LEVEL.A``      0x80 (128)       0x39 (57)
``DEMAP_LEVEL.D``      0x40 (64)        0x39 (57)
=====================  ===============  ====================================

The levels are named in both register headers (``DSC_EQ_CMA_RADIUS_QPSK``
and the like).

Clock steps
~~~~~~~~~~~

The clock recovery issues steps only while its loop runs, which is when
``TIMING_CTRL.ENABLE`` is set or the sequencer is out of ``IDLE``, and the
sequencer does not hold it. ``ENABLE`` is 0 after reset, so no step leaves the
block until firmware sets it or enables the sequencer. The step and its
timing are given in Clock recovery, Step command.

Requests that meet
~~~~~~~~~~~~~~~~~~

==============================================================  ==========================================================
Case                                                            Outcome
==============================================================  ==========================================================
shadow write, commit pending or in flight                       accepted; the pending and committed sets are not changed
``COMMIT``, commit in flight, none pending                      accepted; it becomes pending and is latched at the first
                                                                latch point at or after the tick that releases the commit
                                                                in flight
``COMMIT`` while a commit is pending                            PSLVERR; nothing changes
``COMMIT`` in the cycle of a latch point                        the write is ordered before the latch point, so a commit
                                                                accepted in that cycle is latched there when no commit is
                                                                in flight
``COMMIT`` while no ADC words arrive                            stays pending until ADC words bring a latch point
``COMMIT`` or *dp* access in the soft reset                     PSLVERR; nothing changes
soft reset, commit in flight                                    the tracker is cleared; every unit loads the committed set
                                                                on release
soft reset, commit pending                                      the pending set is copied into the committed set during
                                                                the reset and ``SRST_APPLIED`` is set; every unit loads it
                                                                on release
soft reset set in the cycle of a latch point, commit pending    the soft reset takes the pending set and sets
                                                                ``SRST_APPLIED``; nothing is latched
soft reset set in the cycle of the tick that releases a commit  the commit is cleared and raises no ``COMMIT_DONE``
``COMMIT`` right after the soft reset                           in the first cycle after the release: accepted as usual;
                                                                latched at word 10 − lead of the new count
*dp* access right after the soft reset                          set up in the first two cycles after the write that clears
                                                                ``SRST``: held with wait states and completed in the
                                                                fourth cycle after that write, with the values after the
                                                                reset
any access during the hardware reset                            ``s_apb_pready`` low and no transfer completes; a transfer
                                                                held through ``rst`` that addresses no *dp* register
                                                                completes in the first cycle with ``rst`` low
*dp* access held through or right after ``rst``                 held through ``rst``, or set up in its last cycle or the
                                                                two cycles after it: held with wait states and completed
                                                                in the fourth cycle after the last cycle with ``rst``
                                                                high, with the values after the reset; an ``EQ_TAP_CMD``
                                                                write so held issues its command as usual
event and its ``IRQ_STATUS`` clear                              in the same cycle: the bit stays set
``EQ_TAP_CMD`` while ``TAP_BUSY`` is set                        PSLVERR; no command is issued
``COMMIT`` of a sequencer-owned field                           accepted; the owned bits are deferred, every other bit
                                                                applies at block ``b``
firmware commit and owned change                                pending and changed at one latch point: one commit carries
                                                                both
clear-on-read in the cycle of an increment                      the read returns the count before the clear and the new
                                                                count holds the increment
==============================================================  ==========================================================

Interrupt
---------

``irq`` is high while any bit of ``IRQ_STATUS`` that is also set in
``IRQ_ENABLE`` is set. An event sets its status bit, and writing 1 to a status
bit clears it. An event in the same cycle as a write that clears its bit leaves
the bit set. ``irq`` is driven by a register that changes on the same clock
edge as the status and enable bits, so it never lags them. Bits not listed are
reserved in both registers.

===  ================  ====================================================
Bit  Event             Raised when
===  ================  ====================================================
0    ``COMMIT_DONE``   a commit is released (see Release)
1    ``STAT_DONE``     a window of front-end statistics is complete
2    ``EQ_REINIT``     the equalizer detected a singularity and re-seeded
3    ``CPR_SLIP``      carrier recovery declared a cycle slip
4    ``TIMING_LOCK``   the clock recovery declared lock
5    ``CDEST_DONE``    the CD sweep ended with a result
6    ``SEQ_TIMEOUT``   a state of the acquisition sequencer timed out
7    ``LOSS_OF_LOCK``  the sequencer declared a loss of lock
===  ================  ====================================================

An event that a unit detects in word time is a single-cycle pulse qualified by
the tick, so it is counted once whatever the gaps.

Resets
------

There is one clock domain and two resets. At power-up ``rst`` must be held for
at least four cycles, which clears the tick and reset pipelines from any
initial state.

The hardware reset ``rst`` clears every register of the block, including the
register file, to its reset value. The soft reset is ``CTRL.SRST``. While it
is set the datapath (every unit from the ADC input register to the LLR output,
the acquisition units included) is held in reset and the register file keeps
its values. In either reset:

- ADC words are dropped, and no LLR word and no step command is issued;
- every valid bit of the datapath is cleared, every loop state (equalizer
  taps, loop integrators, NCO, accumulators, quadrant count, counters) is
  reset, and history carried from word to word (the overlap, the transforms'
  delay lines, the FIR history, the previous symbols of the frequency
  estimator and the differential decoder, the carrier window) counts as zero
  until it is refilled with words that entered after the reset;
- the commit tracker is cleared, so no commit is left in flight;
- ``m_llr_mode`` is loaded, in every cycle in which the reset holds the
  demapper, with ``DEMAP_CTRL.FORMAT`` of the committed set, the format of LLR
  word 0 after the reset. After the hardware reset it is therefore 0, and
  after the soft reset it is the committed format, including a pending commit
  that the soft reset copied. The tag does not change at LLR word 0, and
  ``m_llr_data`` keeps its last value.

During the soft reset a pending commit is copied into the committed set at
once and ``STATUS.SRST_APPLIED`` is set. On release of either reset every unit
loads the committed set as epoch 0, so the first word after the reset is
processed with the newest committed configuration.

The commit tracker is cleared at the end of the access cycle of the write that
sets ``SRST`` and stays clear until the datapath leaves the reset. From the
next transfer on, ``BUSY``, ``PENDING``, ``EPOCH`` and ``COMMIT_BLOCK`` read
0, and ``SRST_APPLIED`` reads 1 if a commit was pending and is unchanged
otherwise. A commit copied by the soft reset and a commit in flight that the
soft reset cleared raise no ``COMMIT_DONE``.

Words are counted again from 0 after each reset. After the hardware reset the
first ADC word presented in a cycle with ``rst`` low is word 0. A word
presented in the access cycle of the write that sets ``SRST`` still enters the
datapath and is removed by the reset. A word presented in the access cycle of
the write that clears ``SRST`` is dropped, and the first word presented after
that cycle is word 0.

The soft reset takes effect on the datapath in the cycle after the write that
sets or clears it, and reaches the units through the two register levels of
the tick tree. A register marked *dp* reads its reset value until the datapath
produces a new one. The exceptions are ``FOE_FREQ``, which reads
``FOE_NCO.FREQ`` of the committed set during a reset and after it until the
NCO frequency changes, and ``EQ_TAP_ADDR``, ``EQ_TAP_WRE`` and
``EQ_TAP_WIM``, which the register file holds (Direct datapath access). An
access in the first cycle after either reset ends completes normally, with
the wait states below for a *dp* register.

Wait states after a reset
~~~~~~~~~~~~~~~~~~~~~~~~~

Let cycle ``r`` be the last cycle with ``rst`` high after the hardware reset,
and the access cycle of the write that clears ``SRST`` after the soft reset.
The reset is released from cycle ``r + 1``, the root level of the tick tree
leaves it in cycle ``r + 2`` and the unit level in cycle ``r + 3``, whatever
the length of the reset. In cycles ``r + 1`` and ``r + 2`` the unit level has
not yet left the reset (after a hardware reset of one cycle it enters it only
in ``r + 2``), so a command sent to a unit then is removed by the reset, and
after a short reset a unit can still hold values from before it. A status register changes
at the earliest at the end of cycle ``r + 3``, at the unit tick of word 0
presented in cycle ``r + 1``, so a read whose data is taken in cycle ``r + 3``
sees the reset values. An access to a *dp* register is therefore held until
its address is decoded and its read data taken in cycle ``r + 3``.

======================================  ===========  ==================  ============
Setup cycle of the *dp* access          Wait states  Read data taken in  Completes in
======================================  ===========  ==================  ============
held through ``rst``, or ``r``          3            ``r + 3``           ``r + 4``
``r + 1`` (back to back)                2            ``r + 3``           ``r + 4``
``r + 2``                               1            ``r + 3``           ``r + 4``
``r + 3`` or later                      0            setup cycle         access cycle
======================================  ===========  ==================  ============

The first row occurs after the hardware reset only, and its wait states are
counted from cycle ``r + 1``. The clear on read of a counter and the advance
of the ``MON_TAP`` pointer act in cycle ``r + 3``, and a write to a *dp*
register takes effect at the end of cycle ``r + 4``. Whether the transfer
completes with PSLVERR is decided as for any transfer. An access to an
address that is not a *dp* register has no wait states. A read held through
``rst`` also acts in its setup cycle before the reset, which the reset then
undoes.

Register map
------------

Addresses are byte offsets, and every address not listed is unmapped. Access:
RW read-write, RO read-only, WO write-only, W1C write 1 to clear. Registers
marked *sh* are shadow registers that take effect through a commit. Registers
marked *dp* are backed by the datapath, complete with PSLVERR during the soft
reset and are held with wait states just after either reset. Where two reset
values are given, the first applies at N = 2048 and the second at every
smaller N. Software sees these registers through ``sw/include/dsc_regs.h``.

Control
~~~~~~~

=====  ==================  ======  ===========  ===========================================
Addr   Name                Access  Reset        Fields
=====  ==================  ======  ===========  ===========================================
0x000  ``ID``              RO      0x4453_4302  [7:0] ``VERSION`` 0x02, [31:8] ``BLOCK``
                                                0x445343 (``DSC``)
0x004  ``CONFIG``          RO      P, log2 N    [15:0] P, [19:16] log2 N
0x008  ``CTRL``            RW      0            [0] ``SRST``, soft reset of the datapath
0x00C  ``COMMIT``          WO      0            [0] ``GO``: 1 requests a commit, 0 does
                                                nothing
0x010  ``STATUS``          RO      0            [0] ``PENDING``, [1] ``BUSY``, [2]
                                                ``SRST_ACTIVE`` (a copy of ``CTRL.SRST``),
                                                [3] ``SRST_APPLIED`` (cleared by the next
                                                accepted ``COMMIT`` with ``GO`` = 1)
0x014  ``COMMIT_BLOCK``    RO      0            [31:0] block at which the last commit took
                                                effect
0x018  ``EPOCH``           RO      0            [1:0] epoch of the committed set
0x01C  ``HOP_COUNT``       RO dp   0            [31:0] hop of the last ticked word,
                                                floor((k − 1)/10) from the cycle after the
                                                tick of word k − 1, 0 before the first
0x020  ``IRQ_STATUS``      W1C     0            [7:0] event bits, see Interrupt
0x024  ``IRQ_ENABLE``      RW      0            [7:0] enable bits, one per event
=====  ==================  ======  ===========  ===========================================

Configuration
~~~~~~~~~~~~~

Every configuration register is RW *sh*. Timeouts and dwells count step ticks
of the sequencer, one per hop. The arithmetic of each field is given in the
document of the unit that reads it.

=====  ===================  ===========================  ==================================================
Addr   Name                 Reset                        Fields
=====  ===================  ===========================  ==================================================
0x100  ``FE_CTRL``          0x0008_0600                  [0] ``DC_EN``, [1] ``SKEW_EN``, [2] ``IQ_EN``,
                                                         [3] ``AGC_EN``, [11:8] ``DC_SHIFT``, [19:16]
                                                         ``AGC_SHIFT``
0x104  ``FE_SKEW``          0                            lane delays, signed 6 bits each, in 1/32 sample:
                                                         [5:0] XI, [13:8] XQ, [21:16] YI, [29:24] YQ
0x108  ``FE_IQ_XA``         0x4000                       [15:0] X in-phase gain, signed, 1.0 = 0x4000
0x10C  ``FE_IQ_XB``         0x4000                       [15:0] X quadrature gain, signed, 1.0 = 0x4000
0x110  ``FE_IQ_XC``         0                            [15:0] X in-phase to quadrature term, signed,
                                                         1.0 = 0x4000
0x114  ``FE_IQ_YA``         0x4000                       as ``FE_IQ_XA`` for Y
0x118  ``FE_IQ_YB``         0x4000                       as ``FE_IQ_XB`` for Y
0x11C  ``FE_IQ_YC``         0                            as ``FE_IQ_XC`` for Y
0x120  ``FE_AGC_TARGET``    0x1000_1000                  [15:0] X and [31:16] Y target power, unsigned
0x124  ``FE_GAIN_X``        0x1000                       [15:0] manual gain of X, unsigned, 1.0 = 0x1000
0x128  ``FE_GAIN_Y``        0x1000                       [15:0] manual gain of Y, unsigned, 1.0 = 0x1000
0x12C  ``FE_STAT_CTRL``     0x0A                         [4:0] ``WINDOW``: statistics window of 2^WINDOW
                                                         words
0x130  ``TONE_CTRL``        0x0008_3308, 0x0006_0601     [5:0] ``NARROW`` and [13:8] ``WIDE``,
                                                         half-widths in bins; [19:16] ``AVG``, log2 of
                                                         the blocks per centroid window
0x134  ``TIMING_CTRL``      0x0005_A600, 0x0008_C500     [0] ``ENABLE``, [11:8] ``KP``, [15:12] ``KI``,
                                                         [19:16] ``KF``
0x138  ``TIMING_LOCK``      0x0010_1000, 0x0010_4000     [15:0] ``THRESHOLD``, in units of θ; [23:16]
                                                         ``COUNT``, blocks
0x13C  ``CDEST_CTRL``       0x0907_7702, 0x0605_7702     [5:0] ``FLUSH``, blocks; [10:8] ``COARSE_ACC``;
                                                         [14:12] ``FINE_ACC``; [20:16]
                                                         ``COARSE_SHIFT``; [28:24] ``FINE_SHIFT``
0x140  ``CDEST_COARSE``     0x0005_1388, 0x0002_09C4     [15:0] ``STEP``, ps/nm, unsigned; [23:16]
                                                         ``HALF``
0x144  ``CDEST_FINE``       0x000C_00FA                  [15:0] ``STEP``, ps/nm, unsigned; [23:16]
                                                         ``HALF``
0x148  ``CDEST_CENTER``     0                            [17:0] ``CENTER``, ps/nm, signed
0x150  ``MON_CTRL``         0xA                          [4:0] ``WINDOW``, log2 of the words per monitor
                                                         window, used within 10 to 16
0x154  ``MON_LLR_GAIN``     0x00CD_0100                  [15:0] ``QPSK`` and [31:16] ``QAM16`` gain from
                                                         SNR to LLR scale, 1.0 = 4096
0x160  ``SEQ_CTRL``         0                            [0] ``ENABLE``, [1] ``CD_PROV``, [2]
                                                         ``FALLBACK``, [3] ``SCALE_AUTO``
0x164  ``SEQ_CD``           0                            [17:0] ``CD``, provisioned CD in ps/nm, signed
0x168  ``SEQ_TIMEOUT_A``    0x0064_0190                  [15:0] ``COARSE`` and [31:16] ``CD_SET``
                                                         timeout
0x16C  ``SEQ_TIMEOUT_B``    0x0578_3E80                  [15:0] ``SWEEP`` and [31:16] ``CLOCK`` timeout
0x170  ``SEQ_TIMEOUT_C``    0x0640_0C80                  [15:0] ``CMA`` and [31:16] ``DD`` timeout
0x174  ``SEQ_TIMEOUT_D``    0x320                        [15:0] ``CARRIER`` timeout
0x178  ``SEQ_DWELL``        0x0190_04B0                  [15:0] ``CMA`` and [31:16] ``DD`` dwell, in
                                                         settled step ticks
0x17C  ``SEQ_LOCK``         0x0002_6000                  [15:0] ``EVM``, in the units of ``MON_EVM``;
                                                         [23:16] ``WINDOWS``; [31:24] ``SLIPS``
0x180  ``CD_VALUE``         0                            [17:0] dispersion to compensate in ps/nm,
                                                         signed
0x184  ``CD_SCALE``         17,622,703·(2048/N)²         [31:0] unsigned, in 2^−52 turn per bin² per
                                                         ps/nm
0x188  ``CD_DELTA``         0                            [11:0] frequency offset δ in bins, signed
0x18C  ``SEQ_LOL``          0x0002_8000                  [15:0] ``EVM``, in the units of ``MON_EVM``;
                                                         [23:16] ``WINDOWS``
0x1A0  ``EQ_CTRL``          0x1                          [1:0] ``MODE``: 0 hold, 1 CMA, 2 DD, 3 RDE;
                                                         [2] ``QAM_DD``, RDE words with a valid phase
                                                         word take 16QAM grid decisions
0x1A4  ``EQ_STEP``          0x0010_0203                  [4:0] ``MU_CMA``, [12:8] ``MU_DD``, [20:16]
                                                         ``LEAK`` (0 off)
0x1A8  ``EQ_CMA_RADIUS``    0                            [15:0] ``R``, 0 for the level of the format
0x1AC  ``EQ_DD_LEVEL``      0                            [8:0] ``A``, 0 for the level of the format
0x1B0  ``EQ_SING``          0x0004_0400                  [15:0] ``THRESHOLD``, [23:16] ``PERIOD``
0x1C0  ``FOE_CTRL``         0x4903                       [0] ``TRACK``, the estimate drives the NCO; [1]
                                                         ``PRELOAD``, the NCO takes ``FOE_NCO.FREQ`` at
                                                         the load; [11:8] ``AVG``, log2 of the words per
                                                         window (above 12 counts as 12); [15:12]
                                                         ``SMOOTH``, shift of the tracking step
0x1C4  ``FOE_NCO``          0                            [19:0] ``FREQ``, signed, in 2^−20 turn per
                                                         symbol
0x1D0  ``CPR_CTRL``         0x203                        [3:0] ``TRACK_SHIFT``, [7:4] ``GAIN_SHIFT``,
                                                         [9:8] ``VV_WINDOW``: 0 seven groups, 1 fifteen
                                                         groups, 2 and 3 twenty-nine groups
0x1E0  ``DEMAP_CTRL``       0                            [0] ``FORMAT``: 0 QPSK, 1 16QAM; [1] ``DIFF``,
                                                         differential decoding in QPSK
0x1E4  ``DEMAP_SCALE``      0x0040_0040                  [11:0] X and [27:16] Y scale, 1.0 = 1024
0x1E8  ``DEMAP_LEVEL``      0                            [8:0] ``D``, inner 16QAM level in symbol LSB,
                                                         also the slicing level of the blind phase
                                                         search; 0 for the level of the format
=====  ===================  ===========================  ==================================================

``CD_SCALE`` holds λ²·fs²/(2·c·N²) per ps/nm, and its reset value is that
figure for λ = 1550 nm, fs = 64 GSa/s and c = 299,792,458 m/s at the built N.
The sequencer owns ``CD_VALUE[17:0]``, ``CD_DELTA[11:0]``, ``EQ_CTRL[2:0]``,
``FOE_CTRL[1]``, ``FOE_NCO[19:0]`` and ``DEMAP_SCALE`` while it is enabled
(see Sequencer-owned fields).

Status
~~~~~~

Every status register is RO *dp* and changes only on the tick of the unit
that drives it, apart from the clear on read. A counter marked wrapping counts
modulo 2^16, and one marked saturating stops at 0xFFFF.

=====  =======================  ===========  ===================================================
Addr   Name                     Reset        Fields
=====  =======================  ===========  ===================================================
0x200  ``FE_STAT_XII``          0            X Σ I² of the last complete window
0x204  ``FE_STAT_XQQ``          0            X Σ Q²
0x208  ``FE_STAT_XIQ``          0            X Σ I·Q, signed
0x20C  ``FE_STAT_YII``          0            Y Σ I²
0x210  ``FE_STAT_YQQ``          0            Y Σ Q²
0x214  ``FE_STAT_YIQ``          0            Y Σ I·Q, signed
0x218  ``FE_STAT_COUNT``        0            [15:0] completed windows, wrapping
0x21C  ``FE_POWER``             0            [15:0] X and [31:16] Y measured power, in the units of
                                             ``FE_AGC_TARGET``
0x220  ``FE_GAIN``              0x1000_1000  [15:0] X and [31:16] Y gain in use, in the units of
                                             ``FE_GAIN_X``
0x240  ``EQ_STATUS``            0            [1:0] mode in effect, [2] ``CMA_FORCED``, [3]
                                             ``TAP_BUSY``
0x244  ``EQ_REINIT_COUNT``      0            [15:0] re-seeds since reset, wrapping
0x248  ``EQ_SING_METRIC``       0            [26:0] singularity metric at the last check
0x260  ``FOE_ESTIMATE``         0            [19:0] last frequency estimate, signed; [31] an
                                             estimate has been made since reset
0x264  ``FOE_FREQ``             0            [19:0] NCO frequency in use, signed; ``FOE_NCO.FREQ``
                                             of the committed set while the datapath is in reset
0x270  ``CPR_SLIP_COUNT``       0            [15:0] X and [31:16] Y cycle slips, wrapping
0x274  ``CPR_PHASE``            0            [13:0] X and [29:16] Y unwrapped phase of the last
                                             group
0x280  ``TONE_DELTA``           0            [11:0] coarse offset estimate in bins, signed; [31]
                                             an estimate has been made since reset
0x284  ``TONE_POWER``           0            [31:0] power sum S0 of the last centroid window
0x288  ``TIMING_STATUS``        0            [0] ``LOCK``; [1] ``HOLD``, the loop was held on the
                                             last tick; [31:16] θ of the last block, signed
0x28C  ``TIMING_FREQ``          0            [31:0] loop integrator, signed
0x290  ``TIMING_STEPS``         0            [15:0] advances and [31:16] delays since reset,
                                             wrapping
0x294  ``CDEST_STATUS``         0            [0] ``BUSY``, [1] ``DONE``, [2] ``ABORTED``, [3]
                                             ``FINE`` (the fine pass), [15:8] ``INDEX`` of the
                                             candidate requested last
0x298  ``CDEST_RESULT``         0            [17:0] best candidate of the current pass, signed,
                                             and the result once ``DONE`` is set
0x29C  ``CDEST_COST``           0            [31:0] bits 40 to 9 of the best energy of the
                                             current pass
0x2A0  ``MON_SNR``              0            [15:0] X and [31:16] Y SNR, 1.0 = 256
0x2A4  ``MON_EVM``              0            [15:0] X and [31:16] Y rms EVM, 1.0 = 65536
0x2A8  ``MON_SCALE``            0            [11:0] X and [27:16] Y LLR scale from the SNR, in
                                             the units of ``DEMAP_SCALE``
0x2AC  ``MON_FREQ``             0            [20:0] residual frequency offset, signed, 2^−20 turn
                                             per symbol; [31] an FOE estimate exists
0x2B0  ``MON_CD``               0            [17:0] CD in use, ps/nm, signed
0x2B4  ``MON_DGD``              0            [15:0] DGD figure, (T/2)², 1.0 = 256
0x2B8  ``MON_PDL``              0            [15:0] PDL metric, 1.0 = 65536
0x2BC  ``MON_SLIP_COUNT``       0            [15:0] X and [31:16] Y slips, saturating, cleared by
                                             a read
0x2C0  ``SEQ_STATE``            0            [3:0] state code, [4] fallback flag, [5] settled,
                                             [6] ``timing_hold``, [7] ``own_in_force`` at the
                                             last step tick
0x2C4  ``SEQ_TIMEOUT_COUNT``    0            [15:0] timeouts, saturating, cleared by a read
0x2C8  ``SEQ_DELTA``            0            [11:0] δ of the last coarse estimate taken, signed
0x2CC  ``SEQ_SWEEP_CD``         0            [17:0] CD found by the last sweep, signed; [31] a
                                             sweep has finished
0x2D0  ``SEQ_OWN_CD``           0            [17:0] CD value owned by the sequencer, signed
0x2D4  ``SEQ_LOCK_WORDS``       0            [31:0] words taken by the last acquisition, 0 until
                                             the first
0x2E0  ``MON_LOL_COUNT``        0            [15:0] losses of lock, saturating, cleared by a read
0x2E4  ``MON_TAP``              0            [11:0] real and [23:12] imaginary part of snapshot
                                             tap [29:24]; a read advances the pointer
0x2E8  ``MON_WINDOWS``          0            [15:0] monitor windows since reset, wrapping
=====  =======================  ===========  ===================================================

Direct datapath access
~~~~~~~~~~~~~~~~~~~~~~

These registers reach the equalizer's tap bank without a commit. The register
file holds ``EQ_TAP_ADDR``, ``EQ_TAP_WRE`` and ``EQ_TAP_WIM`` and passes them
to the equalizer. They keep their values through the soft reset. A write of
``EQ_TAP_CMD`` with any of bits [2:0] set issues that command once, in the
cycle after the write, and a write of 0 issues nothing. The command is
executed at the first tick from the second cycle after the write on, and
``EQ_STATUS.TAP_BUSY`` is set from the cycle after the write through the cycle
of that tick. The tick meant here is the equalizer's, which comes two cycles
after its word is presented, so the command is executed with the first word
presented in the access cycle of the write or later. While no ADC words arrive ``TAP_BUSY`` stays set, so every
further write of ``EQ_TAP_CMD`` completes with PSLVERR. ``EQ_TAP_RRE`` and
``EQ_TAP_RIM`` read the snapshot of the tap that ``EQ_TAP_ADDR`` selects,
including in the transfer right after a write of ``EQ_TAP_ADDR``. The commands
are described in Equalizer adaptation, Tap commands.

=====  ===============  ======  =====  ================================================
Addr   Name             Access  Reset  Fields
=====  ===============  ======  =====  ================================================
0x300  ``EQ_TAP_ADDR``  RW dp   0      [5:0] tap index 15·f + j
0x304  ``EQ_TAP_WRE``   RW dp   0      [23:0] real part to write
0x308  ``EQ_TAP_WIM``   RW dp   0      [23:0] imaginary part to write
0x30C  ``EQ_TAP_CMD``   WO dp   0      [0] ``WRITE``, [1] ``SNAP``, [2] ``INIT``; INIT
                                       loads the start taps (a centre spike in XX and
                                       YY, zero elsewhere) into the whole bank
0x310  ``EQ_TAP_RRE``   RO dp   0      [23:0] snapshot real part, zero for an index of
                                       60 or more
0x314  ``EQ_TAP_RIM``   RO dp   0      [23:0] snapshot imaginary part, zero for an
                                       index of 60 or more
=====  ===============  ======  =====  ================================================
