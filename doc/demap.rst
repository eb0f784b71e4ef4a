Demapper
========

``dsc_demap`` turns the carrier-corrected symbols into max-log Gray LLRs of 5
bits, four per symbol, and drives the LLR port of the block. Each component
is treated alone, because the Gray mapping of QPSK and 16QAM separates into
in-phase and quadrature bits. In QPSK the unit can instead decode
differentially, from the phase change between consecutive symbols. The LLRs
are scaled per polarization by ``DEMAP_SCALE`` and saturated to −15 to +15.
The scale in use is the firmware's, or the one that the acquisition sequencer
owns: 0 until carrier lock, so every LLR is 0, and then the monitor's
SNR-derived scale when ``SEQ_CTRL.SCALE_AUTO`` is set (``interface.rst``).

The notation is that of ``foe.rst``. Every datapath register changes only on
a tick.

Metrics
-------

Let ``r`` be one component (in-phase or quadrature) of a symbol, 10 bits, and
``d`` = ``DEMAP_LEVEL.D`` the inner 16QAM level in the same LSB. The metric
``D`` is the max-log LLR divided by a constant, positive when the bit is more
likely 0.

QPSK, without differential decoding:

.. code-block:: text

   D = r

16QAM, for the sign bit and the amplitude bit of the component:

.. code-block:: text

   Dsign = r                      if |r| ≤ 2·d
         = 2·r − 2·d              if r > 2·d
         = 2·r + 2·d              if r < −2·d
   Damp  = 2·d − |r|

These are the exact max-log expressions for the levels ±d and ±3d, divided by
``4·d/σ²``. With ``r`` in −511 to 511 and ``d`` in 0 to 511, ``Dsign`` lies in
−1022 to 1022 and ``Damp`` in −511 to 1022.

Differential decoding
~~~~~~~~~~~~~~~~~~~~~

With ``DEMAP_CTRL.DIFF`` set in QPSK, the bits of a symbol are those of the
quarter-turn step from the symbol before it. For symbol ``z`` and the symbol
before it ``p`` of the same polarization:

.. code-block:: text

   vr = zr·pr + zi·pi                               z·conj(p), exact
   vi = zi·pr − zr·pi
   wr = clamp((vr − vi + 128) >> 8, −2047, 2047)    ·(1 + j)
   wi = clamp((vr + vi + 128) >> 8, −2047, 2047)
   D  = wr for the in-phase bit, wi for the quadrature bit

The symbol before position 0 is position P/2−1 of the last valid word of the
same polarization, also across a change of format or of ``DIFF``, and it is
zero until a valid word has been taken after reset. ``DIFF`` has no effect in
16QAM.

Scaling
-------

With ``s`` = ``DEMAP_SCALE.X`` or ``DEMAP_SCALE.Y`` for the symbol's
polarization (12 bits unsigned, 1.0 = 1024):

.. code-block:: text

   LLR = clamp((D·s + 512) >> 10, −15, 15)

``D`` lies in −2048 to 2047 in every mode. An LLR of −16 never occurs.

Output word
-----------

LLR ``j`` of symbol ``i`` is placed in the LLR word as ``interface.rst``
specifies. In QPSK, LLR 0 comes from the in-phase ``D`` and LLR 1 from the
quadrature ``D``, and LLRs 2 and 3 are zero. In 16QAM, LLRs 0 and 1 are the
in-phase and quadrature ``Dsign`` and LLRs 2 and 3 the in-phase and
quadrature ``Damp``. ``m_llr_mode`` is ``DEMAP_CTRL.FORMAT`` of the fields
with which the word was demapped (0 QPSK, 1 16QAM), so bit 1 of the tag is
always 0.

The output registers are written only at a tick that brings a valid word to
the last stage, so ``m_llr_data`` and ``m_llr_mode`` hold between LLR words.
``m_llr_valid`` is a register on the free clock that is set in the cycle after
such a tick and cleared in every other cycle, so it is high for exactly one
cycle per word.

In reset the tag register is loaded in every cycle with ``FORMAT`` of the
committed ``DEMAP_CTRL``, like the fields. After the hardware reset it
therefore holds the reset value 0 (QPSK), and after the soft reset the
committed format, which is the format of the first LLR word after the reset.
The tag is known from the first reset cycle on and does not change at that
word. ``m_llr_data`` has no reset and holds until the first LLR word.

Fields
------

``DEMAP_CTRL``, ``DEMAP_SCALE`` and ``DEMAP_LEVEL`` are loaded when the unit
takes a word with ``valid`` and ``first`` whose epoch differs from its own, and
continuously in reset. They travel with the word through the pipeline.
``dsc_top`` returns the output sideband (``m_demap_valid``, ``m_demap_first``,
``m_demap_epoch``, registered with the data) to ``dsc_ctrl`` as the load of
the last unit. The sideband registers are cleared in reset.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x1E0
     - ``DEMAP_CTRL``
     - RW sh
     - 0
     - [0] ``FORMAT``, 0 QPSK, 1 16QAM; [1] ``DIFF``, differential decoding
       in QPSK
   * - 0x1E4
     - ``DEMAP_SCALE``
     - RW sh
     - 0x0040_0040
     - [11:0] ``X``, [27:16] ``Y``, LLR scale, 1.0 = 1024
   * - 0x1E8
     - ``DEMAP_LEVEL``
     - RW sh
     - 0
     - [8:0] ``D``, inner 16QAM level in symbol LSB, also the slicing level
       of the blind phase search (``cpr.rst``)

The unit receives the level in use of ``interface.rst``: a ``DEMAP_LEVEL``
of 0 gives 64 in QPSK and 57 in 16QAM, and any other value is used as
written.

The reset scale of 1/16 maps a QPSK component of 128 to an LLR of 8. A scale
of 0 makes every LLR 0 in both formats and with differential decoding.

Timing
------

The word taken at tick ``t`` is in the output registers after tick ``t + 5``
and ``m_llr_valid`` is high in the following cycle, so the latency is 6
words. The stages are: input, the differential products, the differential
sums, the metrics, the scale products, and the rounded, saturated output.

Ports
-----

.. code-block:: verilog

   module dsc_demap #(parameter P = 160) (
     input                       clk,
     input                       rst,
     input                       tick,
     input                       s_cpr_valid,
     input                       s_cpr_first,
     input  [1:0]                s_cpr_epoch,
     input  [P*`DSC_EQ_W-1:0]    s_cpr_x,
     input  [P*`DSC_EQ_W-1:0]    s_cpr_y,
     input  [31:0]               cfg_demap_ctrl,
     input  [31:0]               cfg_demap_scale,
     input  [31:0]               cfg_demap_level,
     output                      m_llr_valid,
     output [1:0]                m_llr_mode,
     output [P*4*5-1:0]          m_llr_data,
     output                      m_demap_valid,
     output                      m_demap_first,
     output [1:0]                m_demap_epoch
   );

.. list-table::
   :header-rows: 1

   * - Port
     - Description
   * - ``s_cpr_*``
     - output of ``dsc_cpr``
   * - ``cfg_demap_*``
     - committed words 0x1E0 to 0x1E8
   * - ``m_llr_*``
     - the LLR port of ``dsc_top``
   * - ``m_demap_*``
     - sideband of the word in the output registers, changing only on ticks

Submodule ``dsc_demap_sym`` demaps one symbol.

Assertions
----------

``rtl/sva/dsc_demap_chk.sv`` checks that ``m_llr_valid`` is high only in the
cycle after a tick and never two cycles in a row, that ``m_llr_data`` and
``m_llr_mode`` change only in a cycle after a tick that raises
``m_llr_valid`` or, for the tag, in reset, that no LLR is −16 and that LLRs 2
and 3 are zero in QPSK. In the cycle after a reset cycle the tag must equal
``FORMAT`` of that cycle and the sideband must be clear, and LLR words of
epoch 0 after a reset must keep the tag that the reset loaded.
