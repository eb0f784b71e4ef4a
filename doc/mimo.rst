MIMO equalizer
==============

``dsc_mimo`` is the 2x2 equalizer of the CD-compensated signal. Four complex
15-tap FIRs at T/2 spacing (XX, XY, YX, YY) filter the two polarizations and
decimate by two, so every word of P samples per polarization yields P/2
symbols per polarization. All P/2 output positions of both polarizations are
computed in every word. The taps come from ``dsc_adapt`` (see ``adapt.rst``)
and are never written by the MIMO itself.

Filter
------

Let ``x[n]`` and ``y[n]`` be the complex CD output samples of the X and Y
polarization, numbered continuously across valid words, so sample ``i`` of CD word
``w`` is ``n = P·w + i``. Output position ``k`` (0 to P/2−1) of EQ word ``w``
is, with ``n0 = P·w + 2·k``:

.. code-block:: text

   out_x[k] = sum_{j=0}^{14} hxx[j]·x[n0−j] + hxy[j]·y[n0−j]
   out_y[k] = sum_{j=0}^{14} hyx[j]·x[n0−j] + hyy[j]·y[n0−j]

Position 0 reaches back 14 samples into the previous word, so the MIMO keeps
the last 14 samples of each polarization from the last valid CD word. After a
reset these history samples are zero until valid words have replaced them.
The center tap is ``j`` = 7, so with a center-spike setting output ``k`` is
input sample ``2·k − 7`` of the word.

Fixed point
-----------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - input sample, real and imaginary
     - ``DSC_CD_W`` = 10 bits, two's complement
   * - tap on ``s_tap``, real and imaginary
     - ``DSC_TAP_W`` = 12 bits, two's complement, 1.0 = 2^10
   * - tap as multiplied, real and imaginary
     - ``DSC_MIMO_TAP_W`` = 10 bits, two's complement, 1.0 = 2^8
   * - real product
     - 21 bits, exact
   * - sum of one output component
     - 25 bits, exact
   * - output symbol, real and imaginary
     - ``DSC_EQ_W`` = 10 bits, two's complement

The filters take the upper ten bits of each tap on ``s_tap``, so the tap
they multiply is ``h = t >> 2`` for a bus tap ``t``. Every product and sum is
exact. With ``acc`` the exact integer value of the real or the imaginary part
of the sum above, the output component is

.. code-block:: text

   out = clamp((acc + 128) >> 8, −512, 511)

where ``>>`` is an arithmetic shift (floor). A tap of 1.0 therefore passes a
sample at unity gain. The width study measured ten bits within 0.01 dB of
twelve in the closed loop, and the bus keeps twelve bits for the monitor.

Each complex product ``(a + j·b)·(c + j·d)`` of a sample and a tap is formed
from three real products, ``k1 = (a + b)·c``, ``k2 = a·(d − c)`` and
``k3 = b·(c + d)``, as ``k1 − k3 + j·(k1 + k2)``. The sample sum is formed
when the window is registered and the tap sums in the first broadcast stage.
The products are exact, so the result equals the direct form.

Tap bus
-------

``s_tap`` carries all 60 taps. Tap ``i = 15·f + j`` is tap ``j`` of filter
``f``, with ``f`` = 0 XX, 1 XY, 2 YX, 3 YY. Its real part is
``s_tap[2·i·12 +: 12]`` and its imaginary part ``s_tap[(2·i+1)·12 +: 12]``.

The taps reach the multipliers through two registers that advance on the
tick: one stage at the input and one stage replicated per group of eight
output positions to limit fan-out. The products of the CD word taken on tick
``t`` use the taps that were on ``s_tap`` on tick ``t − 1``. The tap stages
are not reset, so the CD word taken on the first tick after a reset
(``t`` = 0) is filtered with unknown taps. In the chain that word is never
valid, because the CD compensation takes many words to fill.

Timing
------

Every register advances only on a tick. The pipeline has six stages: the input
window and history, the products, three levels of four-operand sums (60 to 15,
15 to 4, 4 to 1) and the rounded, saturated output. The EQ word computed from
the CD word taken on tick ``t`` is on ``m_eq_*`` on tick ``t + 6``, meaning it
is the value the next unit takes at that tick. ``m_eq_valid``,
``m_eq_first`` and ``m_eq_epoch`` are those of the CD word, delayed by the
same six ticks, and the word numbering of the CD bus is kept.

A CD word that is not valid leaves the history unchanged and yields an EQ word
that is not valid. The MIMO has no configuration fields of its own, so it does
not track epochs beyond passing them on.

Ports
-----

.. code-block:: verilog

   module dsc_mimo #(parameter P = 160) (
     input                             clk,
     input                             rst,
     input                             tick,
     input                             s_cd_valid,
     input                             s_cd_first,
     input  [1:0]                      s_cd_epoch,
     input  [2*P*`DSC_CD_W-1:0]        s_cd_x,
     input  [2*P*`DSC_CD_W-1:0]        s_cd_y,
     input  [2*`DSC_NUM_TAPS*`DSC_TAP_W-1:0] s_tap,
     output                            m_eq_valid,
     output                            m_eq_first,
     output [1:0]                      m_eq_epoch,
     output [P*`DSC_EQ_W-1:0]          m_eq_x,
     output [P*`DSC_EQ_W-1:0]          m_eq_y
   );

.. list-table::
   :header-rows: 1

   * - Port
     - Description
   * - ``tick``
     - word-time enable of the unit
   * - ``rst``
     - synchronous reset of the valid bits and the history
   * - ``s_cd_*``
     - CD bus, P complex samples per polarization
   * - ``s_tap``
     - the 60 taps from ``dsc_adapt`` (``m_tap``)
   * - ``m_eq_*``
     - EQ bus, P/2 complex symbols per polarization, element ``k`` is
       output position ``k``

Submodule ``dsc_mimo_fir`` computes one output position of one polarization
from its two 15-sample windows and 30 taps. ``dsc_mimo`` contains 2·(P/2)
of them.

Assertions
----------

``rtl/sva/dsc_mimo_chk.sv`` binds the shared pipeline checker
``dsc_pipe_chk``, which checks that ``m_eq_valid``, ``m_eq_first`` and
``m_eq_epoch`` follow the input sideband six ticks later, that no output
changes in a cycle without a tick, and that reset clears ``m_eq_valid``.
