Synthesis and timing
====================

``make synth`` synthesizes every unit on its own with the OpenROAD flow's
synthesis step on ASAP7 and times the netlist with OpenSTA at the slow corner.
One config (``syn/config.mk``) and one SDC (``syn/constraint.sdc``) serve every
unit, and ``syn/units.tsv`` lists the units with their top module, file list,
parameters and scope. ``scripts/syn_report.py`` reads the reports of every
unit into one table (``build/synth/summary.rst``).

Flow
----

Each unit is built in ``build/synth/<unit>`` by the flow's own ``synth``
target. The front end is slang, the synthesis script is run with ``-noabc``,
and the flow's hierarchical mode is on, so modules above the platform's
keep size (1,000 NAND2 equivalents) keep their own netlist. Cells are mapped
for area (``ABC_AREA``) to the RVT libraries of the slow corner
(``CORNER = WC``), because area is the block's figure of merit. The slack
after an area mapping is on the safe side of the flow's default speed
mapping. At most two flow
runs are started at once (``SYNTH_JOBS``), and each run is limited to 9 GB
of virtual memory (``SYNTH_MEMORY_KB``), so a unit that outgrows the machine
fails instead of swapping it.

Adders are mapped to the platform's full-adder cells (the flow's default
adder map). On one ``dsc_cmul`` (14 by 12 bits) this halves the area against
simple gates, 345 against 763 µm², for a worst slack of 836 against 1,147 ps.

The constant tables of the design (skew taps, twiddles, sines) are collected
by Yosys as ROMs and mapped to logic, and its register delay lines are
collected as memories and mapped to flip-flops. The flow refuses any memory
over ``SYNTH_MEMORY_MAX_BITS``, which is meant for RAM, so the limit is raised
to 131,072 bits in the config. The largest such array is a register array of
``dsc_adapt`` in ``dsc_top`` at 16/256 (two rows of 38,400 bits). The design contains no
RAM.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - clock ``clk``
     - 2,500 ps (400 MHz), ideal
   * - input delay, maximum / minimum
     - 500 ps / 0 ps on every input but ``clk``
   * - output delay, maximum / minimum
     - 500 ps / 0 ps on every output
   * - corner
     - WC (SS libraries) for setup
   * - reset ports (``rst``, ``srst``)
     - false paths before placement

The reset ports drive every control register of a unit through one
unbuffered net before placement, so their paths are left out of the timing
after synthesis and are timed after layout, where the net is buffered. The
SDC itself times them, and only ``syn/sta.tcl`` sets the false path.

Scope
-----

A unit is synthesized at full size (P = 160, N = 2048) wherever a path's
depth or fan-out grows with P or N: the tick tree, the register file, the
front-end statistics and DC sums, the framer and deframer, the FOE estimator
and the carrier-recovery unwrap and slip chains. The other units repeat one
structure per sample, symbol or lane, and are synthesized as that slice.
``syn/units.tsv`` gives the slice of each unit and the number of copies the
full-size block holds, and the table multiplies the slice's area by it. The
paths of a slice are those of every copy, but the fan-out of a broadcast
register (the MIMO taps, the skew taps, the NCO phase) is that of the slice,
so its buffering is timed only after layout. The transforms are sliced at
N = 64, and their full-size area is scaled by lanes, which leaves out the
extra radix stage of the longer row.

The whole forward transform at N = 2048 and the whole front end at P = 160
each went past 11 GB in the coarse synthesis step and were stopped, and the
whole front end at P = 16 and the forward transform at N = 256 had not
finished after 40 minutes on the shared machine. The slices were chosen to
fit in a few minutes each.

Results
-------

Every row below comes from one ``make synth`` run (``SYNTH_JOBS=2``) on
commit ``09631fe``, which completed all 37 units of ``syn/units.tsv`` in
3 h 18 min of wall time on a shared machine. No row was run again on its
own, but ``dsc_cpr_slip`` and ``dsc_foe_est``, which changed after that
commit (the slope limit and lost-track seed of the slip track, and the
fourth powers of the estimator moved into ``dsc_foe_power``). Their rows come
from ``make synth-dsc_cpr_slip`` and ``make synth-dsc_foe_est`` on the tree
with those changes. ``dsc_cpr_slip`` had 588.4 ps of slack, 4,399 cells and
470 µm² before the slope limit, and its worst path now runs from the seed
state through the lowered track, the sums of the track and the select of
the slope limit into ``track_reg``. The slack is the worst setup slack at the slow corner, including the
500 ps input and output delays. The full-size column multiplies the slice's
area by its copies. The synthesis time is that of the Yosys steps of the
unit, and it grows with the load of the machine. ``make synth`` fails if a
unit of ``syn/units.tsv`` has no complete run or a negative slack.

.. list-table::
   :header-rows: 1

   * - unit
     - scope
     - worst slack (ps)
     - failing endpoints
     - cells
     - area (um2)
     - sequential (%)
     - copies
     - full size (um2)
     - synthesis (s)
     - peak memory (GB)
   * - ``dsc_tick``
     - full
     - 1478.6
     - 0
     - 43251
     - 7288
     - 51
     - 1
     - 7288
     - 34
     - 0.2
   * - ``dsc_ctrl``
     - full
     - 1125.3
     - 0
     - 19746
     - 2928
     - 49
     - 1
     - 2928
     - 39
     - 0.2
   * - ``dsc_fe_dc``
     - full
     - 218.7
     - 0
     - 22896
     - 2788
     - 28
     - 4
     - 11153
     - 97
     - 0.2
   * - ``dsc_fe_stat``
     - full
     - 848.8
     - 0
     - 55060
     - 5916
     - 15
     - 2
     - 11832
     - 204
     - 0.4
   * - ``dsc_fe_window``
     - full
     - 1503.2
     - 0
     - 12314
     - 1396
     - 19
     - 1
     - 1396
     - 60
     - 0.2
   * - ``dsc_fe_skew``
     - 8 of 160 samples of one lane
     - 881.5
     - 0
     - 33359
     - 3653
     - 18
     - 80
     - 292251
     - 160
     - 0.3
   * - ``dsc_fe_iq``
     - 8 of 160 samples of one polarization
     - 891.4
     - 0
     - 28902
     - 2932
     - 9
     - 40
     - 117268
     - 140
     - 0.3
   * - ``dsc_fe_gain``
     - 8 of 160 samples of one polarization
     - 978.5
     - 0
     - 19298
     - 1910
     - 8
     - 40
     - 76402
     - 95
     - 0.2
   * - ``dsc_fe_agc``
     - full
     - 988.3
     - 0
     - 25111
     - 2761
     - 17
     - 2
     - 5522
     - 150
     - 0.3
   * - ``dsc_cd_framer``
     - full
     - 1568.5
     - 0
     - 121617
     - 15580
     - 33
     - 2
     - 31161
     - 347
     - 1.3
   * - ``dsc_cd_deframer``
     - full
     - 1669.4
     - 0
     - 153723
     - 19959
     - 43
     - 2
     - 39918
     - 258
     - 0.8
   * - ``dsc_fft``
     - 64-point transform (8 of 256 lanes)
     - 1006.4
     - 0
     - 105969
     - 11587
     - 17
     - 64
     - 741589
     - 554
     - 0.6
   * - ``dsc_ifft``
     - 64-point transform (8 of 256 lanes)
     - 951.1
     - 0
     - 118960
     - 13062
     - 17
     - 64
     - 835943
     - 678
     - 0.7
   * - ``dsc_fft_row_stage``
     - one radix-4 stage of 32 lanes, part of dsc_fft
     - 1191.6
     - 0
     - 83984
     - 9201
     - 16
     - 0
     - 0
     - 585
     - 0.5
   * - ``dsc_cd_coef``
     - reduced size (N = 256)
     - 978.9
     - 0
     - 75258
     - 8301
     - 20
     - 8
     - 66409
     - 550
     - 0.3
   * - ``dsc_cd_hmul``
     - 8 of 256 lanes
     - 473.3
     - 0
     - 38598
     - 3876
     - 8
     - 64
     - 248090
     - 193
     - 0.3
   * - ``dsc_mimo_fir``
     - one output of one of 80 symbol positions
     - 903.9
     - 0
     - 83640
     - 8709
     - 12
     - 160
     - 1393421
     - 349
     - 0.7
   * - ``dsc_adapt_grad``
     - one of 60 tap gradients
     - 821.9
     - 0
     - 9056
     - 978
     - 14
     - 60
     - 58698
     - 44
     - 0.2
   * - ``dsc_adapt_err``
     - full
     - 977.0
     - 0
     - 14846
     - 1587
     - 17
     - 8
     - 12700
     - 96
     - 0.2
   * - ``dsc_adapt_sing``
     - full
     - 1276.6
     - 0
     - 16843
     - 1856
     - 16
     - 1
     - 1856
     - 85
     - 0.2
   * - ``dsc_adapt_sincos``
     - full
     - 824.4
     - 0
     - 486
     - 49
     - 0
     - 1
     - 49
     - 19
     - 0.2
   * - ``dsc_foe_est``
     - full
     - 921.3
     - 0
     - 163337
     - 16915
     - 13
     - 1
     - 16915
     - 1832
     - 1.2
   * - ``dsc_foe_angle``
     - full
     - 1057.2
     - 0
     - 26367
     - 2916
     - 18
     - 2
     - 5832
     - 121
     - 0.3
   * - ``dsc_foe_rotate``
     - one of 320 rotations (FOE and carrier recovery)
     - 1308.6
     - 0
     - 3468
     - 368
     - 15
     - 320
     - 117867
     - 33
     - 0.2
   * - ``dsc_foe_sin``
     - one of 240 sines and cosines (FOE and carrier recovery)
     - 751.1
     - 0
     - 805
     - 82
     - 0
     - 240
     - 19589
     - 22
     - 0.2
   * - ``dsc_cpr_vv``
     - full
     - 803.1
     - 0
     - 547261
     - 58408
     - 15
     - 2
     - 116817
     - 4132
     - 4.3
   * - ``dsc_cpr_unwrap``
     - full
     - 1505.1
     - 0
     - 7348
     - 1078
     - 46
     - 2
     - 2156
     - 48
     - 0.2
   * - ``dsc_cpr_slip``
     - full
     - 406.3
     - 0
     - 5119
     - 541
     - 10
     - 2
     - 1083
     - 80
     - 0.2
   * - ``dsc_cpr_gain``
     - full
     - 369.1
     - 0
     - 146306
     - 13614
     - 3
     - 2
     - 27228
     - 875
     - 1.3
   * - ``dsc_demap_sym``
     - one of 160 symbols
     - 985.8
     - 0
     - 8363
     - 854
     - 12
     - 160
     - 136700
     - 52
     - 0.2
   * - ``dsc_adapt``
     - reduced size, parts counted in the rows above
     - 169.1
     - 0
     - 504047
     - 58569
     - 25
     - 0
     - 0
     - 3722
     - 2.8
   * - ``dsc_cpr_bps``
     - 8 of 80 symbols of one polarization
     - 362.6
     - 0
     - 509147
     - 53536
     - 12
     - 20
     - 1070712
     - 3011
     - 3.6
   * - ``dsc_tone``
     - full
     - 546.1
     - 0
     - 674363
     - 70235
     - 12
     - 1
     - 70235
     - 2198
     - 4.1
   * - ``dsc_timing``
     - full
     - 605.7
     - 0
     - 33081
     - 3624
     - 19
     - 1
     - 3624
     - 116
     - 0.3
   * - ``dsc_cd_est``
     - full
     - 710.1
     - 0
     - 38039
     - 4267
     - 21
     - 1
     - 4267
     - 132
     - 0.3
   * - ``dsc_ctrl_seq``
     - full
     - 720.2
     - 0
     - 3539
     - 453
     - 35
     - 1
     - 453
     - 12
     - 0.2
   * - ``dsc_monitor``
     - full
     - 684.5
     - 0
     - 124293
     - 13942
     - 21
     - 1
     - 13942
     - 331
     - 0.8

The full-size area is the sum over the rows of the area times the copies,
as ``scripts/syn_report.py`` prints it, and the rows of
``dsc_fft_row_stage`` and ``dsc_adapt`` count no copies because their parts
are in other rows. The units above add up to 5,563,294 µm², or 5.56 mm², at
full size. The window line of ``dsc_adapt`` is in none of the rows, and with
its estimate of 0.048 mm² (47,700 µm², Adaptation windows below) the total
is 5.61 mm². That estimate comes from a separate synthesis of a register
line, which this run did not repeat. With the 10-bit windows the units
added up to 5.59 mm² and the line took 0.079 mm².

Six rows differ from the earlier table, which had been put together from
runs on several trees. ``dsc_cd_coef`` grew from 7,855 to 8,301 µm²
(70,854 to 75,258 cells) and its slack fell from 1,103.3 to 978.9 ps, and
``dsc_fe_stat`` grew from 5,595 to 5,916 µm² (51,477 to 55,060 cells) with
893.9 ps of slack before and 848.8 ps now. Since their earlier runs, the
files of both units changed only by the move of their lanes and sums of
products into submodules (``dsc_cd_coef_lane``, ``dsc_fe_dot``), which the
hierarchical mode keeps as netlists of their own. ``dsc_tone`` grew from
68,852 to 70,235 µm² (554.7 to 546.1 ps) after the same move of its pairs
into ``dsc_tone_pair`` and after changes of ``dsc_cmul``, and no run
separates the two. ``dsc_ctrl`` (1,079.9 to 1,125.3 ps) and ``dsc_ctrl_seq``
(677.4 to 720.2 ps) gained slack after the register-file and sequencer
changes since their earlier runs (the ownership of ``EQ_CTRL.QAM_DD``, the
wait states after the soft reset, new reset values), and ``dsc_mimo_fir``
went from 926.2 to 903.9 ps and from 8,694 to 8,709 µm² after the changes
of ``dsc_cmul`` since its earlier run. The other rows are
unchanged in cells, area and slack, apart from 4 µm² of ``dsc_cpr_bps``.

Earlier results of some units, before their last changes:
``dsc_cpr_vv`` had 798.5 ps of slack and 57,420 µm² with the fixed
seven-group window, before its window sums became differences of running
sums with a selectable length. ``dsc_cpr_slip`` had 756.7 ps of slack,
3,926 cells and 426 µm² before the frequency feed-forward was added to the
track. ``dsc_foe_est`` had 937.2 ps of slack and 16,790 µm² before ``TRACK``
of a window's last word was carried beside its estimate. The worst path of
``dsc_cpr_vv`` is the symbol input into the first square and that of
``dsc_foe_est`` the symbol input into the products. The worst path of
``dsc_cpr_slip`` runs from the track state through the lowered track and
the group distances to the slip output.

``dsc_cpr_bps`` missed by 201 ps on 1,586 endpoints while one register of
the 16QAM level fed the slicing of every trial, 1,025 loads without buffers
before placement. Every symbol now slices with its own copy of the level,
loaded on the same tick from the same value, so each copy drives only the
trials of one symbol. A keep attribute on the copies stops synthesis from
merging them back into one register. The copies add 256 µm² to the slice,
and the worst path became the symbol input into a constant trial rotation,
with 314.6 ps of slack. With the trial entries trimmed to ten bits (Width
study, Trims) the slice takes 53,536 µm², and the same path has 362.6 ps of
slack.

``dsc_cd_coef`` missed by 266 ps on 16 endpoints when the set select, the
4 by 16 multiply and the row-term sum shared one stage after the request
port. The set select, the row offset and its square are now registered in a
stage of their own (C0), and the answer comes one tick later, which
``dsc_cd`` absorbs by issuing each request one tick earlier. The worst path is
now the request port into that stage, with 978.9 ps of slack since the lanes
became submodules (1,103.3 ps before).

``dsc_tick`` registered the 5,120-bit ADC word three times on its way to the
front end (64,882 cells, 10,315 µm²). With the unit tick three cycles after the
port, three words are in flight when words come back to back, so the copies
could only go with a shorter tick tree. The tree now has two levels, the root
register and one register per unit, and the word is registered twice
(43,251 cells, 7,288 µm²). An ADC word now reaches the front end two cycles
after the port, and its LLR word leaves three cycles after it.

The twiddle multiplies of the transforms use the four-product form of
``dsc_cmul``, and a row stage passes its constant coefficients to
``dsc_cmul`` as parameters. The three-product form with its pre-adders had
made the transforms larger, and in a row stage the kept hierarchy of
synthesis did not fold the constants that reached ``dsc_cmul`` through its
ports, so every row product was built as a general multiplier. The results
are bit for bit the same in every form. Per slice:

.. list-table::
   :header-rows: 1

   * - unit
     - three products (um2)
     - four products (um2)
     - saved (um2)
     - saved at full size (mm2)
     - worst slack, four products (ps)
   * - ``dsc_fft``
     - 14,268
     - 11,587
     - 2,681
     - 0.17
     - 1006.4
   * - ``dsc_ifft``
     - 16,099
     - 13,062
     - 3,037
     - 0.19
     - 951.1
   * - ``dsc_fft_row_stage``
     - 18,347
     - 9,201
     - 9,146
     - part of the rows above
     - 1191.6

Before the multiplies moved into ``dsc_cmul``, with the four products written
out in each transform, the same slices took 11,793, 13,151 and 11,033 um2.

The skew correction has 5 taps of 9 bits on every sample (earlier 7 taps of
12 bits, chosen in the width study's Skew filter section). Its 8-sample slice
went from 6,442 to 3,653 um2, 0.52 to 0.29 mm² at full size, and the worst
path from 810.3 to 881.5 ps of slack.

The worst path of ``dsc_fe_dc`` (219 ps) is the enable ``dc_en`` gated onto
160 samples through one NAND2 with a 1.8 ns slew, which buffering in
placement removes.

Adaptation windows
~~~~~~~~~~~~~~~~~~

The row of ``dsc_adapt`` is the reduced size with the module's default
``PH_DELAY`` of 12, and its parts are counted in the rows above. The delay
line of its input windows is in none of them. A word of the line holds, for
each of the G chosen positions, 15 complex samples of each polarization at
the window width ``DSC_WIN_W`` of 6 bits per part, which is 360·G bits, and
the line is ``PH_DELAY`` + 12 words deep. Until the windows were narrowed
(``adapt.rst``, Window samples) they held the CD width of 10 bits, 600·G
bits per word.

.. list-table::
   :header-rows: 1

   * - Build
     - G
     - ``PH_DELAY``
     - Depth (words)
     - Window flip-flops, 10 bits
     - Window flip-flops, 6 bits
   * - full size in ``dsc_top``
     - 4
     - 37
     - 49
     - 117,600
     - 70,560
   * - reduced size in ``dsc_top``
     - 2
     - 49
     - 61
     - 73,200
     - 43,920
   * - reduced size, ``dsc_adapt`` row above
     - 2
     - 12
     - 24
     - 28,800
     - 17,280

Yosys confirms the figures of both ``dsc_top`` builds. Read at P = 160 and
``PH_DELAY`` = 37 by ``syn/flops.tcl`` (``DSC_UNIT=dsc_adapt
DSC_PARAMS="P=160 PH_DELAY=37" yosys -c syn/flops.tcl``), the unit holds
109,303 memory bits and 26,166 bits of other flip-flops after ``proc``.
``memory_collect`` after the script shows the window line as the largest
memory, 49 words of 1,440 bits, and 18,432 of the memory bits are the
quarter-wave sine tables of the eight error units, which are logic. The
unit therefore holds 117,037 flip-flops before optimization, 60 % of them in
the window line, against 168,701 and 70 % with the 10-bit windows. At P = 16
and ``PH_DELAY`` = 49 the same count gives 69,592 memory bits (9,216 of
them in four sine tables) and 15,993 other bits, and the window line is a
memory of 61 words of 720 bits, 43,920 of 76,369 flip-flops.

The depth is the least that the loop delay allows. The update of
tick ``n`` uses the CD word of tick ``n − PH_DELAY − 15`` and forms its
products three ticks before the bank, so the window of that word is held
``PH_DELAY`` + 12 ticks. Holding it for fewer ticks with the same loop delay
needs one more stage after the products for every tick saved, and such a
stage holds the 60 gradients (3,240 bits at full size) or a step of the bank
(2,880 bits), more than the 1,440 bits of window it saves. Holding the bank
k ticks ahead and delaying the tap bus by k ticks instead costs 1,440 bits
of tap bus per tick, as much as it saves. A two-port RAM of 49 words of
1,440 bits behind a wrapper would replace the flip-flops, but the design has
no RAM and the flow maps none.

The window line at full size is estimated at 0.048 mm². An enabled
register line of the same form, four words of 1,440 bits shifted on the
tick, synthesized alone with the same config and flow, takes 3,892 µm², or
0.676 µm² per bit: the ``DFFHQx4`` flip-flop of 0.3645 µm², three NAND2
gates of its enable and a share of the buffers of the tick. The 70,560 bits
of the line at that figure take 47,700 µm². The 117,600 bits of the 10-bit
windows took 0.079 mm² by the same estimate. The other registers of the
unit's own level (the tap bank, the snapshot, the tap bus and the EQ line of
``PH_DELAY`` words) hold about 17,000 bits at full size and are not in the
total either.

Rounding constant of the gradient sums
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The worst path of ``dsc_adapt`` (197.4 ps) ran from the step of the word in
the sideband through the decode of the rounding constant and one unbuffered
gate into the final sums of all 60 gradients. The constant is now decoded
one stage earlier and registered once per filter, four copies of 25 bits
under a keep attribute, so each copy drives the sums of 15 gradients from a
register. The words of the unit are unchanged. Before this change and
before the start taps the ``dsc_adapt`` row was 79,976 µm² (698,559 cells)
with 197.4 ps of slack.

The row holds the unit with the 6-bit windows, with 169.1 ps of slack, the
least of every row. Its worst path starts at an error register of one
error unit and runs through the pre-added error ``er + ei`` of the gradient
products, which synthesis shares between the gradients of that output, so
one unbuffered gate drives 180 loads with a slew of 1.3 ns before the first
product. Buffering in placement removes that slew. The unit was not
synthesized with the 10-bit windows after the start taps, so the change of
its own area is not measured here.

Rows run again after the matched filter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The matched filter in the coefficients, the leak, the 13-group phase search
and the split of the register file and the transform stages changed the rows
below, and each was run again on its own with ``make synth-<unit>``. The
other rows keep the figures of the table above.

.. list-table::
   :header-rows: 1

   * - unit
     - worst slack (ps), before / after
     - area (µm²), before / after
     - change
   * - ``dsc_cd_coef``
     - 978.9 / 972.2
     - 8,301 / 8,583
     - magnitude stage in the 12 edge lanes, no logic in the 10 outer lanes
   * - ``dsc_adapt``
     - 169.1 / 169.1
     - 58,569 / 62,375
     - tap leak in the update (reduced size; the bank does not scale with P)
   * - ``dsc_cpr_bps``
     - 362.6 / 447.7
     - 53,536 / 55,864
     - 13-group window, coarse and fine sums in one module
   * - ``dsc_cpr_slip``
     - 406.3 / 411.8
     - 541 / 545
     - one function for the slope test
   * - ``dsc_ctrl``
     - 1,099.2 / 1,096.6
     - 3,005 / 3,039
     - split into the APB slave, ``dsc_ctrl_cfg`` and ``dsc_ctrl_commit``
   * - ``dsc_fft``
     - 1,006.4 / 990.2
     - 11,587 / 11,476
     - one stage module for every stage
   * - ``dsc_ifft``
     - 951.1 / 946.9
     - 13,062 / 12,992
     - the same
   * - ``dsc_fft_row_stage``
     - 1,191.6 / 1,214.3
     - 9,201 / 9,184
     - the same

The "before" figures of ``dsc_ctrl``, ``dsc_fft``, ``dsc_ifft`` and
``dsc_fft_row_stage`` come from runs of the tree just before their split,
which differ slightly from the table above. Scaled by their copies, the
changes add about 0.047 mm² (phase search), 0.004 mm² (adaptation) and
0.002 mm² (coefficients) and remove about 0.012 mm² (transforms), so the
whole is about 5.60 mm², or 5.65 mm² with the window line. ``dsc_tone`` with
the centroid on the forward rows and the pipelined lane sums has not been
run again, and no whole ``make synth`` has run on this tree.

Area
----

The 160 MIMO filters take 1.39 of the 5.56 mm² measured, and the two-stage
phase search takes 1.07 mm² (20 slices of 8 symbols, 53,536 µm² each), about
nine times the Viterbi-Viterbi estimators. With 12-bit taps
they took 1.58 mm², 80% of it in their 30 complex multiplies each (263 µm² per
``dsc_cmul`` of 10 by 12 bits), and the filters now use the upper 10 bits. The
inverse and forward transforms follow (0.84 and 0.74 mm², scaled from a
64-point slice), then the skew correction (0.29 mm²), the H_CD multiply
(0.25 mm²), the demapper (0.14 mm²), the IQ correction and the rotations of
frequency and carrier recovery (0.12 mm² each) and the Viterbi-Viterbi
estimators (0.12 mm²).

The multipliers hold most of the area, and the adder mapping decides their
size. The complex multiplies of the MIMO filters, the tap gradients, the
H_CD multiply, the twiddles of both transforms, the tone matrices, the
rotations of frequency and carrier recovery and the rotation to the coarse
winner of the phase search use ``dsc_cmul``. Its three-product form takes
operands pre-added by the caller, and its four-product form, used for the
twiddles of the transforms, takes the plain operands or a constant
coefficient given as a parameter. Either form, where asked, rounds and limits
the result. The pre-added sample and tap words of the
MIMO equalizer are formed once and shared by every filter that reads them.

These structures are out of proportion to what they do:

- The H_CD multiply takes 12-bit coefficients, and the width study measures
  10 bits at 0.0005 dB. Its three products per lane scale with that width
  across 512 lanes.
- The IQ correction and the gain use 16-bit coefficients where the width
  study measures 12 bits at below 0.0001 dB, over 2 × 160 samples each.
- The skew correction is a general 5-tap filter with table coefficients on
  every sample of all four lanes (3,200 multipliers of 11 by 9 bits at full
  size), still the largest multiplier count of the front end.
- The two-stage phase search computes 16 coarse and 8 fine trial distances
  per symbol for both polarizations in every word, 1.07 mm² at full size,
  while 16QAM is only one of the two formats.
