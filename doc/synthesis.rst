Synthesis and timing
====================

``make synth`` synthesizes the full size (P = 160, N = 2048) unit by unit with
the synthesis step of the OpenROAD flow on ASAP7 and times each netlist with
OpenSTA at the slow corner. ``make synth-<unit>`` runs one row. One config
(``syn/config.mk``) and one SDC (``syn/constraint.sdc``) serve every unit, and
``syn/units.tsv`` lists the units with their top module, file list,
parameters, scope and copies. The target fails if a unit has no complete run
or a negative slack, and it prints one table of every unit.

Flow
----

Each unit is built under ``build/synth/<unit>`` by the flow's ``synth``
target with the slang front end and ``-noabc``. The flow's hierarchical mode
is on, so modules above the platform's keep size (1,000 NAND2 equivalents)
keep their own netlist. Cells are mapped for area to the RVT libraries of the
slow corner, because area is the figure of merit of the block. Adders are
mapped to the platform's full-adder cells, which halves the area of a
``dsc_cmul`` against simple gates. At most two flow runs are started at once
(``SYNTH_JOBS``), each limited to 9 GB of virtual memory
(``SYNTH_MEMORY_KB``), so a unit that outgrows the machine fails instead of
swapping it.

The constant tables (skew taps, twiddles, sines) are collected as ROMs and
mapped to logic, and the register delay lines as memories mapped to
flip-flops. The flow refuses a memory over ``SYNTH_MEMORY_MAX_BITS``, which is
meant for RAM, so the config raises the limit to 131,072 bits. The design
contains no RAM.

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
     - WC (slow) for setup
   * - reset ports (``rst``, ``srst``)
     - false paths before placement

The reset ports drive every control register of a unit through one unbuffered
net before placement, so ``syn/sta.tcl`` leaves their paths out after
synthesis. The SDC itself times them, and layout times them once the net is
buffered.

Scope
-----

A unit is synthesized whole at full size wherever a path's depth or fan-out
grows with P or N: the tick tree, the register file, the front-end statistics
and DC sums, the framer and deframer, the frequency estimator and the carrier
unwrap and slip chains. The other units repeat one structure per sample,
symbol or lane and are synthesized as that slice, whose area the table
multiplies by its copies. A slice has the paths of every copy, but a broadcast
register (the MIMO taps, the skew taps, the NCO phase) drives only the loads
of its slice, so its buffering is timed only after layout. The transforms are
sliced at N = 64 and scaled by lanes, which leaves out the extra radix stage of
the longer row. The whole forward transform at N = 2048 and the whole front end
at P = 160 each went past 11 GB and were stopped, so the slices were chosen to
fit a few minutes each.

Results
-------

The slack is the worst setup slack at the slow corner, including the 500 ps
input and output delays. Every row has no failing endpoint. The full-size
column multiplies the slice's area by its copies, and the rows of
``dsc_fft_row_stage`` and ``dsc_adapt`` count no copies because their parts
are in other rows.

.. list-table:: ``make synth``, 2.5 ns, slow corner
   :header-rows: 1
   :widths: 22 34 12 12 8 12

   * - Unit
     - Scope
     - Slack (ps)
     - Area (µm²)
     - Copies
     - Full size (µm²)
   * - ``dsc_tick``
     - full
     - 1,478.6
     - 7,288
     - 1
     - 7,288
   * - ``dsc_ctrl``
     - full
     - 1,020.6
     - 3,043
     - 1
     - 3,043
   * - ``dsc_fe_dc``
     - full
     - 218.7
     - 2,788
     - 4
     - 11,152
   * - ``dsc_fe_stat``
     - full
     - 823.0
     - 5,108
     - 2
     - 10,216
   * - ``dsc_fe_window``
     - full
     - 1,503.2
     - 1,396
     - 1
     - 1,396
   * - ``dsc_fe_skew``
     - 8 of 160 samples of one lane
     - 878.3
     - 3,642
     - 80
     - 291,360
   * - ``dsc_fe_iq``
     - 8 of 160 samples of one polarization
     - 863.2
     - 2,692
     - 40
     - 107,680
   * - ``dsc_fe_gain``
     - 8 of 160 samples of one polarization
     - 974.5
     - 1,804
     - 40
     - 72,160
   * - ``dsc_fe_agc``
     - full
     - 988.3
     - 2,761
     - 2
     - 5,522
   * - ``dsc_cd_framer``
     - full
     - 1,568.5
     - 15,580
     - 2
     - 31,160
   * - ``dsc_cd_deframer``
     - full
     - 1,669.4
     - 19,959
     - 2
     - 39,918
   * - ``dsc_fft``
     - 64-point transform, 8 of 256 lanes
     - 990.6
     - 11,429
     - 64
     - 731,456
   * - ``dsc_ifft``
     - 64-point transform, 8 of 256 lanes
     - 948.3
     - 12,940
     - 64
     - 828,160
   * - ``dsc_fft_row_stage``
     - one radix-4 stage of 32 lanes
     - 1,214.3
     - 9,184
     - 0
     - ---
   * - ``dsc_cd_coef``
     - reduced size (N = 256)
     - 1,017.8
     - 6,999
     - 8
     - 55,992
   * - ``dsc_cd_hmul``
     - 8 of 256 lanes
     - 551.9
     - 3,399
     - 64
     - 217,536
   * - ``dsc_mimo_fir``
     - one output of one of 80 positions
     - 903.9
     - 8,709
     - 160
     - 1,393,440
   * - ``dsc_adapt_grad``
     - one of 60 tap gradients
     - 821.9
     - 978
     - 60
     - 58,680
   * - ``dsc_adapt_err``
     - full
     - 977.0
     - 1,587
     - 8
     - 12,696
   * - ``dsc_adapt_sing``
     - full
     - 1,276.6
     - 1,856
     - 1
     - 1,856
   * - ``dsc_adapt_sincos``
     - full
     - 824.4
     - 49
     - 1
     - 49
   * - ``dsc_adapt``
     - reduced size, parts in the rows above
     - 895.2
     - 67,268
     - 0
     - ---
   * - ``dsc_foe_est``
     - full
     - 921.3
     - 16,915
     - 1
     - 16,915
   * - ``dsc_foe_angle``
     - full
     - 1,057.2
     - 2,916
     - 2
     - 5,832
   * - ``dsc_foe_rotate``
     - one of 320 rotations (frequency and carrier recovery)
     - 1,308.6
     - 368
     - 320
     - 117,760
   * - ``dsc_foe_sin``
     - one of 240 sines and cosines
     - 751.1
     - 82
     - 240
     - 19,680
   * - ``dsc_cpr_vv``
     - full
     - 803.1
     - 58,408
     - 2
     - 116,816
   * - ``dsc_cpr_unwrap``
     - full
     - 1,505.1
     - 1,078
     - 2
     - 2,156
   * - ``dsc_cpr_slip``
     - full
     - 503.2
     - 527
     - 2
     - 1,054
   * - ``dsc_cpr_gain``
     - full
     - 369.1
     - 13,614
     - 2
     - 27,228
   * - ``dsc_cpr_bps``
     - 8 of 80 symbols of one polarization
     - 397.0
     - 52,598
     - 20
     - 1,051,960
   * - ``dsc_demap_sym``
     - one of 160 symbols
     - 985.8
     - 854
     - 160
     - 136,640
   * - ``dsc_tone``
     - full
     - 516.5
     - 71,659
     - 1
     - 71,659
   * - ``dsc_timing``
     - full
     - 605.7
     - 3,624
     - 1
     - 3,624
   * - ``dsc_cd_est``
     - full
     - 710.1
     - 4,267
     - 1
     - 4,267
   * - ``dsc_ctrl_seq``
     - full
     - 720.2
     - 453
     - 1
     - 453
   * - ``dsc_monitor``
     - full
     - 684.5
     - 13,942
     - 1
     - 13,942

The rows add up to about 5.47 mm² at full size. The input window line of
``dsc_adapt`` is in none of them, and with its estimate of 0.048 mm² (below)
the total is about 5.52 mm². No whole run of ``make synth`` has been made on
the present RTL. The rows of ``dsc_ctrl``, ``dsc_adapt``, ``dsc_fe_stat``,
``dsc_fe_skew``, ``dsc_fe_iq``, ``dsc_fe_gain``, ``dsc_fft``, ``dsc_ifft``,
``dsc_fft_row_stage``, ``dsc_cd_coef``, ``dsc_cd_hmul``, ``dsc_adapt_grad``,
``dsc_cpr_slip``, ``dsc_cpr_bps`` and ``dsc_tone`` come from ``make
synth-<unit>`` runs on their present RTL. The run of ``dsc_adapt`` took 19
minutes and 2.9 GB at ``SYNTH_MEMORY_KB=14000000``, 9 minutes of it in
Yosys's resource sharing (``share``). The row of
``dsc_adapt_err`` comes from a run on RTL that differs only in the error
unit's phase input, which now takes the 8-bit phase bus without rounding it
itself. Every other row comes from one whole run of ``make synth``, and its
RTL has not changed since.

Worst paths
-----------

The least slack is that of ``dsc_fe_dc`` (218.7 ps). Its worst path is the
enable ``dc_en`` gated onto 160 samples through one NAND2 with a 1.8 ns slew,
which placement buffers. In ``dsc_adapt`` (895.2 ps) the worst path starts at
an error register that drives 243 loads in the gradients of its output,
unbuffered and with a 0.5 ns slew, before the first product. Broadcast
fan-out is timed per slice only.

Three structures were changed in the RTL to meet the clock. Every symbol of
the phase search slices with its own copy of the 16QAM level, kept apart by a
keep attribute, where one register had fed 1,025 loads. The coefficient
generator registers its set select, row offset and square in a stage of their
own before the multiply. The rounding constant of the gradient sums is
decoded one stage early and registered once per filter.

Adaptation window line
----------------------

The delay line of the adaptation's input windows holds, for each of the G
chosen positions, 15 complex samples of each polarization at 6 bits per part
(360·G bits a word) for ``PH_DELAY`` + 12 words, because the update of tick n
uses the CD word of tick n − ``PH_DELAY`` − 15 and forms its products three
ticks before the bank.

.. list-table::
   :header-rows: 1

   * - Build
     - G
     - ``PH_DELAY``
     - Depth (words)
     - Window flip-flops
   * - full size in ``dsc_top``
     - 4
     - 37
     - 49
     - 70,560
   * - reduced size in ``dsc_top``
     - 2
     - 49
     - 61
     - 43,920
   * - ``dsc_adapt`` row above
     - 2
     - 12
     - 24
     - 17,280

``syn/flops.tcl`` confirms the counts of both ``dsc_top`` builds after
``proc`` (``DSC_UNIT=dsc_adapt DSC_PARAMS="P=160 PH_DELAY=37" yosys -c
syn/flops.tcl``): at full size the line is 60 % of the unit's 117,037
flip-flops. An enabled register line of four 1,440-bit words synthesized alone
with the same flow takes 0.676 µm² per bit, which puts the full-size line at
47,700 µm². A shorter line would need a stage after the products or a delayed
tap bus, each holding more bits than it saves, and the design has no RAM.

Area
----

The 160 MIMO filters take 1.39 mm² and the two-stage phase search 1.05 mm²
(20 slices of 8 symbols), about nine times the Viterbi-Viterbi estimators
(0.12 mm²). The inverse and forward transforms follow (0.83 and 0.73 mm²,
scaled from a 64-point slice), then the skew correction (0.29 mm²), the H_CD
multiply (0.22 mm²), the demapper (0.14 mm²), the rotations of frequency and
carrier recovery (0.12 mm²) and the IQ correction (0.11 mm²). The complex
multiplies use ``dsc_cmul`` throughout. The twiddles use its four-product
form, with row-stage constants passed as parameters so that synthesis folds
them, and the other users its three-product form with operands pre-added by
the caller.

These structures are larger than their function needs, and the width study
measures narrower forms (Width study, Trims):

- the IQ correction and the gain use 16-bit coefficients where 12 bits cost
  below 0.0001 dB;
- the skew correction is a general 5-tap filter on every sample of all four
  lanes, 3,200 multipliers of 11 by 9 bits at full size;
- the phase search computes 16 coarse and 8 fine distances per symbol in every
  word, although 16QAM is one of the two formats.
