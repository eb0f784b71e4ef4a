Monitor
=======

``dsc_monitor`` measures the link from the carrier-corrected symbols and the
equalizer taps. Over a window of words it forms the SNR and EVM of each
polarization from the symbols and their decisions, turns the SNR into the
demapper's LLR scale, and samples the residual frequency offset and the CD in
use. At the end of each window it can also take a snapshot of the taps, from
which it derives DGD and PDL figures and which firmware can read out. It
counts cycle slips and losses of lock.

The monitor is a datapath unit on the CPR output bus, beside the demapper. It
takes one word per tick, every register of it changes only on its tick apart
from the clear-on-read counters and the snapshot read pointer, and its
results are a function of the word sequence. Divisions and the square root
are sequential, one step per tick, and their results are written at fixed
ticks after the end of the window.

The notation is that of ``foe.rst``. ``>>`` is an arithmetic shift, and
``clamp`` limits a value to a range.

Window
------

Valid words are grouped into windows of ``2^W`` words, with
``W = min(max(MON_CTRL.WINDOW, 10), 16)`` of the fields of the word. A
counter of valid words starts at 0 after reset and the word that brings it
to ``2^W − 1`` or more ends the window and returns it to 0. A change of
fields does not restart the window, and each word is measured with its own
fields.

Symbol measurements
-------------------

The monitor takes E positions of each polarization per word, E = 8 when
P ≥ 80 and E = 2 otherwise, at ``k_j = j·(P/2)/E`` for j = 0 to E−1. Each
component ``r`` (in-phase and quadrature, 10 bits) of a chosen symbol gets a
decision ``q``:

- QPSK (``DEMAP_CTRL.FORMAT`` = 0), with ``A`` = ``EQ_DD_LEVEL.A``:
  ``q = A`` if ``r ≥ 0``, else ``−A``;
- 16QAM, with ``d`` = ``DEMAP_LEVEL.D``: ``q = d`` if ``0 ≤ r ≤ 2d``,
  ``3d`` if ``r > 2d``, ``−d`` if ``−2d ≤ r < 0`` and ``−3d`` if
  ``r < −2d``.

For each polarization the window sums are

.. code-block:: text

   Ps = sum q²            over the 2·E components of every valid word
   Pe = sum (r − q)²

both exact (43 bits at the widest window).

Results of a window
~~~~~~~~~~~~~~~~~~~

With ``div(a, b, k)`` defined below, the results of polarization p are:

.. code-block:: text

   SNR   = div(Ps, Pe, 8)                          1.0 = 256
   EVM   = isqrt(div32(Pe, Ps))                    1.0 = 65536
   scale = min(4095, (SNR·G + 2048) >> 12)

``G`` is the half of ``MON_LLR_GAIN`` that belongs to the format of the
window's last word ([15:0] for QPSK, [31:16] for 16QAM), and ``isqrt`` is
the integer square root (floor). ``div32(a, b)`` is ``div(a, b, 32)`` with a
limit of 2^32 − 1 in place of 65535, and the EVM is limited to 65535.

The residual offset is ``est − F`` (21 bits, two's complement), where
``est`` is ``FOE_ESTIMATE[19:0]`` and ``F`` is ``FOE_FREQ[19:0]``, both sign
extended and both as they are at the tick that takes the window's last word.
The CD figure is ``CD_VALUE[17:0]`` of the fields of that word, the value
that the chain applies to the symbols measured.

The window's slip count (``m_mon_slips``) is the number of ticks in the
window (after the tick that ended the previous window, up to the tick that
ends this one) at which the X half of ``CPR_SLIP_COUNT`` differs from its
value at the previous tick, plus the same for the Y half, limited to 255.

Division
~~~~~~~~

``div(a, b, k)`` with non-negative ``a`` and ``b``:

.. code-block:: text

   h = index of the highest set bit of (a | b), −1 if both are 0
   s = max(0, h − 23)
   a' = a >> s,  b' = b >> s
   div = 65535                         if b' = 0
       = min(65535, floor(a'·2^k / b')) otherwise

Tap figures
-----------

At the tick that ends a window the monitor copies the 60 taps on ``s_tap``
into its snapshot, unless a readout of the snapshot is in progress (see
below). Tap ``i = 15·f + j`` (f = 0 XX, 1 XY, 2 YX, 3 YY) is
``(re_f[j], im_f[j])``, 12 bits each, as on the MIMO's tap bus. From a new
snapshot:

.. code-block:: text

   E[j] = sum_f ((re_f[j] >> 4)² + (im_f[j] >> 4)²)
   S0 = sum_j E[j],  S1 = sum_j j·E[j],  S2 = sum_j j²·E[j]
   DGD = div(S2·S0 − S1², S0², 10)

   ar_f = (sum_j re_f[j]) >> 4,  ai_f = (sum_j im_f[j]) >> 4
   F    = sum_f (ar_f² + ai_f²)
   det  = a_XX·a_YY − a_XY·a_YX     with a_f = ar_f + i·ai_f, exact
   PDL  = div(Re(det)² + Im(det)², F², 18)

``DGD`` is four times the energy-weighted variance of the tap delays, in
(T/2)² with 1.0 = 256. For first-order PMD the inverse that the equalizer
converges to has half its energy at each of two delays ``τ`` apart, so the
square root of ``DGD``/256 is ``τ`` in half symbols (15.625 ps), whatever the
polarization state. ``PDL`` is ``m = 4·σ1²·σ2²/(σ1² + σ2²)²`` of the
singular values of the tap-sum matrix, with 1.0 = 65536. With
``ρ = σ2/σ1`` firmware finds ``ρ² = (2 − m − 2·sqrt(1 − m))/m`` and the
PDL is ``−20·log10(ρ)`` dB. A window that takes no snapshot leaves ``DGD``
and ``PDL`` as they were.

Snapshot readout
~~~~~~~~~~~~~~~~

``MON_TAP`` returns the snapshot tap at the read pointer and advances the
pointer by one, from 59 back to 0. The pointer is 0 after reset. A read is
counted in its setup cycle, as for the clear-on-read counters below. The
monitor takes no new snapshot while the pointer is not 0, nor in the setup
cycle of a read of ``MON_TAP``. Until the first snapshot the tap fields read
0. Firmware that reads
the 60 taps in one run therefore gets one consistent snapshot, the one from
which the last ``DGD`` and ``PDL`` were computed, and the next window end
after the run takes a new one.

Counters
--------

``MON_SLIP_COUNT`` counts, per polarization, the ticks at which that half of
``CPR_SLIP_COUNT`` differs from its value at the previous tick.
``MON_LOL_COUNT`` counts the ticks at which ``lol`` from the sequencer is
high. Both saturate at 0xFFFF and are cleared by a read, in the setup cycle of
the read. The read returns the count before the clear, and an increment in the
same cycle is kept in the new count.

Timing
------

The window ends at the tick ``t`` that takes its last word on ``s_cpr_*``.

- After tick ``t + 128`` the status words ``MON_SNR``, ``MON_EVM``,
  ``MON_SCALE``, ``MON_FREQ``, ``MON_CD`` and ``MON_WINDOWS`` hold the new
  results, and ``m_mon_valid`` is high from that tick to the next one, with
  the EVM, the slips and the scale on ``m_mon_*``.
- After tick ``t + 320`` ``MON_DGD`` and ``MON_PDL`` hold the figures of the
  snapshot taken at tick ``t``.

The window is at least 1024 words, so the computations of one window end
before the next one begins.

Fields
------

``MON_CTRL``, ``MON_LLR_GAIN``, ``CD_VALUE``, ``EQ_DD_LEVEL``, ``DEMAP_CTRL``
and ``DEMAP_LEVEL`` are loaded when the unit takes a word with ``valid`` and
``first`` whose epoch differs from its own, and continuously in reset.
``A`` and ``d`` are the levels in use of ``interface.rst``, so a register
value of 0 gives the level of the committed format.

Registers
---------

Configuration:

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x150
     - ``MON_CTRL``
     - 0xA
     - [4:0] ``WINDOW``, log2 of the words per window, used within 10 to 16
   * - 0x154
     - ``MON_LLR_GAIN``
     - 0x00CD_0100
     - [15:0] ``QPSK``, [31:16] ``QAM16``, gain from SNR to the LLR scale,
       1.0 = 4096

The reset gains give an LLR equal to the max-log LLR at ``A`` = 128 in QPSK
and at ``d`` = 64 in 16QAM. The scale reaches the demapper only through the
sequencer, which owns ``DEMAP_SCALE`` with ``m_mon_scale`` in ``TRACK`` when
``SEQ_CTRL.SCALE_AUTO`` is set. Otherwise ``MON_SCALE`` is a reading that
firmware may copy into ``DEMAP_SCALE``.

Status (read-only, *dp*):

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x2A0
     - ``MON_SNR``
     - 0
     - [15:0] X, [31:16] Y, 1.0 = 256
   * - 0x2A4
     - ``MON_EVM``
     - 0
     - [15:0] X, [31:16] Y, rms, 1.0 = 65536
   * - 0x2A8
     - ``MON_SCALE``
     - 0
     - [11:0] X, [27:16] Y, LLR scale in the units of ``DEMAP_SCALE``
   * - 0x2AC
     - ``MON_FREQ``
     - 0
     - [20:0] residual offset, two's complement, 2^−20 turn per symbol; [31]
       ``FOE_ESTIMATE[31]``
   * - 0x2B0
     - ``MON_CD``
     - 0
     - [17:0] CD in use, ps/nm
   * - 0x2B4
     - ``MON_DGD``
     - 0
     - [15:0] ``DGD``, (T/2)², 1.0 = 256
   * - 0x2B8
     - ``MON_PDL``
     - 0
     - [15:0] ``PDL`` metric, 1.0 = 65536
   * - 0x2BC
     - ``MON_SLIP_COUNT``
     - 0
     - [15:0] X, [31:16] Y, saturating, cleared by a read
   * - 0x2E0
     - ``MON_LOL_COUNT``
     - 0
     - [15:0] losses of lock, saturating, cleared by a read
   * - 0x2E4
     - ``MON_TAP``
     - 0
     - [11:0] real, [23:12] imaginary part of snapshot tap [29:24]; a read
       advances the pointer
   * - 0x2E8
     - ``MON_WINDOWS``
     - 0
     - [15:0] windows completed since reset, wrapping

Ports
-----

.. code-block:: verilog

   module dsc_monitor #(parameter P = 160) (
     input                       clk,
     input                       rst,
     input                       tick,
     input                       s_cpr_valid,
     input                       s_cpr_first,
     input  [1:0]                s_cpr_epoch,
     input  [P*`DSC_EQ_W-1:0]    s_cpr_x,
     input  [P*`DSC_EQ_W-1:0]    s_cpr_y,
     input  [2*`DSC_NUM_TAPS*`DSC_TAP_W-1:0] s_tap,
     input  [31:0]               foe_estimate,
     input  [31:0]               foe_freq,
     input  [31:0]               cpr_slip_count,
     input  [31:0]               cfg_mon_ctrl,
     input  [31:0]               cfg_mon_llr_gain,
     input  [31:0]               cfg_cd_value,
     input  [31:0]               cfg_eq_dd_level,
     input  [31:0]               cfg_demap_ctrl,
     input  [31:0]               cfg_demap_level,
     input                       lol,
     input                       stat_read_valid,
     input  [5:0]                stat_read_index,
     output                      m_mon_valid,
     output [15:0]               m_mon_evm_x,
     output [15:0]               m_mon_evm_y,
     output [7:0]                m_mon_slips,
     output [23:0]               m_mon_scale,
     output [32*11-1:0]          stat_mon
   );

.. list-table::
   :header-rows: 1

   * - Port
     - Description
   * - ``s_cpr_*``
     - output of ``dsc_cpr``, the same words as the demapper takes
   * - ``s_tap``
     - ``m_tap`` of ``dsc_adapt``
   * - ``foe_*``, ``cpr_slip_count``
     - status words 0x260, 0x264 and 0x270
   * - ``cfg_*``
     - committed words 0x150, 0x154, 0x180, 0x1AC, 0x1E0 and 0x1E8
   * - ``lol``
     - loss-of-lock strobe from ``dsc_ctrl_seq``
   * - ``stat_read_*``
     - read strobe of a status word from ``dsc_ctrl``
   * - ``m_mon_*``
     - window results to ``dsc_ctrl_seq``; ``m_mon_scale`` is
       {Y scale, X scale}
   * - ``stat_mon``
     - status words 0x2A0 to 0x2BC and 0x2E0 to 0x2E8 in address order

Submodules: ``dsc_monitor_sym`` measures one polarization's symbols,
``dsc_monitor_div`` is the sequential divider, ``dsc_monitor_sqrt`` the
square root, ``dsc_monitor_mul`` the sequential multiplier and
``dsc_monitor_tap`` computes the tap figures.

Smoke tests
-----------

``dv/tests/test_mon.py`` runs ``dsc_monitor`` alone with its checker at
P = 16 (and at P = 160 with ``-m slow``). It drives whole windows of random
QPSK and 16QAM components with gaps and compares the SNR, EVM, scale, residual
offset, CD and window count with the formulas above, and the write tick with
``t + 128``. It checks DGD and PDL of a centre-spike snapshot and of random
taps, a readout of the snapshot that spans a window end, and the slip and
loss-of-lock counters with their clear on read. These tests use closed
formulas. ``dv/tests/test_mon_model.py`` compares every output of
``dsc_monitor`` with the reference model ``dv/dsc_model/monitor.py``.

Assertions
----------

``rtl/sva/dsc_monitor_chk.sv`` checks that the results change only on ticks,
that ``m_mon_valid`` lasts one tick, that the EVM and SNR results are written
at exactly ``t + 128`` and that the snapshot is not replaced while the read
pointer is not 0.
