MIMO equalizer
==============

``dsc_mimo`` is the 2x2 equalizer of the CD-compensated signal. Four complex
15-tap FIRs at T/2 spacing (XX, XY, YX, YY) filter the two polarizations and
decimate by two, so every word of P samples per polarization yields P/2
symbols per polarization, all computed in every word. The taps come from
``dsc_adapt`` (Equalizer adaptation) and are never written by the MIMO itself.

Filter
------

Let ``x[n]`` and ``y[n]`` be the complex CD output samples of the X and Y
polarization, numbered continuously across valid words, so sample ``i`` of CD
word ``w`` is ``n = P·w + i``. Output position ``k`` (0 to P/2−1) of EQ word
``w`` is, with ``n0 = P·w + 2·k``:

.. code-block:: text

   out_x[k] = sum_{j=0}^{14} hxx[j]·x[n0−j] + hxy[j]·y[n0−j]
   out_y[k] = sum_{j=0}^{14} hyx[j]·x[n0−j] + hyy[j]·y[n0−j]

Position 0 reaches back 14 samples into the previous word, so the MIMO keeps
the last 14 samples of each polarization from the last valid CD word. After a
reset these history samples are zero until valid words have replaced them.
The centre tap is ``j`` = 7, so with a centre-spike setting output ``k`` is
input sample ``2·k − 7`` of the word.

Fixed point
-----------

=========================================  ================================================
Quantity                                   Format, real and imaginary part
=========================================  ================================================
input sample                               ``DSC_CD_W`` = 10 bits, two's complement
tap on ``s_tap``                           ``DSC_TAP_W`` = 12 bits, two's complement,
                                           1.0 = 2^10
tap as multiplied                          ``DSC_MIMO_TAP_W`` = 10 bits, 1.0 = 2^8
real product                               21 bits, exact
sum of one output component                25 bits, exact
output symbol                              ``DSC_EQ_W`` = 10 bits, two's complement
=========================================  ================================================

The filters take the upper ten bits of each tap on ``s_tap``, so the tap they
multiply is ``h = t >> 2`` for a bus tap ``t``, and the bus keeps twelve bits
for the monitor. With ``acc`` the exact integer value of the real or the
imaginary part of the sum above, the output component is

.. code-block:: text

   out = clamp((acc + 128) >> 8, −512, 511)

where ``>>`` is an arithmetic shift (floor). A tap of 1.0 therefore passes a
sample at unity gain.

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
tick, one at the input and one replicated per group of eight output positions
to limit fan-out. The products of the CD word taken on tick ``t`` use the taps
that were on ``s_tap`` on tick ``t − 1``. The tap stages are not reset, so the
CD word taken on the first tick after a reset (``t`` = 0) is filtered with
unknown taps. In the chain that word is never valid, because the CD
compensation takes many words to fill.

Timing
------

The pipeline has six stages: the input window and history, the products,
three levels of four-operand sums (60 to 15, 15 to 4, 4 to 1) and the rounded,
saturated output. The EQ word computed from the CD word taken on tick ``t`` is
on ``m_eq_*`` on tick ``t + 6``, the value that the next unit takes at that
tick. ``m_eq_valid``, ``m_eq_first`` and ``m_eq_epoch`` are those of the CD
word, delayed by the same six ticks, and the word numbering of the CD bus is
kept. A CD word that is not valid leaves the history unchanged and yields an
EQ word that is not valid. The MIMO has no configuration fields, so it passes
epochs on without tracking them.

Ports
-----

================  ===  ==========================================  ==============================
Port              Dir  Width                                       Description
================  ===  ==========================================  ==============================
``clk``           in   1
``rst``           in   1                                           clears the valid bits and the
                                                                   history
``tick``          in   1                                           word-time enable
``s_cd_valid``    in   1                                           CD bus
``s_cd_first``    in   1
``s_cd_epoch``    in   2
``s_cd_x``        in   2·P·``DSC_CD_W``
``s_cd_y``        in   2·P·``DSC_CD_W``
``s_tap``         in   2·``DSC_NUM_TAPS``·``DSC_TAP_W``            ``m_tap`` of ``dsc_adapt``
``m_eq_valid``    out  1                                           EQ bus
``m_eq_first``    out  1
``m_eq_epoch``    out  2
``m_eq_x``        out  P·``DSC_EQ_W``                              element ``k`` is position ``k``
``m_eq_y``        out  P·``DSC_EQ_W``
================  ===  ==========================================  ==============================

``dsc_mimo`` has the parameter ``P`` and contains 2·(P/2) instances of
``dsc_mimo_fir``, each of which computes one output position of one
polarization from its two 15-sample windows and 30 taps. Its bound checker
(``dsc_mimo_chk``) binds the shared pipeline checker ``dsc_pipe_chk``, which
asserts that the sideband follows the input six ticks later, that no output
changes in a cycle without a tick, and that reset clears ``m_eq_valid``.
