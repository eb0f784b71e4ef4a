Top-level LLR verification
==========================

Every LLR word and mode tag that ``dsc_top`` delivers is compared exactly
with a closed-loop model of the chain built from the unit models. The bit
error figures that some cases add are measured against the bits that the
channel generator sent. The same model measures the 16QAM penalty and the
cycle slips of the whole chain.

Closed-loop model
-----------------

``ChainModel`` of ``dv/dsc_model/eqchain.py`` takes the FE and CD words from
``DscModel``, because they do not depend on later units, and steps the MIMO,
adaptation, frequency and carrier recovery and demapper together once per
tick, each taking the word that its input bus holds at that tick. They form a
loop through the taps and the phase bus.

``ChainModel(P, N).run(adc_words, configs, commands)`` takes the ADC words of
one segment (from the end of a reset to the next), the committed sets by the
block at which each takes effect and the tap commands with the tick at which
each executes. Tick n is the tick of root word n. It returns every LLR word
that leaves within the segment with its mode tag, ``first`` and epoch, the
loop status after every tick and the loop events with their ticks. Each unit
loads its fields from the set of the block of the word it takes. The ticks
follow from Architecture, Latency:

.. list-table::
   :header-rows: 1

   * - Event
     - 16/256
     - 160/2048
   * - MIMO and adaptation take CD word c
     - c + 67
     - c + 74
   * - frequency recovery takes EQ word c
     - c + 73
     - c + 80
   * - carrier recovery takes the rotated word c
     - c + 80
     - c + 87
   * - adaptation takes the phase word of c, demapper takes word c
     - c + 122
     - c + 117
   * - output registers take LLR word c
     - c + 127
     - c + 122
   * - ``PH_DELAY``; adaptation loop in words
     - 49; 67
     - 37; 55

A segment of W words yields max(0, W − 127) LLR words at the reduced size, and
LLR word c belongs to CD word c.

``test_eqchain_model.py`` runs the model alone at 16/256 and checks that:

- the ticks above equal the sums of the unit latencies at both sizes;
- 300 words give 183 LLR words;
- each EQ word rotated by its returned phase equals the symbol the demapper
  took;
- a tap write at tick n reaches the EQ words from CD word n + 3 − 67;
- CMA and then DD converge without a re-seed, and a singular preload
  re-seeds and recovers;
- quarter-turn carrier steps on a group and a word boundary, with ``DIFF``
  set, leave no symbol error more than 32 symbols from a step.

Testbench
---------

``tb_top_llr`` drives ``dsc_top`` through ``dv/dsc_tb/env.py`` and the APB3
master. The ADC words of a case are cut into segments at each reset and each
segment runs through ``ChainModel`` with its commits and tap commands. The
last segment must deliver exactly the model's count, and a segment ended by a
reset a prefix of the model's words. Firmware actions are placed in word time
by holding the stream:

- provisioning writes the shadow registers and ``COMMIT`` while no word
  arrives and then pulses ``CTRL.SRST``, so the set holds from block 0;
- a commit for block b holds the stream at word 10b − lead and checks
  ``COMMIT_BLOCK``;
- a tap command written at word k executes at tick k;
- status reads hold the stream and read the equalizer, frequency and carrier
  status and the loop bits of ``IRQ_STATUS``.

A monitor checks in every cycle that ``m_llr_valid`` and ``m_clk_step_valid``
are high only three cycles after a cycle with ``s_adc_valid`` high, that
``m_llr_data`` and ``m_llr_mode`` change only with ``m_llr_valid``, and that
neither valid is high once a reset has been held for three cycles. A watchdog
fails a case when no LLR word leaves for 8·127 + 400 cycles while words are
offered, and every case has a limit of 40,000 cycles.

Tests
-----

``test_top_llr.py`` runs each case in a simulation of its own on one build.
At 16/256 the dispersion is 5,300 ps/nm and QPSK runs at Es/N0 = 14 dB. The
corner cases use the same impairments with the polarizations unmixed, no DGD
and both front-end gains at 2.0, because the reference channel does not
converge within a run of this length at the reduced size.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Case
     - Stimulus
     - Checks beyond the exact comparison
   * - ``qpsk_reference_channel``
     - reference channel, 600 words at 60 % density, CD and offset
       provisioned, CMA then DD with ``TRACK`` at block 30, status every 23
       words
     - ``EQ_STATUS`` mode 2; at least 400 LLR words
   * - ``cma_to_dd_burst_gaps``
     - burst gaps, DD at block 20, ``FORMAT`` 1 at block 35
     - the mode tag changes exactly at LLR word 350
   * - ``hard_reset_in_traffic``
     - ``rst`` for 4 to 9 cycles near word 185, a ``STATUS`` read in the
       first cycle after it, a commit at block 2
     - both segments exact, the second from reset values
   * - ``soft_reset_in_traffic``
     - ``CTRL.SRST`` for 3 to 9 cycles near word 185, new fields written
       during it and ``COMMIT`` in the first cycle after it
     - both segments exact, the commit at block 1
   * - ``frequency_offset_edge``
     - +3 GHz, then −3 GHz after a soft reset, ``CD_DELTA`` at ±12 bins
       and the NCO preloaded 20 MHz off, ``TRACK`` clear
     - ``FOE_ESTIMATE`` within 4,000 of ±98,304; symbol error rate below
       10⁻² after word 500
   * - ``cma_singular_reseed``
     - tap writes put both outputs on X, a SNAP, CMA, DD at block 40
     - the snapshot reads the preload, one re-seed with ``IRQ_STATUS``
       bit 2 and ``CMA_FORCED``, both polarizations decode their own bits
       from 100 words after the re-seed
   * - ``slip_differential``
     - 20 dB, quarter-turn carrier steps at position 4 of LLR word 500 and
       position 0 of word 650, ``DIFF`` set, words back to back
     - no symbol error more than 32 symbols from a step

At 16/256 every case passes on seed 1 in ``make test`` with every LLR word,
mode tag and status read equal to the model, and seeds 2 to 5 run in ``make
test-slow`` with the expected failures of Verification, Expected failures.

``test_top_smoke.py`` runs ``tb_top_smoke`` on the same build with closed
checks instead of the model: one LLR valid per word across gaps, data held
between words, QPSK words with LLRs 2 and 3 zero, a format switch at a block,
and a soft and a hard reset in mid-traffic.

Full-size runs
--------------

The full size is simulated only by the slow tests below, which share one
Verilator build of ``dsc_top``. Each checks every LLR word, mode tag and
status read against the model, as at the reduced size.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Test
     - Stimulus
     - Last result
   * - ``test_top_llr_full``
     - ``qpsk_reference_channel`` at 25,000 ps/nm
     - pass, 1,364 cycles
   * - ``test_top_16qam_full``
     - ``qam16_reference_channel`` and ``qam16_grid_decisions``, 500
       words, RDE at block 25
     - pass
   * - ``test_top_seq_full`` (``test_top_full.py``)
     - ``acquisition_from_reset`` of ``tb_top_seq``, QPSK at 14 dB and
       16QAM at 20 dB, 20,000 cycles, the firmware set of the sequencer
       bench
     - pass; every clock step, status word and LLR word equal to the
       acquisition model, carrier lock declared
   * - ``test_top_seq_targets_full`` (``test_top_full.py``)
     - the channel record and firmware set of ``make targets-acq``, CD
       provisioned and blind sweep, first 20,000 cycles
     - provisioned: pass, ``TRACK`` at word 19,707 in both formats; sweep:
       pass, still in ``SWEEP`` with every LLR word zero
   * - ``test_top_tone_full`` (``test_top_full.py``)
     - tone at −3, 0 and +3 GHz with ±25,000 ps/nm
     - every matrix and estimate equal to the model; the ±3 GHz estimates
       1.4 to 1.5 bins from the float centroid (expected failures)
   * - ``test_top_cd_full``
     - the three cases of ``tb_top_cd``
     - pass
   * - ``test_top_clock_lock_full`` (``test_top_acq.py``)
     - ±20 ppm, 4,000 words
     - pass; lock at words 1,323 and 1,283
   * - ``test_top_sweep_full`` (``test_top_acq.py``)
     - links at ±25,000 ps/nm, reset estimator fields
     - not run

The last results were measured before the matched filter moved into the CD
coefficients, and none of these tests has run on the present RTL. The end of
a full-size sweep, the clock lock and carrier lock after it, and every seed
other than 1 rest on the model alone. The sweep alone takes about 49,500
words at full size, about 62,000 cycles at the bench's density of 0.8, so
``test_top_sweep_full`` would run for more than an hour once built.

16QAM penalty
-------------

``make targets-16qam`` measures the 16QAM penalty on ``ChainModel`` against
a floating-point chain built from ``floatchain.py``. Both take the same ADC
words of the reference channel at each Es/N0, at 16/256 with 5,300 ps/nm, or
with ``--size full`` at 25,000 ps/nm. Both equalizers start from the centre
spike, and no tap is written.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Block
     - Registers
   * - 0
     - ``CD_VALUE``, ``CD_DELTA`` and ``FOE_NCO`` for 150 MHz, ``FOE_CTRL``
       0x0602, ``EQ_CTRL`` 1 (CMA) with ``MU_CMA`` one below reset,
       ``DEMAP_CTRL`` 1 with the levels at 0 (57, the 16QAM levels of
       Interface), ``DEMAP_SCALE`` of 1/2, ``CPR_CTRL`` with the gain shift
       of 4 (7 at full size), about 500 words of gain averaging
   * - 500
     - ``EQ_CTRL`` 7 (RDE with ``QAM_DD``), ``MU_CMA`` at reset and
       ``MU_DD`` 2; ``FOE_CTRL.TRACK`` stays clear

``QAM_DD`` is needed because the radius error alone lets the full-size
equalizer drift off the rotating polarization. The demapper scale of 1/2 is
near 4·d/σ² at the threshold, so only metrics of −1 and 0 give a zero LLR.
``TRACK`` stays clear because the tracking NCO slipped the phase search in
16QAM at 15 to 19.5 dB.

The float chain removes DC and corrects IQ by Gram-Schmidt, compensates CD by
overlap-save with the matched filter centred on the exact offset, adapts a
15-tap T/2 butterfly from the centre spike with CMA (step 10⁻³) for the same
span and then, with ``--track dd``, decides on the 16QAM grid with the total
phase of a first pass. It removes the offset by the fourth power of symbol
differences and the phase by the two-stage search over 4·(2·HB + 1) symbols,
no shorter than the block's window, and decides by nearest point.

Each point runs 10,000 words and counts the last 24,000 symbols of each
polarization at the lag with the fewest errors, resolving the quadrant in
every 256-symbol segment. The Es/N0 at a BER of 1.2·10⁻² is interpolated in
log BER, and the 99 % range of the penalty comes from the Clopper-Pearson
ends of both chains. The bit-accurate chain then runs 12,000 words at 1 dB
above the float threshold and counts its quadrant changes after block 600.
The target fails when the penalty exceeds 0.5 dB, a chain does not cross the
threshold within the points, or the chain changes quadrant in the counted
span.

.. list-table:: ``make targets-16qam``
   :header-rows: 1
   :widths: 30 40 14 16

   * - Case
     - Penalty (99 % range), thresholds
     - Target
     - Command
   * - 16/256, seed 1
     - not measured with the matched filter in the CD coefficients
     - 0.5 dB
     - ``make targets-16qam``
   * - 160/2048, seed 1, points 13.5 and 14.5 dB
     - 0.50 dB (from 0.29 dB, the upper end beyond the points), 14.38 dB
       bit-accurate, 13.87 dB float
     - 0.5 dB
     - ``targets_16qam.py --size full --points 13.5 14.5``
   * - 160/2048, seed 2, points 13.5 and 14.5 dB
     - 0.40 dB (0.22 to 0.58), 14.28 dB bit-accurate, 13.87 dB float
     - 0.5 dB
     - the same with ``--seed 2``

The register set of the penalty was not tuned again after the matched filter
moved into the CD coefficients. At 14.87 dB both full-size runs counted no
quadrant change after block 600. The 53 and 49 ``CPR_SLIP`` events that the
script reports are counted from reset, while the equalizer converges, and
none falls after word 6,000. The float chain decides with the carrier phase of a first
pass over the whole record, an ideal phase, so the penalty includes the whole
loss of the blind carrier recovery.

Slips through the chain
-----------------------

``make targets-slips-chain`` sends the reference channel through
``ChainModel`` at full size, QPSK at 8.07 dB (1 dB above the Es/N0 at which
Q(√(Es/N0)) is 1.2·10⁻²) and 16QAM at 15.08 dB (1 dB above the float
threshold). Each format runs four records from reset on seeds 1000 to 1003
and counts 15,625 words (2,500,000 symbols) of each from word 6,000. The
decisions are aligned with the sent bits once per polarization, every
256-symbol segment is turned by the quarter turn that fits it best, and a
change of that quarter turn counts as a slip, so a slip that the slip track
misses is counted too. The ``CPR_SLIP`` events after word 6,000 are reported
beside it. The target fails below 10⁷ counted symbols or above one slip per
10⁷. QPSK runs ``FOE_CTRL`` 0x0602 and DD from block 60, and 16QAM the set of
``make targets-16qam``. Both keep ``TRACK`` clear and ``VV_WINDOW`` at reset.

.. list-table:: ``make targets-slips-chain``, 160/2048
   :header-rows: 1

   * - Format
     - Es/N0
     - Slips
     - ``CPR_SLIP`` after word 6,000
     - BER
     - Target
   * - QPSK
     - 8.07 dB
     - 0 in 10,004,480 symbols
     - 0
     - 6.70·10⁻³
     - at most 1 per 10⁷
   * - 16QAM
     - 15.08 dB
     - 0 in 10,004,480 symbols
     - 0
     - 7.20·10⁻³
     - at most 1 per 10⁷

With the nine-group phase search of an earlier design, 16QAM slipped twice in
the same run, on noise events of the search at the 14.7 dB SNR of the
equalizer output, where one or two groups took a coarse winner about 45°
from the data-aided phase. The 13-group window removes both.

Weaknesses
----------

- The ADC model does not move its sampling instant on a clock step in these
  cases. The LLR comparison does not depend on it, because the model takes
  the same ADC words.
- No bit error rate is checked in the reduced-size top-level runs, which are
  far shorter than convergence under the reference channel needs.
