CD estimator
============

``dsc_cd_est`` finds the dispersion of the link blindly. It sweeps candidate
values of ``CD_VALUE`` through the CD compensation itself, scores each
candidate by the energy of the clock-tone matrix of ``dsc_tone`` and keeps the
best. A coarse pass over the whole range uses the narrow tone matrix and large
steps, and a fine pass around the coarse winner uses the wide matrix and small
steps. The estimator does not write the configuration. It asks the sequencer
for each candidate, and the sequencer commits it through the block-boundary
path and reports the block at which it took effect.

All values are integers, ``rnd`` and ``sat`` are those of FFT and IFFT,
Arithmetic, and times are ticks named by the FE word that ``dsc_cd`` takes on
the same tick. Every register of the unit changes only on a tick.

Cost
----

Residual dispersion ΔD turns the product X(f)·conj(X(f − Rs)) of a clock-tone
pair by π·ΔD·λ²·(2·f·Rs − Rs²)/c, a phase that grows linearly across the bins.
Summed over a range of width B the tone cancels when this phase spans one turn,
at ΔD = c/(λ²·Rs·B). For a range of 2W + 1 bins of fs/N, with fs = 2·Rs, the
first null is at

- ΔD_0 = c·N/(2·λ²·Rs²·(2W + 1)),

which at 1550 nm and 32 Gbaud is 124,900/(2W + 1) ps/nm at N = 2048 and
15,610/(2W + 1) ps/nm at N = 256. The whole roll-off band of a 0.1 roll-off
signal (W = 51 at full size) has its null near ±1,210 ps/nm, the narrow range
of 8 bins near ±7,350 ps/nm.

The score of a block is the energy of its matrix. With C the narrow matrix in
the coarse pass and the wide one in the fine pass, and SH the pass's shift
field, each of the eight parts v of C becomes g = sat(rnd(v, SH), 16), and

- E_b = Σ g² over the eight parts (unsigned, below 2^34).

A candidate's energy E is the sum of E_b over 2^ACC blocks (below 2^41). Its
cost is −E, so the candidate with the least cost has the greatest energy. The
energy does not depend on the polarization state, because it is the squared
Frobenius norm of C, or on the sampling phase, which only turns C.

The reset shifts (7 and 9 at full size, 5 and 6 at the reduced size) keep
every part of the tone matrices of the reference channel below half of the
16-bit range at the FE target level (RMS of 128 FE LSB per component,
``FE_AGC_TARGET`` 0x1000). The matrices grow with the square of the FE level,
so firmware that runs the front end at another level must move both shifts by
one for each factor of √2, because a part that saturates flattens the peak of
the cost and turns the energy with the polarization state.

Sweep
-----

The fields are taken from the committed set on the tick that starts the sweep
and held until it ends.

==========================================  ======================================================
Symbol                                      Field
==========================================  ======================================================
D_c, centre of the coarse pass              ``CDEST_CENTER.CENTER``, signed, ps/nm
S_c, H_c                                    ``CDEST_COARSE.STEP`` (ps/nm) and ``CDEST_COARSE.HALF``
S_f, H_f                                    ``CDEST_FINE.STEP`` and ``CDEST_FINE.HALF``
F                                           ``CDEST_CTRL.FLUSH``, blocks
ACC_c, ACC_f                                ``CDEST_CTRL.COARSE_ACC`` and ``FINE_ACC``, log2 blocks
SH_c, SH_f                                  ``CDEST_CTRL.COARSE_SHIFT`` and ``FINE_SHIFT``
==========================================  ======================================================

The coarse pass requests, for i = 0 to 2·H_c, the candidates

- c_i = D_c + (i − H_c)·S_c.

With B_c the best coarse candidate, the fine pass requests, for j = 0 to
2·H_f,

- f_j = B_c + (j − H_f)·S_f.

Candidates are computed exactly and presented as sat(·, 18), the range of
``CD_VALUE``. Within a pass the first candidate sets the best, and a later one
replaces it only when its energy is strictly greater, so a tie keeps the
earlier candidate. The sweep is done when the last fine candidate has been
scored, and its result is the best fine candidate B_f moved towards the vertex
of the fine cost.

For one candidate the estimator

1. issues the request and waits for the acknowledgement, which carries the
   block b_a at which the candidate took effect;
2. ignores every tone matrix taken on or before the tick of the
   acknowledgement, and every later one whose block index is below b_a + F
   (as a 32-bit difference, so the count may wrap);
3. sums E_b over the next 2^ACC matrices;
4. compares E with the best of the pass, and issues the next request or ends
   the sweep.

Because each block is transformed with the coefficients of its own epoch, the
matrix of block b_a already belongs to the new candidate. F only allows for
units that settle over several blocks and is 2 at reset.

Vertex of the fine cost
~~~~~~~~~~~~~~~~~~~~~~~

The result is refined from the energies of the seven fine candidates around
the best. With B_f = f_j and e_k the energy of candidate f_(j+k), the
least-squares parabola through e_−3 to e_3 has its vertex at k* = −3·D1/(2·D2)
steps from B_f, where

- D1 = 3·(e_3 − e_−3) + 2·(e_2 − e_−2) + (e_1 − e_−1) and
- D2 = 5·(e_3 + e_−3) − 3·(e_1 + e_−1) − 4·e_0.

The refinement applies only when 3 ≤ j ≤ 2·H_f − 3 and D2 < 0. Then, with
R = 3·\|D1\| and Q = −2·D2,

- q = 256 when R ≥ Q, and otherwise q = floor(256·R/Q),
- o = floor((q·S_f + 128)/256), and
- the result is sat(B_f + o, 18) when D1 ≥ 0 and sat(B_f − o, 18) when D1 < 0.

In every other case the result is B_f. The division is sequential, one
quotient bit per tick, and exact. ``CDEST_RESULT`` shows B_f until the sweep
is done and the refined result from then on.

The cost falls off faster than a parabola beyond two steps, so the vertex of a
link between two candidates is placed up to about a fifth of its distance
short of it (100 ps/nm for a link 125 ps/nm from the best at full size). Near
the CD reach of the reduced size the spread of the link is a third of a block,
and the cost falls off faster on the side away from zero, which pulls the
vertex about 50 ps/nm towards zero at ±5,300 ps/nm.

Step sizes
~~~~~~~~~~

The steps are derived from the reference channel (25,000 ps/nm, 0.1 roll-off,
1550 nm, 32 Gbaud).

The fine step is a fifth of the wide null, 250 ps/nm against 1,210. A
candidate one step from the link keeps more than nine tenths of the peak
energy, a margin of the same order as the scatter of a sum over 128 blocks, so
the best fine candidate alone can land a step from the link. The vertex of the
parabola averages seven candidates and keeps the result within 125 ps/nm of
the link at the full size. That residue spreads a pulse by about one symbol
(125 ps/nm over 0.256 nm), which the 15-tap T/2 equalizer absorbs.

The coarse step must keep the link inside the main lobe of the narrow cost for
two neighbouring candidates. At 5,000 ps/nm the candidate nearest the link is
at most 2,500 ps/nm (0.34 of the narrow null) away and keeps at least two
thirds of the peak energy, while a candidate one step further is past half the
null. The coarse winner is therefore within one half step of the link, or a
full step where two candidates straddle it evenly, and the fine pass of
H_f = 12 steps (±3,000 ps/nm) covers both cases with 500 ps/nm to spare.

The coarse pass covers ±25,000 ps/nm with H_c = 5 (11 candidates) and the fine
pass has 25, so the sweep makes 36 requests. Each candidate takes F + 2^ACC
blocks plus the round trip from the last counted block to the block at which
the next candidate takes effect, about eight blocks at full size (the request
is issued 54 words after the start of that block, and the sequencer, which
acts once per hop, commits it at a latch point one or two hops later). With
the reset values (F = 2, ACC = 7) this is about 138 blocks, or 1,380 cycles,
per candidate and about 50,000 cycles for the sweep, within the 160,000 cycles
of the acquisition budget at full size. The commit hold of the register file,
about 13 blocks at full size, is shorter than a candidate, so it does not
lengthen the sweep.

At the reduced size the CD reach is about ±5,000 ps/nm. The reset values there
give a coarse pass of ±5,000 in steps of 2,500 with the narrow range of 1 bin
(null near ±5,200 ps/nm) and the same fine pass. Its wide range holds 13 bins,
so the fine energies scatter more than at full size and the result can end a
whole fine step from the link (Acquisition front verification, Results).

Handshake with the sequencer
----------------------------

Every handshake signal is registered on the unit tick of ``dsc_cd_est`` and
sampled on it, on both sides, so the exchange is a function of the word
sequence alone. A pulse is high for one tick interval, from one tick to the
next.

=================  ===  =====  =====================================================================
Signal             Dir  Width  Meaning
=================  ===  =====  =====================================================================
``s_start``        in   1      pulse, starts a sweep, abandoning one that is running
``s_abort``        in   1      pulse, ends the sweep at once without a result
``m_req_valid``    out  1      pulse, a candidate is requested; the next request follows only after
                               the acknowledgement of this one
``m_req_value``    out  18     with ``m_req_valid``, the candidate in ps/nm, signed
``s_ack_valid``    in   1      pulse, the last requested value has been committed; at most one per
                               request
``s_ack_block``    in   32     with ``s_ack_valid``, the block at which the value took effect
                               (``COMMIT_BLOCK`` of that commit)
``m_busy``         out  1      a sweep is running
``m_done``         out  1      pulse, the sweep has ended with a result
``m_result``       out  18     with ``m_done``, the result in ps/nm, signed
=================  ===  =====  =====================================================================

The sequencer must acknowledge a request before the tick on which the tone
matrix of block ``s_ack_block`` is taken, t7(b_a) + 6 of Spectral tone. A
commit acknowledged at its latch point, the word carrying the first sample of
block b_a, meets this by more than 40 words.

The request for the first candidate is issued two ticks after the tick that
takes ``s_start``, which captures the fields, and the tick between forms
H_c·S_c and H_f·S_f. A later request is issued on tick t7(b) + 14, where b is
the last block counted for the previous candidate. After the last fine
candidate the refinement takes 16 more ticks, and on tick t7(b) + 30
``m_busy`` falls, ``m_done`` is issued with ``m_result``, ``DONE`` is set and
``evt_cdest_done`` is a one-cycle pulse in the following cycle (event 5,
``CDEST_DONE``). The sequencer commits the result as the CD in use
(Acquisition sequencer, Sweep handshake), and the last fine candidate stays
committed until the result is. While the sweep runs the sequencer holds the
clock loop.

``s_abort`` taken on a tick ends the sweep on that tick. ``m_busy`` falls,
``ABORTED`` is set, no request, done or event follows, and matrices in the
pipeline are dropped. ``CDEST_RESULT`` keeps the best value found so far, and
an acknowledgement that arrives after the abort is ignored. A start while a
sweep runs abandons it in the same way, without setting ``ABORTED``, and
begins the new sweep on the same tick. An abort taken after the sweep has
ended sets ``ABORTED`` and keeps ``DONE`` and the result. ``DONE`` and
``ABORTED`` are cleared by the next start.

A firmware commit of ``CD_VALUE`` during the sweep does not reach the CD unit,
because the sequencer owns the CD value while it acquires and defers firmware
values of the bits it owns. Either reset ends the sweep, every status bit and
the result read 0, nothing is requested until the next ``s_start``, and no
event is raised.

Pipeline and status
-------------------

A matrix taken on tick v is scored through these stages, which fix the tick of
the next request.

=================  =========================================================================
Tick               Step
=================  =========================================================================
v                  matrix of the pass, block check against b_a + F
v + 1              g = sat(rnd(v, SH), 16)
v + 2              squares
v + 3 to v + 5     sum of the eight squares, E_b
v + 6              E ← E + E_b, count of blocks
v + 7              comparison with the best, next candidate
v + 8              request of the next candidate
v + 8 to v + 13    D1 and D2 of the fine window, which is taken as the fit when its centre
                   is the best
v + 14 to v + 22   after the last fine candidate, clamp and eight quotient bits
v + 23             o
v + 24             result, done
=================  =========================================================================

``CDEST_STATUS.INDEX`` is i or j of the candidate requested last. It changes
on the tick of the request and is 0 from a start until its first request.
``CDEST_RESULT`` and ``CDEST_COST`` belong to the current pass.

Ports
-----

Besides the handshake signals above, ``dsc_cd_est`` has:

======================  ===  =====  ======================================================
Port                    Dir  Width  Description
======================  ===  =====  ======================================================
``clk``, ``rst``        in   1
``tick``                in   1      word-time enable
``s_tone_valid``        in   1      from ``dsc_tone``
``s_tone_block``        in   32     from ``dsc_tone``
``s_tone_narrow``       in   256    from ``dsc_tone``
``s_tone_wide``         in   256    from ``dsc_tone``
``cfg_cdest_*``         in   32     committed words 0x13C to 0x148 (``ctrl``, ``coarse``,
                                    ``fine``, ``center``)
``stat_cdest``          out  96     status words 0x294 to 0x29C
``evt_cdest_done``      out  1      event 5
======================  ===  =====  ======================================================

The bound checker (``dsc_cd_est_chk``) asserts that a request is issued only
while busy and never while one is unacknowledged, that ``s_ack_valid`` comes
only with a request outstanding and before the matrix of its block, that
``m_done`` and ``evt_cdest_done`` are single pulses, that ``m_busy`` is high
from a start to its done or abort, that the vertex moves the result by at most
one fine step, and that no request is issued and no quotient bit taken outside
their own steps of the refinement.
