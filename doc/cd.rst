CD compensation
===============

``dsc_cd`` removes chromatic dispersion from both polarizations by overlap-save
filtering in the frequency domain. Per polarization a framer cuts the FE
stream into blocks of N samples, eight rows of N/8, the forward transform
``dsc_fft`` turns each block into its spectrum, ``dsc_cd_hmul`` multiplies
every bin by the response H_CD, the inverse transform ``dsc_ifft`` returns to
time, and a deframer keeps the middle 10·P samples of each block and issues
them as CD words. One coefficient generator, ``dsc_cd_coef``, computes H_CD on
the fly for both polarizations.

.. code-block:: text

   s_fe_x -> framer -> fft -> hmul -> ifft -> deframer -> m_cd_x
                               ^
                 cfg -> coef --+   (one generator, same row to X and Y)
                               v
   s_fe_y -> framer -> fft -> hmul -> ifft -> deframer -> m_cd_y

The transforms are specified in ``fft.rst``. Sizes used below: HOP = 10·P,
OVL = N − HOP, ROW = N/8, LEAD = ceil(OVL/P), as in ``dsc_params.vh``.

.. list-table::
   :header-rows: 1

   * - Size (P/N)
     - OVL
     - ROW
     - LEAD
   * - 160/2048
     - 448
     - 256
     - 3
   * - 16/256
     - 96
     - 32
     - 6
   * - 20/256 (test size)
     - 56
     - 32
     - 3

Sign convention
---------------

Baseband spectra use the convention of ``numpy.fft``, with positive frequency
above the carrier. A fibre of dispersion D > 0 multiplies the spectrum by
exp(+j·π·D·L·λ²·f²/c). The receiver provisioned with CD_VALUE = +D multiplies
by exp(−j·π·D·L·λ²·f²/c), so +D cancels a fibre of +D and −D doubles it.

Words, blocks and rows
----------------------

Words are counted from the first FE word with ``s_fe_valid`` after the end of
the last reset, which is word 0. Sample 0 of a polarization is element 0 of
word 0. Block b contains samples 10·P·b − OVL to 10·P·b + 10·P − 1, where
samples before word 0 count as zero. Row j (0 to 7) of block b holds samples
S(b, j) = 10·P·b − OVL + j·ROW to S(b, j) + ROW − 1, sample S(b, j) + n in
lane n.

Row j is complete when the word holding its last sample arrives, word
10b + C_j. It leaves the framer on word 10b + E_j, the first word at or after
completion at which the row before it has left:

- E_0 = max(C_0, 0), E_j = max(C_j, E_(j−1) + 1) for j = 1 to 7.

Because C_7 = 9 at every size with ROW ≥ P, the pattern repeats every hop and
every row of block b leaves during hop b.

.. list-table::
   :header-rows: 1

   * - Size
     - Word of first sample, 10b +
     - Start offset in word
     - C_j
     - E_j
   * - 160/2048
     - −3, −2, 0, 2, 3, 5, 6, 8
     - 32, 128, 64, 0, 96, 32, 128, 64
     - −2, 0, 1, 3, 5, 6, 8, 9
     - 0, 1, 2, 3, 5, 6, 8, 9
   * - 16/256
     - −6, −4, −2, 0, 2, 4, 6, 8
     - 0 for every row
     - −5, −3, −1, 1, 3, 5, 7, 9
     - 0, 1, 2, 3, 4, 5, 7, 9
   * - 20/256
     - −3, −2, 0, 2, 3, 5, 6, 8
     - 4, 16, 8, 0, 12, 4, 16, 8
     - −2, 0, 1, 3, 5, 6, 8, 9
     - 0, 1, 2, 3, 5, 6, 8, 9

At full size row 6 of block b and row 0 of block b+1 complete in the same word
(10b+8), and row 0 waits until word 10b+10. At the reduced size rows 5, 6
and 7 of block b complete in the same words as rows 0, 1 and 2 of block b+1.

Framer
------

``dsc_cd_framer`` does not copy rows into a queue. It keeps the last D words
in a shift register, and on a word where a row leaves it takes that row
directly from the window formed by the D stored words and the incoming word.
A row that is complete but has not yet left therefore stays available in the
window until it leaves. The queue is this window, and its depth D is the
largest E_j − F_j, where F_j is the word of the row's first sample.

.. list-table::
   :header-rows: 1

   * - Size
     - D (stored words)
     - Window (samples)
     - Row start in window, j = 0..7
     - Rows waiting, at most
   * - 160/2048
     - 3
     - 640
     - 32, 128, 224, 320, 256, 352, 288, 384
     - 1
   * - 16/256
     - 6
     - 112
     - 0, 16, 32, 48, 64, 80, 80, 80
     - 3
   * - 20/256
     - 3
     - 80
     - 4, 16, 28, 40, 32, 44, 36, 48
     - 1

Window sample 0 is the first sample of word w − D when word w arrives, and
the incoming word occupies the last P samples. "Rows waiting" counts rows
complete after a word and not yet left.

A stored word that has not been written since the reset reads as zero, so
block 0 sees zeros for every sample before word 0. The framer counts its
words from the first valid word after reset and emits nothing before it.
Block b takes the epoch on ``s_epoch`` of word 10b − LEAD, the word carrying
its first sample. Block 0 has epoch 0.

.. list-table:: ``dsc_cd_framer #(P, N, W = DSC_FE_W)``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst``, ``tick``
     - in
     - 1
     - clock, synchronous reset, word-time enable
   * - ``s_valid``
     - in
     - 1
     - a word is on ``s_data``, taken on this tick; high on every tick from
       word 0 until the next reset
   * - ``s_epoch``
     - in
     - 2
     - epoch of the word
   * - ``s_data``
     - in
     - 2·P·W
     - P complex samples, element 0 the earliest
   * - ``m_valid``
     - out
     - 1
     - a row is on ``m_data``, loaded on the tick of word 10b + E_j
   * - ``m_row``
     - out
     - 3
     - row index j
   * - ``m_epoch``
     - out
     - 2
     - epoch of the row's block
   * - ``m_data``
     - out
     - 2·ROW·W
     - the row, element n = sample S(b, j) + n

Outputs are registered and change only on ticks, so a consumer takes row j
of block b on the tick of word 10b + E_j + 1.

Coefficient generator
---------------------

The response at bin k is H(k) = exp(−j·2π·β·(f_k − δ)²), with f_k the
centred bin index (k for k < N/2, k − N otherwise, as ``numpy.fft.fftfreq``
times N), δ = CD_DELTA in bins and β = CD_VALUE × CD_SCALE in turns per bin².
Bin k = k1 + 8·k2 sits in forward output row k1, lane k2.

The phase is computed modulo one turn in exact integer arithmetic on a β
truncated to 32 fraction bits. The arithmetic, with all fields taken from one
committed set:

1. ``v`` = CD_VALUE[17:0] signed, ``s`` = CD_SCALE[31:0] unsigned,
   ``d`` = CD_DELTA[11:0] signed.
2. ``βF`` = floor(v·s / 2^20) mod 2^32, β in units of 2^−32 turn per bin².
3. ``dh`` = floor(d/8), ``dl`` = d − 8·dh (0 to 7), ``ms`` = −N/16 − dh.
4. Lane k2 has j = (k2 + N/16) mod ROW and m = ms + j, which is k2 − dh for
   k2 < N/16 and k2 − ROW − dh otherwise, so that f_k − δ = 8·m + r with
   r = k1 − dl.
5. Per lane: ``slope`` = 16·βF·m mod 2^32 and ``base`` = 64·βF·m² mod 2^32,
   kept as ``slope14`` = floor(slope/2^18) and ``base14`` = floor(base/2^18).
6. Per row: r = k1 − dl (−7 to 7) and ``row14`` = floor((βF·r² mod 2^32)/2^18).
7. Per bin: θ = (base14 + ((r·slope14) mod 2^14) + row14 + 8) mod 2^14 and
   ψ = floor(θ/16), 10 bits, the phase in 1/1024 turn rounded to nearest.
8. o = floor(ψ/128), f = ψ mod 128, g = f for even o and 128 − f for odd o.
   With the table c(g) = floor(256·cos(2π·g/1024) + 0.5) and
   s(g) = floor(256·sin(2π·g/1024) + 0.5) for g = 0 to 128:

   .. list-table::
      :header-rows: 1

      * - o
        - 0
        - 1
        - 2
        - 3
        - 4
        - 5
        - 6
        - 7
      * - cos
        - c(g)
        - s(g)
        - −s(g)
        - −c(g)
        - −c(g)
        - −s(g)
        - s(g)
        - c(g)
      * - sin
        - s(g)
        - c(g)
        - c(g)
        - s(g)
        - −s(g)
        - −c(g)
        - −c(g)
        - −s(g)

9. The phase term is e = (cos, −sin), 10 bits signed per component, with
   1.0 = 256.
10. The magnitude is T(a) at the bin distance a = |8·m + r| = |f_k − δ|
    (below), with 1.0 = 1024, and the coefficient is
    h = (rnd(T·e_re, 10), rnd(T·e_im, 10)), 10 bits signed per component,
    with 1.0 = 256. The product is rounded once, at the width of h.
    T = 1024 gives h = e exactly and T = 0 gives h = 0.

Before truncation the sum in step 7 is β·(8m + r)² = 64·β·m² + 16·β·m·r + β·r², so the cross
term is carried per lane by ``slope14``. Against the exact β·(f_k − δ)² the
phase errs by less than 2^−32·(f_k − δ)² turn from the truncation of β (a
dispersion error below 2^20/CD_SCALE ps/nm, 0.06 ps/nm at the full-size reset
scale), less than 9·2^−14 turn from the 14-bit terms, and at most 2^−11 turn
from the rounding to ψ. The table entries err by at most half an LSB of 256.
The table is generated by ``scripts/gen_cd_sincos.py`` into
``rtl/include/dsc_cd_sincos.vh``, which holds c(g) in 9 bits and s(g) in
8 bits, both unsigned.

As a multiplicative error on the spectrum, the table contributes a mean
square of 2·(1/12)/256² = 2.5·10^−6, the rounding to ψ
(2π·2^−10)²/12 = 3.1·10^−6 and the 14-bit terms about 0.5·10^−6, so about
6.2·10^−6 in all. On a signal of σ FE LSB per component this adds
6.2·10^−6·σ² LSB² per component to the CD output, 0.025 LSB² at σ = 64.

Receive matched filter
----------------------

The coefficient row also carries the receive matched filter, because a
15-tap T/2 equalizer cannot realize a root-raised-cosine filter of roll-off
0.1. The magnitude is the root-raised-cosine response of the 32 GBd,
0.1 roll-off pulse, centred on δ like the phase. With u = 2a/N, the distance
in units of the symbol rate,

.. code-block:: text

   A(u) = 1                        u ≤ 0.45
   A(u) = cos(5π·(u − 0.45))       0.45 < u < 0.55
   A(u) = 0                        u ≥ 0.55
   T(a) = round(1024·A(2a/N))      round half away from zero, no entry is a tie

which is the square root of the raised-cosine taper. T is 1024 up to the band
start BS and 0 above the band end BE, where BS and BE are the first and last
a with 0 < T(a) < 1024:

.. list-table::
   :header-rows: 1

   * - N
     - BS
     - BE
     - entries
     - edge lanes
   * - 2048
     - 463
     - 563
     - 101
     - 76 of 256
   * - 256
     - 58
     - 70
     - 13
     - 12 of 32

The table T(BS) to T(BE) is a constant table in
``rtl/include/dsc_cd_rrc_table.vh``, generated by ``scripts/gen_cd_rrc.py``
for N = 256 and 2048. The generator stops if an entry lies within 10^−6 of a
rounding tie, and with ``--check`` it fails if the file differs from the
formula.

The table is applied only in the edge lanes, the lanes that the band can
reach while |δ| ≤ DM = 3·N/64 (96 bins or 3 GHz at full size, 12 bins at the
reduced size). Lane k2 holds the bins f_k = k1 + 8·k2 (centred, k1 = 0 to 7).
It is

- an edge lane if BS − DM ≤ |f_k| ≤ BE + DM for some k1, and uses T(a);
- an inner lane if |f_k| < BS − DM for every k1, and uses T = 1024;
- an outer lane otherwise (every |f_k| > BE + DM), and uses T = 0.

An edge lane forms a = |f_k − δ| as the absolute value of its bin at k1 = 0
plus the shift k1 − δ, which all lanes share, and looks T up in the table
only for BS ≤ a ≤ BE. For |δ| ≤ DM the classes give T(a) in every lane. For
a larger |δ| the inner and outer lanes keep their constant, which is the
coefficient as defined here and not an error. The filter cannot be switched off. The
equalizer start, the levels of every later unit and the reset values are set
for it, and without it the QPSK chain does not reach theory over AWGN.

A is at most 1, so |h| ≤ |e| ≤ 256 and h fits its 10 bits. The
rounding of T·e adds at most half an LSB of h in the edge lanes only.
The power centroid of the coarse offset estimate is taken before the
multiply (``tone.rst``), because A², centred on the present δ, would pull it
back towards δ. The tone matrices and the CD estimator's cost are taken after
the multiply, from the filtered spectrum.

Preparation and coefficient sets
--------------------------------

The generator holds two coefficient sets. Each has ``base14`` and ``slope14``
for every non-outer lane, βF, δ and the epoch it was prepared for. A request names
the row k1 and the epoch of the block, and the generator answers from the set
of that epoch. While one set serves the current blocks, a new set is prepared
in the other.

``s_load`` captures the committed fields and ``s_load_epoch`` into a holding
register and marks a preparation pending. The next ``s_start`` begins it, and
it writes the other set than the previous preparation. While ``rst`` is
asserted the holding register loads the committed fields continuously as
epoch 0 with a preparation pending, and the next preparation goes to set 0.

.. list-table:: Preparation, in ticks after the start tick S
   :header-rows: 1

   * - Tick
     - Step
   * - S
     - partial products of v·s, and ms
   * - S+1
     - v·s as a part below 2^−30 turn and a part above it, ms²
   * - S+2
     - βF
   * - S+3
     - partial products of βF·ms and βF·ms²
   * - S+4
     - base and slope at m = ms into seed unit 0; βF, δ and epoch into the
       set
   * - S+5 to S+4+LV
     - doubling tree: at level l seed units g = 2^l to 2^(l+1)−1 take the
       values at m = ms + 8·g from unit g − 2^l
   * - S+5+LV to S+8+LV
     - every seed unit steps through its eight lanes, two lanes per tick
   * - from S+9+LV
     - the set answers requests

There are ROW/8 seed units and LV = log2(ROW/8) levels, so a set is ready 14
ticks after the start at full size and 11 at N = 256. A seed unit whose eight
lanes are all outer lanes (10 of 32 at full size, none at N = 256) seeds the
units below it in the tree but does not step through its lanes.

Inside ``dsc_cd`` the load is on the word carrying the first sample of block b (10b − LEAD) when
its epoch differs from the epoch of the last load, and the start is on the
first word of hop b (10b, ``s_fe_first``). Block b's first coefficient request
is on the tick of word 10b + 24 at full size and 10b + 21 at the reduced size,
so a set is ready 10 ticks before it is first used. Counted from the latch
point, word 10b − LEAD, the set is ready after 14 + LEAD words at full size
and 11 + LEAD at the reduced size (17 in both cases), while block b's first
multiply is on word 10b + 29 (full size) or 10b + 26 (reduced size), 32 words
after the latch point. The committed set is
frozen from the latch point until the last unit has loaded it, so the fields
seen at the load are those of block b. A preparation occupies the seed units
from S+4 to S+8+LV, so two starts must be at least 5 + LV ticks apart, which
the one start per hop satisfies.

Two changes must be at least two blocks apart, because the set prepared for
block b is written while block b − 1 still reads the other set. The commit
tracker keeps consecutive commits much further apart. The only case of
changes in consecutive blocks is a reset (block 0) followed by a commit that
takes effect at block 1, which uses the two sets in turn.

.. list-table:: ``dsc_cd_coef #(P, N)``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst``, ``tick``
     - in
     - 1
     - clock, synchronous reset, word-time enable
   * - ``cfg_cd_value``, ``cfg_cd_scale``, ``cfg_cd_delta``
     - in
     - 32 each
     - committed CD fields
   * - ``s_load``
     - in
     - 1
     - capture the fields and ``s_load_epoch`` on this tick
   * - ``s_load_epoch``
     - in
     - 2
     - epoch of the captured fields
   * - ``s_start``
     - in
     - 1
     - start the pending preparation on this tick (taken only on a tick
       after the load)
   * - ``s_req_valid``
     - in
     - 1
     - a row request on this tick
   * - ``s_req_row``
     - in
     - 3
     - row k1
   * - ``s_req_epoch``
     - in
     - 2
     - epoch of the set to use
   * - ``m_valid``
     - out
     - 1
     - a coefficient row is on ``m_coef``
   * - ``m_row``
     - out
     - 3
     - row k1 of the request
   * - ``m_epoch``
     - out
     - 2
     - epoch of the request
   * - ``m_coef``
     - out
     - 2·ROW·10
     - element k2 = h at bin k1 + 8·k2

A request taken on tick τ is answered on ``m_*`` after tick τ + 4, so the
H multiply takes it on tick τ + 5. A request for an epoch must come on or
after tick S + 9 + LV of that epoch's preparation, and the set is read up to
tick τ + 3.

.. list-table:: Answer of a request taken on tick τ
   :header-rows: 1

   * - Tick
     - Edge lanes
     - Inner lanes
   * - τ
     - set select, row offset r and r², shared
     - same
   * - τ + 1
     - row term βF·r², shared, and the cross term
     - row term
   * - τ + 2
     - phase θ and ψ, and the shift k1 − δ, shared
     - cross term
   * - τ + 3
     - e from the sine and cosine table, and T(a)
     - phase θ and ψ
   * - τ + 4
     - h = (rnd(T·e_re, 10), rnd(T·e_im, 10)) into ``m_coef``
     - e into ``m_coef``

Inner lanes run one tick behind the edge lanes on copies of the shared terms,
so that neither class holds a second copy of its coefficient. Outer lanes
drive zero and have no sets, no phase and no table.

H multiply
----------

``dsc_cd_hmul`` multiplies each forward output row by the coefficient row of
the same k1. With X the forward output (14 bits) and h the coefficient
(10 bits, 1.0 = 256), using ``rnd`` and ``sat`` of ``fft.rst``:

- Y_re = sat(rnd(X_re·h_re − X_im·h_im, 8), 14)
- Y_im = sat(rnd(X_re·h_im + X_im·h_re, 8), 14)

The shift of 8 removes the fraction bits of h, so Y has the scale of X.

Each lane forms X_re + X_im, h_re + h_im and h_im − h_re and takes three
products in ``dsc_cmul``: k1 = (X_re + X_im)·h_re, k2 = X_re·(h_im − h_re)
and k3 = X_im·(h_re + h_im), so that the real part is k1 − k3 and the
imaginary part k1 + k2. The sums are exact, so Y is the same as with four
products. The first product is 15 by 10 bits and the other two 14 by
11 bits. The products are registered on the tick the forward row is taken,
and Y is registered on the next tick, where the inverse transform takes it one
tick later. Valid and tag pass through with the data.

.. list-table:: Widths per component
   :header-rows: 1

   * - Point
     - Width
   * - FE samples, framer rows, forward input (IN_W)
     - 10
   * - forward output (OUT_W), H multiply input
     - 14
   * - coefficient
     - 10, 1.0 = 256
   * - H multiply output, inverse input (IN_W)
     - 14
   * - inverse output (OUT_W), deframer, CD output
     - 10

With SF + SI = log2 N the pair of transforms has unity gain, so the CD output
has the scale of the FE input. The tag of both transforms carries the block
epoch in bits 1:0, bits 3:2 are zero.

Forward rows
------------

``dsc_cd`` also presents the forward output rows of both polarizations, the
rows that the H multiply takes, for the power centroid of the coarse offset
estimate (``tone.rst``). The rows have the widths and the element order of
the spectrum port ``m_spec_*``, and they come before the H multiply, so they
carry neither the dispersion phase nor the matched filter.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_fwd_valid``
     - out
     - 1
     - a forward row is on ``m_fwd_x`` and ``m_fwd_y``
   * - ``m_fwd_row``
     - out
     - 3
     - bin row k1, in the emission order of the forward transform
   * - ``m_fwd_epoch``
     - out
     - 2
     - epoch of the row's block
   * - ``m_fwd_x``, ``m_fwd_y``
     - out
     - 2·ROW·14 each
     - element k2 is bin k = k1 + 8·k2 of the forward output, 14 bits per
       component

The port is the output register of the forward transform. A row is on
``m_fwd_*`` during the tick on which the H multiply takes it, two ticks
before the multiplied row of the same bins is on ``m_spec_*``. A consumer
that registers it takes bin row q of block b on tick T + L_F, where T is the
tick on which the forward transform took input row 8b + 7 + q.
``m_spec_valid`` repeats ``m_fwd_valid`` two ticks later, and the
transform drops rows in flight on a reset as stated in ``fft.rst``.

Deframer
--------

``dsc_cd_deframer`` stores each incoming row n1 in slot n1 mod 4, so four rows
are held. Word i (0 to 9) of block b holds the kept samples t = i·P to
i·P + P − 1, which are block samples OVL/2 + t. Element p of word i is taken
from the slot of row floor((OVL/2 + i·P + p)/ROW), lane (OVL/2 + i·P + p) mod
ROW. Samples 0 to OVL/2 − 1 and the last OVL/2 of every block are discarded.

The first row taken after a reset must be row 0 of block 0. If it is taken on
tick T0, word 10b + i is loaded on ``m_*`` on tick T0 + 3 + 10b + i, and
``m_valid`` stays high on every tick from then on. Row n of block b must be
taken before the first word that reads it is loaded, and the row that next
uses its slot (row n + 4, or row n − 4 of block b + 1) no earlier than the
tick that loads the last word that reads row n. Both the pattern of the framer
(row j of block b taken on 10b + E_j + 1) and the pattern of the inverse
transform inside ``dsc_cd`` meet these limits at every size with the delay
of 3.

``m_first`` is high on word 10b. ``m_epoch`` is ``s_epoch`` of row 0 of the
block, so the framer's epoch rule carries through.

.. list-table:: ``dsc_cd_deframer #(P, N, W = DSC_CD_W)``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst``, ``tick``
     - in
     - 1
     - clock, synchronous reset, word-time enable
   * - ``s_valid``
     - in
     - 1
     - a row is on ``s_data``, taken on this tick
   * - ``s_row``
     - in
     - 3
     - sample row n1
   * - ``s_epoch``
     - in
     - 2
     - epoch of the row's block (read on row 0)
   * - ``s_data``
     - in
     - 2·ROW·W
     - the row, element n2 = block sample n1·ROW + n2
   * - ``m_valid``
     - out
     - 1
     - a word is on ``m_data``
   * - ``m_first``
     - out
     - 1
     - word 10b, the first of a block
   * - ``m_epoch``
     - out
     - 2
     - epoch of the block
   * - ``m_data``
     - out
     - 2·P·W
     - P complex samples, element 0 the earliest

Connected directly to the framer (same W), the deframer loads output word w
on the tick of input word w + 4, and output sample 10·P·b + t is input sample
10·P·b − OVL/2 + t.

Timing and latency
------------------

All times are ticks, named by the FE word taken on that tick. L_F and L_I are
the transform latencies of ``fft.rst`` (19 and 20 at N = 2048, 16 and 17 at
N = 256).

.. list-table::
   :header-rows: 1

   * - Event
     - Tick
   * - row j of block b into the forward transform
     - 10b + E_j + 1
   * - forward output row number q of block b (k1 = bitrev3(q)) into the H
       multiply
     - the input row 8b + 7 + q was taken on tick T, plus L_F
   * - coefficient request for that row
     - 5 ticks earlier
   * - same row into the inverse transform
     - 2 ticks later than into the H multiply
   * - CD word w on ``m_cd_*``
     - loaded on the tick of FE word w + Λ

The latency follows from the schedule. Row 0 of block b reaches the
deframer when the inverse takes bin row 7 of block b, which the forward
transform released when it took framer row 6 of block b + 1, on tick
10b + 10 + E_6 + 1. Adding L_F, the two ticks of the H multiply, L_I and the
three ticks of the deframer gives

- Λ = 16 + E_6 + L_F + L_I, with E_6 = 10 − ceil((ROW + 1)/P) at every size
  listed here,
- and with L_F = 7 + 3·S, L_I = 8 + 3·S and S = ceil(log2(ROW)/2) from
  ``fft.rst``, Λ = 41 + 6·S − ceil((ROW + 1)/P).

.. list-table::
   :header-rows: 1

   * - Size
     - Λ, FE word to CD word
     - First coefficient request of block b
   * - 160/2048
     - 63
     - 10b + 24
   * - 16/256
     - 56
     - 10b + 21
   * - 20/256
     - 57
     - 10b + 21

So CD word w is taken by the next unit on the tick of FE word w + Λ + 1. CD
output sample 10·P·b + t corresponds to FE sample 10·P·b − OVL/2 + t, and CD
word 0, the first with ``m_cd_valid``, holds samples whose inputs partly lie
before word 0 and count as zero.

Epochs and first
----------------

Block b is processed with the committed set seen on the word carrying its
first sample, word 10b − LEAD, and carries that word's epoch. Block 0 uses
the set committed at the end of the reset, as epoch 0. The epoch travels as
the transform tag and leaves as ``m_cd_epoch`` on all ten words of the
block, and ``m_cd_first`` marks word 10b.

Reset
-----

``rst`` clears every valid bit, the word counters and the deframer's start,
and the framer's record of which stored words are written, so the overlap of
block 0 is zero. The transforms drop rows in flight as stated in ``fft.rst``.
The coefficient generator forgets both sets, loads the committed set as epoch
0 during the reset and prepares it from word 0, which is ready from tick 14
(full size) or 11 (reduced), well before block 0's first request on tick 24
or 21. ``m_cd_valid`` is low until CD word 0. Pipeline data registers are
not reset.

Assertions
----------

Bound checkers in ``rtl/sva`` compile into every simulation:

- ``dsc_cd_framer_chk``: a row leaves exactly on the first word at which it is
  complete and the row before it has left, rows leave in order, and every
  row holds the samples S(b, j) to S(b, j) + ROW − 1 of a shadow copy of the
  input (zero before word 0); a tagged input sample leaves once in every
  block that holds it; ``s_valid`` stays high once set.
- ``dsc_cd_deframer_chk``: rows arrive in order, word 0 is loaded three ticks
  after the first row, every word holds the block samples of the rule above
  taken from a shadow copy of the rows, a tagged block sample leaves once if
  it is kept and never if it is discarded, ``m_first`` marks word 10b, and
  ``m_valid`` stays high once set.
- ``dsc_cd_coef_chk``: every request is answered from a ready set of its own
  epoch, that set stays ready with the same epoch through the three ticks
  after the request that read it, and a preparation seeds only after the previous one has written its
  last lanes.
- ``dsc_cd_chk``: ``s_fe_first`` marks words 10b; the coefficient row and
  epoch match the forward output row and tag on every tick; both
  polarizations run in step; CD word w is loaded on the tick of FE word
  w + Λ with Λ from the expression above, and ``m_cd_first`` marks word 10b.

The checkers check nothing until they have seen ``rst`` asserted, because
simulations start from random register values.
