Carrier recovery
================

``dsc_cpr`` removes the residual carrier phase that the NCO leaves. Symbol
positions are taken in groups of four, and every group gets one phase
estimate from a sliding window of seven groups centred on it, so the window
reaches three groups into the neighbouring words on each side. The estimates
of a word are unwrapped in parallel by a prefix sum of quarter-turn jumps, and
the quadrant is carried from word to word. Each symbol is rotated by the
estimate of its group, and the total phase removed (NCO plus carrier estimate)
is returned to the adaptation unit. A slip detector compares the unwrapped
phase with a slow track of itself.

Both polarizations are processed alike and independently. The notation is
that of ``foe.rst``. Every register changes only on a tick.

Group size and window
---------------------

The group size is four symbols and the window is seven groups (28 symbols).
Four divides P/2 at both sizes, leaves two groups per word at the reduced size
so that the parallel unwrapping is exercised there, and keeps the phase walk
inside a group negligible for 100 kHz lasers. One estimate per four symbols
cuts the angle computations to a quarter of one per symbol. A window of 28
symbols is near the best Viterbi-Viterbi averaging length for the reference
linewidth at the 16QAM threshold SNR.

With NG = P/8 groups per word, group ``m`` of word ``w`` has the continuous
index ``n = NG·w + m``, counted over the words the unit takes. The window of
group ``n`` is groups ``n−3`` to ``n+3``. It reaches ``D = ceil(3/NG)`` words
ahead (1 at full size, 2 at the reduced size), so the estimate of a word is
formed when the word ``D`` words later arrives.

Viterbi-Viterbi estimate
------------------------

For every symbol ``z = zr + j·zi`` of the FOE output:

.. code-block:: text

   sr = clamp((zr² − zi² + 64) >> 7, −2047, 2047)
   si = clamp((2·zr·zi + 64) >> 7, −2047, 2047)
   ur = (sr² − si² + 128) >> 8                     −16368 .. 16368
   ui = (2·sr·si + 128) >> 8                       −32736 .. 32736

The group sum ``G[n]`` is the exact sum of ``u`` over the four symbols of the
group. ``G`` of a word that is not valid is zero, and so is ``G`` of every
word before the first valid word after reset. The window sum is negated,
because the fourth power of a QPSK point lies at half a turn:

.. code-block:: text

   S[n] = −(G[n−3] + G[n−2] + ... + G[n+3])         21 bits

``S`` is brought to 12 bits as in ``foe.rst`` (``e = max(0, h − 10)``, ``x =
Sr >> e``, ``y = Si >> e``) and its angle is found by the CORDIC of
``foe.rst`` with ``Z`` = 14 and 10 iterations, rounded to
``g = ((z + 8) >> 4) mod 1024``. The estimate is

.. code-block:: text

   θ[n] = g − 1024 if g ≥ 512, else g               −512 .. 511

in units of 1/4096 turn, which is a quarter of the angle of ``S``.

Estimator slot
~~~~~~~~~~~~~~

The estimate enters the unwrapping through a slot that takes one ``θ`` per
group and word, in −512 to 511, at a fixed stage of the pipeline
(``dsc_cpr_vv`` fills it). Blind phase search for 16QAM will fill the same
slot, selected by ``DEMAP_CTRL.FORMAT``, with the same range and timing. Until
it is built the Viterbi-Viterbi estimate is used in both formats.

Unwrapping
----------

The jump between neighbouring estimates is

.. code-block:: text

   Δ    = θ[n] − θ[n−1]
   j[n] = −1 if Δ ≥ 512,  +1 if Δ < −512,  0 otherwise

where ``θ[n−1]`` of group 0 is the last estimate of the previous valid word.
For the first valid word after reset ``j`` of group 0 is 0. The quadrant count
``Qc`` (4 bits) is reset to 0 and advances once per valid word. Within a word
the jumps are added by a prefix sum:

.. code-block:: text

   Q[m]  = (Qc + j[0] + ... + j[m]) mod 16
   Qc   <- Q[NG−1]
   Φ[m]  = (θ[m] + 1024·Q[m]) mod 16384            1/4096 turn, 4 turns

The sum is built as a tree of log2 depth over the groups of the word. Only
``Qc`` is carried from word to word, so no serial chain runs across the
positions.

Rotation and total phase
------------------------

Group ``m`` is rotated by ``r[m] = ((Φ[m] + 2) >> 2) mod 1024`` with the table
and the rotation of ``foe.rst``. With ``a[k]`` rebuilt from ``m_foe_nco`` and
``m_foe_freq`` of the word as in ``foe.rst``, the total phase of position
``k`` in group ``m = k >> 2`` is

.. code-block:: text

   phi[k] = 4·((a[k] + r[m]) mod 1024)             4096 per turn

which is exactly the phase removed from the EQ output, so the decided symbol
is ``out·exp(−j·2π·phi/4096)`` up to the rounding of the two rotations.

Slip detection
--------------

The slow track ``T`` is 22 bits modulo 2^22 (``Φ`` with 8 fraction bits) and
is updated once per valid word from the last group of the word, with ``K`` =
``CPR_CTRL.TRACK_SHIFT``:

.. code-block:: text

   e  = signed22((256·Φ[NG−1] − T) mod 2^22)
   T <- (T + (e >> K)) mod 2^22

The track lags a residual frequency offset by 2^K times the phase step per
word, so ``K`` must keep that lag well below an eighth of a turn (at
full size a residual of 1 MHz moves ``Φ`` by about 10 per word).

A group is outside the track when ``d = signed14((Φ[m] − (T >> 8)) mod
16384)`` is above 512 or below −512, using ``T`` before the word's update. A
word is outside when any of its groups is. The first valid word after reset
sets ``T = 256·Φ[NG−1]`` and is not outside. A slip is declared on a valid
word that is outside when the previous valid word was not. Each slip
increments the polarization's count in ``CPR_SLIP_COUNT``. A word with a slip
in either polarization raises ``CPR_SLIP`` (event bit 3) for one clock cycle,
in the cycle after the tick at which the word reaches the track, three ticks
before the word reaches ``m_cpr_*``. The count changes at the same tick.

Fields
------

``CPR_CTRL`` is loaded when the unit takes a word with ``valid`` and ``first``
whose epoch differs from its own, and continuously in reset. The loaded
``K`` travels with the word and is used when the word reaches the track.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x1D0
     - ``CPR_CTRL``
     - RW sh
     - 0x3
     - [3:0] ``TRACK_SHIFT``, the slow track moves by 2^−K of its error per
       word
   * - 0x270
     - ``CPR_SLIP_COUNT``
     - RO dp
     - 0
     - [15:0] X slips, [31:16] Y slips, since reset, wrapping
   * - 0x274
     - ``CPR_PHASE``
     - RO dp
     - 0
     - [13:0] ``Φ`` of the last group of the X polarization in the last
       valid word, [29:16] the same for Y

Timing
------

The word taken at tick ``t`` is on ``m_cpr_*`` and ``m_ph_*`` at tick
``t + D + 26``, so the latency is 27 words at full size and 28 at the reduced
size. The stages are: input, squares, clamp, squares, fourth power, group
sums (the newest word of the group-sum line), the window sum in two stages,
the leading-bit search, the shift, the CORDIC fold, five CORDIC stages of two
iterations, the rounding to ``θ``, the jumps, three prefix stages of two levels
each, the quadrant and ``Φ`` with the products ``k·F``, the angles ``a[k]``
with the track check and the table, the rotation products, the rotation sums,
and the clamp with the total phase.

The phase word of EQ word ``w`` is therefore on the phase bus
``7 + D + 26`` ticks after the EQ word was on the EQ bus: ``PH_DELAY`` of
``dsc_adapt`` is 34 at full size and 35 at the reduced size.

Ports
-----

.. code-block:: verilog

   module dsc_cpr #(parameter P = 160) (
     input                       clk,
     input                       rst,
     input                       tick,
     input                       s_foe_valid,
     input                       s_foe_first,
     input  [1:0]                s_foe_epoch,
     input  [P*`DSC_EQ_W-1:0]    s_foe_x,
     input  [P*`DSC_EQ_W-1:0]    s_foe_y,
     input  [19:0]               s_foe_nco,
     input  [19:0]               s_foe_freq,
     input  [31:0]               cfg_cpr_ctrl,
     output                      m_cpr_valid,
     output                      m_cpr_first,
     output [1:0]                m_cpr_epoch,
     output [P*`DSC_EQ_W-1:0]    m_cpr_x,
     output [P*`DSC_EQ_W-1:0]    m_cpr_y,
     output                      m_ph_valid,
     output [P/2*`DSC_PH_W-1:0]  m_ph_x,
     output [P/2*`DSC_PH_W-1:0]  m_ph_y,
     output [32*2-1:0]           stat_cpr,
     output                      evt_cpr_slip
   );

.. list-table::
   :header-rows: 1

   * - Port
     - Description
   * - ``s_foe_*``
     - output of ``dsc_foe``
   * - ``cfg_cpr_ctrl``
     - committed word 0x1D0
   * - ``m_cpr_*``
     - carrier-corrected symbols at ``DSC_EQ_W`` bits, EQ bus layout
   * - ``m_ph_*``
     - phase bus to ``dsc_adapt`` (``s_ph_*``), ``m_ph_valid`` equal to
       ``m_cpr_valid``
   * - ``stat_cpr``
     - status words 0x270 and 0x274 in address order
   * - ``evt_cpr_slip``
     - one-cycle pulse for event bit 3

Submodules: ``dsc_cpr_vv`` forms the group sums, windows and estimates,
``dsc_cpr_unwrap`` the jumps, prefix sums and quadrant, ``dsc_cpr_slip`` the
track and the slip count, and ``dsc_cpr_atan`` is the CORDIC.

Assertions
----------

``rtl/sva/dsc_cpr_chk.sv`` checks that outputs change only on ticks, that the
sideband follows the input ``D + 26`` ticks later, that ``evt_cpr_slip`` is a
single pulse after a tick that increments a slip count, and that reset clears
``m_cpr_valid``.
