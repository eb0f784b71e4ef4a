Demapper
========

``dsc_demap`` turns the carrier-corrected symbols into max-log Gray LLRs of 5
bits, four per symbol, and drives the LLR port of the block. Each component is
treated alone, because the Gray mapping of QPSK and 16QAM separates into
in-phase and quadrature bits. In QPSK the unit can instead decode
differentially, from the phase change between consecutive symbols. The LLRs
are scaled per polarization and saturated to −15 to +15. The scale in use is
the firmware's or the one that the sequencer owns (Interface, LLR scale and
lock).

The notation is that of Frequency recovery. Every datapath register changes
only on a tick.

Metrics
-------

Let ``r`` be one component (in-phase or quadrature) of a symbol, 10 bits, and
``d`` the inner 16QAM level in use (``DEMAP_LEVEL.D``, Interface, Levels of
the format) in the same LSB. The metric ``D`` is the max-log LLR divided by a
constant, positive when the bit is more likely 0.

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

Scaling and output
------------------

With ``s`` = ``DEMAP_SCALE.X`` or ``DEMAP_SCALE.Y`` for the symbol's
polarization (12 bits unsigned, 1.0 = 1024):

.. code-block:: text

   LLR = clamp((D·s + 512) >> 10, −15, 15)

``D`` lies in −2048 to 2047 in every mode, and an LLR of −16 never occurs. The
reset scale of 1/16 maps a QPSK component of 128 to an LLR of 8. A scale of 0
makes every LLR 0 in both formats and with differential decoding.

In QPSK, LLR 0 comes from the in-phase ``D`` and LLR 1 from the quadrature
``D``, and LLRs 2 and 3 are zero. In 16QAM, LLRs 0 and 1 are the in-phase and
quadrature ``Dsign`` and LLRs 2 and 3 the in-phase and quadrature ``Damp``.
They are placed in the word as Interface, LLR word specifies. ``m_llr_mode`` is
``DEMAP_CTRL.FORMAT`` of the fields with which the word was demapped, so bit 1
of the tag is always 0.

The output registers are written only at a tick that brings a valid word to
the last stage, so ``m_llr_data`` and ``m_llr_mode`` hold between LLR words.
``m_llr_valid`` is a register on the free clock that is set in the cycle after
such a tick and cleared in every other cycle. In reset the tag register is
loaded in every cycle with ``FORMAT`` of the committed ``DEMAP_CTRL``, like
the fields, and ``m_llr_data`` has no reset.

Fields and timing
-----------------

``DEMAP_CTRL``, ``DEMAP_SCALE`` and ``DEMAP_LEVEL`` are loaded as stated in
Interface, Epochs and loading, and travel with the word through the pipeline.
``dsc_top`` returns the output sideband (``m_demap_valid``,
``m_demap_first``, ``m_demap_epoch``, registered with the data and cleared in
reset) to ``dsc_ctrl`` as the load of the last unit.

The word taken at tick ``t`` is in the output registers after tick ``t + 5``
and ``m_llr_valid`` is high in the following cycle, so the latency is 6
words. The stages are the input, the differential products, the differential
sums, the metrics, the scale products, and the rounded, saturated output.

Ports
-----

======================  ===  ================  ==================================================
Port                    Dir  Width             Description
======================  ===  ================  ==================================================
``clk``, ``rst``        in   1
``tick``                in   1                 word-time enable
``s_cpr_*``             in                     output of ``dsc_cpr`` (valid, first, epoch, x and
                                               y of P·``DSC_EQ_W`` bits)
``cfg_demap_ctrl``      in   32                committed word 0x1E0
``cfg_demap_scale``     in   32                committed word 0x1E4
``cfg_demap_level``     in   32                committed word 0x1E8, the level in use
``m_llr_valid``         out  1                 LLR port of ``dsc_top``
``m_llr_mode``          out  2
``m_llr_data``          out  P·4·5
``m_demap_valid``       out  1                 sideband of the word in the output registers,
``m_demap_first``       out  1                 changing only on ticks
``m_demap_epoch``       out  2
======================  ===  ================  ==================================================

``dsc_demap`` has the parameter ``P``, and ``dsc_demap_sym`` demaps one
symbol. The bound checker (``dsc_demap_chk``) asserts that ``m_llr_valid`` is
high only in the cycle after a tick and never two cycles in a row, that
``m_llr_data`` and ``m_llr_mode`` change only in a cycle after a tick that
raises ``m_llr_valid`` or, for the tag, in reset, that no LLR is −16 and that
LLRs 2 and 3 are zero in QPSK. In the cycle after a reset cycle the tag must
equal ``FORMAT`` of that cycle and the sideband must be clear, and LLR words
of epoch 0 after a reset must keep the tag that the reset loaded.
