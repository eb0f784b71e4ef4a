Layout and gate level
=====================

``make pnr`` lays out the units of the reduced size (P = 16, N = 256) with
the stock OpenROAD flow on ASAP7, from the config and SDC that ``make synth``
uses (``syn/config.mk``, ``syn/constraint.sdc``). By the unit counts of
``make synth`` the reduced size is several million cells, far past the 40,000
cells that one layout run can take on the machine, so it is never laid out
whole. Each unit is laid out on its own, and
a unit still past 40,000 cells is laid out as the structure it repeats.
``syn/pnr_units.tsv`` lists every run with its top module, file list,
parameters, scope and the number of copies the reduced size holds.
``make pnr UNITS="dsc_ctrl_seq dsc_tick"`` runs a subset.

Flow
----

Each run goes through the flow's ``finish`` target in ``build/pnr/<unit>``:
synthesis as in ``make synth``, floorplan at 50 % utilization, placement at
a density of 0.60, clock tree, global and detailed routing, fill and the
final extraction. Setup and hold are repaired by the flow at both corners.
After the flow, ``syn/pnr_sta.tcl`` reads the final database, its SDC and
the extracted parasitics into OpenSTA with the slow (``WC``, SS libraries,
0.63 V, 100 °C) and fast (``BC``, FF libraries, 0.77 V, 25 °C) corners, and
writes the worst setup and hold slack at each corner and the count of
signal nets that have no wire. ``scripts/pnr_report.py`` collects these with
the cell count and area of the final report and the router's DRC and
antenna counts into the results table of ``build/pnr/summary.rst``, and
the wall time and peak memory of each flow run into a second table.

At most ``PNR_JOBS`` runs (2) go at once, each with ``PNR_CORES`` threads
(2) and under ``nice``. Each run is limited to ``PNR_MEMORY_KB`` of virtual
memory (about 10 GB), so a run that outgrows the machine fails instead of
swapping it.

``make pnr`` fails if a run fails or leaves a report missing or unreadable,
or if any unit has a negative setup or hold slack at either corner, a DRC
or antenna violation after detailed routing, or an unrouted net.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - clock ``clk``
     - 2,500 ps (400 MHz), propagated after the clock tree
   * - input delay, maximum / minimum
     - 500 ps / 0 ps on every input but ``clk``
   * - output delay, maximum / minimum
     - 500 ps / 0 ps on every output
   * - reference of the port delays
     - clock pin of one register of the unit
   * - corners
     - ``WC`` and ``BC``, setup and hold at both
   * - exceptions
     - none

Each port of a unit is taken to face a register of a neighbouring unit that
is clocked from the same tree. The port delays are therefore given from the
clock pin of one of the unit's own registers (``-reference_pin``), so they
include the insertion delay of the propagated clock. Given from the ideal
edge, a 0 ps minimum input delay made the input registers miss hold by up to
the insertion delay (264 endpoints and up to 123 ps in ``dsc_ctrl_seq``), and
the flow stopped at its buffer limit after 836 hold buffers. Before the clock
tree the reference pin has no latency, so ``make synth`` is unchanged. A unit without registers
(``dsc_foe_sin``, ``dsc_adapt_sincos``) has a virtual clock, and its ports
are timed from the ideal edge, which leaves 1,500 ps from input to output.

The SDC sets no false path. The reset ports are timed like every other
input, because the flow buffers them in placement.

Slices
------

A unit of the reduced size that is under 40,000 cells is laid out whole, at
the parameters it has inside ``dsc_top`` at 16/256. The others are laid
out as the part they repeat:

.. list-table::
   :header-rows: 1

   * - Unit
     - Laid out as
     - Left out of the layout
   * - ``dsc_frontend``
     - ``dsc_fe_dc``, ``dsc_fe_agc``, ``dsc_fe_window`` whole;
       ``dsc_fe_stat`` as one of its three sums of products
       (``dsc_fe_dot``); ``dsc_fe_skew`` as 4 of the 16 samples of one
       lane, ``dsc_fe_iq`` and ``dsc_fe_gain`` as 8 of the 16 samples of
       one polarization
     - register fields and lane wiring of ``dsc_frontend``, the sample
       subset and output delay of ``dsc_fe_stat``
   * - ``dsc_cd``
     - ``dsc_cd_framer`` and ``dsc_cd_deframer`` whole; ``dsc_fft`` and
       ``dsc_ifft`` as 16-point transforms (2 of 32 lanes);
       ``dsc_cd_hmul`` as 8 of 32 lanes; ``dsc_cd_coef`` as one of its 32
       lanes (``dsc_cd_coef_lane``: coefficient sets, cross term, phase and
       table)
     - the stages that a 256-point transform has beyond a 16-point one,
       the control of ``dsc_cd``, and the seed pipeline, seed units and row
       term of ``dsc_cd_coef``
   * - ``dsc_mimo``
     - ``dsc_mimo_fir`` with 4 of its 15 taps
     - the final sum over four partial sums (a 4-tap filter has one), the
       shared pre-added windows
   * - ``dsc_adapt``
     - ``dsc_adapt_err``, ``dsc_adapt_sing``, ``dsc_adapt_sincos`` whole;
       ``dsc_adapt_grad`` as one of 60 tap gradients
     - windows, tap bank and tap update of ``dsc_adapt``
   * - ``dsc_foe``
     - ``dsc_foe_angle`` whole; ``dsc_foe_rotate`` and ``dsc_foe_sin`` as
       one position; ``dsc_foe_est`` as one of its 4 fourth powers
       (``dsc_foe_power``) and its CORDIC (``dsc_cpr_atan``)
     - NCO of ``dsc_foe``, and the position choice, word sum, window sum and
       window flags of ``dsc_foe_est``
   * - ``dsc_cpr``
     - ``dsc_cpr_gain``, ``dsc_cpr_unwrap``, ``dsc_cpr_slip`` whole;
       ``dsc_cpr_vv`` as 4 of 8 symbols of one polarization; the phase
       search as one coarse trial (``dsc_cpr_bps_trial``), one coarse minimum
       (``dsc_cpr_bps_min``) and one fine rotation (``dsc_cpr_bps_rot``)
     - the window sums, fine trials and line registers of
       ``dsc_cpr_bps``, which builds only in groups of four symbols, and
       eight symbols took 509,147 cells in ``make synth``
   * - ``dsc_demap``
     - ``dsc_demap_sym`` as one of 16 symbols
     - symbol wiring
   * - ``dsc_tone``
     - ``dsc_tone_centroid`` whole; the products and lane-pair sums as one of
       2 lane pairs (``dsc_tone_pair``)
     - field preparation, window shifters, range masks, group, row and
       block sums of ``dsc_tone``
   * - ``dsc_tick``, ``dsc_ctrl``, ``dsc_ctrl_seq``, ``dsc_timing``,
       ``dsc_cd_est``, ``dsc_monitor``
     - whole
     -

Four units were past the limit whole and have no repeated part of their
own, so the part they repeat is a submodule. ``dsc_fe_stat`` (51,477 cells
at 16/256 in ``make synth``) sums the products ii, qq and iq of 16 samples in
three identical trees, now three instances of ``dsc_fe_dot``.
``dsc_cd_coef`` (70,854 cells) computes every lane of a coefficient row
alike, now 32 instances of ``dsc_cd_coef_lane``. ``dsc_tone`` computes the
products and masked sums of each pair of window lanes alike, now
``dsc_tone_pair``. Its power centroid is under the limit and is laid out
whole: the synthesis step of the flow, run alone with the config of
``make pnr``, gave 36,539 cells at 16/256. ``dsc_foe_est`` (49,693 cells in
the placement of its whole run in ``make pnr``) forms the fourth power of
each of its 2·E chosen positions alike, now 2·E instances of
``dsc_foe_power``, four at 16/256. Its CORDIC is laid out on its own at the
parameters of the estimator, in the row ``dsc_foe_est_atan``, whose top is
``dsc_cpr_atan``. The word sum, the window sum and the window flags are left
out, and the choice of positions is only wiring.

The paths inside a slice are those of every copy. A register that drives
every copy (a broadcast tap, level or phase) drives one copy in the slice,
so its buffering at the full fan-out is not laid out. Paths between units,
and between a slice and the logic of its parent, meet the 500 ps port budget
on each side instead of a routed wire.

Results
-------

Every row below has a complete run of ``make pnr`` on its present RTL. The
slack columns are the worst setup and hold slack at each corner, including
the 500 ps port delays, and the DRC and antenna columns are counts after
detailed routing. Every row meets setup and hold at both corners, with no
DRC or antenna violation and no unrouted net.

.. list-table::
   :header-rows: 1

   * - unit
     - scope
     - cells
     - area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - antenna
     - unrouted
   * - dsc_adapt_sincos
     - whole
     - 562
     - 50
     - 550.1
     - 127.2
     - 1076.9
     - 59.4
     - 0
     - 0
     - 0
   * - dsc_foe_sin
     - one of 24 sines and cosines (FOE and carrier recovery)
     - 896
     - 82
     - 524.7
     - 101.6
     - 1074.3
     - 46.7
     - 0
     - 0
     - 0
   * - dsc_cpr_unwrap
     - whole
     - 874
     - 118
     - 1418.9
     - 18.7
     - 1737.0
     - 12.1
     - 0
     - 0
     - 0
   * - dsc_ctrl_seq
     - whole
     - 4145
     - 489
     - 315.9
     - 18.3
     - 1253.7
     - 8.1
     - 0
     - 0
     - 0
   * - dsc_fe_dc
     - whole
     - 3854
     - 447
     - 997.7
     - 43.6
     - 1571.5
     - 19.2
     - 0
     - 0
     - 0
   * - dsc_foe_rotate
     - one of 32 rotations (FOE and carrier recovery)
     - 3723
     - 382
     - 1256.1
     - 42.4
     - 1731.4
     - 24.2
     - 0
     - 0
     - 0
   * - dsc_foe_angle
     - whole
     - 2848
     - 308
     - 1409.0
     - 35.6
     - 1735.7
     - 16.2
     - 0
     - 0
     - 0
   * - dsc_tick
     - whole
     - 5662
     - 762
     - 1274.3
     - 0.0
     - 1500.0
     - 0.0
     - 0
     - 0
     - 0
   * - dsc_cpr_bps_rot
     - fine trial rotation of one of 8 symbols of one polarization
     - 2795
     - 274
     - 627.7
     - 54.7
     - 1367.8
     - 23.6
     - 0
     - 0
     - 0
   * - dsc_cpr_bps_min
     - coarse minimum of one of 2 groups of one polarization
     - 2745
     - 275
     - 803.7
     - 47.4
     - 1472.1
     - 22.2
     - 0
     - 0
     - 0
   * - dsc_cpr_bps_trial
     - one of 16 coarse trials of one of 8 symbols of one polarization
     - 2652
     - 257
     - 393.4
     - 54.2
     - 1271.5
     - 24.8
     - 0
     - 0
     - 0
   * - dsc_fe_agc
     - whole
     - 25911
     - 2823
     - 899.2
     - 22.4
     - 1500.8
     - 9.4
     - 0
     - 0
     - 0
   * - dsc_demap_sym
     - one of 16 symbols
     - 8627
     - 862
     - 811.5
     - 49.1
     - 1466.0
     - 30.3
     - 0
     - 0
     - 0
   * - dsc_fe_window
     - whole
     - 12812
     - 1431
     - 922.7
     - 22.6
     - 1507.0
     - 8.5
     - 0
     - 0
     - 0
   * - dsc_foe_power
     - fourth power of one of 4 chosen positions (2 of each polarization)
     - 9442
     - 953
     - 799.5
     - 55.6
     - 1460.0
     - 32.1
     - 0
     - 0
     - 0
   * - dsc_foe_est_atan
     - angle of the window sum in dsc_foe_est
     - 10727
     - 1174
     - 845.2
     - 40.5
     - 1661.6
     - 16.9
     - 0
     - 0
     - 0
   * - dsc_fe_gain
     - 8 of 16 samples of one polarization
     - 19911
     - 1944
     - 746.4
     - 52.4
     - 1391.2
     - 21.5
     - 0
     - 0
     - 0
   * - Row
     - Reason
   * - ``dsc_fft``, ``dsc_ifft``, ``dsc_tone_pair``, ``dsc_tone_centroid``,
       ``dsc_ctrl``, ``dsc_cd_coef_lane``, ``dsc_cpr_slip``,
       ``dsc_cd_deframer``
     - the RTL changed (transform stages, tone lane sums, register-file
       split, matched-filter magnitude, slope-test function, reset of the
       deframer's epoch), so the earlier runs of the last two no longer
       stand; not run on the present RTL
   * - ``dsc_cd_framer``
     - its run was still in detailed routing after more than two hours on a
       machine under a load of 20 to 40, and has not finished
   * - ``dsc_cd_hmul``, ``dsc_mimo_fir``, ``dsc_cpr_gain``,
       ``dsc_adapt_sing``, ``dsc_adapt_err``, ``dsc_adapt_grad``,
       ``dsc_cpr_vv``, ``dsc_fe_dot``, ``dsc_fe_iq``, ``dsc_fe_skew``,
       ``dsc_monitor``, ``dsc_timing``, ``dsc_cd_est``
     - not started: the batch that queued them behind the framer was
       stopped to free the machine

``make pnr`` fails until every row has a complete run.

Gate level
----------

Synthesis
~~~~~~~~~

``make gate-synth`` synthesizes one module with the flow's own synthesis
step, from the config of the layout, in ``build/gate/<top>``. ``GATE_TOP``
names the module, ``GATE_LIST`` its file lists (or bench files by path) and
``GATE_PARAMS`` its parameters, which are those it has inside ``dsc_top`` at
16/256. The hierarchy is kept above the platform's keep size, as in the
layout. The netlist is ``results/asap7/<top>/base/1_2_yosys.v``, and the
target prints its cell count. ``GATE_MEMORY_KB`` limits the virtual memory
of the run.

``dsc_top`` at 16/256 is not synthesized as a whole. Its first run stopped
after 63 minutes at the flow's memory check, on a register array of
``dsc_adapt`` of 76,800 bits, and with the limit raised (``Synthesis and
timing``) the second was stopped by the 12 GB limit in Yosys's technology
mapping after 33 minutes, with 11.4 GB resident. Icarus also takes about
14 KB per cell (1.9 GB for the 134,746 cells of ``dsc_demap``), so a netlist
of several million cells would not simulate on the machine either. The gate
level is therefore checked unit by unit.

Reset from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-reset`` runs a netlist in Icarus with the platform's cell
models (the RVT files of ``verilog/stdcell`` and ``empty.v``), from unknown
state. Every input but the clock is held at 0, the reset is held for 16
cycles, the inputs of ``GATE_HIGH`` are raised when it ends, and in each of
the 64 cycles after it every output of ``GATE_OUTPUTS`` must be 0 or 1. A
failure names each unknown output with the first and last cycle it was
unknown in.

``make gate-units`` synthesizes and checks every row of
``dv/tests/cases/gate_units.tsv`` in turn, and fails if any row fails.
``GATE_UNITS`` runs a subset. Each row gives the top, its file lists, its
parameters at 16/256, its scope, the control outputs checked, the inputs
raised and any flow setting. The scope is one of these:

.. list-table::
   :header-rows: 1

   * - Scope
     - Netlist
   * - whole
     - the unit as it is placed in ``dsc_top``
   * - whole, in a parent
     - a submodule on its own, where the parent's RTL is being changed
       (``dsc_cd``) or where status outputs of the parent come from it (the
       statistics and gain of ``dsc_frontend``)
   * - control cone
     - the unit in a wrapper of ``dv/tests/hdl`` that leaves the data
       outputs open, synthesized flat (``SYNTH_HIERARCHICAL=0``), so that
       only the logic that reaches a control output is left

The control outputs are the valid, first, epoch, state and status outputs.
A data word qualified by a valid of its own is not one, and the rows leave
out ``m_req_value`` of ``dsc_cd_est`` (loaded with ``m_req_valid``, read by
the sequencer only with it) and ``m_power`` of ``dsc_fe_agc``. The power word
comes out of five pipeline stages without reset, and the statistics window
and the gain loop read it only on valids of the front end's reset pipeline,
16 and 17 ticks after a word enters, when the stages have been flushed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Scope
     - Cells
     - Outputs checked
     - Inputs raised
     - Result
   * - ``dsc_tick``
     - whole
     - 4,379
     - ``root_tick``, ``root_rst``, ``unit_tick``, ``unit_rst``,
       ``m_adc_first``, ``m_adc_epoch``
     - ``s_adc_valid``
     - every output known
   * - ``dsc_ctrl_seq``
     - whole
     - 3,498
     - ``own_words``, ``own_value``, ``sweep_start``, ``cand_applied``,
       ``cand_block``, ``sweep_abort``, ``timing_hold``, ``timing_enable``,
       ``lol``, ``stat_seq``, ``evt_seq_timeout``, ``evt_loss_of_lock``
     - ``tick``
     - every output known
   * - ``dsc_timing``
     - whole
     - 33,081
     - ``m_clk_step_valid``, ``m_clk_step_dir``, ``m_lock``,
       ``stat_timing``, ``evt_timing_lock``
     - ``tick``, ``s_enable``
     - every output known
   * - ``dsc_cd_est``
     - whole
     - 38,039
     - ``m_req_valid``, ``m_busy``, ``m_done``, ``m_result``,
       ``stat_cdest``, ``evt_cdest_done``
     - ``tick``
     - every output known
   * - ``dsc_monitor``
     - whole
     - 76,379
     - ``m_mon_valid``, ``m_mon_evm_x``, ``m_mon_evm_y``, ``m_mon_slips``,
       ``m_mon_scale``, ``stat_mon``
     - ``tick``
     - every output known
   * - ``dsc_frontend``
     - control cone
     - 847
     - ``m_fe_valid``, ``m_fe_first``, ``m_fe_epoch``, ``evt_stat_done``
     - ``tick``, ``s_adc_valid``
     - fails: ``m_fe_first`` and ``m_fe_epoch`` unknown in cycles 0 to 8
   * - ``dsc_fe_window``
     - whole, in ``dsc_frontend``
     - 12,314
     - ``m_stat``, ``m_done``
     - ``tick``, ``s_valid``
     - every output known
   * - ``dsc_fe_agc``
     - whole, in ``dsc_frontend``
     - 25,111
     - ``m_gain``
     - ``tick``
     - every output known
   * - ``dsc_cd_framer``
     - whole, in ``dsc_cd``
     - 18,312
     - ``m_valid``, ``m_row``, ``m_epoch``
     - ``tick``, ``s_valid``
     - every output known
   * - ``dsc_cd_deframer``
     - whole, in ``dsc_cd``
     - 16,313
     - ``m_valid``, ``m_first``, ``m_epoch``
     - ``tick``, ``s_valid``
     - fails: ``m_epoch`` unknown in cycles 0 to 2
   * - ``dsc_mimo``
     - control cone
     - 22,753
     - ``m_eq_valid``, ``m_eq_first``, ``m_eq_epoch``
     - ``tick``, ``s_cd_valid``
     - fails: ``m_eq_first`` and ``m_eq_epoch`` unknown in cycles 0 to 4

Every row was run with ``make gate-synth`` and ``make gate-reset`` at the
settings of its row, which are the two steps of ``make gate-units``, with
``GATE_MEMORY_KB=3000000``. Synthesis took up to 0.53 GB, and Icarus 1 to
26 s to build, 2 to 19 s to run and up to 1.0 GB.

Three rows fail. In ``dsc_frontend``, ``dsc_mimo`` and ``dsc_cd_deframer``
the registers that carry the first flag and the epoch beside the words have
no reset and are loaded on the tick, so the outputs hold the unknown start
until the pipeline has ticked through (9, 5 and 3 cycles), and are known
from then on. The valid beside them is reset and is known in every cycle.
These registers are now reset to zero, which changes no valid output, and
the three rows have not been run again since.

``dsc_demap`` (134,746 cells, ``m_llr_valid``, ``m_llr_mode``,
``m_demap_valid``, ``m_demap_first`` and ``m_demap_epoch`` checked, ``tick``
raised) leaves reset with every output known, in Icarus at 1.9 GB. Its row
was not run again in this table. The row of ``dsc_cd_hmul`` was stopped in
synthesis after 45 minutes, and the row of ``dsc_foe`` has not been run,
because the runs were limited to two cores of a machine under a load of 25
to 38.

These units have no row:

.. list-table::
   :header-rows: 1

   * - Unit
     - Reason
   * - ``dsc_ctrl``, ``dsc_cd``, ``dsc_cd_coef``, ``dsc_fft``, ``dsc_ifft``,
       ``dsc_tone``, ``dsc_adapt``, ``dsc_cpr``
     - RTL being changed; checked once the changes are in
   * - ``dsc_fe_dc``, ``dsc_fe_skew``, ``dsc_fe_iq``, ``dsc_fe_gain``,
       ``dsc_fe_stat``, ``dsc_mimo_fir``, ``dsc_adapt_err``,
       ``dsc_adapt_grad``, ``dsc_adapt_sing``, ``dsc_adapt_sincos``
     - datapath with no control output; the control outputs of
       ``dsc_frontend`` and ``dsc_mimo`` are checked in their control cones

Function
~~~~~~~~

``make gate-llr GATE_TOP=<unit>`` runs the ``qpsk_reference_channel`` case
of ``tb_top_llr`` (QPSK under the reference channel with random ADC gaps at
16/256, seed 1) on ``dsc_top`` with the netlist of the unit in place of its
RTL and the RTL of every other unit. The case passes only if every LLR word
matches the model. ``GATE_LLR`` names several units of the table for one
run. The netlist is the one that ``make gate-synth`` left for the row, with
its submodules renamed after the unit so that none meets an RTL module of
the same name. The simulator is Verilator through the usual runner, with
random initial state and no bound checkers. The cell models are written to
one file with only the cells that the netlists use. Combinational cells are
those of the platform's RVT files without their timing blocks. Flip-flops
are those of the platform's ``dff.v`` and, for ``DFFHQx4_ASAP7_75t_R`` (the
only flip-flop in the netlists so far), ``dv/tests/hdl/dsc_gate_flops.v``,
which samples on the clock edge like an RTL register. A flip-flop with
neither model stops the run. The C++ model is compiled at ``-O0``, because
the model of ``dsc_top`` with every signal public for the bench is about
250 MB of C++ before any netlist is added and compiles slowly at the usual
levels. A control-cone row has no data outputs and is refused.

The bound checkers are left out because a checker is armed by the first
reset that its unit sees. With the netlist of ``dsc_tick`` in place,
``data_holds_between_words`` of the ``dsc_demap`` checker fired in the
second cycle, while the hardware reset, asserted from the start, had not yet
passed the two register levels of the tick tree. The unit reset of
``dsc_demap`` at that point is the random start of those registers, which
had armed the checker and released it over the random state behind it.

.. list-table::
   :header-rows: 1

   * - Netlists in place
     - Netlist cells
     - Flip-flop models
     - Build and run
     - Result
   * - ``dsc_tick``, ``dsc_ctrl_seq``, ``dsc_cd_est``
     - 45,916
     - the platform's tables (``SEQ`` RVT file)
     - 59 min, 2.6 GB
     - fails: ``m_llr_valid`` one cycle early, first in cycle 275 of the
       bench; the LLR words were not compared
   * - ``dsc_tick``, ``dsc_ctrl_seq``
     - 7,877
     - ``dsc_gate_flops.v``
     - 14 min, 0.9 GB
     - passes: 600 ADC words, 473 LLR words, every one equal to the model

In the failing run ``m_llr_valid`` followed the tick of ``dsc_demap`` in
the same cycle instead of the one before, while the tick itself followed
the ADC valid by two cycles as in the RTL. This points to the RTL register
of ``dsc_demap`` taking the new output of a cell register of ``dsc_tick``
on the same clock edge, a race between the platform's table models and RTL
registers in Verilator, although one table-model register feeding one RTL
register on a clock from cocotb did not show it. The failure came at the
same cycle with another random start (``+verilator+seed+7``). The
``dsc_tick`` netlist matched its RTL in a Verilator simulation of 400
cycles with random inputs and resets, driven away from the clock edge. The
second row uses the flip-flop models of ``dsc_gate_flops.v`` and passes,
so ``dsc_tick`` and ``dsc_ctrl_seq`` have a gate-level function result and
``dsc_cd_est`` does not yet.

The build takes about 40 KB more per netlist cell (1.0 GB with the 7,877
cells of ``dsc_tick`` and ``dsc_ctrl_seq``, 2.6 GB with the run above), and
the C++ model grows with it (156 files and 397 files). These runs were not
made or not finished:

.. list-table::
   :header-rows: 1

   * - Netlists
     - Reason
   * - ``dsc_cd_est`` with ``dsc_gate_flops.v``
     - not finished
   * - ``dsc_monitor`` (76,379 cells) with the three above
     - stopped in the Verilator front end at 3.4 GB after 10 minutes, to
       stay within 3 GB
   * - ``dsc_timing``, ``dsc_fe_window``, ``dsc_fe_agc`` (70,506 cells)
     - stopped in the Verilator front end at 3.5 GB after 16 minutes, to
       stay within 3 GB
   * - ``dsc_cd_framer``, ``dsc_cd_deframer``, ``dsc_cd_hmul``
     - not run for lack of time
   * - ``dsc_demap`` (134,746 cells)
     - too large: a Verilator build of the unit bench ``tb_demap`` on this
       netlist was stopped after 39 minutes at 4.9 GB, before it had
       written any C++
   * - ``dsc_foe``
     - not synthesized yet
   * - ``dsc_frontend``, ``dsc_mimo``
     - not synthesized whole; their datapath submodules have no row yet
   * - the units whose RTL is being changed
     - not run
