Carrier recovery
================

``dsc_cpr`` removes the residual carrier phase that the NCO leaves. Symbol
positions are taken in groups of four, and every group gets one phase
estimate from a sliding window of groups centred on it, which reaches into
the neighbouring words on each side. In QPSK the estimate is the
Viterbi-Viterbi estimate over 7, 15 or 29 groups, as ``CPR_CTRL.VV_WINDOW``
selects. In 16QAM the symbols are first
scaled by a gain that holds their mean power at that of the grid, and the
estimate is found by a two-stage blind phase search (BPS) over 2·HB + 1
groups, thirteen with HB = 6:
16 coarse trial phases over a quarter turn, then 8 fine trial phases around
the coarse winner of each group. The estimates of a
word are unwrapped in parallel by a prefix sum of quarter-turn jumps, and the
quadrant is carried from word to word. Each symbol is rotated by the estimate
of its group, and the total phase removed (NCO plus carrier estimate) is
returned to the adaptation unit. A slip detector compares the unwrapped phase
with a second-order track of itself.

Both polarizations are processed alike and independently. The notation is
that of Frequency recovery. Every register changes only on a tick.

Group size and window
---------------------

The group size is four symbols. The Viterbi-Viterbi window is 7, 15 or 29
groups (28, 60 or 116 symbols), selected per word by ``VV_WINDOW``, and the BPS
window is 2·HB + 1 groups, with HB = 6 (13 groups, 52 symbols) from the
single parameter ``DSC_BPS_HALF`` of ``dsc_defs.vh``. Four divides P/2 at both sizes, leaves
two groups per word at the reduced size so that the parallel unwrapping is
exercised there, and keeps the phase walk inside a group negligible for
100 kHz lasers. One estimate per four symbols cuts the angle computations to
a quarter of one per symbol. A longer Viterbi-Viterbi window averages more
noise but follows the laser phase more slowly and tolerates less residual
frequency offset (see Window length).
The BPS window is longer than the shortest Viterbi-Viterbi window because the
16QAM metric is noisier per symbol. Through the whole chain at 1 dB above the
16QAM threshold the nine-group window slipped twice in 10^7 symbols on noise
events of the search, and thirteen groups removed both.

With NG = P/8 groups per word, group ``m`` of word ``w`` has the continuous
index ``n = NG·w + m``, counted over the words the unit takes. The window of
group ``n`` is groups ``n−H`` to ``n+H``. For BPS ``H`` is HB. For
Viterbi-Viterbi ``H`` is 3, 7 or 14 for ``VV_WINDOW`` 0, 1, and 2 or 3, taken
from the word that holds group ``n``, so the groups of one window may belong
to words with different fields. The timing is set by the longest window,
whatever the field: the unit reaches ``D = ceil(14/NG)`` words ahead (1 at
full size, 7 at the reduced size), so the estimate of a word is formed when
the word ``D`` words later arrives. The BPS window reaches ``DB =
ceil(HB/NG)`` words ahead (1 and 3 with HB = 6). ``DSC_BPS_HALF`` may be
set from 1 to 14. A larger value would reach further ahead than the
Viterbi-Viterbi window that sets the timing.

16QAM gain
----------

The blind phase search and the demapper slice at the levels ±d and ±3d of
``DEMAP_LEVEL.D``, but after radius-directed adaptation the grid of the
equalizer output sits below ``d`` by an amount that depends on the noise.
Every symbol of a 16QAM word is
therefore scaled at the input by the gain ``g`` of its polarization (12 bits
unsigned, 1.0 = 1024):

.. code-block:: text

   scale(x) = clamp((x·g + 512) >> 10, −511, 511)

Symbols of a QPSK word pass unscaled. The gain is the top 12 bits of a 24-bit
accumulator ``G``, which reset sets to 1024·2^12. With ``S`` =
``CPR_CTRL.GAIN_SHIFT`` of the word, every valid 16QAM word with ``S`` ≠ 0
forms from its scaled symbols

.. code-block:: text

   p = sum over m = 0 .. NG−1 of (zr[4m]² + zi[4m]²)    the first symbol of each group
   e = 10·NG·d² − p
   G <- clamp(G + (e >> S), 0, 2^24 − 1)                arithmetic shift

and the update is applied five ticks after the tick that takes the word, so
the word taken five ticks later is still scaled by the gain before it. ``S``
of 0 holds the gain. The loop drives the mean power, noise included, to that
of the grid, as a floating-point receiver normalizes its symbols. Its time
constant is about ``2^(S+22)/(20·NG·d²)`` words, which is 500 words for ``S``
= 4 at the reduced size and 410 words for ``S`` = 7 at full size with ``d`` =
57. The loop is outside the adaptation loop, and the total phase on the phase
bus does not depend on it.

Viterbi-Viterbi estimate
------------------------

For every symbol ``z = zr + j·zi`` of the input stage (a 16QAM word scaled by
its gain):

.. code-block:: text

   sr = clamp((zr² − zi² + 64) >> 7, −2047, 2047)
   si = clamp((2·zr·zi + 64) >> 7, −2047, 2047)
   ur = (sr² − si² + 128) >> 8                     −16368 .. 16368
   ui = (2·sr·si + 128) >> 8                       −32736 .. 32736

The group sum ``G[n]`` is the exact sum of ``u`` over the four symbols of the
group (18 bits). ``G`` of a word that is not valid is zero, and so is ``G`` of
every word before the first valid word after reset. The window sum is
negated, because the fourth power of a QPSK point lies at half a turn:

.. code-block:: text

   S[n] = −(G[n−H] + G[n−H+1] + ... + G[n+H])      23 bits

with ``H`` of the word that holds group ``n``. ``|S|`` is at most
29·130,944 = 3,797,376, below 2^22.

The window sums are formed as differences of a running sum rather than by an
adder tree per group. The unit keeps ``A``, the sum of ``G`` over every group
up to the previous word, modulo 2^23, and forms for every group of a word

.. code-block:: text

   R[n] = (A + G[NG·w] + ... + G[n]) mod 2^23
   S[n] = (R[n−H−1] − R[n+H]) mod 2^23              read as 23-bit signed

which equals the sum above because ``|S|`` < 2^22. Reset clears ``A``, and
``R`` of every group taken before the reset counts as zero. The sums of a word's groups
are a parallel prefix (Sklansky) of ``ceil(log2 NG)`` levels, so no chain of
additions runs along the positions. Per polarization, component and word the
window sums take 3·NG additions for the group sums, the prefix additions
(40 at full size, 1 at the reduced size), NG additions of ``A`` and NG
subtractions, and two 3-to-1 selections of 23 bits per group. At full size
that is 140 additions and 40 selections per component, against 180 additions
for the seven-group trees of sums and 620 for trees of 29 groups.

``S`` is brought to 12 bits as in Frequency recovery (``e = max(0, h − 10)``, ``x =
Sr >> e``, ``y = Si >> e``) and its angle is found by the CORDIC of
Frequency recovery with ``Z`` = 14 and 10 iterations, rounded to
``g = ((z + 8) >> 4) mod 1024``. The estimate is

.. code-block:: text

   θ[n] = g − 1024 if g ≥ 512, else g               −512 .. 511

in units of 1/4096 turn, which is a quarter of the angle of ``S``.

Window length
-------------

Over AWGN alone the Viterbi-Viterbi estimate of a window of ``L`` QPSK
symbols at ``ρ`` = Es/N0 has a phase error of variance

.. code-block:: text

   σ² = (16/ρ + 72/ρ² + 96/ρ³ + 24/ρ⁴) / (32·L)          rad²

because the noise of the fourth power of a unit symbol has the variance in
the brackets. The error raises the QPSK bit error rate by a factor of about
``1 + σ²·(a³ + a)·φ(a)/(2·Q(a))`` with ``a = √ρ`` and ``φ`` the normal
density. The estimate over 28, 60 and 116 symbols therefore costs a factor
of 1.16, 1.07 and 1.04 at 9 dB (1.20, 1.09 and 1.05 at 11 dB). The 99 %
interval of 636,800 bits at 9 dB spans about ±6.6 % of the theoretical rate,
so only the 29-group window keeps the cost inside it, and ``VV_WINDOW``
resets to 2. The laser phase noise of the reference channel (200 kHz
combined) adds about ``2π·Δν·T·L/12``, 0.0004 rad² over 116 symbols, which
is a third of the noise term at 1 dB above the QPSK threshold.

A residual offset ``f`` after the NCO turns the fourth power by ``4·f·T`` of
a turn per symbol. The window sum then shrinks by ``|sin(πx)/(πx)|`` with
``x = 4·f·L·T`` and vanishes at ``f = 1/(4·L·T)``, which is 286, 133 and
69 MHz for 7, 15 and 29 groups at 32 GBd. The estimate keeps its mean, but its
variance grows by the inverse square of that factor. The 29-group window keeps
0.87 of the sum at 20 MHz and 0.53 at 40 MHz. The NCO must therefore hold the
residual offset, and any single step of ``F``, well below 69 MHz, which is
why ``FOE_CTRL.SMOOTH`` should stay set while ``TRACK`` is (Frequency recovery).

Blind phase search
------------------

The search uses the inner 16QAM level ``d`` = ``DEMAP_LEVEL.D`` (see
Demapper), so the levels of a component are ±d and ±3d. Every symbol is
sliced with the ``d`` of its own word. ``s4(i)`` and ``s3(j)`` read ``i`` as a
4-bit and ``j`` as a 3-bit two's complement number (``s4(9)`` = −7,
``s3(5)`` = −3).

Rotation and distance
~~~~~~~~~~~~~~~~~~~~~

Trial rotations use tables of 10-bit signed entries scaled to 1.0 = 256.
For a symbol or rotated symbol ``x`` and a table entry ``(c, s)``:

.. code-block:: text

   rot(x, c, s) = ( (xr·c + xi·s + 128) >> 8,  (xi·c − xr·s + 128) >> 8 )

which is ``x·exp(−j·2π·φ/4096)`` for the entry of phase ``φ``. The result is
not clamped. For a scaled symbol (components within ±511) both
parts of a coarse rotation lie in −723 to 723, and so do the parts of a fine
rotation of that result, so 11 bits hold every value. The rounded entries
turn by their nominal phase to within 1.1/4096 turn, and the estimate is
always formed from the nominal phases.

The distance of a rotated symbol ``w`` to the nearest 16QAM point is formed
per component from its distance to the nearest of the four levels, clamped:

.. code-block:: text

   a(x)   = | |x| − d |      if |x| < 2·d
          = | |x| − 3·d |    otherwise
   e(x)   = min(a(x), 127)
   δ(w)   = (e(wr)² + e(wi)²) >> 4                 0 .. 2016

A component on a decision boundary (``x`` = 0 or ``|x|`` = 2·d) is equally far
from both levels, so the slicer needs no tie rule.

Coarse stage
~~~~~~~~~~~~

Coarse trial ``i`` (0 to 15) has the phase ``φc(i) = 64·s4(i)`` in units of
1/4096 turn, that is 0, 64, ..., 448, −512, −448, ..., −64, and the table entry

.. code-block:: text

   cc(i) = round(256·cos(2π·φc(i)/4096))
   sc(i) = round(256·sin(2π·φc(i)/4096))

.. list-table::
   :header-rows: 1

   * - ``i``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - ``cc``
     - 256
     - 255
     - 251
     - 245
     - 237
     - 226
     - 213
     - 198
   * - ``sc``
     - 0
     - 25
     - 50
     - 74
     - 98
     - 121
     - 142
     - 162

Entries 8 to 15 are ``cc(i) = cc(16 − i)`` and ``sc(i) = −sc(16 − i)`` for
``i`` = 9 to 15, and ``cc(8) = 181``, ``sc(8) = −181``. No entry is a tie.

For every symbol ``z`` of group ``n`` and every ``i``, the coarse trial is
``u_i = rot(z, cc(i), sc(i))``. The group metric ``C[n][i]`` is the exact sum
of ``δ(u_i)`` over the four symbols of the group (0 to 8,064), and the window
metric is

.. code-block:: text

   M[n][i] = C[n−HB][i] + C[n−HB+1][i] + ... + C[n+HB][i]     0 .. 104,832 (HB = 6)

``C`` of a word that is not valid is zero, and so is ``C`` of every word before
the first valid word after reset. The coarse winner ``b[n]`` is the ``i`` with
the least ``M[n][i]``, and of several equal minima the least ``i``.

Fine stage
~~~~~~~~~~

Fine trial ``j`` (0 to 7) has the offset ``φf(j) = 8·s3(j)``, that is 0, 8,
16, 24, −32, −24, −16, −8, and the table entry

.. code-block:: text

   cf(j) = round(256·cos(2π·φf(j)/4096))
   sf(j) = round(256·sin(2π·φf(j)/4096))

.. list-table::
   :header-rows: 1

   * - ``j``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - ``cf``
     - 256
     - 256
     - 256
     - 256
     - 256
     - 256
     - 256
     - 256
   * - ``sf``
     - 0
     - 3
     - 6
     - 9
     - −13
     - −9
     - −6
     - −3

Every symbol is evaluated at the fine trials of its own group's coarse winner
only. For symbol ``z`` of group ``n``, with ``u = rot(z, cc(b[n]), sc(b[n]))``
(the coarse trial of the winner), the fine trial is ``v_j = rot(u, cf(j),
sf(j))``. Trial 0 is ``u`` itself. The fine group metric ``F[n][j]`` is the
exact sum of ``δ(v_j)`` over the four symbols of the group, zero for a word
that is not valid or before the first valid word after reset as for ``C``.

The nominal fine phases around the 16 coarse winners tile the quarter turn
without overlap, so two groups with the same coarse winner have evaluated the same
eight phases and their metrics can be added. The fine window metric takes
the groups of the 2·HB + 1 group window that share the coarse winner of group
``n``:

.. code-block:: text

   FS[n][j] = sum over m = n−HB .. n+HB with b[m] = b[n] of F[m][j]

The fine winner ``f[n]`` is the ``j`` with the least ``FS[n][j]``, and of
several equal minima the least ``j``. The estimate is

.. code-block:: text

   θ[n] = ((64·s4(b[n]) + 8·s3(f[n]) + 512) mod 1024) − 512      −512 .. 511

in units of 1/4096 turn. The fine trials around ``b`` = 8 reach −544, which
is the same quarter-turn class as 480.

Cost
~~~~

Per polarization and word the coarse stage makes 16·P/2 trial rotations
(constant tables), slicings and distances, and 16·P/8 window metrics. The
fine stage makes P/2 rotations to the coarse winner (complex products of
three real multiplies with a 16-entry table of pre-added entries), 7·P/2
constant fine rotations, 8·P/2 slicings and distances
and 8·P/8 window metrics, because every symbol is evaluated once, at its own
group's winner. At full size and for both polarizations this is 2,560 coarse
trials against 1,280 fine trials (160 general and 1,120 constant rotations).
A window shared this way still spans up to 2·HB + 1 groups, where a fine window
bounded to one neighbour on each side would cost the same per symbol but
average over at most 12 symbols. The gain adds one 10 by 13-bit product per
symbol and NG squares per polarization and word. Synthesized alone at
full size (``make synth-dsc_cpr_gain``), one polarization takes 13,614 µm²
(146,306 cells) with a worst slack of +369 ps at the slow corner, so both
come to 0.027 mm².

Both window metrics are formed by ``dsc_cpr_bps_window`` from a line of
``2·DB + 1`` words of group metrics (13 bits), newest word first. The first
stage registers the sum of the centre group and the HB groups before it beside
the sum of the HB groups after it, and the second stage adds the two, so every
window metric takes 2·HB additions. In the coarse line every group of a valid
word is added. In the fine line the coarse winners travel beside the metrics,
and a group is added only if its word is valid and its winner equals that of
the centre group. A running sum, as in the Viterbi-Viterbi window, cannot form
the fine window, whose terms depend on the winner of its centre, and the
coarse window is built the same way. The window metrics
are ``13 + ceil(log2(2·HB + 1))`` bits wide, 17 bits for HB = 6, which holds
the 104,832 of ``M`` and ``FS``, and the minimum searches compare 17 bits. At
full size the windows of one polarization take 5,760 additions per word,
against 3,840 for nine groups.

Estimator slot
--------------

The estimate enters the unwrapping through a slot that takes one ``θ`` per
group and word, in −512 to 511, at a fixed stage of the pipeline. Both
estimators run on every word. The slot takes the BPS estimate for a word whose
``FORMAT`` (``DEMAP_CTRL.FORMAT``, loaded as under Fields) is 1 and the
Viterbi-Viterbi estimate otherwise. The Viterbi-Viterbi estimate of a word is
formed ``1 + D`` ticks and the BPS estimate ``2·(D − DB)`` ticks before the
word reaches the slot, and both wait for it there, so a change of format
under traffic neither loses nor repeats a word. Across a change of format the
windows of both estimators still contain the symbols of both words.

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
positions. The unwrapping is the same in both formats and does not
restart at a change of format, so ``Qc`` and the last estimate carry across
it.

Rotation and total phase
------------------------

Group ``m`` is rotated by ``r[m] = ((Φ[m] + 2) >> 2) mod 1024`` with the table
and the rotation of Frequency recovery. With ``a[k]`` rebuilt from ``m_foe_nco`` and
``m_foe_freq`` of the word as in Frequency recovery, the total phase of position
``k`` in group ``m = k >> 2`` is

.. code-block:: text

   phi[k] = ((a[k] + r[m] + 2) >> 2) mod 256       256 per turn

which is the phase removed from the EQ output rounded half up to 256 steps
per turn, the resolution at which the DD error of Equalizer adaptation takes it, so
the decided symbol is ``out·exp(−j·2π·phi/256)`` up to that rounding and the
rounding of the two rotations.

Slip detection
--------------

The slip detector follows the unwrapped phase with a second-order track, so
a constant residual frequency offset leaves no lag between the phase and the
track. The track ``T`` is 22 bits modulo 2^22 (``Φ`` with 8 fraction bits),
its slope ``S`` is a signed value per word held within −2^17 to 2^17 − 1 and
kept as 22 bits modulo 2^22, and ``E`` holds the error of the previous valid
word. All three are cleared by reset. With ``K`` = ``CPR_CTRL.TRACK_SHIFT``
of the word and

.. code-block:: text

   rsh(v, s) = (v + 2^(s−1)) >> s   for s ≥ 1,   v for s = 0
   lim(v)    = min(max(v, −2^17), 2^17 − 1)

every valid word ``k`` (counted from 0 after reset) forms, with ``T`` after
the feed-forward below and before the word's update, ``e = signed22((256·Φ[NG−1] − T) mod 2^22)`` and updates
the track:

.. code-block:: text

   k = 0:   T <- 256·Φ[NG−1],                 S <- 0,                E <- 0
   k = 1:   S <- lim(e) mod 2^22
            T <- (256·Φ[NG−1] + S) mod 2^22   (with the new S)
            E <- 0
   k ≥ 2:   S <- lim(signed22((S + rsh(E, 2K+1)) mod 2^22)) mod 2^22
            T <- (T + S + rsh(E, K)) mod 2^22   (with the new S)
            E <- e

From valid word 2 on, a change of the NCO frequency is fed into the track
before the word is compared with it. With ``F`` the NCO frequency that the
word was rotated with (``s_foe_freq``, Frequency recovery) and ``F'`` that of the
previous valid word,

.. code-block:: text

   c  = ((P/2)·(F − F')) mod 2^22       F, F' signed
   T <- (T − c) mod 2^22
   S <- (S − c) mod 2^22

and ``e``, the distances ``dm`` below and the update above use the lowered
``T`` and ``S``. ``F'`` is cleared by reset and loaded at every valid word.
A turn is 2^20 in ``T`` as in the NCO accumulator, so a step of ``F`` lowers
the slope of the unwrapped phase by exactly ``c`` per word from the next
word on, and the word of the step itself by ``(k_last/(P/2))·c``, where
``k_last`` is the centre of the last group. Without the feed-forward the
track would follow a step only over several words, and a step of 9 MHz at
P = 160 with ``K`` = 3 would pass the slip limit.

The first two words seed the track with the phase and slope they see. From
then on ``T`` predicts ``256·Φ[NG−1]`` of the next valid word, and the
correction of a word's error is applied one word later, which keeps the
update of the track short enough for one clock cycle. ``K`` should be 2 to 4.
With ``K`` = 1 the track is so fast that a slip spread over a few words can be
counted twice, and with ``K`` = 0 the loop is unstable. The track moves per
word, so at the reduced size, with two groups per word, it can follow a
quarter turn spread over 20 groups with ``K`` = 2, or over 30 groups with
``K`` = 3, without counting a slip. At full size a quarter turn spread over
up to 120 groups is counted once with ``K`` = 2 to 4 (``test_cpr_track.py``).

The slope is limited to an eighth of a turn per word because ``e`` is taken
modulo the four-turn range of the track. A slope that is off by 4/m turns per
word (m = 3, 5 and so on) makes ``e`` cycle through m values whose mean is
about zero, so without the limit the loop would keep that slope, declare
slips at most words and pass true slips by. With ``K`` = 2 to 4 the loop
pulls in every slope error below a third of a turn per word, and with the
limit no slope error can reach that. An eighth of a turn per word is 50 MHz
at full size, where the spread of the groups alone (below) already takes
486 of the 512 of the slip limit, so the limit does not act on a carrier
that the detector can follow.

From valid word 2 on, group ``m`` has the distance ``dm = signed14((Φ[m] −
(T >> 8)) mod 16384)`` from the track, with ``T`` after the feed-forward
and before the word's update.
The detector holds an outside flag ``O``, cleared by reset:

- ``O`` is set at a word whose last group has ``d(NG−1)`` above 512 or below
  −512;
- ``O`` is cleared at a word with every ``dm`` in −256 to 256;
- otherwise ``O`` keeps its value.

A slip is declared at a valid word that sets ``O`` while it was clear. The
band between 256 and 512 keeps a single quarter-turn slip, whose distance
passes the limit once and then decays as the track settles, from being
counted twice. Each slip increments the polarization's count in
``CPR_SLIP_COUNT``. A word with a slip in either polarization raises
``CPR_SLIP`` (event bit 3) for one clock cycle, in the cycle after the tick at
which the word reaches the track, three ticks before the word reaches
``m_cpr_*``. The count changes at the same tick.

Only the last group, the one the track predicts, can set ``O``. A slip moves
every later group, so the last group of the word in which it starts, or of
the next word, passes the limit, and on a slip spread over several groups the
last group is the furthest along. Near the 16QAM threshold the phase search
can also place a run of a few groups more than an eighth of a turn away from
their neighbours, when their coarse winner flips to a distant trial, and
return at the next groups. Such a run is not a slip. It can hold ``O`` set
for its word, but it sets ``O`` only when it covers the last group of a word.

A lost-track count ``W`` of 7 bits, cleared by reset, holds the number of
consecutive valid words from word 2 on after which ``O`` was set. A word that
leaves ``O`` clear clears ``W``, and a word that leaves ``O`` set increments
it, but for a word that leaves ``O`` set while ``W`` holds 127. That word, the
128th in a row, seeds the phase of the track again and clears ``W``: it keeps
the update of ``S`` and sets

.. code-block:: text

   T <- (256·Φ[NG−1] + S) mod 2^22   (with the new S)
   E <- 0

in place of the updates of ``T`` and ``E`` above. A track that lies about
half the range away from the phase can otherwise hold a two-word cycle in
which ``e`` alternates between about ±2^22/(2 + 2^−K), every ``dm`` stays
beyond the limit and ``O`` never clears, so no true slip is counted. A true
quarter-turn slip leaves ``O`` set for far fewer words
(``test_cpr_track.py``), so its count is not changed by the seed.

The groups of a word lie up to (P/2 − 4)/(P/2) of a word before the last
group that the track predicts, so a residual offset ``Δf`` spreads ``dm`` by
up to ``4096·(P/2 − 4)·Δf/Rs``: 195 at full size for 20 MHz, against the
return band of 256. The spread does not reach the limit, which only the last
group is compared with.

Fields
------

``CPR_CTRL``, ``DEMAP_CTRL.FORMAT`` and ``DEMAP_LEVEL.D`` are loaded when
the unit takes a word with ``valid`` and ``first`` whose epoch differs from
its own, and continuously in reset. ``d`` is the level in use of
Interface, so a ``DEMAP_LEVEL`` of 0 gives the level of the
committed format. The loaded fields travel with the word.
``FORMAT``, ``d`` and ``S`` of the word are used at the input, where the word
is scaled and its gain update formed. ``d`` is used again when the word's
symbols are sliced in either BPS stage, ``VV_WINDOW`` when the word's groups
are the centres of the Viterbi-Viterbi window sums, ``FORMAT`` when the word's
estimates reach the slot and ``K`` when the word reaches the track.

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
     - 0x203
     - [3:0] ``TRACK_SHIFT``, gain shift ``K`` of the slip track, 2 to 4;
       [7:4] ``GAIN_SHIFT``, shift ``S`` of the 16QAM gain loop, 0 holds
       the gain; [9:8] ``VV_WINDOW``, Viterbi-Viterbi window of 7 (0),
       15 (1) or 29 (2 and 3) groups, read back as written
   * - 0x270
     - ``CPR_SLIP_COUNT``
     - RO dp
     - 0
     - [15:0] X slips, [31:16] Y slips, since reset, wrapping
   * - 0x274
     - ``CPR_PHASE``
     - RO dp
     - 0
     - [13:0] ``Φ`` of the last group of the X polarization of the last
       valid word to reach the slip track, written at that tick, [29:16] the
       same for Y

Timing
------

The word taken at tick ``t`` is on ``m_cpr_*`` and ``m_ph_*`` at tick
``t + 2·D + 28``, so the latency is 30 words at full size and 42 at the
reduced size, in both formats and for every window length.

The input stage scales the symbols of a 16QAM word by the gain. The gain
loop takes the scaled word through the samples of the first symbol of each
group, their squares, sums of four, the total, the error, and the
accumulator.

The BPS stages are: input, coarse trials, slicing, distances, coarse group
metrics (the newest word of the coarse line), the window metric in two
stages, the minimum search in two stages of two levels each (the second also
looks up the table entry of the winner), the products of the rotation to the
winner, its sums, fine trials,
slicing, distances, fine group metrics (the newest word of the fine line),
the shared window metric in two stages, and the minimum search in two stages
with ``θ`` formed in the second, followed by ``2·(D − DB)`` delay stages
(none at full size, 8 at the reduced size). The coarse winners of a word are known when
the word ``DB`` words later enters the coarse line, and the fine window of a
word is complete when the word ``DB`` words later enters the fine line.

The Viterbi-Viterbi stages are: input, squares, clamp, squares, fourth power,
group sums, the prefix levels within blocks of eight groups, the remaining
levels with the addition of ``A`` (the newest word of the running-sum line),
the window difference, the leading-bit search, the shift, the CORDIC fold,
five CORDIC stages of two iterations and the rounding to ``θ``, followed by
``1 + D`` delay stages. The running-sum line holds ``2·D + 1`` words, and one
more where ``D·NG`` = 14 (the reduced size), because the window of the first
group of a word then reaches back to the last group of the word before the
line.

After the slot come the jumps, three prefix stages of two levels each, the
quadrant and ``Φ`` with the products ``k·F``, the angles ``a[k]`` with the
track check and the table, the rotation products, the rotation sums, and the
clamp with the total phase. The slip track forms ``c`` of a word in the stage
that forms its ``Φ``, from the word's ``F`` and ``F'``, so the word reaches
the track with its ``c`` registered and the track update still takes one
tick.

The phase word of EQ word ``w`` is therefore on the phase bus
``7 + 2·D + 28`` ticks after the EQ word was on the EQ bus: ``PH_DELAY`` of
``dsc_adapt`` is 37 at full size and 49 at the reduced size.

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
     input  [31:0]               cfg_demap_ctrl,
     input  [31:0]               cfg_demap_level,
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
   * - ``cfg_demap_ctrl``, ``cfg_demap_level``
     - committed words 0x1E0 and 0x1E8, the same words that reach
       ``dsc_demap``
   * - ``m_cpr_*``
     - carrier-corrected symbols at ``DSC_EQ_W`` bits, EQ bus layout
   * - ``m_ph_*``
     - phase bus to ``dsc_adapt`` (``s_ph_*``), ``m_ph_valid`` equal to
       ``m_cpr_valid``
   * - ``stat_cpr``
     - status words 0x270 and 0x274 in address order
   * - ``evt_cpr_slip``
     - one-cycle pulse for event bit 3

Submodules: ``dsc_cpr_vv`` forms the Viterbi-Viterbi group sums, windows and
estimates, ``dsc_cpr_bps`` the BPS estimates, ``dsc_cpr_bps_trial`` one
constant trial rotation with its slicing and distance, ``dsc_cpr_bps_rot`` the
rotation to a coarse winner through ``dsc_cmul``, ``dsc_cpr_bps_window`` the
line and window metrics of either stage, ``dsc_cpr_bps_min`` the minimum search, ``dsc_cpr_gain`` the 16QAM gain,
``dsc_cpr_unwrap`` the jumps, prefix sums and quadrant, ``dsc_cpr_slip`` the
track with its frequency feed-forward and the slip count, and ``dsc_cpr_atan`` is the CORDIC. The trial
tables are the functions of ``rtl/include/dsc_cpr_bps_table.vh``, generated
by ``scripts/gen_car_tables.py``.

Assertions
----------

``rtl/sva/dsc_cpr_chk.sv`` checks that outputs change only on ticks, that the
sideband follows the input ``2·D + 28`` ticks later, that ``evt_cpr_slip`` is
a single pulse after a tick that increments a slip count, and that reset
clears ``m_cpr_valid``. ``rtl/sva/dsc_cpr_vv_chk.sv`` checks that the
running sums change only with a valid word and that reset clears them and
the written flags of the line, which fill from the newest word.
``rtl/sva/dsc_cpr_bps_chk.sv`` checks that every BPS estimate is a multiple
of 8 and changes only on ticks.
``rtl/sva/dsc_cpr_gain_chk.sv`` checks that a QPSK word passes unscaled, that
the gain changes only at the update of a 16QAM word and that reset sets it
to 1.0. ``rtl/sva/dsc_cpr_slip_chk.sv`` checks that a slip count never advances by
more than one per tick and only with a slip, and that no slip is declared
while the track is being seeded. It also checks that ``F'`` changes only with
a valid word and is cleared by reset, that a word whose ``F`` equals ``F'``
has a ``c`` of zero, and that nothing is fed forward while the track is being
seeded.

Results
-------

The 16QAM penalty is measured by ``make targets-16qam`` on the bit-accurate
chain model against a floating-point chain, both at 16/256 under the
reference channel at 5,300 ps/nm (Top-level LLR verification gives the set-up
and the BER of every point). At full size the RDE does not hold the
equalizer under the reference rotation, and the figures of that size are
given there.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
     - Make target
   * - penalty at a BER of 1.2·10⁻², 16/256, seed 1
     - 0.10 dB (99 % range −0.06 to 0.25), threshold 14.35 dB against
       14.25 dB
     - 0.5 dB
     - ``make targets-16qam``
   * - the same, seed 11
     - 0.08 dB (99 % range −0.03 to 0.19), threshold 14.50 dB against
       14.42 dB
     - 0.5 dB
     - ``scripts/targets_16qam.py --seed 11``
   * - quadrant changes of the chain at 15.25 dB, 16/256
     - 0 in 94,128 symbols
     - none
     - ``make targets-16qam``
   * - slips at 1 dB above threshold, carrier path
     - 0 in 10,000,640 symbols at 14.79 dB
     - at most 1 per 10⁷ symbols
     - ``make targets-slips``

The figures of the table were measured with the nine-group window (HB = 4)
and have not been measured again with thirteen groups.

``make targets-slips`` runs ``scripts/targets_slips.py`` on the carrier path
alone. Each polarization carries 5,000,320 random Gray 16QAM symbols on a
carrier with Wiener phase noise of 200 kHz combined linewidth at 32 GBd and
a residual offset of 1 MHz after the NCO, plus complex white noise. The
symbols are scaled to the mean power 10·d² (d = 57) that the converged gain
loop holds, rounded and clamped to the EQ bus. The blind phase search,
unwrapping and rotation are those of ``cpr.py`` in a vectorized form, which
the script first checks against ``CprModel`` word by word over 400 words at
P = 160. The threshold is the Es/N0 at which the floating-point search over
28 symbols reaches 1.2·10⁻² on the same channel (13.79 dB), and the count is
taken 1 dB above it. A slip is a change of the quarter turn between the
unwrapped estimate and the true carrier phase, taken as the median over
segments of 256 symbols. The slip detector of the model, run on the same
estimates with ``K`` = 3, declared none either. The equalizer, the FOE and
the gain loop itself are not modelled in this count.

Two runs of the same script outside the target show the margin. At the
threshold itself (``--esn0 13.79``) it counted 5 slips in 10,000,640 symbols
(5·10⁻⁷ per symbol). With a residual offset of 20 MHz at 14.79 dB
(``--offset 20e6 --symbols 4e6 --esn0 14.79``) it counted 1 slip in
4,000,000 symbols, which is above the limit in rate but rests on a single
event. The provisioned NCO of the penalty run leaves about 6 kHz.
