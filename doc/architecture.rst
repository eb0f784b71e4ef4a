Architecture
============

The block is a chain of units on one clock. Each unit takes one word per tick
from the unit before it and registers its outputs, so every path between units
is register to register. The register file and the tick logic run on the free
clock. The acquisition units sit beside the chain and change it only through
the committed set, the step port and the hold of the clock loop.

.. code-block:: text

   s_adc -> tick root -> frontend -> cd (X, Y) -> mimo -> foe -> cpr -> demap -> m_llr
                                     |             ^ taps         |  \
                                     | spectrum  adapt <----------+   monitor
                                     v                   total phase    |
                                    tone -> timing -> m_clk_step        |
                                     |        ^ hold, lock              v
                                     +-> cd_est <-> seq <--- windows ---+
   ctrl: APB3, shadow, pending and committed sets, commit tracker, owned fields

===============  ================  ==========================================================
Unit             Module            Job
===============  ================  ==========================================================
Tick root        ``dsc_tick``      registered ADC valid and data, tick and reset fan-out of
                                   equal depth
Register file    ``dsc_ctrl``      APB3, shadow, pending and committed sets, commit tracker,
                                   hop counter, epoch, soft reset, interrupt
Front end        ``dsc_frontend``  DC removal, fractional skew, Gram-Schmidt IQ correction,
                                   gain control, IQ statistics
CD compensation  ``dsc_cd``        per polarization framer, FFT, H_CD multiply with the
                                   receive matched filter, IFFT and deframer; one
                                   coefficient generator
MIMO equalizer   ``dsc_mimo``      four complex 15-tap T/2 FIRs, 2:1 decimation
Adaptation       ``dsc_adapt``     tap bank from a centre spike, CMA and DD-LMS with a tap
                                   leak, singularity check and re-seed
Frequency        ``dsc_foe``       fourth-power estimator and NCO
Carrier          ``dsc_cpr``       Viterbi-Viterbi (QPSK), blind phase search (16QAM),
                                   unwrapping, slip detection
Demapper         ``dsc_demap``     max-log LLRs, differential decoding
Clock tone       ``dsc_tone``      clock-tone matrices of each block, coarse offset estimate
Clock recovery   ``dsc_timing``    determinant phase detector, second-order loop, step
                                   commands
CD estimator     ``dsc_cd_est``    blind sweep of candidate CD values scored on the tone
                                   energy
Monitor          ``dsc_monitor``   SNR, EVM and LLR scale, residual offset, CD in use, DGD
                                   and PDL from a tap snapshot, slip and loss-of-lock counters
Sequencer        ``dsc_ctrl_seq``  acquisition states, owned fields, timeouts, fallback to the
                                   sweep, loss of lock and reacquisition
===============  ================  ==========================================================

Tick and reset distribution
---------------------------

``dsc_tick`` registers ``s_adc_valid`` and ``s_adc_data`` once (the root
stage), and the registered valid is the root tick. The tick then passes
through one more register level to every unit, and the ADC data and the
datapath reset are delayed to match, so every unit sees its tick in the same
cycle as the word it belongs to. The hop flags from ``dsc_ctrl`` are registered
on the root tick and need no further delay.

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
``u_fe`` to ``u_monitor``, and each unit's ``tick`` and ``rst`` ports carry its
own copy. The last level of the tick and reset registers is replicated, one
register per unit, and kept apart in synthesis so every unit has its own enable
tree.

Every datapath register is written only when its unit's ``tick`` is high, by an
enable. No clock gate is used, so no clock-gate wrapper is needed. Loop state
and valid bits are reset. Pipeline data registers are not reset, because valid
bits guard them.

Buses
-----

Every bus from the front end on carries the same sideband with its data.

==========  ========  ================================================================
Signal      Width     Meaning
==========  ========  ================================================================
``valid``   1         the word holds data that entered after the last reset
``first``   1         first word of a hop (ADC side) or of a block (after the CD)
``epoch``   2         configuration epoch (Interface, Epochs and loading)
data        per bus   complex samples or symbols
==========  ========  ================================================================

Complex element ``i`` of a bus of width W per component is
``data[2·i·W +: W]`` (real, in-phase) and ``data[(2·i+1)·W +: W]``
(imaginary, quadrature), both two's complement, element 0 the earliest. After
the CD compensation words keep the block numbering of Interface, LLR words and
latency, and ``first`` marks word 10b.

=====  ================  ============================  ==============================  =================
Bus    From              To                            Elements per polarization       Width
=====  ================  ============================  ==============================  =================
ADC    ``dsc_tick``      ``dsc_frontend``              4 lanes of P real samples       ``DSC_ADC_W`` = 8
FE     ``dsc_frontend``  ``dsc_cd``                    P complex samples               ``DSC_FE_W`` = 10
CD     ``dsc_cd``        ``dsc_mimo``, ``dsc_adapt``   P complex samples               ``DSC_CD_W`` = 10
EQ     ``dsc_mimo``      ``dsc_foe``, ``dsc_adapt``    P/2 complex symbols             ``DSC_EQ_W`` = 10
FOE    ``dsc_foe``       ``dsc_cpr``                   P/2 symbols, NCO state of word  ``DSC_EQ_W`` = 10
CPR    ``dsc_cpr``       ``dsc_demap``, monitor        P/2 complex symbols             ``DSC_EQ_W`` = 10
=====  ================  ============================  ==============================  =================

``dsc_adapt`` takes the same CD words as the MIMO for its input windows. Two
buses run against the flow of the chain and carry no sideband other than the
valid of the phase word.

=====================================  ===============  ==============  ===============================================
Bus                                    From             To              Content
=====================================  ===============  ==============  ===============================================
taps (``m_tap``, ``s_tap``)            ``dsc_adapt``    ``dsc_mimo``    the 60 taps at ``DSC_TAP_W`` = 12 bits,
                                                                        registered on the tick
phase (``m_ph_*``, ``s_ph_*``)         ``dsc_cpr``      ``dsc_adapt``   the total phase of every symbol position,
                                                                        ``DSC_PH_W`` = 8 bits, 256 per turn
=====================================  ===============  ==============  ===============================================

Widths are defined in ``rtl/include/dsc_defs.vh`` and derived sizes in
``rtl/include/dsc_params.vh``. Width study records how each width was chosen.

Configuration and status wiring
-------------------------------

``dsc_ctrl`` drives the committed set as a flat bus of 64 words,
``cfg_committed[32·i +: 32]`` for the shadow register at 0x100 + 4·i, with the
sequencer's owned bits in place. Words that are not mapped are constant zero.
Units return their status as 32-bit words, which ``dsc_top`` places on
``stat_words[32·j +: 32]`` for the register at 0x200 + 4·j, and their events as
one-cycle pulses on ``events``, registered on the free clock. Every other
status word is driven to zero. Event bit 0 (``COMMIT_DONE``) is raised inside
``dsc_ctrl`` by the commit tracker.

================  ========================  ====================================  ==========================
Unit              Configuration words       Status words                          Event bits
================  ========================  ====================================  ==========================
``dsc_frontend``  0 to 11                   0 to 8 (``stat_fe``)                  1 ``STAT_DONE``
``dsc_cd``        32 to 34
``dsc_adapt``     40 to 44                  16 to 18 (``stat_eq``)                2 ``EQ_REINIT``
``dsc_foe``       48, 49                    24, 25 (``stat_foe``)
``dsc_cpr``       52, 56, 58                28, 29 (``stat_cpr``)                 3 ``CPR_SLIP``
``dsc_demap``     56 to 58
``dsc_tone``      12, 34                    32, 33 (``stat_tone``)
``dsc_timing``    13, 14                    34 to 36 (``stat_timing``)            4 ``TIMING_LOCK``
``dsc_cd_est``    15 to 18                  37 to 39 (``stat_cdest``)             5 ``CDEST_DONE``
``dsc_monitor``   20, 21, 32, 43, 56, 58    40 to 47, 56 to 58 (``stat_mon``)
``dsc_ctrl_seq``  24 to 31, 35, 56          48 to 53 (``stat_seq``)               6 ``SEQ_TIMEOUT``,
                                                                                  7 ``LOSS_OF_LOCK``
================  ========================  ====================================  ==========================

The monitor and the CD compensation read ``CD_VALUE`` with the sequencer's
owned bits in place, so both see the CD in use. Each ``stat_*`` output holds
its unit's status words in address order.

Unit ports
----------

The ports of the units with their own documents are listed there. Widths use
the names of ``dsc_defs.vh`` and ``dsc_params.vh``.

``dsc_tick`` (parameters ``P`` and ``NUM_UNITS``):

==================  ===  ===============  ===================================================
Port                Dir  Width            Description
==================  ===  ===============  ===================================================
``clk``, ``rst``    in   1                clock and hardware reset
``srst``            in   1                ``CTRL.SRST``
``s_adc_valid``     in   1                ADC port
``s_adc_data``      in   4·P·8            ADC port
``root_first``      in   1                hop flag from ``dsc_ctrl``
``root_epoch``      in   2                epoch from ``dsc_ctrl``
``root_tick``       out  1                root tick
``root_rst``        out  1                root datapath reset
``unit_tick``       out  NUM_UNITS        one unit tick per unit
``unit_rst``        out  NUM_UNITS        one unit reset per unit
``m_adc_first``     out  1                ``root_first``, passed through
``m_adc_epoch``     out  2                ``root_epoch``, passed through
``m_adc_data``      out  4·P·8            ADC word at the unit level
==================  ===  ===============  ===================================================

``root_first`` and ``root_epoch`` are registered by ``dsc_ctrl`` from its word
counter in the cycle of ``root_tick`` and are valid one cycle later, in the
cycle of the unit tick, so ``dsc_tick`` passes them on unregistered.

``dsc_ctrl`` (parameters ``P`` and ``N``), besides ``clk``, ``rst``, ``irq``
and the ``s_apb_*`` ports of Interface, Ports:

======================  ===  ======  ===================================================
Port                    Dir  Width   Description
======================  ===  ======  ===================================================
``srst``                out  1       ``CTRL.SRST`` to ``dsc_tick``
``root_tick``           in   1       from ``dsc_tick``
``root_rst``            in   1       from ``dsc_tick``
``root_first``          out  1       first word of a hop
``root_epoch``          out  2       epoch of the root word
``cfg_committed``       out  2048    committed set, 64 words
``done_tick``           in   1       tick of the demapper
``done_valid``          in   1       ``m_demap_valid``
``done_first``          in   1       ``m_demap_first``
``done_epoch``          in   2       ``m_demap_epoch``
``stat_words``          in   2048    status words, 64 words
``events``              in   8       event pulses
``tap_addr``            out  6       ``EQ_TAP_ADDR``
``tap_wdata``           out  48      ``EQ_TAP_WIM`` and ``EQ_TAP_WRE``
``tap_cmd_valid``       out  1       a tap command is issued
``tap_cmd``             out  3       ``EQ_TAP_CMD[2:0]``
``tap_rdata``           in   48      snapshot of the tap at ``tap_addr``
``own_words``           in   6       owned words of the sequencer
``own_value``           in   192     owned values, ``[32·k +: 32]`` for word k
``own_in_force``        out  1       committed copy equals the owned words and values
``stat_read_valid``     out  1       setup cycle of a read of a status word that
                                     completes without error
``stat_read_index``     out  6       index of that status word
======================  ===  ======  ===================================================

The tap ports connect to the ports of the same names on ``dsc_adapt``
(Equalizer adaptation, Tap commands). The register file reads ``TAP_BUSY``
from the ``EQ_STATUS`` status word, so the ``tap_busy`` output of
``dsc_adapt`` has no reader in ``dsc_top``. ``stat_read_*`` serves the
registers that change when read.

``dsc_frontend`` (parameter ``P``) has ``clk``, ``rst``, ``tick``, the ADC bus
in (``s_adc_valid``, ``s_adc_first``, ``s_adc_epoch``, ``s_adc_data``), the FE
bus out (``m_fe_valid``, ``m_fe_first``, ``m_fe_epoch``, and ``m_fe_x`` and
``m_fe_y`` of 2·P·``DSC_FE_W`` bits each), twelve 32-bit inputs
``cfg_fe_ctrl``, ``cfg_fe_skew``, ``cfg_fe_iq_xa`` to ``cfg_fe_iq_yc``,
``cfg_fe_agc_target``, ``cfg_fe_gain_x``, ``cfg_fe_gain_y`` and
``cfg_fe_stat_ctrl``, ``stat_fe`` (nine words, 0x200 to 0x220) and
``evt_stat_done``.

``dsc_cd`` (parameters ``P`` and ``N``) has ``clk``, ``rst``, ``tick``, the FE
bus in (``s_fe_*``), the CD bus out (``m_cd_valid``, ``m_cd_first``,
``m_cd_epoch``, and ``m_cd_x`` and ``m_cd_y`` of 2·P·``DSC_CD_W`` bits each),
``cfg_cd_value``, ``cfg_cd_scale`` and ``cfg_cd_delta``, and the row ports
``m_fwd_*`` (CD compensation, Forward rows) and ``m_spec_*`` (Spectral tone,
Spectrum port).

Latency
-------

A unit's latency L means that its output register holds the word of root word
w after the unit tick of root word w + L. From the CD output on, the word of
root word w is word w of the block numbering. The constants are in
``dsc_params.vh``, and each unit's checker compares its own with the RTL.

================================================  ===========  ===========
Unit                                              160/2048     16/256
================================================  ===========  ===========
``dsc_tick``, ADC port to front-end input         2 cycles     2 cycles
``dsc_frontend`` (``FE_LATENCY``)                 9            9
``dsc_cd`` (``CD_LATENCY``)                       64           57
``dsc_mimo`` (``MIMO_LATENCY``)                   6            6
``dsc_foe`` (``FOE_LATENCY``)                     7            7
``dsc_cpr`` (``CPR_LATENCY``, 28 + 2·D)           30           42
``dsc_demap`` (``DEMAP_LATENCY``)                 6            6
chain, ADC word to LLR word (``CHAIN_LATENCY``)   122          127
================================================  ===========  ===========

D is the look-ahead of the longest carrier recovery window in words,
ceil(14/(P/8)) (Carrier recovery, Group size and window), and does not depend
on the window selected in ``CPR_CTRL``. At the test-only size 20/256
``FE_LATENCY`` is 9 and ``CD_LATENCY`` is 58. The carrier recovery needs P/2
to be a multiple of four, so the chain after the CD is not built there.

Because every unit advances on its own copy of the same tick, LLR word w is
written to the demapper output registers by the tick of ADC word
w + ``CHAIN_LATENCY``. An ADC word presented in cycle c makes its unit tick in
cycle c + 2, and the LLR word that this tick completes is on the port with
``m_llr_valid`` high in cycle c + 3.

Adaptation loop
---------------

``dsc_adapt`` takes each EQ word at the same tick as ``dsc_foe`` and needs the
total phase of that word, which ``dsc_cpr`` returns on ``m_ph_*``. The phase of
EQ word w is on the phase bus ``FOE_LATENCY`` + ``CPR_LATENCY`` ticks after EQ
word w is on the EQ bus, and ``dsc_top`` sets the ``PH_DELAY`` parameter of
``dsc_adapt`` to this figure (``PH_DELAY`` of ``dsc_params.vh``). The gradient
of EQ word w first changes the taps that filter EQ word w + ``PH_DELAY`` + 18
(Equalizer adaptation, Timing).

=================================================  ===============  ===============
Delay, words                                       160/2048         16/256
=================================================  ===============  ===============
``PH_DELAY``, EQ bus to phase bus                  37               49
adaptation loop, ``PH_DELAY`` + 18                 55               67
update tick of EQ word w, as root word             w + 126          w + 131
bank that filters EQ word w (``B[n]``)             ``B[w + 71]``    ``B[w + 64]``
=================================================  ===============  ===============

Tick n of ``dsc_adapt`` is the tick of root word n, counted from the first
tick after the reset. EQ word w is taken by ``dsc_adapt`` at the tick of root
word w + 80 (full size) or w + 73 (reduced size). The MIMO and ``dsc_adapt``
take CD word w six ticks earlier.

Commit release
--------------

``dsc_top`` returns the output sideband of the demapper, the last unit
(``m_demap_valid``, ``m_demap_first`` and ``m_demap_epoch``, with the
demapper's tick), to the ``done_*`` inputs of ``dsc_ctrl``. The release itself
does not wait for them. It follows ``COMMIT_HOLD`` root words after the latch
point (Interface, Release), so the release, and with it the block at which a
waiting commit takes effect, is a function of the word sequence alone. The
checker of ``dsc_ctrl`` asserts that the done sideband has shown the first word
of the new epoch by the release.

Acquisition units
-----------------

``dsc_top`` connects the acquisition units as follows.

+------------------------------------+--------------------------------------+----------------------------+
| From                               | To                                   | Signals                    |
+====================================+======================================+============================+
| ``dsc_cd`` ``m_spec_*``            | ``dsc_tone``                         | spectrum rows after the    |
|                                    |                                      | H_CD multiply, for the     |
|                                    |                                      | tone matrices              |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_cd`` ``m_fwd_*``             | ``dsc_tone``                         | forward-transform rows     |
|                                    |                                      | before the multiply, for   |
|                                    |                                      | the power centroid         |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_tone`` ``m_tone_*``          | ``dsc_timing``, ``dsc_cd_est``       | tone matrices with the     |
|                                    |                                      | block index and epoch      |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_tone`` ``m_delta_valid``,    | ``dsc_ctrl_seq`` ``tone_valid``,     | coarse offset in bins      |
| ``m_delta``                        | ``tone_delta``                       |                            |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_ctrl_seq`` ``sweep_start``,  | ``dsc_cd_est`` ``s_start``,          | sweep control              |
| ``sweep_abort``                    | ``s_abort``                          |                            |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_cd_est`` ``m_req_valid``,    | ``dsc_ctrl_seq`` ``cand_valid``,     | candidate request          |
| ``m_req_value``                    | ``cand_cd``                          |                            |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_ctrl_seq`` ``cand_applied``, | ``dsc_cd_est`` ``s_ack_valid``,      | candidate in force from a  |
| ``cand_block``                     | ``s_ack_block``                      | block                      |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_cd_est`` ``m_done``,         | ``dsc_ctrl_seq`` ``sweep_done``,     | sweep result               |
| ``m_result``                       | ``sweep_cd``                         |                            |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_timing`` ``m_lock``          | ``dsc_ctrl_seq`` ``timing_lock``     | clock lock                 |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_ctrl_seq`` ``timing_hold``,  | ``dsc_timing`` ``s_hold``,           | loop hold and enable       |
| ``timing_enable``                  | ``s_enable``                         |                            |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_timing`` ``m_clk_step_*``    | ``dsc_top`` ``m_clk_step_*``         | phase steps to the         |
|                                    |                                      | synthesizer                |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_adapt`` ``stat_eq[47:32]``   | ``dsc_ctrl_seq`` ``eq_reinit_count`` | ``EQ_REINIT_COUNT``        |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_cpr`` ``m_cpr_*``,           | ``dsc_monitor`` ``s_cpr_*``,         | symbols and taps           |
| ``dsc_adapt`` ``m_tap``            | ``s_tap``                            |                            |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_foe`` ``stat_foe``,          | ``dsc_monitor`` ``foe_estimate``,    | status words 0x260, 0x264  |
| ``dsc_cpr`` ``stat_cpr[31:0]``     | ``foe_freq``, ``cpr_slip_count``     | and 0x270                  |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_monitor`` ``m_mon_*``        | ``dsc_ctrl_seq`` ``mon_*``           | window results             |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_ctrl_seq`` ``lol``           | ``dsc_monitor`` ``lol``              | loss-of-lock strobe        |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_ctrl_seq`` ``own_*``,        | ``dsc_ctrl``, ``dsc_ctrl_seq``       | owned fields               |
| ``dsc_ctrl`` ``own_in_force``      |                                      |                            |
+------------------------------------+--------------------------------------+----------------------------+
| ``dsc_ctrl`` ``stat_read_*``       | ``dsc_ctrl_seq``, ``dsc_monitor``    | clear-on-read strobes      |
+------------------------------------+--------------------------------------+----------------------------+

The sequencer acts once per hop, on the tick of the latch word of the hop
(word position ``LATCH_POS`` of ``dsc_params.vh``), so each owned change is
seen by the commit tracker at the next latch point. The delays that set the
acquisition time are below, and timeouts and dwells are counted in hops.

+------------------------------------+------------------------+------------------------+
| Delay                              | 160/2048               | 16/256                 |
+====================================+========================+========================+
| step tick, word position in the    | 7                      | 4                      |
| hop (``LATCH_POS``)                |                        |                        |
+------------------------------------+------------------------+------------------------+
| owned change to the latch point    | 10                     | 10                     |
| that commits it, words             |                        |                        |
+------------------------------------+------------------------+------------------------+
| owned change to the first LLR word | 10 + 3 +               | 10 + 6 +               |
| that shows it, words               | ``CHAIN_LATENCY`` =    | ``CHAIN_LATENCY`` =    |
|                                    | 135                    | 143                    |
+------------------------------------+------------------------+------------------------+
| monitor window end to              | 128                    | 128                    |
| ``m_mon_valid``, ticks             |                        |                        |
+------------------------------------+------------------------+------------------------+
