Spectral tone
=============

``dsc_tone`` works on the spectra of both polarizations. Per block it forms
two 2x2 clock-tone matrices from the output of the H_CD multiply, one over a
narrow and one over a wide range of roll-off bins. Over a window of blocks it
estimates the coarse frequency offset δ from the centroid of the power
spectrum of the forward transform's output, taken before the multiply because
the multiply carries the receive matched filter centred on the present δ and
would pull the centroid halfway back towards it (48 bins instead of 96 at
+3 GHz from δ = 0 at full size). The wide matrix drives Clock recovery, and
the CD estimator scores candidates with the narrow matrix in its coarse pass
and the wide one in its fine pass.

All values are integers. ``rnd`` and ``sat`` are those of FFT and IFFT,
Arithmetic, ``>>`` is an arithmetic shift, ``floor`` rounds towards minus
infinity and ``mod`` gives a result in 0 to m−1. Times are ticks, named by the
FE word that ``dsc_cd`` takes on the same tick. Every register of the unit
changes only on a tick or while ``rst`` is asserted.

Spectrum port
-------------

``dsc_cd`` presents the output of its H multiply on ``m_spec_*``, the rows that
enter the inverse transform, in the emission order of the forward transform.

===========================  ===  ==============  ==============================================
Port of ``dsc_cd``           Dir  Width           Description
===========================  ===  ==============  ==============================================
``m_spec_valid``             out  1               a bin row is on ``m_spec_x`` and ``m_spec_y``
``m_spec_row``               out  3               bin row k1, in the order 0, 4, 2, 6, 1, 5, 3,
                                                  7 within a block
``m_spec_epoch``             out  2               epoch of the row's block
``m_spec_x``, ``m_spec_y``   out  2·ROW·14 each   element k2 is bin k = k1 + 8·k2 of X or Y,
                                                  the value Y of the H multiply
===========================  ===  ==============  ==============================================

Bin k has the centred index f_k = k for k < N/2 and k − N otherwise. Bins k
and k + N/2 share row k1, in lanes k2 and k2 + ROW/2, so a row holds every
pair that the tone needs. Row k1 = 0 is the first row of a block and k1 = 7
the last.

The port is the register of the H multiply, so it is loaded on the tick after
the H multiply takes the forward row. Bin row q of block b (in emission order)
is on ``m_spec_*`` after tick T + L_F + 1, where T is the tick on which the
forward transform took input row 8b + 7 + q (CD compensation, Timing and
latency), and the tone takes it on tick T + L_F + 2. For the last row of
block b this tick is

- t7(b) = 10b + 13 + E_6 + L_F, which is 10b + 40 at full size and 10b + 36
  at the reduced size.

``m_spec_valid`` is high on exactly the eight ticks that carry the rows of a
block that started after the last reset. The forward rows (``m_fwd_*``, CD
compensation, Forward rows) have the widths and element order of
``m_spec_*`` and lead the multiplied rows of the same bins by two ticks, with
the same row number and epoch.

Fields
------

The tone uses ``TONE_CTRL`` and ``CD_DELTA``. It loads both from the committed
set when it takes row k1 = 0 of a block whose epoch differs from its own, and
processes that block with them. While ``rst`` is asserted it loads them
continuously and sets its epoch to 0, and the load continues for three cycles
after the end of the reset, so a reset of any length loads the committed set
of that time. A committed set that changes after the reset reaches the unit
only with a new epoch. The load takes the fields from a three-stage
preparation pipeline that advances on every tick, so the committed words must
be stable for three ticks before the row that loads them. The commit path
ensures this, because a commit is latched many ticks before its block's first
spectrum row.

==================================  ==============================================================
Symbol                              Value
==================================  ==============================================================
δ                                   ``CD_DELTA[11:0]``, signed, in bins
WL, lanes in the tone window        16 at full size, 4 at the reduced size (ROW/16, at least 4)
W_max                               4·WL − 8, which is 56 at full size and 8 at the reduced size
W_w, wide half-width                min(``TONE_CTRL.WIDE``, W_max)
W_n, narrow half-width              min(``TONE_CTRL.NARROW``, W_w)
A, centroid window                  2^A blocks, A = ``TONE_CTRL.AVG`` limited to 1 to 8
c, tone centre                      N/4 + δ
==================================  ==============================================================

The reset half-widths are 8 and 51 bins at full size (51 bins is the upper
roll-off edge of a 0.1 roll-off signal, ±0.05·Rs) and 1 and 6 bins at the
reduced size, and the reset windows are 256 and 64 blocks.

Clock-tone matrices
-------------------

The tone window is a run of WL lanes in the lower half of the row, starting at

- base = clamp(floor((c − W_w)/8), 0, ROW/2 − WL).

In every row of the block the tone takes lanes base to base + WL − 1 and their
partners ROW/2 higher. Each component is rounded to 12 bits:

- a_p(k) = sat(rnd(X_p(k), 2), 12) for p = x, y and both parts.

The range of half-width W holds the bins

- K(W) = {k = k1 + 8·k2 : base ≤ k2 < base + WL, c − W ≤ k ≤ c + W}

and the matrix over it is, for p and q in x, y,

- C_pq(W) = Σ over k in K(W) of a_p(k)·conj(a_q(k + N/2)).

The tone forms C(W_n), the narrow matrix, and C(W_w), the wide matrix. Each
sum is exact and fits in 32 bits signed (at most 8·WL bins of at most 2^23 per
part). The window holds the whole range whenever base is not clamped, because
W_w ≤ 4·WL − 8, and bins of the range that a clamped window misses are left
out.

A bin k in the lower half pairs with k − N/2 in the numpy order, which is bin
k + N/2 here. For the clock tone of a signal at baud rate Rs = fs/2 this is the
pair (f, f − Rs) across the upper roll-off edge, so c = N/4 is the edge of a
signal without offset and c moves with δ.

Centroid and offset estimate
----------------------------

The centroid uses a rotating quarter of the lanes. In block b (counted from 0
after the last reset on the forward rows, so that a block counts once its
forward row 7 is taken) let s = b mod 4. In every row the lanes k2 = 4·i + s
for i = 0 to ROW/4 − 1 are taken, so that four consecutive blocks cover every
bin once. For each such lane, with m_i = i for i < ROW/8 and m_i = i − ROW/4
otherwise:

- e_p = sat(rnd(F_p(k), 4), 10) per component, where F_p(k) is the forward
  transform's output at bin k,
- P = e_x,re² + e_x,im² + e_y,re² + e_y,im², and P' = floor(P/64),
- P'' = max(P' − F_b, 0), with the floor F_b below,
- f = k1 + 8·s + 32·m_i, which is the centred index f_k of the lane.

Let U_b = Σ P' over the eight rows of block b and every lane of its subset,
taken before the floor. The floor of block b is

- F_b = floor(U_(b−2) / 2^(log2 N + 1)), with U_(−1) = U_(−2) = 0 after a
  reset,

which is one eighth of the mean P' of a lane and row of block b − 2. It lies
far above the noise outside the signal band and well below the power inside
it, so the noise spread over the whole sampled band no longer pulls the
centroid towards zero, and the scatter rises by only about 7 %. The block two
back is taken because the sum of block b − 1 is complete only after the first
row of block b has passed the floor. Field loads and window starts do not
clear U.

A window is 2^A consecutive blocks. The first window starts at the block of a
field load and windows follow one another until the next load, which starts a
new window and drops the partial one. Over a window

- S0 = Σ P'' (unsigned, at most 2^31 at A = 8) and
- T = Σ f·P'' (signed, at most 2^41 in magnitude).

The estimate is

- δ_est = 0 when S0 = 0, and otherwise
- δ_est = sign(T) · min(floor((2·\|T\| + S0)/(2·S0)), N/8 − 1),

which is T/S0 rounded half away from zero and limited to ±255 bins at full
size and ±31 at the reduced size. The division is sequential, one quotient bit
per tick, and exact. ``TONE_DELTA`` holds δ_est and ``TONE_POWER`` holds S0.

Over a band of B bins sampled M times in a window the estimate has a standard
deviation of about B/√(12·M) bins, and a block gives N/2 samples. For the
0.1 roll-off band (B of about 1,130 and 140 bins) the reset windows of 256
blocks at full size and 64 at the reduced size give about 0.7 and 0.65 bin
with the floor and the rounding to whole bins. The full-size window is 2,560 cycles, a small part of the
40,000 cycles allowed for carrier lock with the CD provisioned. An error of
one or two bins (31 to 63 MHz at full size) is well inside the capture range
of the frequency estimator.

The tone only estimates. The sequencer applies the estimate with one commit of
three fields: ``CD_DELTA`` = δ_est, which centres H_CD on f − δ and moves c,
and with it the tone window, by δ_est bins from the next block that uses the
commit; ``FOE_NCO.FREQ`` = δ_est·2^21/N, the value on ``m_delta_freq``, which
is the same offset in 2^−20 turn per symbol; and ``FOE_CTRL.PRELOAD`` = 1, so
the NCO starts from that frequency.

Timing
------

=========================  ==================================  ==================================
Tick                       Matrix path                         Centroid path
=========================  ==================================  ==================================
t − 2 (forward row taken)                                      subset lanes, rounding to 10 bits
t − 1                                                          squares
t (multiplied row taken)   window lanes, rounding to 12 bits   P, P' and P''
t + 1                      products                            lane sums of P'', m_i·P'' and P', level 1
t + 2                      complex sums, range masks, sums     lane sums, level 2
                           of lane pairs
t + 3                      lane sums, level 1                  lane sums, level 3
t + 4                      lane sums, level 2                  lane sums, level 4
t + 5                      block sums, output register on      lane sums, level 5
                           the last row
t + 6                                                          (k1 + 8·s)·Σ P'', lane sums of
                                                               m_i·P'', level 6, block sum U
t + 7                                                          window sums
t + 8, t + 9                                                   2·\|T\|, then 2·\|T\| + S0
t + 10 to t + 9 + Q                                            division, Q = log2 N quotient bits
t + 10 + Q                                                     limit and sign, ``m_delta``, status
=========================  ==================================  ==================================

Every lane sum is a pipelined reduction (``dsc_tone_tree``) whose levels add
groups of four and whose count of register levels is a parameter. A level past
the one that completes the sum holds it. At full size the matrix sums are
complete at level 2 and the centroid sums at level 3, so the centroid holds
its two lane sums for the two ticks by which the forward row leads and its row
meets the window flags of the multiplied row at tick t + 7. Delaying the two
sums costs about a hundred flip-flops at full size, where a delay of the
rounded subset lanes would cost 5,120. A third reduction of the same depth
sums P' for U, and the row sums of a block are added as they leave it, so
U_b is complete by tick t7(b) + 6 and F_b is set well before the first row of
block b + 2 reaches tick t.

The matrices of block b are on ``m_tone_*`` after tick t7(b) + 5 and are taken
by the clock recovery and the CD estimator on tick t7(b) + 6 (10b + 46 at full
size, 10b + 42 at the reduced size), and ``m_tone_valid`` is high for that one
tick interval. The estimate of a window whose last block is b is on
``m_delta`` and in ``TONE_DELTA`` after tick t7(b) + 10 + Q (t7(b) + 21 at
full size, t7(b) + 18 at the reduced size), and ``m_delta_valid`` is high on
that tick interval only.

``rst`` clears the valid bits, both block counts, the centroid window
position, the divider, both status words and the block sums U of the floor. The partial block and window
sums restart at the first row of a block and of a window. Rows in the pipeline
at a reset are dropped, so the first matrices after a reset belong to block 0.

Ports
-----

``dsc_tone`` has the parameters ``P`` and ``N``.

=========================================  ===  ========  ================================================
Port                                       Dir  Width     Description
=========================================  ===  ========  ================================================
``clk``, ``rst``                           in   1
``tick``                                   in   1         word-time enable
``s_spec_valid``, ``_row``, ``_epoch``     in   1, 3, 2   the spectrum port of ``dsc_cd``
``s_spec_x``, ``s_spec_y``                 in   2·ROW·14
``s_fwd_valid``, ``_row``, ``_epoch``      in   1, 3, 2   the forward-row port of ``dsc_cd``, two ticks
                                                          ahead; ``s_fwd_epoch`` is checked only
``s_fwd_x``, ``s_fwd_y``                   in   2·ROW·14
``cfg_tone_ctrl``, ``cfg_cd_delta``        in   32        committed words 0x130 and 0x188
``m_tone_valid``                           out  1
``m_tone_block``                           out  32        block index, from 0 after the last reset
``m_tone_epoch``                           out  2         epoch of the block
``m_tone_narrow``, ``m_tone_wide``         out  256       C_xx, C_xy, C_yx, C_yy: entry e (0 to 3) has
                                                          its real part at ``[64·e +: 32]`` and its
                                                          imaginary part at ``[64·e + 32 +: 32]``
``m_delta_valid``                          out  1
``m_delta``                                out  12        δ_est
``m_delta_freq``                           out  20        δ_est·2^21/N (a left shift by 21 − log2 N)
``stat_tone``                              out  64        status words 0x280 and 0x284
=========================================  ===  ========  ================================================

The bound checker (``dsc_tone_chk``) asserts that rows arrive in the order 0,
4, 2, 6, 1, 5, 3, 7, that every multiplied row was taken as a forward row with
the same row number and epoch two ticks earlier, that ``m_tone_valid`` follows
every row 7 by five ticks and ``m_tone_block`` counts by one, that the outputs
change only on ticks, and that ``m_delta_valid`` is a single tick interval
with ``m_delta`` within ±(N/8 − 1).
