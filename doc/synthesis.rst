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
by Yosys as ROMs and mapped to logic. The flow refuses any memory over
``SYNTH_MEMORY_MAX_BITS``, which is meant for RAM, so the limit is raised to
65,536 bits in the config. The design contains no RAM.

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

Measured by ``make synth``. The slack is the worst setup slack at the slow
corner, including the 500 ps input and output delays. The full-size column
multiplies the slice's area by its copies. A unit that is not in the table
has not completed a run, and ``make synth`` fails until every unit of
``syn/units.tsv`` has.

RESULTS_TABLE

Area
----

The multipliers hold most of the area, and the adder mapping decides their
size. Every complex multiply of the MIMO filters, the tap gradients and the
H_CD multiply uses ``dsc_cmul``, which takes three real products from
operands pre-added by the caller. The pre-added sample and tap words of the
MIMO equalizer are formed once and shared by every filter that reads them.

These structures are out of proportion to what they do:

- ``dsc_tick`` registers the 5,120-bit ADC word three times on its way to the
  front end (root, middle and unit stages), 15,369 flip-flops that are 65% of
  its area. Only the tick and reset need the extra stages for fan-out, and
  the ADC word could be registered once and aligned by the front end.
- The H_CD multiply takes 12-bit coefficients, and the width study measures
  10 bits at 0.0005 dB. Its three products per lane scale with that width
  across 512 lanes.
- The IQ correction and the gain use 16-bit coefficients where the width
  study measures 12 bits at below 0.0001 dB, over 2 × 160 samples each.
- The skew correction is a general 7-tap filter with table coefficients on
  every sample of all four lanes (4,480 multipliers at full size), the
  largest multiplier count of the front end.
