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
takes one word per tick, and every register of it changes only on its tick
apart from the clear-on-read counters and the snapshot read pointer. Divisions
and the square root are sequential, one step per tick, and their results are
written at fixed ticks after the end of the window. ``>>`` is an arithmetic
shift, and ``clamp`` limits a value to a range.

Window
------

Valid words are grouped into windows of ``2^W`` words, with
``W = min(max(MON_CTRL.WINDOW, 10), 16)`` of the fields of the word. A counter
of valid words starts at 0 after reset, and the ``2^W``-th valid word of a
window ends it and returns the counter to 0. A change of fields does not
restart the window, and each word is measured with its own fields. Where a
smaller ``W`` is loaded after that many words of a window, the next valid
word ends it.
The unit loads ``MON_CTRL``, ``MON_LLR_GAIN``, ``CD_VALUE``, ``EQ_DD_LEVEL``,
``DEMAP_CTRL`` and ``DEMAP_LEVEL`` as stated in Interface, Epochs and
loading, with the levels in use of Interface, Levels of the format.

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

both exact (43 bits at the widest window). With ``div(a, b, k)`` defined
below, the results of polarization p are:

.. code-block:: text

   SNR   = div(Ps, Pe, 8)                          1.0 = 256
   EVM   = isqrt(div32(Pe, Ps))                    1.0 = 65536
   scale = min(4095, (SNR·G + 2048) >> 12)

``G`` is the half of ``MON_LLR_GAIN`` that belongs to the format of the
window's last word ([15:0] for QPSK, [31:16] for 16QAM, 1.0 = 4096), and
``isqrt`` is the integer square root (floor). ``div32(a, b)`` is
``div(a, b, 32)`` with a limit of 2^32 − 1 in place of 65535, and the EVM is
limited to 65535. The reset gains give an LLR equal to the max-log LLR at
``A`` = 128 in QPSK and at ``d`` = 64 in 16QAM. The scale reaches the
demapper only through the sequencer (Interface, LLR scale and lock), and
otherwise ``MON_SCALE`` is a reading that firmware may copy into
``DEMAP_SCALE``.

The residual offset is ``est − F`` (21 bits, two's complement), where ``est``
is ``FOE_ESTIMATE[19:0]`` and ``F`` is ``FOE_FREQ[19:0]``, both sign extended
and both as they are at the tick that takes the window's last word, and bit 31
of ``MON_FREQ`` is ``FOE_ESTIMATE[31]``. The CD figure is ``CD_VALUE[17:0]``
of the fields of that word, the value that the chain applies to the symbols
measured.

The window's slip count (``m_mon_slips``) is the number of ticks in the window
(after the tick that ended the previous window, up to the tick that ends this
one) at which the X half of ``CPR_SLIP_COUNT`` differs from its value at the
previous tick, plus the same for the Y half, limited to 255.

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
into its snapshot, unless a readout of the snapshot is in progress. Tap
``i = 15·f + j`` (f = 0 XX, 1 XY, 2 YX, 3 YY) is ``(re_f[j], im_f[j])``, 12
bits each, as on the MIMO's tap bus. From a new snapshot:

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
polarization state. ``PDL`` is ``m = 4·σ1²·σ2²/(σ1² + σ2²)²`` of the singular
values of the tap-sum matrix, with 1.0 = 65536. With ``ρ = σ2/σ1`` firmware
finds ``ρ² = (2 − m − 2·sqrt(1 − m))/m`` and the PDL is ``−20·log10(ρ)`` dB.
A window that takes no snapshot leaves ``DGD`` and ``PDL`` as they were.

``MON_TAP`` returns the snapshot tap at the read pointer and advances the
pointer by one, from 59 back to 0. The pointer is 0 after reset, and a read is
counted in its setup cycle. The monitor takes no new snapshot while the
pointer is not 0, nor in the setup cycle of a read of ``MON_TAP``. Until the
first snapshot the tap fields read 0. Firmware that reads the 60 taps in one
run therefore gets one consistent snapshot, the one from which the last
``DGD`` and ``PDL`` were computed, and the next window end after the run takes
a new one.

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
After tick ``t + 128`` the status words ``MON_SNR``, ``MON_EVM``,
``MON_SCALE``, ``MON_FREQ``, ``MON_CD`` and ``MON_WINDOWS`` hold the new
results, and ``m_mon_valid`` is high from that tick to the next one, with the
EVM, the slips and the scale on ``m_mon_*``. After tick ``t + 320``
``MON_DGD`` and ``MON_PDL`` hold the figures of the snapshot taken at tick
``t``. The window is at least 1024 words, so the computations of one window
end before the next one begins.

Ports
-----

``dsc_monitor`` has the parameter ``P``.

======================================  ===  ===================================  ==============================
Port                                    Dir  Width                                Description
======================================  ===  ===================================  ==============================
``clk``, ``rst``                        in   1
``tick``                                in   1                                    word-time enable
``s_cpr_*``                             in                                        output of ``dsc_cpr``, the
                                                                                  words the demapper takes
``s_tap``                               in   2·``DSC_NUM_TAPS``·``DSC_TAP_W``     ``m_tap`` of ``dsc_adapt``
``foe_estimate``, ``foe_freq``          in   32                                   status words 0x260, 0x264
``cpr_slip_count``                      in   32                                   status word 0x270
``cfg_*``                               in   32                                   committed words 0x150, 0x154,
                                                                                  0x180, 0x1AC, 0x1E0, 0x1E8
``lol``                                 in   1                                    from ``dsc_ctrl_seq``
``stat_read_valid``                     in   1                                    read strobe from ``dsc_ctrl``
``stat_read_index``                     in   6
``m_mon_valid``                         out  1                                    window results to
                                                                                  ``dsc_ctrl_seq``
``m_mon_evm_x``, ``m_mon_evm_y``        out  16
``m_mon_slips``                         out  8
``m_mon_scale``                         out  24                                   {Y scale, X scale}
``stat_mon``                            out  352                                  status words 0x2A0 to 0x2BC
                                                                                  and 0x2E0 to 0x2E8
======================================  ===  ===================================  ==============================

``dsc_monitor_sym`` measures one polarization's symbols, ``dsc_monitor_div``
is the sequential divider, ``dsc_monitor_sqrt`` the square root,
``dsc_monitor_mul`` the sequential multiplier and ``dsc_monitor_tap`` computes
the tap figures. The bound checker (``dsc_monitor_chk``) asserts that the
results change only on ticks, that ``m_mon_valid`` lasts one tick, that the
EVM and SNR results are written at exactly ``t + 128`` and that the snapshot
is not replaced while the read pointer is not 0.
