Architecture
============

The block is a chain of units on one clock. Each unit takes one word per tick
from the unit before it and registers its outputs, so every path between units
is register to register. The register file and the tick logic run on the free
clock.

.. code-block:: text

   s_adc -> tick root -> frontend -> cd (X, Y) -> mimo -> foe -> cpr -> demap -> m_llr
                                     |             ^ taps         |  \
                                     | spectrum  adapt <----------+   monitor
                                     v                   total phase    |
                                    tone -> timing -> m_clk_step        |
                                     |        ^ hold, lock              v
                                     +-> cd_est <-> seq <--- windows ---+
   ctrl: APB3, shadow, pending and committed sets, commit tracker, owned fields

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Tick root
     - ``dsc_tick``
     - registered ADC valid and data, tick and reset fan-out of equal depth
   * - Register file
     - ``dsc_ctrl``
     - APB3, shadow, pending and committed sets, commit tracker, hop
       counter, epoch, soft reset, interrupt
   * - Front end
     - ``dsc_frontend``
     - DC removal, fractional skew, Gram-Schmidt IQ correction, gain control,
       IQ statistics
   * - CD compensation
     - ``dsc_cd``
     - per polarization framer, FFT, H_CD multiply with the receive matched
       filter, IFFT and deframer; one coefficient generator
   * - MIMO equalizer
     - ``dsc_mimo``
     - four complex 15-tap T/2 FIRs, 2:1 decimation
   * - Adaptation
     - ``dsc_adapt``
     - tap bank from a centre spike, CMA and DD-LMS with a tap leak,
       singularity check and re-seed
   * - Frequency recovery
     - ``dsc_foe``
     - fourth-power estimator and NCO
   * - Carrier recovery
     - ``dsc_cpr``
     - Viterbi-Viterbi (QPSK), blind phase search (16QAM), unwrapping, slip
       detection
   * - Demapper
     - ``dsc_demap``
     - max-log LLRs, differential decoding
   * - Clock tone
     - ``dsc_tone``
     - clock-tone matrices of each block, coarse offset estimate
   * - Clock recovery
     - ``dsc_timing``
     - determinant phase detector, second-order loop, step commands
   * - CD estimator
     - ``dsc_cd_est``
     - blind sweep of candidate CD values scored on the tone energy
   * - Monitor
     - ``dsc_monitor``
     - SNR, EVM and LLR scale per polarization, residual offset, CD in use,
       DGD and PDL from a tap snapshot, slip and loss-of-lock counters
   * - Sequencer
     - ``dsc_ctrl_seq``
     - acquisition states, owned fields, timeouts, fallback to the sweep,
       loss of lock and reacquisition

Tick and reset distribution
---------------------------

``dsc_tick`` registers ``s_adc_valid`` and ``s_adc_data`` once (the root
stage). The registered valid is the root tick. The tick then passes through
one more register level to every unit, and the ADC data and the datapath
reset are delayed to match, so every unit sees its tick in the same cycle as
the word it belongs to. The hop flags from ``dsc_ctrl`` are registered on the
root tick and need no further delay.

The datapath reset is ``rst`` or ``CTRL.SRST``. It is registered at the root
and fanned out with the same depth as the tick. The root clears the registered
ADC valid while the root reset is asserted, so words that arrive during a reset
make no tick. The root tick and the root reset are never asserted in the same
cycle, so a unit is out of reset in the cycle of the first tick that reaches
it, and it has spent the cycles before in reset loading the committed set.

The instances in ``dsc_top`` are ``u_tick``, ``u_ctrl``, ``u_fe``, ``u_cd``,
``u_mimo``, ``u_adapt``, ``u_foe``, ``u_cpr``, ``u_demap``, ``u_tone``,
``u_timing``, ``u_cd_est``, ``u_seq`` and ``u_monitor``. The tick root drives
twelve copies of the unit tick and reset, one per unit in that order from
``u_fe`` to ``u_monitor``, and each unit's ``tick`` and ``rst`` ports carry
its own copy. The sequencer, the CD estimator and the monitor are datapath
units like the others, so the soft reset resets them too.

Every datapath register is written only when its unit's ``tick`` is high, by an
enable. No clock gate is used, so no clock-gate wrapper is needed.

Bus between units
-----------------

Every bus from the front end onwards carries the same sideband with its data.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``
     - 1
     - the word holds data that entered after the last reset
   * - ``first``
     - 1
     - first word of a hop (ADC side) or of a block (after the CD)
   * - ``epoch``
     - 2
     - configuration epoch, see below
   * - data
     - per bus
     - complex samples or symbols

Complex element ``i`` of a bus of width W per component is
``data[2·i·W +: W]`` (real, in-phase) and ``data[(2·i+1)·W +: W]``
(imaginary, quadrature), both two's complement, element 0 the earliest.

.. list-table::
   :header-rows: 1

   * - Bus
     - From
     - To
     - Elements per polarization
     - Width
   * - ADC
     - ``dsc_tick``
     - ``dsc_frontend``
     - 4 lanes of P real samples
     - ``DSC_ADC_W`` = 8
   * - FE
     - ``dsc_frontend``
     - ``dsc_cd``
     - P complex samples
     - ``DSC_FE_W`` = 10
   * - CD
     - ``dsc_cd``
     - ``dsc_mimo``
     - P complex samples
     - ``DSC_CD_W`` = 10
   * - EQ
     - ``dsc_mimo``
     - ``dsc_foe``, ``dsc_adapt``
     - P/2 complex symbols
     - ``DSC_EQ_W`` = 10
   * - FOE
     - ``dsc_foe``
     - ``dsc_cpr``
     - P/2 complex symbols, with the NCO state of the word
     - ``DSC_EQ_W`` = 10
   * - CPR
     - ``dsc_cpr``
     - ``dsc_demap``
     - P/2 complex symbols
     - ``DSC_EQ_W`` = 10

The CD bus also feeds ``dsc_adapt``, which takes the same words as the MIMO
for its input windows. Two buses run against the flow of the chain and carry
no sideband other than the valid of the phase word.

.. list-table::
   :header-rows: 1

   * - Bus
     - From
     - To
     - Content
   * - taps (``m_tap``, ``s_tap``)
     - ``dsc_adapt``
     - ``dsc_mimo``
     - the 60 taps at ``DSC_TAP_W`` = 12 bits, registered on the tick
   * - phase (``m_ph_*``, ``s_ph_*``)
     - ``dsc_cpr``
     - ``dsc_adapt``
     - the total phase of every symbol position, ``DSC_PH_W`` = 12 bits

Widths are defined in ``rtl/include/dsc_defs.vh`` and derived sizes in
``rtl/include/dsc_params.vh``. The width study in ``width_study.rst`` records
how each width was chosen.

Valid bits are cleared by reset and advance in word time. After reset, every
valid ADC word makes a tick, so ``valid`` is low only while a pipeline fills.

Epochs and loading
------------------

``dsc_ctrl`` counts words at the root. At a latch point (see
``interface.rst``) it increments the epoch, and the root word from then on
carries the new epoch. On the ADC and FE buses ``epoch`` is the epoch in force
for blocks that begin in or after that word. After the CD compensation
``epoch`` is the epoch of the block the word belongs to.

A unit holds its own copy of the fields it uses and the epoch of that copy. It
loads the fields from the committed set on a word with ``valid`` and ``first``
whose ``epoch`` differs from its own, and processes that word and every later
one with them. A pipelined unit loads stage by stage, each stage when the word
reaches it. The front end therefore loads on the first word of hop b. The CD
compensation assigns to block b the epoch of the word that carries the first
sample of block b, and the deframer marks the first output word of each block
with ``first``. While its reset is asserted a unit loads the committed set
continuously and sets its epoch to 0.

The committed set stays frozen from the latch point until the chain output
shows the first word of the new epoch, which ``dsc_top`` returns to
``dsc_ctrl`` as the load of the last unit.

Word and block numbering inside the units
-----------------------------------------

After the CD compensation words are numbered per block: output word 10b+i
(i = 0 to 9) of the CD compensation holds the kept samples i·P to i·P+P−1 of
block b. The kept samples of block b are the middle 10·P samples of its N, so
output sample 10·P·b + t corresponds to input sample 10·P·b − overlap/2 + t.
Every later unit keeps this numbering, and ``first`` marks word 10b.

History
-------

History carried from word to word (the overlap, the transforms' delay lines,
the FIR history, the FOE's previous symbol, the CPR window, the differential
decoder's previous symbol) counts as zero until words that entered after the
last reset have filled it. Loop state (taps, integrators, NCO, accumulators,
quadrant count, counters) is reset. Pipeline data registers are not reset,
because valid bits guard them.

Configuration and status wiring
-------------------------------

``dsc_ctrl`` drives the committed set as a flat bus of 64 words,
``cfg_committed[32·i +: 32]`` for the shadow register at 0x100 + 4·i. Words
that are not mapped are constant zero. ``dsc_top`` connects each unit's
``cfg_*`` inputs to the words of its registers.

Units return their status as 32-bit words, which ``dsc_top`` places on
``stat_words[32·j +: 32]`` for the register at 0x200 + 4·j, and their events as
one-cycle pulses on ``events``. An event that a unit detects in word time is
issued as a single-cycle pulse, registered on the free clock and qualified by
the tick, so it is counted once whatever the gaps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Configuration words
     - Status words
     - Event bits
   * - ``dsc_frontend``
     - 0 to 11
     - 0 to 8 (``stat_fe``)
     - 1 ``STAT_DONE``
   * - ``dsc_cd``
     - 32 to 34
     -
     -
   * - ``dsc_adapt``
     - 40 to 44
     - 16 to 18 (``stat_eq``)
     - 2 ``EQ_REINIT``
   * - ``dsc_foe``
     - 48, 49
     - 24, 25 (``stat_foe``)
     -
   * - ``dsc_cpr``
     - 52, and 56 and 58 shared with the demapper
     - 28, 29 (``stat_cpr``)
     - 3 ``CPR_SLIP``
   * - ``dsc_demap``
     - 56 to 58
     -
     -
   * - ``dsc_tone``
     - 12, and 34 shared with the CD compensation
     - 32, 33 (``stat_tone``)
     -
   * - ``dsc_timing``
     - 13, 14
     - 34 to 36 (``stat_timing``)
     - 4 ``TIMING_LOCK``
   * - ``dsc_cd_est``
     - 15 to 18
     - 37 to 39 (``stat_cdest``)
     - 5 ``CDEST_DONE``
   * - ``dsc_monitor``
     - 20, 21, 32, 43, 56, 58
     - 40 to 47 and 56 to 58 (``stat_mon``)
     -
   * - ``dsc_ctrl_seq``
     - 24 to 31, 35, 56
     - 48 to 53 (``stat_seq``)
     - 6 ``SEQ_TIMEOUT``, 7 ``LOSS_OF_LOCK``

Every other status word is driven to zero in ``dsc_top``. The monitor and the
CD compensation read ``CD_VALUE`` with the sequencer's owned bits in place, so
both see the CD in use.
Event bit 0 (``COMMIT_DONE``) is raised inside ``dsc_ctrl`` by the commit
tracker.

Unit ports
----------

The ports below are fixed. Widths use the names of ``dsc_defs.vh`` and
``dsc_params.vh``.

``dsc_tick``:

.. code-block:: verilog

   module dsc_tick #(parameter P = 160, parameter NUM_UNITS = 2) (
     input                    clk,
     input                    rst,
     input                    srst,
     input                    s_adc_valid,
     input  [4*P*8-1:0]       s_adc_data,
     input                    root_first,
     input  [1:0]             root_epoch,
     output                   root_tick,
     output                   root_rst,
     output [NUM_UNITS-1:0]   unit_tick,
     output [NUM_UNITS-1:0]   unit_rst,
     output                   m_adc_first,
     output [1:0]             m_adc_epoch,
     output [4*P*8-1:0]       m_adc_data
   );

``root_first`` and ``root_epoch`` are registered by ``dsc_ctrl`` from its word
counter in the cycle of ``root_tick`` and are valid one cycle later, in the
cycle of the unit tick, so ``dsc_tick`` passes them to ``m_adc_first`` and
``m_adc_epoch`` unregistered. The last
level of the tick and reset registers is replicated, one register per unit,
and kept apart in synthesis so every unit has its own enable tree.

``dsc_ctrl``:

.. code-block:: verilog

   module dsc_ctrl #(parameter P = 160, parameter N = 2048) (
     input             clk,
     input             rst,
     input             s_apb_psel,
     input             s_apb_penable,
     input             s_apb_pwrite,
     input  [11:0]     s_apb_paddr,
     input  [31:0]     s_apb_pwdata,
     output [31:0]     s_apb_prdata,
     output            s_apb_pready,
     output            s_apb_pslverr,
     output            irq,
     output            srst,
     input             root_tick,
     input             root_rst,
     output            root_first,
     output [1:0]      root_epoch,
     output [2047:0]   cfg_committed,
     input             done_tick,
     input             done_valid,
     input             done_first,
     input  [1:0]      done_epoch,
     input  [2047:0]   stat_words,
     input  [7:0]      events,
     output [5:0]      tap_addr,
     output [47:0]     tap_wdata,
     output            tap_cmd_valid,
     output [2:0]      tap_cmd,
     input  [47:0]     tap_rdata,
     input  [5:0]      own_words,
     input  [191:0]    own_value,
     output            own_in_force,
     output            stat_read_valid,
     output [5:0]      stat_read_index
   );

The tap ports carry the equalizer's tap preload and snapshot registers
(``adapt.rst``) and connect to the ports of the same names on ``dsc_adapt``.
The register file reads ``TAP_BUSY`` from the ``EQ_STATUS`` status word, so
the ``tap_busy`` output of ``dsc_adapt`` has no reader in ``dsc_top``.
``own_*`` is the owned-field path of the sequencer (``sequencer.rst``).
``stat_read_valid`` is high in the setup cycle of a read of a status word
that completes without error, with the word index on ``stat_read_index``, for
the registers that change when read.

``dsc_frontend``:

.. code-block:: verilog

   module dsc_frontend #(parameter P = 160) (
     input                      clk,
     input                      rst,
     input                      tick,
     input                      s_adc_valid,
     input                      s_adc_first,
     input  [1:0]               s_adc_epoch,
     input  [4*P*8-1:0]         s_adc_data,
     input  [31:0]              cfg_fe_ctrl,
     input  [31:0]              cfg_fe_skew,
     input  [31:0]              cfg_fe_iq_xa,
     input  [31:0]              cfg_fe_iq_xb,
     input  [31:0]              cfg_fe_iq_xc,
     input  [31:0]              cfg_fe_iq_ya,
     input  [31:0]              cfg_fe_iq_yb,
     input  [31:0]              cfg_fe_iq_yc,
     input  [31:0]              cfg_fe_agc_target,
     input  [31:0]              cfg_fe_gain_x,
     input  [31:0]              cfg_fe_gain_y,
     input  [31:0]              cfg_fe_stat_ctrl,
     output                     m_fe_valid,
     output                     m_fe_first,
     output [1:0]               m_fe_epoch,
     output [2*P*`DSC_FE_W-1:0] m_fe_x,
     output [2*P*`DSC_FE_W-1:0] m_fe_y,
     output [32*9-1:0]          stat_fe,
     output                     evt_stat_done
   );

``stat_fe`` holds the nine status words of 0x200 to 0x220 in address order.

``dsc_cd``:

.. code-block:: verilog

   module dsc_cd #(parameter P = 160, parameter N = 2048) (
     input                      clk,
     input                      rst,
     input                      tick,
     input                      s_fe_valid,
     input                      s_fe_first,
     input  [1:0]               s_fe_epoch,
     input  [2*P*`DSC_FE_W-1:0] s_fe_x,
     input  [2*P*`DSC_FE_W-1:0] s_fe_y,
     input  [31:0]              cfg_cd_value,
     input  [31:0]              cfg_cd_scale,
     input  [31:0]              cfg_cd_delta,
     output                     m_cd_valid,
     output                     m_cd_first,
     output [1:0]               m_cd_epoch,
     output [2*P*`DSC_CD_W-1:0] m_cd_x,
     output [2*P*`DSC_CD_W-1:0] m_cd_y
   );

Inside ``dsc_cd`` the framer, the transforms, the coefficient generator and
the deframer are separate modules, described in ``cd.rst``.

Latency
-------

A unit's latency L means that its output register holds the word of root word
w after the unit tick of root word w + L. From the CD output on, "the word of
root word w" is word w of the numbering above. The constants are in
``dsc_params.vh``, and each unit's checker compares its own with the RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - 160/2048
     - 16/256
   * - ``dsc_tick``, ADC port to front-end input
     - 2 cycles
     - 2 cycles
   * - ``dsc_frontend`` (``FE_LATENCY``)
     - 9
     - 9
   * - ``dsc_cd`` (``CD_LATENCY``)
     - 64
     - 57
   * - ``dsc_mimo`` (``MIMO_LATENCY``)
     - 6
     - 6
   * - ``dsc_foe`` (``FOE_LATENCY``)
     - 7
     - 7
   * - ``dsc_cpr`` (``CPR_LATENCY``, 28 + 2·D)
     - 30
     - 42
   * - ``dsc_demap`` (``DEMAP_LATENCY``)
     - 6
     - 6
   * - chain, ADC word to LLR word (``CHAIN_LATENCY``)
     - 122
     - 127

D is the look-ahead of the longest carrier recovery window in words,
ceil(14/(P/8)) (``cpr.rst``), and does not depend on the window length
selected in ``CPR_CTRL``. The test-only size 20/256 is built up to the CD
compensation, where ``FE_LATENCY`` is 9 and ``CD_LATENCY`` is 58. The carrier
recovery needs P/2 to be a multiple of four, so the chain after the CD is not
built there.

Because every unit advances on its own copy of the same tick, LLR word w is
written to the demapper output registers by the tick of ADC word
w + ``CHAIN_LATENCY``, and ``m_llr_valid`` is high in the next cycle. In
cycles, an ADC word presented on ``s_adc_data`` in cycle c makes its unit tick
in cycle c + 2, and the LLR word that this tick completes is on the LLR port
with ``m_llr_valid`` high in cycle c + 3.

Adaptation loop
---------------

``dsc_adapt`` takes each EQ word at the same tick as ``dsc_foe`` and needs the
total phase of that word, which ``dsc_cpr`` returns on ``m_ph_*``. The phase
of EQ word w is on the phase bus ``FOE_LATENCY`` + ``CPR_LATENCY`` ticks after
EQ word w is on the EQ bus. ``dsc_top`` sets the ``PH_DELAY`` parameter of
``dsc_adapt`` to this figure, the derived ``PH_DELAY`` of ``dsc_params.vh``.
The loop delay follows from the timing in ``adapt.rst``: the gradient of EQ
word w first changes the taps that filter EQ word w + ``PH_DELAY`` + 18.

.. list-table::
   :header-rows: 1

   * - Delay, words
     - 160/2048
     - 16/256
   * - ``PH_DELAY``, EQ bus to phase bus
     - 37
     - 49
   * - adaptation loop, ``PH_DELAY`` + 18
     - 55
     - 67
   * - update tick of EQ word w, as root word
     - w + 126
     - w + 131
   * - bank that filters EQ word w, ``B[n]`` of ``adapt.rst``
     - ``B[w + 71]``
     - ``B[w + 64]``

The tick numbering of ``adapt.rst`` starts at the first tick after the reset,
so tick n of ``dsc_adapt`` is the tick of root word n. EQ word w is taken by
``dsc_adapt`` at the tick of root word w + 80 (full size) or w + 73 (reduced
size). The MIMO and ``dsc_adapt`` take CD word w six ticks earlier.

Commit release
--------------

The demapper is the last unit. ``dsc_top`` returns its output sideband
(``m_demap_valid``, ``m_demap_first`` and ``m_demap_epoch``, with the
demapper's tick) to the ``done_*`` inputs of ``dsc_ctrl``. The release itself
does not wait for them. A commit latched at root word 10b − lead stays in
flight for ``COMMIT_HOLD`` = lead + ``CHAIN_LATENCY`` + 4 root words, until
the root tick of word 10b + ``CHAIN_LATENCY`` + 4. The demapper has written
LLR word 10b, the first of block b, by the tick of word
10b + ``CHAIN_LATENCY``, so it has loaded block b's fields before the release
whatever the pattern of gaps. The release, and with it the block at which a
waiting commit takes effect, is therefore a function of the word sequence
alone. The checker of ``dsc_ctrl``
asserts that the done sideband has shown the first word of the new epoch by
the release.

Acquisition units
-----------------

The clock tone, the clock recovery, the CD estimator, the sequencer and the
monitor sit beside the chain and change it only through the committed set,
through the step port and through the hold of the clock loop. ``dsc_top``
connects them as follows.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Signals
   * - ``dsc_cd`` ``m_spec_*``
     - ``dsc_tone``
     - spectrum rows after the H_CD multiply, for the tone matrices
   * - ``dsc_cd`` ``m_fwd_*``
     - ``dsc_tone``
     - forward-transform rows before the multiply, for the power centroid
   * - ``dsc_tone`` ``m_tone_*``
     - ``dsc_timing``, ``dsc_cd_est``
     - tone matrices with the block index and epoch
   * - ``dsc_tone`` ``m_delta_valid``, ``m_delta``
     - ``dsc_ctrl_seq`` ``tone_valid``, ``tone_delta``
     - coarse offset in bins
   * - ``dsc_ctrl_seq`` ``sweep_start``, ``sweep_abort``
     - ``dsc_cd_est`` ``s_start``, ``s_abort``
     - sweep control
   * - ``dsc_cd_est`` ``m_req_valid``, ``m_req_value``
     - ``dsc_ctrl_seq`` ``cand_valid``, ``cand_cd``
     - candidate request
   * - ``dsc_ctrl_seq`` ``cand_applied``, ``cand_block``
     - ``dsc_cd_est`` ``s_ack_valid``, ``s_ack_block``
     - candidate in force from a block
   * - ``dsc_cd_est`` ``m_done``, ``m_result``
     - ``dsc_ctrl_seq`` ``sweep_done``, ``sweep_cd``
     - sweep result
   * - ``dsc_timing`` ``m_lock``
     - ``dsc_ctrl_seq`` ``timing_lock``
     - clock lock
   * - ``dsc_ctrl_seq`` ``timing_hold``, ``timing_enable``
     - ``dsc_timing`` ``s_hold``, ``s_enable``
     - loop hold and enable
   * - ``dsc_timing`` ``m_clk_step_*``
     - ``dsc_top`` ``m_clk_step_*``
     - phase steps to the synthesizer
   * - ``dsc_adapt`` ``stat_eq[47:32]``
     - ``dsc_ctrl_seq`` ``eq_reinit_count``
     - ``EQ_REINIT_COUNT``
   * - ``dsc_cpr`` ``m_cpr_*``, ``dsc_adapt`` ``m_tap``
     - ``dsc_monitor`` ``s_cpr_*``, ``s_tap``
     - symbols and taps
   * - ``dsc_foe`` ``stat_foe``, ``dsc_cpr`` ``stat_cpr[31:0]``
     - ``dsc_monitor`` ``foe_estimate``, ``foe_freq``, ``cpr_slip_count``
     - status words 0x260, 0x264 and 0x270
   * - ``dsc_monitor`` ``m_mon_*``
     - ``dsc_ctrl_seq`` ``mon_*``
     - window results
   * - ``dsc_ctrl_seq`` ``lol``
     - ``dsc_monitor`` ``lol``
     - loss-of-lock strobe
   * - ``dsc_ctrl_seq`` ``own_*``, ``dsc_ctrl`` ``own_in_force``
     - ``dsc_ctrl``, ``dsc_ctrl_seq``
     - owned fields
   * - ``dsc_ctrl`` ``stat_read_*``
     - ``dsc_ctrl_seq``, ``dsc_monitor``
     - clear-on-read strobes

The sequencer acts once per hop, on the tick of the latch word of the hop
(word position ``LATCH_POS`` of ``dsc_params.vh``), so each owned change is
seen by the commit tracker at the next latch point. The delays that set the
acquisition time are listed below. Timeouts and dwells are counted in hops.

.. list-table::
   :header-rows: 1

   * - Delay
     - 160/2048
     - 16/256
   * - step tick, word position in the hop (``LATCH_POS``)
     - 7
     - 4
   * - owned change to the latch point that commits it, words
     - 10
     - 10
   * - owned change to the first LLR word that shows it, words
     - 10 + 3 + ``CHAIN_LATENCY`` = 135
     - 10 + 6 + ``CHAIN_LATENCY`` = 143
   * - monitor window end to ``m_mon_valid``, ticks
     - 128
     - 128
