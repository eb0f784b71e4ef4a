Clock recovery
==============

``dsc_timing`` recovers the symbol clock. Once per block it takes the wide
clock-tone matrix of ``dsc_tone``, measures the timing phase from the argument
of its determinant, filters it with a second-order loop and commands the ADC
clock synthesizer one phase step at a time.

The determinant is used because the two polarizations can cancel each other.
Under 20 ps DGD the tones of C_xx and C_yy have opposite phase at some
polarization states, and their sum vanishes. A polarization rotation U changes
C to U·C·U^H, which leaves det C unchanged, and with DGD the determinant is the
product of the tones of the two principal states, whose phases add. Its
argument is therefore twice the mean timing phase at any polarization state.

All values are integers, ``>>`` is an arithmetic shift, ``sat32`` limits a
value to −2^31 to 2^31 − 1, and times are ticks named by the FE word that
``dsc_cd`` takes on the same tick. Every register of the unit other than the
step and event outputs changes only on a tick.

Step command
------------

A step moves the sampling instant of all four ADC lanes by one
``DSC_CLK_STEP_DIV``-th of a symbol period, and the synthesizer applies it
after ``DSC_CLK_STEP_LATENCY`` words. Both are constants of ``dsc_acq.vh``,
which the testbench's synthesizer model uses as well.

==========================  =====  ===============================================
Constant                    Value  Meaning
==========================  =====  ===============================================
``DSC_CLK_STEP_DIV``        128    steps per symbol period, so one step is 1/64 of
                                   a sample (0.24 ps at 32 Gbaud)
``DSC_CLK_STEP_LATENCY``    8      words from the word a step belongs to until the
                                   first word sampled with it
==========================  =====  ===============================================

``m_clk_step_valid`` is high for exactly one cycle, the cycle after the tick on
which the step is decided, and ``m_clk_step_dir`` is set on that tick and holds
until the next step. A direction of 1 advances the sampling instant (samples
are taken earlier) and 0 delays it. At most one step is decided per tick, and
a cycle without a tick issues none, so a step is never repeated during an ADC
gap.

The step decided on the tick of FE word w belongs to ADC word
w + ``FE_LATENCY`` + 1 (word w + 10), which was presented at the ADC port three
cycles before ``m_clk_step_valid`` is high. The synthesizer moves the sampling
instant of ADC word w + 10 + ``DSC_CLK_STEP_LATENCY`` (w + 18) and of every
later word. An advance of one step delays the sampled signal by T/128, which
lowers the phase of every tone entry by 1/128 turn and that of the determinant
by 1/64 turn, or 1024 units of θ below.

Phase detector
--------------

The wide matrix of block b, C = C(W_w) of Spectral tone, is taken on tick
u = t7(b) + 6.

1. Block scaling. For each of the eight parts v of C let ``v' = v`` for
   v ≥ 0 and ``v' = −v − 1`` otherwise. With h the index of the highest set
   bit of the OR of all eight ``v'`` (−1 if all are zero) and
   ``e = max(0, h − 14)``, each part becomes ``m = v >> e``, within −2^15 to
   2^15 − 1. One shift for all entries keeps the argument of the determinant.
2. Determinant, exact, both parts within 34 bits signed:

   - D_re = (m_xx,re·m_yy,re − m_xx,im·m_yy,im) −
     (m_xy,re·m_yx,re − m_xy,im·m_yx,im)
   - D_im = (m_xx,re·m_yy,im + m_xx,im·m_yy,re) −
     (m_xy,re·m_yx,im + m_xy,im·m_yx,re)

3. Argument. D is brought to 16 bits with the rule of Frequency recovery,
   Angle (``h`` of the OR of ``D_re'`` and ``D_im'``, ``e = max(0, h − 14)``,
   ``x = D_re >> e``, ``y = D_im >> e``), and the CORDIC of Frequency
   recovery with Z = 20 and 16 iterations gives
   ``g = ((z + 8) >> 4) mod 2^16``. The phase error θ is g read as a 16-bit
   signed value, in 2^−16 turn of the determinant, which is 2^−17 of a symbol
   period.

θ is registered on tick u + 16.

Loop filter and step decision
-----------------------------

The loop keeps an integrator I and a phase accumulator A, both 32-bit signed,
in units of 2^−16 of θ. One step is S = 1024·2^16 = 2^26. With KP, KI and KF
the fields of ``TIMING_CTRL``, and Δθ = θ − θ' taken modulo 2^16 as a 16-bit
signed value, where θ' is the θ of the previous block (Δθ = 0 for the first
block after a reset):

- on tick u + 17: I ← sat32(I + θ·2^(16−KI) + Δθ·2^(16−KF)), and
  p = θ·2^(16−KP) is registered;
- on tick u + 18: c = sat32(p + I), with the I written on u + 17;
- on tick u + 19: c is added to A as below.

On every tick, with c_t = c on tick u + 19 of some block and 0 otherwise:

- A1 = sat32(A + c_t);
- if A1 ≥ S, an advance is decided and A ← A1 − S;
- else if A1 ≤ −S, a delay is decided and A ← A1 + S;
- else no step is decided and A ← A1.

A positive θ therefore leads to advances, which lower θ. The proportional gain
is 2^−KP of the error per block and the integral gain 2^−KI. The delay round
the loop is about nine blocks: a step decided for block b, on the tick of FE
word 10b + 65 at full size or 10b + 61 at the reduced size, first applies to
the whole of block b + 9.

A clock offset of 20 ppm moves θ by about 2,100 units per block, two steps.
The proportional path of a gain that is stable with the loop delay corrects at
most 2^15−KP units per block, less than that, so the phase loop alone slips
cycles and never pulls in, because the error averages to zero over a slip. The
Δθ term adds a frequency detector, which is not affected by the slips and
brings the integrator to the clock offset within a few tens of blocks. The
reset gains at full size, KP = 6, KI = 10 and KF = 5, are chosen for this
delay, a clock offset of ±20 ppm and a phase noise of about 2,000 units RMS
per block. They have not been measured at the top level at full size.

The reduced size has its own reset values. A block there is a tenth as long,
so the same clock offset moves θ by a tenth as much per block, and the wide
range has 13 bins against 103, so θ scatters by about 5,500 units per block.
With the full-size threshold of 4,096 the detector is then never good sixteen
blocks in a row, and with the full-size gains the frequency term slips on the
scatter and the loop runs off. The reduced size therefore resets to KP = 5,
KI = 12 and KF = 8, with the frequency term three shifts weaker, and to a
threshold of 16,384 (1/8 of a symbol period). The full-size threshold, 4,096,
is 1/16 turn of the determinant, or 1/32 of a symbol period.

Hold
~~~~

The loop runs on a tick when ``TIMING_CTRL.ENABLE`` or ``s_enable`` is set and
``s_hold`` is low, and is held otherwise. On a held tick I and A keep their
values, the term c_t is dropped, no step is decided, and the lock detector is
cleared. θ and ``TIMING_STATUS`` still follow every block. ``s_enable`` and
``s_hold`` come from the sequencer (Acquisition sequencer, States). Both are
low while the sequencer is idle, so with the reset ``ENABLE`` of 0 the loop is
held after reset.

Lock detector
~~~~~~~~~~~~~

On tick u + 17 each block counts as good when \|θ\| ≤ ``THRESHOLD`` (\|−2^15\| is
taken as 2^15) and as bad otherwise. The detector counts consecutive good
blocks and consecutive bad blocks, each up to 255. ``LOCK`` is set when the
good count reaches ``COUNT`` and cleared when the bad count reaches ``COUNT``
(a ``COUNT`` of 0 acts as 1). While the loop is held, both counts are 0 and
``LOCK`` is clear. ``evt_timing_lock`` is a one-cycle pulse in the cycle after
the tick on which ``LOCK`` rises, and raises ``TIMING_LOCK``.

Fields, status and reset
------------------------

The unit loads ``TIMING_CTRL`` and ``TIMING_LOCK`` when it takes a matrix
whose epoch differs from its own, and continuously while ``rst`` is asserted.
From the tick of the load every stage uses the new fields. ``TIMING_STATUS``
holds ``LOCK``, ``HOLD`` and θ, ``TIMING_FREQ`` holds I, and ``TIMING_STEPS``
counts the advances and delays. ``TIMING_STATUS`` is written on tick u + 17,
together with ``LOCK``.

``rst`` clears I, A, θ, the counts, ``LOCK``, both step counts and the
pipeline valid bits, and holds ``m_clk_step_valid`` and ``evt_timing_lock``
low. ``m_clk_step_dir`` resets to 0. No step is issued until a matrix taken
after the reset has passed the loop.

Ports
-----

======================  ===  =====  ======================================================
Port                    Dir  Width  Description
======================  ===  =====  ======================================================
``clk``, ``rst``        in   1
``tick``                in   1      word-time enable
``s_tone_valid``        in   1      ``m_tone_valid`` of ``dsc_tone``
``s_tone_epoch``        in   2      ``m_tone_epoch``
``s_tone_wide``         in   256    ``m_tone_wide``
``s_hold``              in   1      ``timing_hold`` of ``dsc_ctrl_seq``
``s_enable``            in   1      ``timing_enable`` of ``dsc_ctrl_seq``
``cfg_timing_ctrl``     in   32     committed word 0x134
``cfg_timing_lock``     in   32     committed word 0x138
``m_clk_step_valid``    out  1      step port of ``dsc_top``
``m_clk_step_dir``      out  1      step port of ``dsc_top``
``m_lock``              out  1      ``LOCK``
``stat_timing``         out  96     status words 0x288 to 0x290
``evt_timing_lock``     out  1      event 4
======================  ===  =====  ======================================================

The bound checker (``dsc_timing_chk``) asserts that ``m_clk_step_valid`` is
high only in the cycle after a tick, that no step is issued during reset or
while the loop is held, that ``m_clk_step_dir`` changes only with a step, and
that ``evt_timing_lock`` follows a rise of ``m_lock``.
