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
   * - dsc_cpr_slip
     - whole
     - 2910
     - 316
     - 295.5
     - 37.3
     - 1174.7
     - 17.7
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
   * - dsc_cd_coef_lane
     - one of 32 lanes
     - 1963
     - 207
     - 1040.6
     - 18.7
     - 1562.1
     - 10.0
     - 0
     - 0
     - 0

The hold slack of 0.0 ps of ``dsc_tick`` at both corners, and its setup
slack of 1,500 ps at ``BC``, belong to ports that are wired straight through
the unit (``root_first`` to ``m_adc_first`` and ``root_epoch`` to
``m_adc_epoch``). Such a wire is timed against the port delays alone, 0 ps
minimum and 500 ps maximum on each side, so these figures say nothing about
its registers.

Rows without a complete run
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Row
     - Reason
   * - ``dsc_fft``, ``dsc_ifft``, ``dsc_tone_pair``, ``dsc_tone_centroid``,
       ``dsc_ctrl``
     - not run on the present RTL, which is being changed; the rows are
       run once the changes are in
   * - ``dsc_cd_framer``, ``dsc_cd_deframer``
     - running in ``make pnr``, in detailed routing
   * - ``dsc_cd_hmul``, ``dsc_mimo_fir``, ``dsc_cpr_gain``,
       ``dsc_adapt_sing``, ``dsc_adapt_err``, ``dsc_adapt_grad``,
       ``dsc_cpr_vv``, ``dsc_fe_dot``, ``dsc_fe_iq``, ``dsc_fe_skew``,
       ``dsc_monitor``, ``dsc_timing``, ``dsc_cd_est``
     - queued in ``make pnr`` behind the two rows above

``make pnr`` fails until every row has a complete run.

Gate level
----------

``make gate-synth`` synthesizes ``dsc_top`` at 16/256 with the flow's own
synthesis step (``build/gate/dsc_top``), from the same config as the layout,
with the hierarchy kept above the platform's keep size. The netlist is
``results/asap7/dsc_top/base/1_2_yosys.v``. It is simulated with the
platform's cell models, the RVT files of ``verilog/stdcell`` and
``empty.v``. ``GATE_TOP`` and ``GATE_PARAMS`` synthesize one unit instead,
at its parameters inside ``dsc_top`` at 16/256.

``make gate-reset`` runs the netlist in Icarus from unknown state. Every input
but the clock is held at 0, the reset is held for 16 cycles, and in each of
the 64 cycles after it every output of ``GATE_OUTPUTS`` must be 0 or 1
(for ``dsc_top``: ``m_llr_valid``, ``m_llr_mode``, ``m_clk_step_valid``,
``m_clk_step_dir``, ``s_apb_pready``, ``s_apb_pslverr`` and ``irq``).
``GATE_HIGH`` names inputs raised when the reset ends, such as a unit's tick.
``make gate-llr`` runs the ``qpsk_reference_channel`` case of ``tb_top_llr``
(QPSK under the reference channel with random ADC gaps, seed 1) on the
netlist in Verilator through the usual runner, without the bound checkers,
which bind to RTL modules. ``make gate-bench`` runs a unit's own bench on its
netlist the same way.

The ``dsc_top`` netlist has not been obtained, so ``make gate-reset`` and
``make gate-llr`` have not run on ``dsc_top``. The first synthesis at 16/256
stopped after 63 minutes (0.65 GB) at the flow's memory check, on a register
array of ``dsc_adapt`` of 76,800 bits, before any cell was mapped. The limit
was raised (``Synthesis and timing``). The second run was stopped by the
12 GB limit (``GATE_MEMORY_KB``) in Yosys's technology mapping after 33 minutes, with 11.4 GB
resident. The netlist of ``dsc_top`` at 16/256 therefore does not fit in
12 GB in the flow's synthesis, even with the hierarchy kept.

A synthesis of ``dsc_top`` one module at a time has not been tried, because
the reset check that would use it cannot fit either. Icarus took 1.9 GB for
the 134,746 cells of ``dsc_demap``, about 14 KB per cell. At that rate
12 GB holds a netlist of about 800,000 cells, and the coarse trials of the
phase search alone are 256 copies of 2,652 cells at 16/256.

The units that drive the control outputs of ``dsc_top`` were synthesized on
their own at their 16/256 parameters and checked with ``make gate-reset``
(``GATE_TOP``, ``GATE_OUTPUTS`` and ``GATE_HIGH`` as in the table):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Synthesis
     - Outputs checked
     - Inputs raised
     - Result
   * - ``dsc_ctrl``
     - 19,666
     - 1.2 min, 0.4 GB
     - ``s_apb_pready``, ``s_apb_pslverr``, ``irq``, ``srst``,
       ``root_first``, ``tap_cmd_valid``, ``own_in_force``,
       ``stat_read_valid``
     - ``root_tick``, ``done_tick``
     - every output known
   * - ``dsc_timing``
     - 33,081
     - 3.0 min, 0.4 GB
     - ``m_clk_step_valid``, ``m_clk_step_dir``, ``m_lock``,
       ``evt_timing_lock``
     - ``tick``, ``s_enable``
     - every output known
   * - ``dsc_demap``
     - 134,746
     - 18.9 min, 0.9 GB
     - ``m_llr_valid``, ``m_llr_mode``, ``m_demap_valid``,
       ``m_demap_first``, ``m_demap_epoch``
     - ``tick``
     - every output known

Icarus took 3 to 5 s to build and 2 to 4 s to run the two smaller units, and
23 s, 20 s and 1.9 GB for ``dsc_demap``. With a reset of one cycle instead of
16 the check fails on ``irq``, ``srst``, ``root_first`` and ``own_in_force``
of ``dsc_ctrl``, which shows that it starts from unknown state. The netlist
of ``dsc_demap`` before its mode tag and sideband were loaded in reset
(134,698 cells) failed the same check, with bit 0 of ``m_llr_mode`` and
``m_demap_first`` unknown in every cycle.

Unit benches on a netlist did not complete. ``tb_demap`` on the
``dsc_demap`` netlist in Verilator was stopped after 39 minutes at 4.9 GB,
before Verilator had written any C++. A run of ``tb_demap`` on the same
netlist in Icarus, through cocotb's own runner, failed in its first reset
cycle, because the bench reads the ports from the first cycle on, which the
two-state random start of Verilator allows and the unknown start of Icarus
does not. At that rate Verilator cannot take the several million cells of
``dsc_top`` within 12 GB, so ``make gate-llr`` has not been run.
