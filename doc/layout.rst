Layout and gate level
=====================

``make pnr`` lays out the reduced size (P = 16, N = 256) with the stock
OpenROAD flow on ASAP7. The reduced size is several million cells by the
unit counts of ``make synth``, far past the 40,000 cells that one layout run
can take on a 24 GB machine, so it is laid out unit by unit, and a unit past
that limit is laid out as the part it repeats. Every row of
``syn/pnr_units.tsv`` is one run, with its top module, file list,
parameters, scope and the number of copies that the reduced size holds.
``make pnr UNITS="dsc_ctrl_seq dsc_tick"`` runs a subset.

Flow
----

Each run goes through the flow's ``finish`` target in ``build/pnr/<row>``
with the config and SDC of ``make synth`` (``syn/config.mk`` and
``syn/constraint.sdc``). Synthesis uses the slang front end without abc,
maps for area and keeps the hierarchy. The floorplan is at 50 %
utilization and placement at a density of 0.60. Pins are placed on M4 and
M5 two tracks apart, except in ``dsc_ctrl``. Its ports are 4,511 bits at
16/256, more than the 3,272 positions of its 80 µm die at that spacing, so
its pins are placed one track apart (6,548 positions). The flow repairs
setup and hold at both corners. ``syn/pnr_sta.tcl`` then reads the final
database and the extracted parasitics into OpenSTA at the slow corner
(``WC``, SS, 0.63 V, 100 °C) and the fast corner (``BC``, FF, 0.77 V,
25 °C) and writes the worst setup and hold slack at each and the count of
signal nets without a wire.
``scripts/pnr_report.py`` collects these, the cells and area of the final
report and the router's DRC and antenna counts in
``build/pnr/summary.rst``.

At most ``PNR_JOBS`` runs (2) go at once, each with ``PNR_CORES`` threads
(2), under ``nice`` and within ``PNR_MEMORY_KB`` of virtual memory (about
10 GB), so a run that outgrows the machine fails instead of swapping it.
``make pnr`` fails if a run fails or leaves a report missing, or if any row
has a negative slack at either corner, a DRC or antenna violation or an
unrouted net.

Constraints
-----------

===================================== ==============================================
Item                                  Value
===================================== ==============================================
clock ``clk``                         2,500 ps (400 MHz), propagated after the clock tree
input delay, maximum and minimum      500 ps and 0 ps on every input but ``clk``
output delay, maximum and minimum     500 ps and 0 ps on every output
reference of the port delays          clock pin of one register of the unit
corners                               ``WC`` and ``BC``, setup and hold at both
exceptions                            none
===================================== ==============================================

A port of a unit faces a register of a neighbouring unit on the same clock
tree, so the port delays are given from the clock pin of one of the unit's
own registers (``-reference_pin``) and include the insertion delay. Given
from the ideal edge, a 0 ps minimum input delay made the input registers of
``dsc_ctrl_seq`` miss hold by up to the insertion delay, and the flow stopped
at its buffer limit. Before the clock tree the reference pin has no latency,
so ``make synth`` is not affected. A unit without registers
(``dsc_foe_sin``, ``dsc_adapt_sincos``) is timed from a virtual clock, which
leaves 1,500 ps from input to output. The reset ports are timed like every
other input, because the flow buffers them in placement.

Slices
------

A unit under 40,000 cells at 16/256 is laid out whole, at the parameters it
has inside ``dsc_top``. The others are laid out as the part they repeat.

.. list-table::
   :header-rows: 1

   * - Unit
     - Laid out as
     - Left out
   * - ``dsc_frontend``
     - ``dsc_fe_dc``, ``dsc_fe_agc`` and ``dsc_fe_window`` whole, one of the
       six sums of products of the statistics (``dsc_fe_dot``), 4 of 16
       samples of one lane of ``dsc_fe_skew``, 8 of 16 samples of one
       polarization of ``dsc_fe_iq`` and ``dsc_fe_gain``
     - register fields and lane wiring, the sample subset and output delay
       of ``dsc_fe_stat``
   * - ``dsc_cd``
     - the framer and deframer whole, ``dsc_fft`` and ``dsc_ifft`` as
       16-point transforms (2 of 32 lanes), 8 of 32 lanes of
       ``dsc_cd_hmul``, the largest of the 12 edge lanes of ``dsc_cd_coef``
       (``dsc_cd_coef_lane``)
     - the stages that a 256-point transform has beyond a 16-point one, the
       control of ``dsc_cd``, the seed pipeline and row term of
       ``dsc_cd_coef``
   * - ``dsc_mimo``
     - 4 of the 15 taps of one output of one symbol position
       (``dsc_mimo_fir``)
     - the final sum over the partial sums, the shared pre-added windows
   * - ``dsc_adapt``
     - ``dsc_adapt_err``, ``dsc_adapt_sing`` and ``dsc_adapt_sincos``
       whole, one of 60 tap gradients (``dsc_adapt_grad``)
     - windows, tap bank and tap update
   * - ``dsc_foe``
     - ``dsc_foe_angle`` whole, one rotation and one sine and cosine, one of
       the four fourth powers of ``dsc_foe_est`` (``dsc_foe_power``) and its
       CORDIC (row ``dsc_foe_est_atan``)
     - the NCO, and the position choice, word sum, window sum and window
       flags of ``dsc_foe_est``
   * - ``dsc_cpr``
     - ``dsc_cpr_gain``, ``dsc_cpr_unwrap`` and ``dsc_cpr_slip`` whole, 4 of
       8 symbols of ``dsc_cpr_vv``, one coarse trial, one coarse minimum
       and one fine rotation of the phase search
     - the window sums, fine trials and line registers of ``dsc_cpr_bps``
       (8 symbols are 509,147 cells in ``make synth``)
   * - ``dsc_demap``
     - one of 16 symbols (``dsc_demap_sym``)
     - symbol wiring
   * - ``dsc_tone``
     - the power centroid whole (``dsc_tone_centroid``, 36,539 cells), one
       of 2 lane pairs (``dsc_tone_pair``)
     - field preparation, window shifters, range masks and the group, row
       and block sums
   * - ``dsc_tick``, ``dsc_ctrl``, ``dsc_ctrl_seq``, ``dsc_timing``,
       ``dsc_cd_est``, ``dsc_monitor``
     - whole
     -

Four units had no repeated part of their own and were split so that one
could be laid out. ``dsc_fe_stat`` (51,477 cells) sums three products in
three instances of ``dsc_fe_dot``, ``dsc_cd_coef`` (70,854 cells) computes
its lanes in instances of ``dsc_cd_coef_lane``, ``dsc_tone`` forms each pair
of window lanes in ``dsc_tone_pair``, and ``dsc_foe_est`` (49,693 cells)
forms each fourth power in ``dsc_foe_power``.

The paths inside a slice are those of every copy. What the slices do not
lay out is the fan-out of a register that drives every copy (a broadcast
tap, level or phase drives one copy in the slice) and the glue of each
parent: its control, sums over the copies and wiring. Paths between units,
and between a slice and its parent, meet the 500 ps port budget on each
side instead of a routed wire.

Results
-------

The slack columns are the worst setup and hold slack at each corner with
the port delays, and DRC is the count after detailed routing. A row with
values has no antenna violation and no unrouted net, and a blank row has no
complete run of ``make pnr`` on its present RTL. ``make pnr`` fails until
every row has one.

===================== ====== ========== ============= ============ ============= ============ ===
Row                   Cells  Area (um2) WC setup (ps) WC hold (ps) BC setup (ps) BC hold (ps) DRC
===================== ====== ========== ============= ============ ============= ============ ===
``dsc_adapt_sincos``  562    50         550.1         127.2        1076.9        59.4         0
``dsc_foe_sin``       896    82         524.7         101.6        1074.3        46.7         0
``dsc_cpr_slip``      2,909  319        294.3         44.3         1194.9        26.2         0
``dsc_cpr_unwrap``    874    118        1418.9        18.7         1737.0        12.1         0
``dsc_ctrl_seq``      4,145  489        315.9         18.3         1253.7        8.1          0
``dsc_fe_dc``         3,854  447        997.7         43.6         1571.5        19.2         0
``dsc_foe_rotate``    3,723  382        1256.1        42.4         1731.4        24.2         0
``dsc_foe_angle``     2,848  308        1409.0        35.6         1735.7        16.2         0
``dsc_tick``          5,662  762        1274.3        0.0          1500.0        0.0          0
``dsc_cpr_bps_rot``   2,795  274        627.7         54.7         1367.8        23.6         0
``dsc_cpr_bps_min``   2,554  257        886.8         31.7         1499.6        14.9         0
``dsc_cpr_bps_trial`` 2,545  243        466.5         63.2         1292.1        30.9         0
``dsc_fe_dot``        18,462 1,925      825.2         49.5         1467.8        25.8         0
``dsc_fe_agc``        25,911 2,823      899.2         22.4         1500.8        9.4          0
``dsc_demap_sym``     8,627  862        811.5         49.1         1466.0        30.3         0
``dsc_fe_window``     12,812 1,431      922.7         22.6         1507.0        8.5          0
``dsc_cd_framer``
``dsc_cpr_gain``      16,977 1,594      173.9         40.1         902.9         17.7         0
``dsc_adapt_err``     15,305 1,617      905.8         38.2         1499.9        14.4         0
``dsc_adapt_grad``    5,272  554        734.7         45.0         1429.2        20.3         0
``dsc_foe_power``     9,442  953        799.5         55.6         1460.0        32.1         0
``dsc_foe_est_atan``  10,727 1,174      845.2         40.5         1661.6        16.9         0
``dsc_cd_deframer``
``dsc_adapt_sing``    18,792 1,995      1176.3        54.7         1627.0        25.7         0
``dsc_fe_gain``       18,766 1,837      738.3         47.4         1384.8        29.6         0
``dsc_ctrl``          23,071 3,225      626.9         18.2         1202.3        6.1          0
``dsc_mimo_fir``
``dsc_monitor``
``dsc_cpr_vv``
``dsc_fe_iq``         27,392 2,730      645.7         53.5         1371.4        24.8         0
``dsc_fe_skew``       17,079 1,859      715.9         34.4         1395.0        14.4         0
``dsc_fft``
``dsc_ifft``
``dsc_timing``
``dsc_cd_est``
``dsc_cd_hmul``
``dsc_cd_coef_lane``
``dsc_tone_pair``
``dsc_tone_centroid``
===================== ====== ========== ============= ============ ============= ============ ===

The least setup slack is that of ``dsc_cpr_gain`` (173.9 ps at ``WC``).
The least hold slack, of ``dsc_ctrl`` (6.1 ps at ``BC``), is that of an
input (``own_value``) to its register against the 0 ps minimum input delay.
The run of ``dsc_ctrl`` took 38 minutes and 7.0 GB with ``PNR_CORES=3``.
The rows ``dsc_cpr_slip``, ``dsc_cpr_bps_min``, ``dsc_cpr_bps_trial``,
``dsc_cpr_gain``, ``dsc_fe_dot``, ``dsc_fe_gain``, ``dsc_fe_iq``,
``dsc_fe_skew``, ``dsc_adapt_err``, ``dsc_adapt_grad`` and
``dsc_adapt_sing`` ran two at a time with ``PNR_CORES=2`` and took 4 to 31
minutes and 1.3 to 6.1 GB each. Runs of ``dsc_cpr_vv``, ``dsc_cd_hmul`` and
``dsc_tone_pair`` each passed 7 GB in detailed routing, so three of them at
once filled the machine's 24 GB and none completed. These rows need no more
than two runs at a time (``PNR_JOBS``).


Gate level
----------

``dsc_top`` at 16/256 is not synthesized whole. Its synthesis stopped at
the flow's memory check on a register array of ``dsc_adapt``, and with the
check raised Yosys passed 12 GB in technology mapping. A netlist of several
million cells would not simulate on the machine either, so the gate level
is checked unit by unit.

``make gate-synth`` synthesizes one module with the synthesis step of the
flow and the config of the layout, in ``build/gate/<top>``. ``GATE_TOP``
names the module, ``GATE_LIST`` its file lists or files by path, and
``GATE_PARAMS`` the parameters it has inside ``dsc_top`` at 16/256. The
netlist is ``results/asap7/<top>/base/1_2_yosys.v``, and the target prints
its cell count. ``GATE_MEMORY_KB`` limits the virtual memory of every gate
target.

Reset from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-reset`` runs a netlist in Icarus Verilog with the platform's
cell models (the RVT files of ``verilog/stdcell`` and ``empty.v``), from
unknown state. Every input but the clock is held at 0 and the reset for 16
cycles. When the reset ends the inputs of ``GATE_HIGH`` are raised (the
tick and the input valids), and in each of the 64 cycles after it every
output of ``GATE_OUTPUTS`` must be 0 or 1. A failure names each unknown
output with the first and last cycle it was unknown in.

``make gate-units`` synthesizes and checks every row of
``dv/tests/cases/gate_units.tsv``, or the rows of ``GATE_UNITS``, and fails
if any row fails. A row gives the top, its file lists, its parameters, its
scope, the outputs checked, the inputs raised and any flow setting. The
checked outputs are the valid, first, epoch, state and status outputs of
the unit. A data word that is read only with a valid of its own is not one
of them, and neither is ``m_req_value`` of ``dsc_cd_est`` or ``m_power`` of
``dsc_fe_agc``, which their readers take only on valids of reset pipelines.

.. list-table::
   :header-rows: 1

   * - Scope
     - Netlist
   * - whole
     - the unit as it is placed in ``dsc_top``
   * - whole, in a parent
     - a submodule on its own, where the status outputs of the parent come
       from it
   * - control cone
     - the unit in a wrapper of ``dv/tests/hdl`` that leaves the data
       outputs open, synthesized flat (``SYNTH_HIERARCHICAL=0``), so that
       only the logic that reaches the checked outputs is left

Function
~~~~~~~~

``make gate-llr GATE_LLR="<units>"`` runs the ``qpsk_reference_channel``
case of ``tb_top_llr`` (QPSK under the reference channel with random ADC
gaps at 16/256, seed 1) on ``dsc_top`` with the netlists of the named rows
in place of their RTL. The case passes only if every LLR word matches the
model. The netlist of a row is the one that ``make gate-synth`` left, with
its submodules renamed after the unit so that none meets an RTL module of
the same name. A control-cone row is refused.

The simulator is Verilator 5.052 with random initial state and without the
bound checkers, which a random start of the tick tree's reset registers can
arm before the hardware reset reaches a unit. Only the signals of the RTL
modules and the ports of the netlists are public, so the cells are inlined,
and the C++ is compiled at ``-O0``. Combinational cells are the platform's
RVT models without their timing blocks. Flip-flops are those of the
platform's ``dff.v`` and, for ``DFFHQx4_ASAP7_75t_R``,
``dv/tests/hdl/dsc_gate_flops.v``, which samples on the clock edge like an
RTL register. The platform's table models of the flip-flops made an RTL
register beside a netlist take a cell output one edge early, and a
flip-flop with neither model stops the run.

Results
~~~~~~~

=================== ========================== ======= ============== ======= =================
Unit                Scope                      Cells   Reset          LLR     Simulators
=================== ========================== ======= ============== ======= =================
``dsc_tick``        whole                      4,379   passes         passes  Icarus, Verilator
``dsc_ctrl``        whole                      21,070  passes         passes  Icarus, Verilator
``dsc_ctrl_seq``    whole                      3,498   passes         passes  Icarus, Verilator
``dsc_frontend``    control cone               866     passes                 Icarus
``dsc_fe_window``   whole, in ``dsc_frontend`` 12,314  passes         passes  Icarus, Verilator
``dsc_fe_agc``      whole, in ``dsc_frontend`` 25,111  passes         passes  Icarus, Verilator
``dsc_cd_framer``   whole, in ``dsc_cd``       18,312  passes         passes  Icarus, Verilator
``dsc_fft``         control cone               633     passes                 Icarus
``dsc_cd_coef``     control cone               147     passes                 Icarus
``dsc_cd_hmul``     control cone               47      passes                 Icarus
``dsc_ifft``        control cone               693     passes                 Icarus
``dsc_cd_deframer`` whole, in ``dsc_cd``       16,260  passes         passes  Icarus, Verilator
``dsc_tone``        control cone               36,362  passes                 Icarus
``dsc_timing``      whole                      33,081  passes         passes  Icarus, Verilator
``dsc_cd_est``      whole                      38,039  passes         passes  Icarus, Verilator
``dsc_mimo``        control cone               22,789  passes                 Icarus
``dsc_adapt``       control cone                       not run
``dsc_foe``         whole                      118,628 passes         not run Icarus
``dsc_cpr``         control cone               731     passes                 Icarus
``dsc_cpr_slip``    whole, in ``dsc_cpr``      2,737   passes                 Icarus
``dsc_demap``       whole                      134,746 passes         not run Icarus
``dsc_monitor``     whole                      76,379  passes         not run Icarus
=================== ========================== ======= ============== ======= =================

The cells are those of the netlist of the row, which for a control cone is
only the logic that reaches the checked outputs. A failing row would give
the cycles after the reset in which an output was unknown. Each reset check
was run by ``make gate-units``, or by its ``gate-synth`` and ``gate-reset``
targets, at the settings of its row. Synthesis took
up to 0.8 GB and Icarus up to 1.9 GB (``dsc_demap``).

The registers that carry the first flag, epoch, row, tag or block index
beside a word are reset together with the valid, and so are the NCO phase
and frequency lines of ``dsc_foe``. They load only on the tick or with a
word, so without a reset they would hold the unknown start until the first
word had passed through them, and in ``dsc_tone`` until the tone of a block
is complete. The outputs that depend on them are ``m_foe_first``,
``m_foe_epoch``, ``m_foe_nco`` and ``m_foe_freq`` of ``dsc_foe``,
``m_cpr_first`` and ``m_cpr_epoch`` of ``dsc_cpr``, ``m_row`` and ``m_tag``
of both transforms, ``m_row`` and ``m_epoch`` of ``dsc_cd_coef``, ``m_tag``
of ``dsc_cd_hmul``, and ``m_tone_block`` and ``m_tone_epoch`` of
``dsc_tone``. Every one of them is known in each cycle after the reset.

The control cone of ``dsc_adapt`` (``tap_busy``) was not checked, because
its flat synthesis was stopped in Yosys's resource sharing. Its status and
taps, and the status of ``dsc_cpr``, are not in the cones of their rows.
Their cones hold the whole unit, about 500,000 cells for ``dsc_adapt`` and
a million for ``dsc_cpr`` at 16/256, past what Icarus can hold at about
14 KB per cell, and ``dsc_cpr_slip``, which forms the status of
``dsc_cpr``, is checked on its own.

The LLR case passed in four runs. The first had the netlists of
``dsc_tick`` and ``dsc_ctrl_seq`` and the RTL of the other units as it was
before the matched filter moved into the CD coefficients. The second had
those of ``dsc_ctrl``, ``dsc_cd_est``, ``dsc_timing``, ``dsc_cd_framer``,
``dsc_cd_deframer``, ``dsc_fe_window`` and ``dsc_fe_agc`` (164,756 cells)
and the RTL of the other units before the width trims of the adaptation,
carrier recovery, front end and coefficients. The third had the netlist
of ``dsc_foe`` as it was before its first, epoch, NCO and frequency
registers were given a reset (118,559 cells) and the RTL of every other
unit at the trimmed widths. The fourth had the netlists of ``dsc_tick``
and ``dsc_ctrl`` (25,449 cells) and the present RTL of every other unit,
so it is the only run on the present register file, with its wait states
after the hardware reset. In each, 600 ADC words gave 473 LLR words, every
one equal to the model. The second, third and fourth runs took 37, 25 and
3 minutes and 4.2, 2.7 and 0.8 GB on two cores, the first two on a loaded
machine, most of it in the Verilator front end and the C++ compile. ``dsc_demap`` and ``dsc_monitor`` (211,125 cells
together) would need a run of their own, which was not made, and the present
netlist of ``dsc_foe`` has not been run in the LLR case. A control-cone row
has no data outputs and no LLR result.
