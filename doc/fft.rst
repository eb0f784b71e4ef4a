FFT and IFFT
============

``dsc_fft`` and ``dsc_ifft`` are the forward and inverse transforms of the CD
compensation, one of each per polarization. A block of N samples arrives as
eight rows of N/8 complex samples, at most one row per tick, and each
transform returns one row per input row.

The forward transform splits N = 8·M with M = N/8. Input row ``n1`` holds the
samples ``n = n1·M + n2`` in lane ``n2``. An 8-point transform runs down each
lane across the eight rows of the block, a general twiddle multiplies each
lane, and an M-point transform runs across the lanes of each row:

.. math::

   X[k_1 + 8 k_2] = \sum_{n_2} W_M^{n_2 k_2} \, W_N^{n_2 k_1}
                    \sum_{n_1} W_8^{n_1 k_1} \, x[n_1 M + n_2],
   \qquad W_L = e^{-j 2\pi / L}

Output row ``k1`` therefore holds bin ``k1 + 8·k2`` in lane ``k2``, so bins k
and k + N/2 share a row. The 8-point column transform is a radix-2
single-path delay feedback (SDF) pipeline with delays of 4, 2 and 1 rows,
decimation in frequency, and emits the rows in bit-reversed ``k1`` order. The
M-point row transform is fully parallel, in radix-4 stages with constant
twiddles.

The inverse transform applies the same steps in reverse: the M-point row
transform with conjugate twiddles, the conjugate general twiddle, and an
8-point decimation-in-time SDF column with delays of 1, 2 and 4 rows, which
takes bit-reversed rows and returns natural rows. There is no reorder memory
in either transform or between them. Both directions are one body:
``dsc_fft`` with ``INVERSE = 1`` runs its stage chain backwards with conjugate
twiddles and adds the output step, and ``dsc_ifft`` is that instance under its
own name and defaults. Supported sizes are N = 256, 512, 1024 and 2048.

Ports
-----

Both modules have the parameters ``N``, ``IN_W``, ``OUT_W`` and ``TAG_W``
(default 4), and ``dsc_fft`` also ``INVERSE`` (default 0).

=============  ===  ===============  ===============================================
Port           Dir  Width            Description
=============  ===  ===============  ===============================================
``clk``        in   1
``rst``        in   1                synchronous reset
``tick``       in   1                word-time enable, every register of the unit
                                     advances only on a tick
``s_valid``    in   1                a row is on ``s_data`` and is taken on this tick
``s_tag``      in   TAG_W            block tag, read on the first row of a block only
``s_data``     in   2·(N/8)·IN_W     one row of N/8 complex samples
``m_valid``    out  1                an output row is on ``m_data``
``m_row``      out  3                forward: bin row ``k1``; inverse: sample row
                                     ``n1``
``m_tag``      out  TAG_W            ``s_tag`` of the first input row of the block
``m_data``     out  2·(N/8)·OUT_W    one row of N/8 complex values
=============  ===  ===============  ===============================================

Complex element ``i`` of a row of width W per component is
``data[2·i·W +: W]`` (real) and ``data[(2·i+1)·W +: W]`` (imaginary), two's
complement. In the forward input and the inverse output element ``i`` is lane
``n2``, and in the forward output and the inverse input it is lane ``k2``.

============  ====  =====  ==================
Module        IN_W  OUT_W  Internal row width
============  ====  =====  ==================
``dsc_fft``   10    14     IN_W + 4
``dsc_ifft``  14    10     IN_W
============  ====  =====  ==================

Arithmetic
----------

All arithmetic is on integers, and every sum, difference and product other
than these two operations is exact. Both apply to the real and imaginary part
separately.

- ``rnd(v, s)`` = floor((v + 2^(s−1) − [v < 0]) / 2^s) for s ≥ 1, and
  ``rnd(v, 0)`` = v. This rounds half away from zero, so
  ``rnd(−v, s) = −rnd(v, s)`` and the rounding adds no bias.
- ``sat(v, w)`` limits v to [−2^(w−1), 2^(w−1) − 1].

Constants
~~~~~~~~~

The W_8 rotations use ``C8 = 181`` = floor(256/√2 + 0.5) with 8 fraction bits.
General and row twiddles come from one table of 2048 entries, for t = 0 to
2047, evaluated in IEEE double precision:

- ``c(t)`` = floor(1024·cos(2π·t/2048) + 0.5)
- ``s(t)`` = floor(1024·sin(2π·t/2048) + 0.5)

Both fit in 12 bits signed (−1024 to 1024). No entry lies within 10^−6 of a
rounding tie, so any double-precision evaluation gives the same values, and
entry t·2048/N equals floor(1024·cos(2π·t/N) + 0.5) and its sine counterpart
for every supported N. The generator ``gen_fft_twiddles.py`` checks both and
writes the table to ``rtl/include/dsc_fft_twiddle.vh``. A twiddle
W_L^e with L dividing 2048 uses entry t = e·2048/L mod 2048. The forward
transform multiplies by ``W = c(t) − j·s(t)`` and the inverse by
``c(t) + j·s(t)``, with 10 fraction bits:

- forward: re = b_re·c + b_im·s, im = b_im·c − b_re·s
- inverse: re = b_re·c − b_im·s, im = b_re·s + b_im·c

followed by ``rnd(·, 10 + shift)`` on each part.

Row transform
~~~~~~~~~~~~~

The row transform maps a row ``z[0..M−1]`` to its M-point DFT (forward) or
unnormalized IDFT (inverse), in S stages. The radix list is all 4 when log2 M
is even and 2 followed by 4s when it is odd.

====  ===  ==========  ===
N     M    Radices     S
====  ===  ==========  ===
256   32   2, 4, 4     3
512   64   4, 4, 4     3
1024  128  2, 4, 4, 4  4
2048  256  4, 4, 4, 4  4
====  ===  ==========  ===

Stage r (r = 0 to S − 1) has radix ρ, group size G (G = M for r = 0, then G
divided by the radices so far) and Q = G/ρ. It works in place on the element
index ``i = g·G + q·Q + p`` (0 ≤ p < Q, 0 ≤ q < ρ). For every g and p it forms
the exact butterfly outputs

.. math::

   b_m = \sum_{q=0}^{\rho-1} z[gG + qQ + p] \; \omega^{q m}, \qquad m = 0..\rho-1

with ω = −j (radix 4) or −1 (radix 2) in the forward transform and ω = +j or
−1 in the inverse. It then writes

``z[g·G + m·Q + p] = sat(rnd(b_m·W, 10 + shift_r), D)``

where W is the quantized twiddle W_G^(p·m) at t = (p·m·2048/G) mod 2048 (its
conjugate in the inverse), ``shift_r`` the stage shift and D the row width. In
the last stage G = ρ and p = 0, so the twiddle is 1 and the stage reduces to
``sat(rnd(b_m, shift_r), D)``. After the last stage element
``i = Σ m_r·Q_r`` holds output index ``k = Σ m_r·(ρ_0···ρ_(r−1))`` (digit
reversal), and output lane k carries it.

=========  ==============  ==============  ========
Transform  radix-4 shift   radix-2 shift   D
=========  ==============  ==============  ========
forward    1               1               IN_W + 4
inverse    1               0               IN_W
=========  ==============  ==============  ========

Forward transform
~~~~~~~~~~~~~~~~~

Per block, with ``x[n1][n2]`` the input sample of row n1 and lane n2 and
B = IN_W:

1. ``a[n1] = 2·x[n1][n2]`` (one fraction bit, B + 1 bits).
2. Column layer 1, for p = 0 to 3: ``u_p = a_p + a_(p+4)`` and
   ``d_p = a_p − a_(p+4)`` (B + 2 bits), then ``v_p = d_p·W_8^p`` (B + 3
   bits):

   - ``v_0 = d_0``
   - ``v_1 = (rnd(181·(d_re + d_im), 8), rnd(181·(d_im − d_re), 8))``
   - ``v_2 = (d_im, −d_re)``
   - ``v_3 = (rnd(181·(d_im − d_re), 8), −rnd(181·(d_re + d_im), 8))``

3. Column layer 2, separately on h = u and h = v: ``e_0 = h_0 + h_2``,
   ``e_1 = h_1 + h_3``, ``f_0 = h_0 − h_2``, ``f_1 = −j·(h_1 − h_3)``
   (B + 4 bits).
4. Column layer 3: ``e_0 + e_1``, ``e_0 − e_1``, ``f_0 + f_1``, ``f_0 − f_1``
   (B + 5 bits). From h = u these are rows k1 = 0, 4, 2, 6 and from h = v rows
   k1 = 1, 5, 3, 7, the bit-reversed order.
5. General twiddle on row k1, lane n2: t = n2·k1·(2048/N) mod 2048, forward
   multiply, ``sat(rnd(·, 10), B + 4)``.
6. Row transform, forward, D = B + 4, every stage shift 1.
7. ``m_data = sat(·, OUT_W)``, which only sign-extends when OUT_W ≥ B + 4.

The result is ``X[k]/2^SF`` with SF = S − 1, rounded as above: the stage
shifts remove the fraction bit of step 1 and divide by 2^(S−1).

Inverse transform
~~~~~~~~~~~~~~~~~

Per block, with input rows in emission order t = 0 to 7 (row k1 =
bitrev3(t)), lane k2 and B = IN_W:

1. Row transform, inverse, D = B, shift 1 on radix-4 stages and 0 on a radix-2
   stage. Lane n2 of the result belongs to sample lane n2.
2. General twiddle on row k1, lane n2: t = n2·k1·(2048/N) mod 2048, inverse
   multiply, ``sat(rnd(·, 10), B)``. Call the result ``c_t`` by emission
   position t.
3. Column layer 1, for w = 0 to 3: ``z_2w = c_2w + c_(2w+1)``,
   ``z_(2w+1) = c_2w − c_(2w+1)`` (B + 1 bits).
4. Column layer 2, for base = 0 and 4 and i = 0, 1: ``h = z_(base+2+i)``,
   multiplied by +j when i = 1, ``y_(base+i) = z_(base+i) + h``,
   ``y_(base+2+i) = z_(base+i) − h`` (B + 2 bits).
5. Column layer 3, for i = 0 to 3, with y = y_(4+i), ``h = y·W_8^(−i)``:

   - i = 0: ``h = y``
   - i = 1: ``h = (rnd(181·(y_re − y_im), 8), rnd(181·(y_re + y_im), 8))``
   - i = 2: ``h = (−y_im, y_re)``
   - i = 3: ``h = (−rnd(181·(y_re + y_im), 8), rnd(181·(y_re − y_im), 8))``

   then ``x_i = y_i + h`` and ``x_(i+4) = y_i − h`` (B + 4 bits). ``x_n1`` is
   sample row n1.
6. ``m_data = sat(rnd(x_n1, 4), OUT_W)``.

The result is the unnormalized IDFT divided by 2^SI with SI = log2 N − SF:
the row stages divide by 2^(number of radix-4 stages) and the output step by
2^4. A pair of transforms, with the inverse input equal to the forward output,
has unity gain.

====  ==  ==  =====================  ================  ================
N     SF  SI  forward output RMS     forward latency   inverse latency
====  ==  ==  =====================  ================  ================
256   2   6   256                    16                17
512   2   7   362                    16                17
1024  3   7   256                    19                20
2048  3   8   362                    19                20
====  ==  ==  =====================  ================  ================

The forward output RMS is per component, in output LSB, for an input of RMS
64 LSB per component.

Saturation
~~~~~~~~~~

The column transforms never overflow their widths. Saturation is applied at
these points only.

======================================  =================  ======================================
Point                                   Width at defaults  Margin over the RMS at 64 LSB input
======================================  =================  ======================================
forward general twiddle output          14                 27 dB
forward row stage outputs               14                 27 dB (N = 2048), 30 dB (N = 256)
forward output                          OUT_W              none when OUT_W ≥ IN_W + 4
inverse row stage and twiddle outputs   IN_W               27 dB for the forward output scale
inverse output                          OUT_W              18 dB (10 bits)
======================================  =================  ======================================

No saturation can occur at N = 2048 for a forward input whose components are
all within ±22 LSB, or at N = 256 within ±88 LSB. Band-limited noise of RMS 64
LSB reaches about 2,200 at the forward output at N = 2048, a quarter of the
range. A full-scale single tone saturates.

Row order and timing
--------------------

Rows are counted from reset. The first input row taken after ``rst`` is row 0
of a block, and rows must keep arriving as rows 0 to 7 of each block in turn.
Neither transform reads a row index. Any pattern of idle ticks is accepted,
because every pipeline stage moves on ticks and each SDF delay line moves only
when its own stage receives a row.

Both transforms release output rows in emission order j = 0 to 7. The forward
``m_row`` is ``k1 = bitrev3(j)`` (0, 4, 2, 6, 1, 5, 3, 7), and the inverse
``m_row`` is ``n1 = j``. Input row number i (i = 8·b + row, counted from the
last reset) releases output row j = (i − 7) mod 8 of block floor((i − 7)/8),
for i ≥ 7. Row 7 of block b releases row 0 of block b, and row j − 1 of
block b + 1 releases row j of block b for j = 1 to 7. If input row i is taken
on tick T, the output row it releases is on ``m_*`` after tick T + L − 1 and
is taken by a unit that registers it on tick T + L, with L from the latency
columns above.

``m_valid`` is high for exactly the ticks that carry a released row of a block
that started after the last reset, so it stays low until row 7 of the first
block. ``m_valid`` and ``m_data`` hold between ticks, and a consumer must
qualify them with ``tick``. The output rows of block b depend only on the input
rows of block b. The delay lines may hold rows from before the last reset, but
those reach only output rows of blocks that started before the reset, which
leave with ``m_valid`` low. A synchronous ``rst`` clears the row count and
every valid bit, so rows in flight at a reset are dropped. ``m_tag`` is
``s_tag`` of the first input row of block b on all eight output rows of
block b.

Structure and pipeline
----------------------

+----------------------------------------------+-------+---------------------------------+
| Step                                         | Ticks | Storage per lane                |
+==============================================+=======+=================================+
| SDF stage with delay D (butterfly, delay     | 1     | D + 1 complex words             |
| line of D rows)                              |       |                                 |
+----------------------------------------------+-------+---------------------------------+
| W_8 rotation (sum or difference of the       | 2     | 2 words                         |
| parts, product by 181 with rounding)         |       |                                 |
+----------------------------------------------+-------+---------------------------------+
| general twiddle (coefficient select,         | 3     | coefficient, 4 products, result |
| multiply, sum with round and saturate)       |       |                                 |
+----------------------------------------------+-------+---------------------------------+
| row stage other than the last (butterfly,    | 3     | butterfly, 4 products, result   |
| constant multiply, sum with round and        |       |                                 |
| saturate)                                    |       |                                 |
+----------------------------------------------+-------+---------------------------------+
| last row stage (butterfly, round and         | 2     | butterfly, result               |
| saturate)                                    |       |                                 |
+----------------------------------------------+-------+---------------------------------+
| inverse output (round and saturate)          | 1     | result                          |
+----------------------------------------------+-------+---------------------------------+

Each step of the chain is one ``dsc_fft_stage``, which holds the datapath of
its kind (``dsc_fft_sdf``, ``dsc_fft_w8``, ``dsc_fft_twiddle`` or
``dsc_fft_row``). Outside the SDF stages, the valid bit, row number and tag of
a row pass through the step in one ``dsc_fft_side`` pipeline, one register per
column of the datapath, and each column loads on the ticks that bring it a
row. The row transform uses one such pipeline for all of its stages. An SDF
stage registers its own row number, because it renumbers the row by its delay.

The forward transform runs SDF 4, W_8, SDF 2, SDF 1 (with −j on its input for
elements whose position is 3 mod 4, the ``f_1`` of step 3), general twiddle
and the row stages. The SDF 4 stage works directly on ``s_data``. The inverse
runs the row stages, general twiddle, SDF 1, SDF 2 (with +j on its input for
positions 3 mod 4), W_8, SDF 4 and the output step. A multiply stage takes the
four products b_re·c, b_im·s, b_re·s and b_im·c in the four-product form of
``dsc_cmul``, each at most 16 by 12 bits, and registers them. A sum stage forms
the real and imaginary sums, adds the rounding half less the sign bit of the
sum and saturates, so the results are those of the formulas. In a row stage
the coefficients are constants, passed to ``dsc_cmul`` as parameters so that
synthesis reduces each product to the additions its constant needs. The
three-product form of ``dsc_cmul`` gives the same results and needs more area
in the transforms.

Accuracy
--------

Each rounding adds at most half a unit of its own LSB per component, and each
quantized twiddle errs by at most 2^−11 per component. The tables give the
error variance per output component of each rounding point, as (number of
errors reaching one output) × (variance of one error) × (gain to the
output)², with variance 1/12 for a product rounding and 1/8 for a shift of an
integer by one bit.

==================================================================  =======  ========
Forward rounding point, output LSB²                                 N = 256  N = 2048
==================================================================  =======  ========
column W_8 (odd rows only), 2M × 1/12 × 4^−S                        0.083    0.167
general twiddle, M × 1/12 × 4^−S                                    0.042    0.083
row stage r, Q_r × 1/8 × 4^−(S−1−r), each stage                     0.125    0.125
total                                                               0.500    0.750
==================================================================  =======  ========

==================================================================  =============  =============
Inverse rounding point, output LSB²                                 N = 256        N = 2048
==================================================================  =============  =============
row stage r, 8·Q_r × 1/8 × 4^−(4 + shifts after r), each stage      0.0039         0.0039
general twiddle, 8 × 1/12 × 4^−4                                    0.0026         0.0026
column W_8, 1/12 × 4^−4                                             0.0003         0.0003
total before the output step                                        0.015          0.019
output step                                                         ≤ 0.5 LSB,     ≤ 0.5 LSB,
                                                                    uniform        uniform
==================================================================  =============  =============

The twiddle quantization adds, per output component, a variance of
2·T·σ²·2^−22/3 for an output of RMS σ per component, where T = S is the number
of twiddle layers. For the forward output at 64 LSB input (in-band σ of about
345 at N = 256 and 490 at N = 2048) this is 0.06 and 0.15 LSB², and for the
inverse (σ = 64) 0.002 and 0.003 LSB².

The bound below holds for inputs with no saturation: for the forward
transform, complex samples with independent components of RMS up to 64 LSB,
white or band-limited, within the input range; for the inverse, spectra of the
forward output scale, such as a forward output multiplied by a response of
unit magnitude. Errors are taken against ``numpy.fft.fft(x)/2^SF`` and
``numpy.fft.ifft(X)·N/2^SI`` of the transform's own integer input. The bound
is 7σ of the total above, plus the half LSB of the output step for the
inverse, rounded up to a quarter LSB. The worst case adds the largest error of
every rounding point with aligned signs and holds for any input that does not
saturate. It excludes twiddle quantization, which grows with the input
amplitude.

=================================================  =======  ========
Error per component, output LSB                    N = 256  N = 2048
=================================================  =======  ========
forward, σ                                         0.75     0.95
forward, bound                                     5.25     6.75
inverse, σ before the output step                  0.13     0.14
inverse, bound                                     1.5      1.75
forward, worst case of rounding alone, any input   13.5     44.6
inverse, worst case of rounding alone, any input   3.4      6.2
=================================================  =======  ========
