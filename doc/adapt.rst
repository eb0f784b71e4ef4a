Equalizer adaptation
====================

``dsc_adapt`` holds the 60 complex taps of the MIMO equalizer and updates all
of them once per word. It forms a CMA, radius-directed (RDE, 16QAM) or
decision-directed (DD-LMS, QPSK or 16QAM) error for G symbol positions per
polarization in every word, multiplies each error by the conjugate of the
input window that produced the symbol, sums over the G positions and adds the
scaled sum to the taps. Every few blocks it checks the determinant of the
tap-sum matrix and re-seeds the Y-output taps orthogonal to the X-output taps
when the matrix is close to singular. Firmware can preload single taps,
re-initialize the bank and take a snapshot of it.

Every register that holds data or loop state changes only on a tick. The
command interface and the event output run on the free clock.

Tap bank
--------

The bank holds tap ``i = 15·f + j`` (``f`` = 0 XX, 1 XY, 2 YX, 3 YY, ``j`` = 0
to 14) as 24-bit two's complement real and imaginary parts with 1.0 = 2^22,
which is 12 more fraction bits than the MIMO uses. Filter ``f`` produces the
output of polarization ``p(f)`` (X for XX and XY, Y for YX and YY) from the
input of polarization ``q(f)`` (X for XX and YX, Y for XY and YY), as in
MIMO equalizer.

The bank takes the start setting on reset, on the INIT command and nowhere
else. ``B[n]`` denotes the bank after tick ``n``, where ticks are counted from
the first tick after the end of reset (``n`` = 0). For ``n`` < 0, ``B[n]`` is
the start setting.

Start setting
~~~~~~~~~~~~~

The start setting is a centre spike. The real parts of XX tap 7 and YY tap 7
are 2^22 (1.0), and every other part of the bank is zero. The receive matched
filter is part of the H_CD coefficients (CD compensation), so the equalizer starts
as a pass-through and spends its taps on DGD, polarization and residual
filtering. On ``m_tap`` the spike is 1,024 (1.0 = 2^10). The re-seed after a
singularity (below) is independent of the start setting.

Taps to the MIMO
~~~~~~~~~~~~~~~~

``m_tap`` carries ``T = B >> 12`` (arithmetic shift, 12 bits, 1.0 = 2^10) in
the layout of ``s_tap`` of MIMO equalizer. It is registered on the tick: the
value on ``m_tap`` at tick ``n`` is ``T(B[n−2])``. With the two broadcast
stages of the MIMO, the CD word that the MIMO takes on tick ``t`` is filtered
with ``T(B[t−3])``, and the EQ word taken by this unit on tick ``t`` was
filtered with ``T(B[t−9])``. The MIMO multiplies the upper ten bits of each
tap (``B >> 14``), and the monitor takes all twelve.

Chosen positions
----------------

The unit takes G positions per word, with G = 4 at P = 160 and G = 2 at
P = 16 (G = 4 when P ≥ 80, else 2). Let S = (P/2)/G (20 at full size, 4 at
the reduced size) and let ``w`` be the number of valid EQ words taken since
the end of reset (the first valid word has ``w`` = 0). The chosen positions of
word ``w`` are

.. code-block:: text

   k_g = g·S + (w mod S),   g = 0 .. G−1

so every position is used once in S words. Both polarizations use the same
positions. The CD words are counted in the same way, and CD word ``w`` is the
word from which the MIMO computed EQ word ``w``.

For each chosen position the unit keeps:

- the input windows ``win_x[j] = x[P·w + 2·k_g − j]`` and
  ``win_y[j] = y[P·w + 2·k_g − j]``, ``j`` = 0 to 14, in the sample numbering
  of MIMO equalizer, taken from CD word ``w`` with the same 14-sample history as
  the MIMO (zero after reset until refilled);
- the two equalizer outputs ``out_x[k_g]`` and ``out_y[k_g]`` of EQ word
  ``w``;
- the two total phases ``phi_x[k_g]`` and ``phi_y[k_g]`` of the phase word
  that belongs to EQ word ``w``.

Window samples
~~~~~~~~~~~~~~

The windows keep the upper ``DSC_WIN_W`` = 6 bits of each real and imaginary
part of the 10-bit CD samples, and the gradient takes the middle of the
interval that those bits leave. For every part ``s`` of ``win_x[j]`` and
``win_y[j]`` the gradient uses

.. code-block:: text

   s_w = 16·(s >> 4) + 8

so ``s_w`` is an odd multiple of 8 from −504 to 504. The middle has the
mean error of rounding half up without an adder or a saturation, and its
range is symmetric, so its conjugate fits the same width. The MIMO keeps
all 10 bits. The width costs no measurable penalty in the closed loop (Width study,
Adaptation windows).

Phase bus
---------

The frequency and carrier recovery return, for every symbol position of both
polarizations, the total phase that they removed (NCO plus carrier estimate),
so the symbol they decide on is ``out·exp(−j·2π·phi/256)``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``s_ph_valid``
     - 1
     - the phase word is valid
   * - ``s_ph_x``
     - (P/2)·``DSC_PH_W``
     - ``phi_x[k] = s_ph_x[k·8 +: 8]``, unsigned, 256 per turn
   * - ``s_ph_y``
     - (P/2)·``DSC_PH_W``
     - as ``s_ph_x`` for the Y output

The phase word for the EQ word on ``s_eq_*`` at tick ``t`` must be on
``s_ph_*`` at tick ``t + PH_DELAY``. ``PH_DELAY`` is a parameter of
``dsc_adapt``. In ``dsc_top`` it is the latency of the frequency and carrier
recovery, ``PH_DELAY`` of ``dsc_params.vh``, whose value at each size is
listed in Architecture.

Errors
------

All values below are integers and ``>>`` is an arithmetic shift (floor).
``clamp12(v)`` limits ``v`` to −2048 to 2047. Let ``out = yr + j·yi`` be one
kept equalizer output (10 bits per component) and ``phi`` its phase.

CMA, with ``R`` = ``EQ_CMA_RADIUS.R``:

.. code-block:: text

   p  = yr² + yi²                      0 .. 524288
   d  = (R − p) >> 8                   −2048 .. 255
   er = clamp12((yr·d) >> 6)
   ei = clamp12((yi·d) >> 6)

DD-LMS for QPSK, with ``A`` = ``EQ_DD_LEVEL.A``. The phase, 256 steps per
turn on the bus, addresses a table:

.. code-block:: text

   a  = phi
   c  = round(511·cos(2π·a/256))       −511 .. 511
   s  = round(511·sin(2π·a/256))

The decision is taken on ``out·exp(−j·2π·a/256)``, whose parts have the signs
of ``vr`` and ``vi``, and the decided point ``A·(sr + j·si)`` is rotated back
by the same angle:

.. code-block:: text

   vr = yr·c + yi·s
   vi = yi·c − yr·s
   sr = +1 if vr ≥ 0, else −1
   si = +1 if vi ≥ 0, else −1
   ur = sr·A·c − si·A·s
   ui = sr·A·s + si·A·c
   er = ((ur + 256) >> 9) − yr
   ei = ((ui + 256) >> 9) − yi

No value of the table is a tie, so ``round`` needs no tie rule. The DD error
lies within −1232 to 1233 and needs no saturation.

RDE for 16QAM, with ``A`` = ``EQ_DD_LEVEL.A`` as the inner level of the 16QAM
grid, so the three radii are √2·A, √10·A and √18·A. The target is the radius
whose square is nearest to ``p``, and a tie goes to the outer radius:

.. code-block:: text

   p  = yr² + yi²                      0 .. 524288
   q  = A²                             0 .. 261121
   R3 = 2·q    if p < 6·q
        10·q   if 6·q ≤ p < 14·q
        18·q   if p ≥ 14·q
   d  = clamp12((R3 − p) >> 8)
   er = clamp12((yr·d) >> 6)
   ei = clamp12((yi·d) >> 6)

The RDE error needs no phase, so like CMA it runs before carrier lock.

DD-LMS for 16QAM, taken instead of the RDE error when ``EQ_CTRL.QAM_DD`` is
set and the phase word is valid (see Modes). ``a``, ``c``, ``s``, ``vr`` and
``vi`` are those of the QPSK decision. Each part is decided among the four
levels of the grid, with the boundary at twice the level in the scale of
``vr``:

.. code-block:: text

   b  = 1022·A
   sr = +3 if vr ≥ b,  +1 if 0 ≤ vr < b,  −1 if −b ≤ vr < 0,  −3 if vr < −b
   si = the same for vi
   ur = sr·A·c − si·A·s
   ui = sr·A·s + si·A·c
   er = ((ur + 256) >> 9) − yr
   ei = ((ui + 256) >> 9) − yi

The error is the distance to a grid point near the output, so it lies within
−726 to 726 and needs no saturation. All four errors are 12-bit two's
complement values per component.

For 16QAM the CMA start-up target is ``R`` = 13.2·A² (the ratio of the
fourth to the second moment of the grid), which fits ``EQ_CMA_RADIUS.R`` for
``A`` up to 70.

Gradient and update
-------------------

For tap ``j`` of filter ``f`` the gradient of word ``w`` is the exact sum over
the G chosen positions of the error of output ``p(f)`` times the conjugate of
input sample ``win_q(f)[j]``, where ``win_q(f)`` is ``win_x`` for XX and YX
and ``win_y`` for XY and YY:

.. code-block:: text

   gr = sum_g ( er·sr_in + ei·si_in )
   gi = sum_g ( ei·sr_in − er·si_in )

where ``sr_in`` and ``si_in`` are the window samples ``s_w`` (Window
samples, above) of the real and imaginary part of ``win_q(f)[j]`` at position
``k_g``. Each product is less than 2^20 in magnitude and the sum fits 25 bits.

With ``mu`` the step shift of the word's error (``EQ_STEP.MU_CMA`` for CMA
and the radius error, ``EQ_STEP.MU_DD`` for both DD-LMS errors), each part of each tap is updated as

.. code-block:: text

   r  = 2^(mu−1) if mu ≥ 1, else 0
   u  = (g + r) >> mu
   B  = clamp(B + u, −2^23, 2^23 − 1)

so the step is ``2^−mu`` with rounding half up. A shift of 25 or more gives
no gradient step, while the leak below still applies. All 60 taps are
updated in the same tick from the same word.

Leak
~~~~

The matched filter leaves about 45 % of the band that reaches each T/2
filter with rounding noise only, so some tap directions have almost no
restoring force and would wander under the update's rounding over 10^7 words
and more. Every update therefore also pulls each part of each tap towards
zero. With ``L`` = ``EQ_STEP.LEAK``, the update above becomes

.. code-block:: text

   k  = (B + 2^(L−1)) >> L if L ≥ 1, else 0
   B  = clamp(B + u − k, −2^23, 2^23 − 1)

so each update removes ``B·2^−L`` rounded half up. ``LEAK`` = 0 turns the
leak off, and a shift of 24 or more removes nothing from a 24-bit part. The
leak is applied exactly when the update is, so a HOLD word, a word without an
update and the start setting take none.

A part from ``−2^(L−1)`` to ``2^(L−1) − 1`` is left as it is. At the reset
value of 16 the leak halves a larger part that no gradient drives in about
45,000 updates (``ln 2·2^16``) and stops within 2^15 of zero, which is 8 on
``m_tap``.

With ``h = B >> (L − 1)`` the pull is ``k = (h >> 1) + h[0]``, so the unit
forms ``B − k`` as ``B + ~(h >> 1) + ~h[0]`` (``B + ~0 + 1`` for ``L`` = 0).
The leak therefore adds one shifter per part and one operand and a carry to
the update sum of the same tick, and no stage. When the leak was added,
``make synth-dsc_adapt`` (reduced size, slow corner) measured the unit at
62,375 µm² (544,477 cells) against 58,569 µm² (504,047 cells) without it,
and the worst path into the bank at 1,165 ps of slack against 1,217 ps. The
bank does not scale with P, so the full size grows by the same 0.004 mm².

Step and input level
~~~~~~~~~~~~~~~~~~~~

``R`` and ``A`` fix the output level, so the taps scale inversely with the
input level while the gradient scales with it. The step relative to the taps
therefore grows with the square of the input level, and a front-end gain
twice as large needs a step shift two larger for the same convergence speed
and tap noise. A step that is too large leaves random noise on every tap,
which lowers the singularity metric and can trigger re-seeds in CMA and RDE.

Modes
-----

``EQ_CTRL.MODE`` selects the update of each word: 0 HOLD (no update), 1 CMA,
2 DD (QPSK), 3 RDE (16QAM). A DD word whose phase word is not valid is handled
as HOLD. CMA and RDE words are updated whether or not the phase word is valid.
With ``EQ_CTRL.QAM_DD`` set, an RDE word whose phase word is valid takes the
16QAM DD-LMS error and the step shift ``MU_DD``. Without a valid phase word
it keeps the radius error and ``MU_CMA``. Its effective mode is RDE either
way.

The sequencer starts 16QAM in CMA and commits RDE with ``QAM_DD`` once the
CMA has converged, so the switch takes effect at a block boundary like every
field (Acquisition sequencer). The grid decisions are only right on an opened
constellation whose phase the carrier recovery follows, so firmware that runs
the equalizer by hand, with the sequencer disabled, must also wait for the
CMA to converge before it commits mode 3 with ``QAM_DD``.
The result of these rules and of the forcing after a re-seed (below) is the
word's effective mode. It is fixed at the tick that captures the word's phase,
nine ticks before its update, and selects the error and the step shift.

Tracking a rotating polarization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The radius error holds the equalizer at 16/256 but not at the full size,
where the reference channel's 50 krad/s rotation turns the polarization by
1.25·10⁻⁴ rad per update and the loop delay is 55 words of 80 symbols. The
restoring force of the radius error on crosstalk weakens as the output gain
falls, and the radius decisions lower the gain when crosstalk adds power, so
a tracking lag that the loop does not remove grows until the output holds
both polarizations. A regression of the full-size EQ words on the sent
symbols showed the crosstalk of each output rising steadily after the RDE
commit while the gain on the wanted polarization fell. A larger RDE step
(``MU_CMA`` 2 or 1) held one output and still lost the other, and a
floating-point equalizer with the same decimation and loop delay drifted in
the same way at small steps. The CMA error and the 16QAM DD-LMS error keep
their restoring force, and DD-LMS has much less gradient noise than CMA, so
``QAM_DD`` is the tracking mode for 16QAM.

.. list-table::
   :header-rows: 1

   * - Full size, 15 dB, seed 1
     - Bit-accurate BER
   * - radius error (``--track rde``)
     - 2.6·10⁻¹
   * - radius error, no rotation (``--track rde --rotation 0``)
     - 7.3·10⁻³
   * - ``QAM_DD`` at ``MU_DD`` 2 (``--track dd``)
     - 7.3·10⁻³

The rows were measured by ``scripts/targets_16qam.py --size full --points 15``
with the options shown, the two radius rows before the trial words of the
phase search were narrowed to 10 bits. The 16QAM penalty with ``QAM_DD`` is measured by
``make targets-16qam`` and ``scripts/targets_16qam.py --size full``.

The grid decisions add 130 flip-flops, four comparators and about ten
adders of 20 to 21 bits to each error unit. Synthesized alone by
``make synth-dsc_adapt_err``, one error unit takes 1,587 µm² (14,846 cells,
worst slack 977 ps at the slow corner) against 1,339 µm² without them, so
the eight error units of the full size grow by about 2,000 µm² (0.002 mm²).

Fields and epochs
-----------------

The unit loads ``EQ_CTRL``, ``EQ_STEP``, ``EQ_CMA_RADIUS``, ``EQ_DD_LEVEL``
and ``EQ_SING`` from the committed set, with ``R`` and ``A`` the levels in
use of Interface (a register value of 0 gives the level of the
committed format), when it takes an EQ word with
``s_eq_valid`` and ``s_eq_first`` whose epoch differs from its own, and while
in reset. Each word carries the fields that were in force when it was taken
through the whole pipeline, so the error, the step and the singularity check
of that word use them, whenever the word reaches those stages.

Timing
------

The update of tick ``n`` (the one that produces ``B[n]``) uses the EQ word
taken on tick ``n − PH_DELAY − 9``, the CD word taken on tick
``n − PH_DELAY − 15`` and the phase word taken on tick ``n − 9``. A tick at
which that EQ word was not valid leaves the bank unchanged apart from the
commands below.

The loop delay is therefore ``PH_DELAY + 18`` words: the gradient of the EQ
word taken on tick ``t`` is first seen in the EQ word taken on tick
``t + PH_DELAY + 18``.

The ten stages from the phase to the bank are: capture of the phase with the
delayed outputs, angle rounding and squares, table lookup and modulus error,
products, decision signs and 16QAM levels with the rounded candidates and
the clamped CMA error, error select with the 16QAM point, gradient products (60·G complex products in
``dsc_cmul``, three real products each), sums of two positions, the final sum with the rounding constant, and the shift
with the leak and the saturating add into the bank.

The conjugate of a window sample is ``8·(2·(qr + j·q̄i) + 1 + j)``, with
``qr`` and ``qi`` the stored 6-bit parts and ``q̄i`` the bitwise complement
of ``qi``, which equals ``−qi − 1``. The gradient products therefore multiply
the 12-bit error by the 6-bit parts ``qr`` and ``q̄i``, and the part from
``1 + j`` is 8 times the sum of ``er − ei`` (real) and ``er + ei``
(imaginary) over the G positions of one output, the same for the 15 taps of
a filter. That sum is formed once per output and added to the rounding
constant of the step shift one stage ahead of the final sum. The result is
registered once per filter, so that each copy drives only the 15 gradients
of its filter, and the final sum adds it to the product sums scaled by 16.

The input windows wait in a delay line of ``PH_DELAY + 12`` words, which is
the least the loop delay allows (Synthesis and timing, Adaptation window line). A
word of the line holds 60·G·``DSC_WIN_W`` bits, 15 complex samples of both
polarizations for each of the G positions.

.. list-table::
   :header-rows: 1

   * - Build
     - G
     - ``PH_DELAY``
     - Depth (words)
     - Window flip-flops
   * - full size in ``dsc_top``
     - 4
     - 37
     - 49
     - 70,560
   * - reduced size in ``dsc_top``
     - 2
     - 49
     - 61
     - 43,920
   * - reduced size, module default ``PH_DELAY``
     - 2
     - 12
     - 24
     - 17,280

Singularity check
-----------------

The tap sums of the broadcast taps form a 2x2 matrix, scaled to 1.0 = 64:

.. code-block:: text

   a_f = (sum_j T_f[j]) >> 4                       for f = XX, XY, YX, YY
   det = a_XX·a_YY − a_XY·a_YX                      (complex, exact)
   m   = |Re det| + |Im det|                        1.0 = 4096

The check metric at tick ``n`` is ``m`` computed from ``B[n−6]``.
The start setting gives ``a_XX`` = ``a_YY`` = 64 and ``m`` = 4,096.
Because the taps scale inversely with the input level, the metric of a
healthy bank scales with the inverse square of it, and ``EQ_SING.THRESHOLD``
must be chosen for the input level that the front-end gain sets.

A check counter is cleared by reset and advances at every tick at which the
update stage holds a valid word. Every ``10·PERIOD``-th valid word at the
update stage is a check, with ``PERIOD`` = ``EQ_SING.PERIOD`` of that word,
and returns the counter to 0. Where a smaller ``PERIOD`` is loaded after that
many words, the next valid word is a check. A PERIOD of 0 disables the check
and holds the counter at 0. At a check the metric is recorded in
``EQ_SING_METRIC``, and if the word's effective mode is CMA, DD or RDE and
``m < EQ_SING.THRESHOLD`` the tick re-seeds the bank instead of updating it.
Otherwise the word's update is applied as usual.

.. code-block:: text

   B[n] taps XX, XY = those of B[n−1]
   hyy[j] = conj(hxx[14−j])
   hyx[j] = −conj(hxy[14−j])

Negation saturates at 2^23 − 1. A re-seed raises ``EQ_REINIT`` (event bit 2)
for one clock cycle, in the cycle after the tick, and increments
``EQ_REINIT_COUNT``.

After a re-seed the unit discards the gradients of words filtered with the
old taps: at ticks ``n + 1`` to ``n + PH_DELAY + 17`` the update stage counts
as holding no valid word, so there is no update, no count and no check. The
re-seed also sets a CMA force flag (``CMA_FORCED``). Every valid word whose
phase is captured at a later tick and whose mode is CMA, DD or RDE gets the
effective mode CMA, until a word that loaded new fields is captured. That word
is not forced and clears the flag. A re-seed at that tick leaves the flag set.
The sequencer therefore commits the mode again to return to DD or RDE.

Tap commands
------------

Firmware accesses the bank through the direct registers at 0x300. A write of
``EQ_TAP_CMD`` passes one command to the unit, which holds it (``TAP_BUSY``)
and executes it at the tick given in Interface, Direct datapath access. A
command bit pattern with several bits set executes the highest one only.

.. list-table::
   :header-rows: 1

   * - Command
     - Effect at the executing tick ``n``
   * - WRITE
     - tap ``EQ_TAP_ADDR`` of ``B[n]`` takes the staged value, after the
       update or re-seed of that tick is applied to the bank; an address of
       60 or more writes nothing
   * - SNAP
     - the snapshot takes ``B[n−1]``, all 60 taps
   * - INIT
     - ``B[n]`` is the start setting, whatever the update or re-seed

Firmware that needs another start filter loads it with one WRITE per tap
before traffic.

The snapshot is read through ``EQ_TAP_RRE`` and ``EQ_TAP_RIM`` at the tap
selected by ``EQ_TAP_ADDR``. ``tap_rdata`` is a combinational select of the
snapshot registers by ``tap_addr``, so a read that directly follows a write of
``EQ_TAP_ADDR`` returns the new tap. Reset clears the snapshot to zero.

Registers
---------

Configuration (shadow, loaded at an epoch as above):

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x1A0
     - ``EQ_CTRL``
     - RW sh
     - 0x1
     - [1:0] ``MODE``: 0 HOLD, 1 CMA, 2 DD, 3 RDE; [2] ``QAM_DD``, RDE words
       with a valid phase word take the 16QAM DD-LMS error
   * - 0x1A4
     - ``EQ_STEP``
     - RW sh
     - 0x0010_0203
     - [4:0] ``MU_CMA``, [12:8] ``MU_DD``, step shifts; [20:16] ``LEAK``,
       leak shift, 0 off
   * - 0x1A8
     - ``EQ_CMA_RADIUS``
     - RW sh
     - 0
     - [15:0] ``R``, CMA target of yr² + yi² in output LSB²
   * - 0x1AC
     - ``EQ_DD_LEVEL``
     - RW sh
     - 0
     - [8:0] ``A``, QPSK decision level and inner 16QAM level (RDE) in
       output LSB
   * - 0x1B0
     - ``EQ_SING``
     - RW sh
     - 0x0004_0400
     - [15:0] ``THRESHOLD``, metric units (1.0 = 4096); [23:16]
       ``PERIOD``, blocks between checks, 0 disables

A register value of 0, the reset value, gives the level of the committed
format (Interface): in QPSK ``R`` is 0x8000 and ``A`` is 128, and in
16QAM ``R`` is 42,886 (13.2·57²) and ``A`` is 57. The QPSK radius places
symbols near ±128 per component, which matches the QPSK decision level.

Status (read-only, *dp*):

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x240
     - ``EQ_STATUS``
     - 0
     - [1:0] effective mode of the last valid word at the update stage, [2]
       ``CMA_FORCED``, [3] ``TAP_BUSY``
   * - 0x244
     - ``EQ_REINIT_COUNT``
     - 0
     - [15:0] re-seeds since reset, wrapping
   * - 0x248
     - ``EQ_SING_METRIC``
     - 0
     - [26:0] metric ``m`` at the last check

Direct datapath access (*dp*):

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x300
     - ``EQ_TAP_ADDR``
     - RW dp
     - 0
     - [5:0] tap index ``15·f + j``
   * - 0x304
     - ``EQ_TAP_WRE``
     - RW dp
     - 0
     - [23:0] staged real part for WRITE
   * - 0x308
     - ``EQ_TAP_WIM``
     - RW dp
     - 0
     - [23:0] staged imaginary part for WRITE
   * - 0x30C
     - ``EQ_TAP_CMD``
     - WO dp
     - 0
     - [0] ``WRITE``, [1] ``SNAP``, [2] ``INIT``; a write while
       ``TAP_BUSY`` is set completes with PSLVERR and does nothing
   * - 0x310
     - ``EQ_TAP_RRE``
     - RO dp
     - 0
     - [23:0] snapshot real part of tap ``EQ_TAP_ADDR``, zero for an index
       of 60 or more
   * - 0x314
     - ``EQ_TAP_RIM``
     - RO dp
     - 0
     - [23:0] snapshot imaginary part

The register file holds ``EQ_TAP_ADDR``, ``EQ_TAP_WRE`` and ``EQ_TAP_WIM``
and passes them on ``tap_addr`` and ``tap_wdata``. A write of ``EQ_TAP_CMD``
with any of bits [2:0] set raises ``tap_cmd_valid`` for one cycle with those
bits on ``tap_cmd``. The unit captures the address and the staged value with
the command.

Ports
-----

.. code-block:: verilog

   module dsc_adapt #(parameter P = 160, parameter PH_DELAY = 12) (
     input                             clk,
     input                             rst,
     input                             tick,
     input                             s_cd_valid,
     input  [2*P*`DSC_CD_W-1:0]        s_cd_x,
     input  [2*P*`DSC_CD_W-1:0]        s_cd_y,
     input                             s_eq_valid,
     input                             s_eq_first,
     input  [1:0]                      s_eq_epoch,
     input  [P*`DSC_EQ_W-1:0]          s_eq_x,
     input  [P*`DSC_EQ_W-1:0]          s_eq_y,
     input                             s_ph_valid,
     input  [P/2*`DSC_PH_W-1:0]        s_ph_x,
     input  [P/2*`DSC_PH_W-1:0]        s_ph_y,
     input  [31:0]                     cfg_eq_ctrl,
     input  [31:0]                     cfg_eq_step,
     input  [31:0]                     cfg_eq_cma_radius,
     input  [31:0]                     cfg_eq_dd_level,
     input  [31:0]                     cfg_eq_sing,
     input                             tap_cmd_valid,
     input  [2:0]                      tap_cmd,
     input  [5:0]                      tap_addr,
     input  [47:0]                     tap_wdata,
     output [47:0]                     tap_rdata,
     output                            tap_busy,
     output [2*`DSC_NUM_TAPS*`DSC_TAP_W-1:0] m_tap,
     output [32*3-1:0]                 stat_eq,
     output                            evt_eq_reinit
   );

.. list-table::
   :header-rows: 1

   * - Port
     - Description
   * - ``s_cd_*``
     - the CD bus, the same words as the MIMO input, for the input windows
   * - ``s_eq_*``
     - the EQ bus from ``dsc_mimo``
   * - ``s_ph_*``
     - the phase bus above, from the frequency and carrier recovery
   * - ``cfg_eq_*``
     - committed words 0x1A0 to 0x1B0
   * - ``tap_*``
     - tap command interface to the register file; ``tap_wdata`` is
       {imaginary, real}, ``tap_rdata`` the same for the snapshot
       (combinational from registers); ``tap_busy`` is registered and set
       from the cycle after ``tap_cmd_valid`` through the cycle of the
       executing tick
   * - ``m_tap``
     - taps to ``dsc_mimo`` (``s_tap``) and to the monitor
   * - ``stat_eq``
     - status words 0x240, 0x244, 0x248 in address order; ``TAP_BUSY`` is
       ``tap_busy`` or a command taken in that cycle
   * - ``evt_eq_reinit``
     - one-cycle pulse for event bit 2

Submodules: ``dsc_adapt_err`` forms the error of one output,
``dsc_adapt_sincos`` holds the quarter-wave table, ``dsc_adapt_grad`` sums the
gradient of one tap, ``dsc_adapt_sing`` computes the singularity metric.

Assertions
----------

``rtl/sva/dsc_adapt_chk.sv`` checks that ``m_tap`` and the status words
other than ``TAP_BUSY`` change only on ticks, that ``evt_eq_reinit`` is a
single pulse after a tick and increments ``EQ_REINIT_COUNT``, that a command
sets ``tap_busy``, that ``tap_busy`` clears after a tick, that no command
arrives while ``tap_busy`` is set, and that reserved status bits are zero.
``rtl/sva/dsc_adapt_err_chk.sv`` checks that every 16QAM DD-LMS error lies
within −726 to 726, because the error unit takes it without saturation. The
error unit has no reset, so the check starts six ticks after the start of
simulation, when every stage holds values computed from its inputs.
