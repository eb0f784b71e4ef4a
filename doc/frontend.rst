Front end
=========

The front end (``dsc_frontend``) turns the four ADC lanes into two complex
sample streams for the CD compensation. Each lane has its DC removed and its
sampling instant corrected by a short fractional delay FIR. Each polarization
then has its in-phase and quadrature components made orthogonal and equal in
power by a Gram-Schmidt correction, and is scaled by a gain that is either set
by firmware or closed on a target power. Firmware computes the Gram-Schmidt
coefficients from IQ statistics that the front end accumulates over a window.

.. code-block:: text

   XI -> DC -> skew --+                               +-> m_fe_x
   XQ -> DC -> skew --+-> IQ correction -> gain ------+
                      |                    ^    |
                      +-> IQ statistics    |    +-> power -> AGC loop
                                           +--------------------+

The Y polarization (lanes YI and YQ) is built the same way. All arithmetic is
integer arithmetic on two's complement values, and the model below gives it
exactly. The ports are listed in ``architecture.rst``.

Notation
--------

Words are numbered from 0 at the first valid word after the end of the last
reset. Sample ``n = w·P + i`` of a lane is sample ``i`` of word ``w``. The
lanes are XI, XQ, YI and YQ, and ``x_l[n]`` is the signed 8-bit ADC sample of
lane ``l``. Three rounding rules are used:

.. list-table::
   :header-rows: 1

   * - Name
     - Definition
   * - floor
     - truncation toward minus infinity, ``floor(v / 2^k)`` is ``v >>> k``
   * - round half up
     - ``floor((v + 2^(k−1)) / 2^k)``, so ties go toward plus infinity
   * - round half away from zero
     - ``sign(v)·floor(|v| + 1/2)``, used only for the skew table

``sat_B(v)`` clamps ``v`` to the signed B-bit range, −2^(B−1) to
2^(B−1) − 1. ``satu_B(v)`` clamps to the unsigned range 0 to 2^B − 1.

The DC-removed samples are kept in quarter ADC LSB (two fractional bits),
and the skew FIR output and the IQ correction in half ADC LSB. The FE bus
carries 10-bit samples in half ADC LSB, so an FE sample equals twice the ADC
sample at unity gain. The front end is built for P from 16 to 256.

Fields and loading
------------------

Every stage that uses a field holds its own copy and the epoch of that copy.
A stage loads the committed fields when a word with ``valid`` and ``first``
and an ``epoch`` different from its own enters it, and that word is the first
one it processes with them. While the reset is asserted every stage loads the
committed set in every cycle and sets its epoch to 0. Because every stage
sees the same sequence of words, the rule can be stated per word. A word loads
when it has ``valid`` and ``first`` and its epoch differs from that of the
last word that loaded (0 after a reset). The fields of word ``w`` are the
committed set as it stood when the latest loading word at or before ``w``
arrived, or at the end of the reset if no word has loaded since. Word 10b, the
first word of hop b, is the first word whose fields are those of a commit
taking effect at block b.

In the following, a field written with the word it belongs to, such as
``DC_EN(w)``, is the field of word ``w`` in that sense.

.. list-table::
   :header-rows: 1

   * - Field
     - Register
     - Used for
   * - ``DC_EN``, ``DC_SHIFT``
     - ``FE_CTRL``
     - DC subtraction of word w, DC estimate update by word w
   * - ``SKEW_EN``, lane delays
     - ``FE_CTRL``, ``FE_SKEW``
     - skew FIR output samples of word w
   * - ``IQ_EN``, a, b, c
     - ``FE_CTRL``, ``FE_IQ_*``
     - IQ correction of word w
   * - ``AGC_EN``, manual gain
     - ``FE_CTRL``, ``FE_GAIN_X/Y``
     - gain applied to word w, and the AGC update by word w
   * - ``AGC_SHIFT``, target
     - ``FE_CTRL``, ``FE_AGC_TARGET``
     - AGC update by word w
   * - ``WINDOW``
     - ``FE_STAT_CTRL``
     - statistics window that contains word w

``FE_SKEW`` and ``FE_IQ_*`` are read as two's complement, ``FE_GAIN_X/Y`` and
``FE_AGC_TARGET`` as unsigned.

DC removal
----------

The DC estimator runs on every lane whether ``DC_EN`` is set or not, so that
enabling the subtraction needs no settling time. For each word it forms the
word mean of the lane without a divide, using a reciprocal constant of P:

.. code-block:: text

   K = 10 + ceil(log2(P))           P = 160: K = 18    P = 16: K = 14
   R = floor(2^K / P + 1/2)         P = 160: R = 1638  P = 16: R = 1024
   S(w) = sum over i of x_l[w·P + i]                    (16 bits signed)
   m(w) = floor((S(w)·R + 2^(K−7)) / 2^(K−6))           (16 bits signed)

``m(w)`` is the word mean in units of 2^−6 ADC LSB, rounded half up, and lies
in −8192 to 8192. The estimate ``D`` of each lane is a 32-bit signed register in units of
2^−21 ADC LSB, reset to 0. Each valid word ``w`` updates it once, with
``s = DC_SHIFT(w)``:

.. code-block:: text

   D ← D + m(w)·2^(15−s) − floor(D / 2^s)

This is a first-order running mean with a time constant of 2^s words, and
``s = 0`` makes the estimate the mean of the last word. ``D`` never leaves the
range of ``m·2^15``, so no saturation is needed. The estimate used for
subtraction is rounded half up to quarter LSB:

.. code-block:: text

   dq = floor((D + 2^18) / 2^19)                        (11 bits signed)

The subtraction on word ``w`` uses ``dq`` computed from ``D`` after the update
by word ``w − 8``, so ``dq = 0`` for w < 8. The DC-removed sample in quarter LSB is

.. code-block:: text

   y_l[n] = 4·x_l[n] − dq     if DC_EN(w)
   y_l[n] = 4·x_l[n]          otherwise                 (11 bits signed)

which lies in −1024 to 1020 and needs no saturation.

Skew correction
---------------

Each lane has a 5-tap FIR whose taps are chosen by the lane's delay code
``d`` (signed 6 bits, from ``FE_SKEW``). A positive code delays the lane by
``d/32`` sample, so the codes cover −1 to +31/32 sample. When ``SKEW_EN(w)``
is clear every lane uses ``d = 0``, whose taps are the unit impulse, so the
FIR passes the samples through exactly. The output in half LSB is

.. code-block:: text

   z_l[n] = sat_10(floor((sum for k = −2..2 of h_k(d)·y_l[n − k] + 128) / 256))

with round half up. The FIR therefore uses the last two samples of the
previous word and the first two samples of the next word. Samples of words
before the first word after the reset count as zero. Waiting for the next
word costs one word of latency. The taps used for all P output samples of word
``w`` are those of ``d`` taken from the fields of word ``w``, whatever the
words that the input samples came from.

The taps are 9-bit signed values with 7 fractional bits (1.0 = 128). They
are the least-squares fit of the five taps to an exact delay of ``τ = d/32``
over the band ``|f| ≤ B`` with ``B = 0.275`` cycle per sample (0.55 of the
Nyquist frequency, the band of a 0.1 roll-off signal at two samples per
symbol). The unrounded taps ``g`` solve the normal equations

.. code-block:: text

   sum over j of R[k, j]·g_j = p_k          for k, j = −2..2
   R[k, j] = sinc(2B·(k − j))      p_k = sinc(2B·(k − τ))      (sinc(t) = sin(πt)/(πt))
   h_k(d) = round half away from zero(128·g_k)

They are held in ``rtl/include/dsc_skew_table.vh``, generated by
``scripts/gen_skew_table.py`` from this formula. The generator stops if any
value lies within 10^−6 of a rounding tie or outside 9 bits, so the table is
the same whatever the floating-point library, and its ``--check`` option fails
when the committed table differs from the formula. The tap sums lie in 127 to
129, the largest tap is 128 and the smallest −23. Over ``|f| ≤ B`` the
response of the rounded taps departs from an exact delay of ``d/32`` by at
most −29.8 dB (relative to the passband) over all codes. ``d = −32`` selects the
unit impulse at ``k = −1``, an advance of exactly one sample. The
interpolation error is largest near a delay of ±0.6 sample, where the five
taps reach furthest on one side of the delay, and it is measured in the width
study.

IQ correction
-------------

Per polarization, with ``I = z`` of the in-phase lane and ``Q = z`` of the
quadrature lane at the same sample, and a, b, c the signed 16-bit fields with
14 fractional bits (1.0 = 0x4000):

.. code-block:: text

   I'[n] = sat_11(floor((a·I[n] + 2^13) / 2^14))
   Q'[n] = sat_11(floor((b·Q[n] + c·I[n] + 2^13) / 2^14))

When ``IQ_EN(w)`` is clear the stage uses a = b = 0x4000 and c = 0, which
passes I and Q through exactly. The results are in half LSB, 11 bits
signed.

Firmware computes the coefficients from the statistics below. With
``Pi = FE_STAT_XII``, ``Pq = FE_STAT_XQQ`` and ``Piq = FE_STAT_XIQ`` (as a
signed value), Gram-Schmidt orthogonalization at unchanged total power is

.. code-block:: text

   Pr = Pq − Piq²/Pi
   g  = sqrt((Pi + Pq)/2)
   a  = g/sqrt(Pi)      b = g/sqrt(Pr)      c = −b·Piq/Pi

each multiplied by 2^14 and rounded. The statistics are taken ahead of the
correction, so the coefficients do not depend on the ones in use.

Gain control
------------

Per polarization, the corrected components are scaled by the gain ``G(w)``, an
unsigned 16-bit value with 12 fractional bits (1.0 = 0x1000), and rounded half
up to half LSB, the FE bus format:

.. code-block:: text

   o_I[n] = sat_10(floor((G(w)·I'[n] + 2^11) / 2^12))
   o_Q[n] = sat_10(floor((G(w)·Q'[n] + 2^11) / 2^12))

``o_I`` and ``o_Q`` are the real and imaginary parts of sample ``i`` on
``m_fe_x`` or ``m_fe_y``. When ``AGC_EN(w)`` is clear, ``G(w)`` is the manual
gain of word w (``FE_GAIN_X`` or ``FE_GAIN_Y``). When it is set, ``G(w)`` is
the loop gain ``A[31:16]`` after the loop update by word ``w − 10``, or the
reset value of ``A`` for w < 10.

Power measure
~~~~~~~~~~~~~

The power of a word is measured on the FE output at 16 samples per
polarization, ``i_j = j·floor(P/16)`` for j = 0 to 15 (every tenth sample at
P = 160, every sample at P = 16):

.. code-block:: text

   pw(w) = satu_16(floor(sum over j of (o_I[i_j]² + o_Q[i_j]²) / 128))

The unit of ``pw``, ``FE_AGC_TARGET`` and ``FE_POWER`` is the mean of
``o_I² + o_Q²`` per complex sample divided by 8, with ``o`` in FE LSB. The reset
target 0x1000 puts the RMS of each component at 128 FE LSB, a quarter of the
FE full scale.

AGC loop
~~~~~~~~

Each polarization has a loop register ``A``, 32 bits unsigned in units of
2^−16 gain LSB. Each valid word ``w`` updates it once, with ``s =
AGC_SHIFT(w)`` and ``T`` the target of the polarization in word w:

.. code-block:: text

   A ← satu_32(A + (T − pw(w))·2^(16−s))     if AGC_EN(w)
   A ← manual gain of word w · 2^16          otherwise

In reset ``A`` is the committed manual gain times 2^16, so a loop that is
enabled starts from the manual gain. The gain moves by ``(T − pw)·2^−s`` gain
LSB per word. Near the target a gain change of δ gain LSB changes ``pw`` by
about ``2·T·δ/G``, so the loop gain per word is about ``2·T·2^−s/G``. The
loop has a delay of 10 words (the gain of word w comes from the update by word
w − 10), so this must stay well below 0.1. At the reset values (T = 0x1000,
G = 0x1000, s = 8) it is 1/128.

Statistics
----------

The statistics are taken at the input of the IQ correction (``I = z`` of the
in-phase lane, ``Q = z`` of the quadrature lane, in half LSB) on the same
16 samples per word as the power measure. They are counted in quarter LSB
squared, so each product is multiplied by 4. Per polarization and word:

.. code-block:: text

   sII(w) = 4 · sum over j of I[i_j]²
   sQQ(w) = 4 · sum over j of Q[i_j]²
   sIQ(w) = 4 · sum over j of I[i_j]·Q[i_j]

A window holds 2^W consecutive words, where W is the ``WINDOW`` field of its
words (all words of a window have the same fields). The first window starts at the first word after the reset. A window also starts
at every word that loads new fields, and the window in progress is then
discarded, so every window is measured under one configuration. When the
window ends at word ``w``, the status registers are written with

.. code-block:: text

   FE_STAT_?II = floor(sum of sII over the window / 2^W)
   FE_STAT_?QQ = floor(sum of sQQ over the window / 2^W)
   FE_STAT_?IQ = floor(sum of sIQ over the window / 2^W)     (two's complement)
   FE_POWER    = floor(sum of pw  over the window / 2^W)      (per polarization)

that is, the per-word sums averaged over the words of the window. They fit in
32 bits (a sum of squares is at most 2^24) and need no saturation. The
registers are written on the tick at which ADC word ``w + 17`` enters the
front end, so they are written only when that word arrives. On the same tick
``FE_STAT_COUNT`` increments, wrapping at 16 bits, and ``evt_stat_done`` is
high for the one cycle after it.

Status registers
----------------

.. list-table::
   :header-rows: 1

   * - Register
     - Content
     - Written
   * - ``FE_STAT_XII`` to ``FE_STAT_YIQ``
     - window statistics
     - at the end of each window
   * - ``FE_STAT_COUNT``
     - [15:0] windows completed since the reset, wrapping
     - at the end of each window
   * - ``FE_POWER``
     - [15:0] X and [31:16] Y mean ``pw`` of the last window
     - at the end of each window
   * - ``FE_GAIN``
     - [15:0] X and [31:16] Y gain ``G(w)``
     - with every valid word, on the tick at which ADC word ``w + 8`` enters

Every status register is set to its reset value (0, and 0x1000_1000 for
``FE_GAIN``) in either reset.

Latency
-------

The FE word of ADC word ``w`` is in the output register after the tick at
which ADC word ``w + 9`` enters the front end, ten register stages in all, so
the latency is 9 words. One of them is the wait for the next word's first
samples. ``m_fe_valid``, ``m_fe_first`` and ``m_fe_epoch`` are those of the
ADC word, delayed with it, so the epoch passes through unchanged word by
word.

.. list-table::
   :header-rows: 1

   * - Stage
     - Sample path
     - Side paths
   * - 1
     - DC subtraction
     - DC word sum, first level
   * - 2
     - hold for the next word
     - DC word sum
   * - 3
     - skew products
     - DC word sum
   * - 4, 5
     - skew adder tree
     - DC word sum, word mean
   * - 6
     - skew sum, saturation
     - DC shift
   * - 7
     - IQ products
     - DC estimate update, IQ statistics products
   * - 8
     - IQ sum, saturation
     - DC estimate rounding, statistics tree
   * - 9
     - gain products
     - statistics tree
   * - 10
     - gain rounding and saturation, output register
     - statistics tree
   * - 11 to 16
     -
     - power squares and tree, statistics tree and delay
   * - 17
     -
     - AGC error and shift, window accumulators
   * - 18
     -
     - AGC loop register, status registers

Reset
-----

At the register reset values every correction is off (``DC_EN``,
``SKEW_EN``, ``IQ_EN`` and ``AGC_EN`` clear) and the gain is 0x1000, so every
FE sample is exactly twice its ADC sample. In either reset the valid bits, the
stage epochs, the DC estimate ``D``, the AGC registers ``A``, the window
counter and the status registers are reset, and the history of the skew FIR
counts as zero until it is refilled.

Widths
------

The penalty of each width is measured with the fixed-point model and recorded
in the width study. The reasons for the choices are these:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Reason
   * - DC-removed samples ``y``
     - 11 bits, quarter LSB
     - two fractional bits keep the rounding noise at 1/16 of the ADC
       quantization noise ahead of the FIR, and ``y`` holds any input less
       any estimate without saturation
   * - skew output ``z``
     - 10 bits, half LSB
     - the range of ``y`` at half its resolution, well within the front
       end's share of the implementation penalty (width study, Sweeps); the
       IQ products and the statistics squarers narrow with it
   * - ``I'``, ``Q'``
     - 11 bits, half LSB
     - holds a gain of up to 2 in the IQ coefficients on a full-scale input
   * - FE output
     - 10 bits, half LSB
     - set by the FE bus; unity gain maps the ADC range onto the bus with one
       bit of headroom for gains above 1
   * - word mean ``m``
     - 2^−6 LSB
     - far below the quarter-LSB resolution of the subtraction; the
       reciprocal constant has 11 bits, so its relative error is below
       2^−11
   * - DC estimate ``D``
     - 32 bits
     - keeps every bit of ``m·2^−s`` for shifts up to 15, so the running mean
       has no dead band
   * - skew taps
     - 9 bits, 7 fractional
     - the narrowest taps whose front end stays within its share of the
       implementation penalty over every delay code; at 8 bits the rounding
       exceeds it (width study, Skew filter)
   * - skew taps, count
     - 5
     - the fewest taps whose front end stays within its share of the
       implementation penalty over every delay code (width study, Skew
       filter); the products dominate the area of the unit
   * - IQ coefficients, manual gain
     - 16 bits
     - register format; each multiply is at most 11 by 16 bits
   * - AGC register ``A``
     - 32 bits
     - 16 fractional bits below the gain LSB let shifts up to 15 act on small
       errors
   * - power and statistics subset
     - 16 samples per word
     - the loop and the firmware average over many words, so a fixed
       power-of-two subset avoids both a divide and most of the squarers
   * - statistics accumulators
     - 57 bits (power 48 bits)
     - holds the sum of a window of 2^31 words without overflow
