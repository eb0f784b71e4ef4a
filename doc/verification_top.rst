Top-level LLR verification
==========================

Every LLR word and mode tag that ``dsc_top`` delivers is compared exactly with
a closed-loop model of the chain, built from the unit models of
``dv/dsc_model`` and written from ``interface.rst``, ``architecture.rst`` and
the unit documents. The expected words come from that model and nothing is
taken from the design. The bit error figures that some tests add are measured
against the bits that the channel generator transmitted.

Closed-loop model
-----------------

``dv/dsc_model/eqchain.py`` holds ``ChainModel``. The front end and the CD
compensation do not depend on later units, so their words come from
``DscModel`` of ``chain.py``. The MIMO, the adaptation, the frequency and
carrier recovery and the demapper form a loop through the taps and the phase
bus. They are stepped together once per tick, each unit model taking the word
that its input bus holds at that tick.

``ChainModel(P, N).run(adc_words, configs, commands)`` takes the ADC words of
one segment (from the end of a reset to the next reset), the committed sets by
the block at which each takes effect, and the tap commands with the tick at
which each executes. Ticks are counted from the first word after the reset, as
in ``adapt.rst``, so tick n is the tick of root word n. It returns every LLR
word that leaves the block within the segment, with its mode tag, ``first``
and epoch, the loop status registers after every tick and the loop events
with their ticks. Each unit loads its fields from the set of the block of the
word it takes, which is the committed set at that tick because the set stays
frozen until the last unit has loaded it. With ``trace`` set, every LLR word
also keeps the EQ word and the phase word that the adaptation paired with it.

The ticks at which each unit takes the word of CD word c follow from the
latency table of ``architecture.rst`` and the unit documents.

.. list-table::
   :header-rows: 1

   * - Event
     - 16/256
     - 160/2048
   * - MIMO and adaptation take CD word c, filtered with ``T(B[n − 3])``
     - c + 67
     - c + 74
   * - frequency recovery and adaptation take EQ word c
     - c + 73
     - c + 80
   * - carrier recovery takes the rotated word c
     - c + 80
     - c + 87
   * - adaptation takes the phase word of c, demapper takes word c
     - c + 122
     - c + 117
   * - demapper output registers take LLR word c
     - c + 127
     - c + 122
   * - ``PH_DELAY``
     - 49
     - 37
   * - adaptation loop, in words
     - 67
     - 55

A segment of W words therefore yields max(0, W − 127) LLR words at the
reduced size, and LLR word c belongs to CD word c. The status after k words is
the model state after tick k − 1. A loop event (``EQ_REINIT``, ``CPR_SLIP``)
is counted at the tick that raises it.

Model checks
~~~~~~~~~~~~

``dv/tests/test_eqchain_model.py`` runs the model alone at 16/256 on the
reference impairments with the polarizations unmixed and the symbols on the
centre tap, at 150 MHz offset and 5,300 ps/nm.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``test_timing_matches_unit_latencies``
     - the ticks above equal the sums of the unit latencies at both sizes,
       with the carrier recovery at 2·D + 28 of ``cpr.rst``
   * - ``test_llr_count_follows_ticks``
     - 300 words give 183 LLR words, ``first`` every ten words, QPSK tags,
       LLRs 2 and 3 zero
   * - ``test_phase_word_belongs_to_its_eq_word``
     - in HOLD mode, each EQ word rotated by its returned phase equals the
       symbol that the demapper took, within 3 LSB; a phase word of the
       neighbouring word would be off by the carrier step
   * - ``test_tap_write_reaches_the_equalizer_three_ticks_later``
     - a tap WRITE at tick n changes EQ words from CD word n + 3 − 67 on, and
       the LLRs two words earlier, because the carrier window reaches three
       groups ahead
   * - ``test_cma_then_dd_converge_on_aligned_channel``
     - CMA and then DD with tracking reach an error vector magnitude below
       0.3 in the last 200 words, without a re-seed
   * - ``test_singular_preload_reseeds_and_recovers``
     - YX tap 7 at 1.0 and YY tap 7 at 0 put both outputs on X; the first
       check (tick 121 + 10·PERIOD − 1) re-seeds, and 300 words after the
       loop delay the outputs are uncorrelated (below 0.2) with both error
       vector magnitudes below 0.35
   * - ``test_pi_half_slip_confined_by_differential_decoding``
     - carrier steps of a quarter turn at position 4 of word 500 (a group
       boundary) and position 0 of word 650 (a word boundary); with
       ``DIFF`` set no symbol error lies more than 32 symbols from a step,
       and the steps cost at least one symbol

Testbench
---------

``dv/tests/tb_top_llr.py`` drives ``dsc_top`` with the harness of
``dv/dsc_tb/env.py`` and the APB3 master of ``dv/dsc_tb/apb.py``. Every test
starts from random initial state with the bound checkers compiled in.

The ADC words of a test are cut into segments at each reset, and each segment
is run through ``ChainModel`` with the commits and tap commands issued in it.
LLR words are collected at the port in every cycle with ``m_llr_valid`` high
and assigned to the segment that was running when they left. The last
segment must deliver exactly the model's count. A segment ended by a reset
must deliver a prefix of the model's words.

Firmware actions are placed in word time by holding the stream:

- Provisioning before traffic writes the shadow registers and ``COMMIT``
  while no word arrives, so the commit stays pending, and then sets and clears
  ``CTRL.SRST``. ``STATUS.SRST_APPLIED`` must read 1, and the next segment
  starts with that set as block 0.
- A commit for block b holds the stream at word 10b − lead, writes
  ``COMMIT``, lets one word through and checks ``COMMIT_BLOCK``.
- A tap command is written with the stream held at word k and executes at
  tick k.
- Status reads hold the stream, read ``EQ_STATUS``, ``EQ_REINIT_COUNT``,
  ``EQ_SING_METRIC``, ``FOE_ESTIMATE``, ``FOE_FREQ``, ``CPR_SLIP_COUNT``,
  ``CPR_PHASE`` and the loop bits of ``IRQ_STATUS``, then clear those bits.

The monitor checks the port in every cycle:

- ``m_llr_valid`` and ``m_clk_step_valid`` are high only three cycles after a
  cycle with ``s_adc_valid`` high (two cycles of tick fan-out and one of
  output register), so an LLR word or a step is never repeated in a gap;
- ``m_llr_data`` and ``m_llr_mode`` change only with ``m_llr_valid``;
- neither valid is high once a reset has been held for three cycles.

Two watchdogs fail a hang. The monitor fails a test when no LLR word leaves
for 8 · 127 + 400 cycles (16/256) while ADC words are offered, and every test has a
simulation time limit of 40,000 cycles (100 µs at the reduced size).

Tests
-----

``dv/tests/test_top_llr.py`` runs each case in a simulation of its own on
one shared build, at 16/256 with seeds 1 and 2. The reduced size is tested at
5,300 ps/nm, the largest D·L whose spread fits its overlap. Runs on the
reference channel use QPSK at Es/N0 = 14 dB. The corner cases use the same
impairments with the polarizations unmixed, no DGD and the symbols on the
centre tap, with both front-end gains at 2.0 so that the equalizer starts
at the CMA radius, because the reference channel does not lock within a run
of this length at the reduced size (its error vector magnitude falls from 0.6
to 0.24 in about 2,500 words with the reset step sizes).

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the exact comparison
   * - ``qpsk_reference_channel``
     - reference channel, 600 words at 60 % random density; CD, ``CD_DELTA``
       and the NCO preload for 150 MHz provisioned; CMA with ``TRACK``
       clear, then DD with ``TRACK`` set (windows of 256 words) committed at
       block 30; status read every 23 words after the commit
     - ``EQ_STATUS`` mode 2 after the commit; at least 400 LLR words
   * - ``cma_to_dd_burst_gaps``
     - as above with burst gaps, DD at block 20 and ``DEMAP_CTRL.FORMAT`` = 1
       committed at block 35
     - the mode tag changes exactly at LLR word 350 and stays 1
   * - ``hard_reset_in_traffic``
     - ``rst`` for 4 to 9 cycles near word 185 of a provisioned run, a
       ``STATUS`` read whose access cycle is the first cycle after the
       release, then a commit at block 2 of the new segment
     - both segments exact, the second from reset values
   * - ``soft_reset_in_traffic``
     - ``CTRL.SRST`` for 3 to 9 cycles near word 185, new ``EQ_STEP`` and
       ``DEMAP_SCALE`` written during the reset and ``COMMIT`` in the first
       cycle after its release
     - both segments exact, the second with the commit at block 1
   * - ``frequency_offset_edge``
     - +3 GHz, then −3 GHz after a soft reset, 900 words each; firmware sets
       ``CD_DELTA`` to the offset in bins (12 at N = 256) and preloads the NCO
       20 MHz off the offset with ``TRACK`` clear
     - ``FOE_ESTIMATE`` within 4,000 (2^−20 turn per symbol) of ±98,304,
       ``FOE_FREQ`` equal to the preload, symbol error rate below 10^−2 after
       word 500
   * - ``cma_singular_reseed``
     - tap WRITE commands at ticks 0 and 1 (YX tap 7 at 1.0, YY tap 7 at 0),
       a SNAP at tick 2, CMA, DD committed at block 40
     - the snapshot reads back the preload; both outputs decode the same bits
       before the re-seed; ``EQ_REINIT_COUNT`` = 1, ``IRQ_STATUS`` bit 2 and
       ``CMA_FORCED`` after the first check at tick 121 + 39; the DD commit
       clears ``CMA_FORCED``; both polarizations decode their own bits with a
       symbol error rate below 10^−2 from 100 words after the first word
       filtered with the re-seeded taps
   * - ``slip_differential``
     - Es/N0 = 20 dB, quarter-turn carrier steps at position 4 of LLR word
       500 (a group boundary) and position 0 of LLR word 650 (a word
       boundary), ``DIFF`` set, DD at block 40, words back to back
     - from word 300 on, no symbol error lies more than 32 symbols from a
       step; more than 500 LLR words leave in consecutive cycles

``test_top_llr_full`` runs ``qpsk_reference_channel`` at 160/2048 and
25,000 ps/nm, with seed 1, and is marked slow.

A case passes when every LLR word and mode tag of every segment equals the
model, the last segment delivers exactly the model's count, every status read
equals the model after the same number of words, the port rules and the
watchdogs hold, no checker assertion fails, and its own checks above pass.

Running
-------

.. code-block:: text

   python3 -m pytest dv/tests/test_eqchain_model.py
   python3 -m pytest -n 2 dv/tests/test_top_llr.py
   python3 -m pytest -m slow dv/tests/test_top_llr.py

Results
-------

The model checks pass (7 tests, about 10 s). At 16/256 the fourteen cases
take about two minutes on two workers once the build exists, and more on a
loaded machine. The build takes six minutes or more.

In the last run (``python3 -m pytest -n 3 dv/tests/test_top_llr.py``, with
the two cases of seed 1 that failed there while the test file was being edited
run again on their own) every case matched the model in every LLR word, mode tag and status read, kept the
port rules and passed its own checks, with no checker assertion failing.

Full-size runs
--------------

The full size (P = 160, N = 2048) is simulated only by the slow tests below.
They pass the same sources, parameters and options to the runner, which
keys its build folder on these, so every one of them shares one Verilator
build. A change of any of them would start a second build of about the same
length. The runner adds ``-fno-inline`` to every build with P = 160, so each
module stays a C++ class of its own that its instances share. Inlined into
the root, the complex multipliers of the MIMO filters and the stages of
the four transforms gave 1,198 MB of C++ with a 76 MB root header, against
551 MB and 2.6 MB with the option. Without it the precompiled header alone
had not compiled after 28 minutes on two jobs, when the build was stopped.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``test_top_llr.py::test_top_llr_full``
     - ``qpsk_reference_channel`` of ``tb_top_llr.py`` at 25,000 ps/nm,
       600 words, seed 1
     - every LLR word, mode tag and status read equal to ``ChainModel``,
       with the checks of the case
   * - ``test_top_16qam.py::test_top_16qam_full``
     - ``qam16_reference_channel`` and ``qam16_grid_decisions`` of
       ``tb_top_16qam.py`` at 25,000 ps/nm, 500 words, RDE committed at
       block 25 (with ``QAM_DD`` in the second case), seed 1
     - the same, at least 370 LLR words
   * - ``test_top_full.py::test_top_seq_full``
     - ``acquisition_from_reset`` of ``tb_top_seq.py``: the reference
       channel at 25,000 ps/nm and 150 MHz through ``AdcClock``, CD
       provisioned, QPSK at Es/N0 = 14 dB and 16QAM at 20 dB, the firmware
       set of ``verification_seq.rst`` with the reset clock-loop fields,
       16,000 words at a density of 0.8 (20,000 cycles from reset), seed 1
     - every clock step, every sequencer and monitor status word after
       every tick, and every LLR word and mode tag equal to ``AcqModel`` on
       the ADC words presented; carrier lock declared; LLR words zero until
       the scale of ``TRACK`` takes effect
   * - ``test_top_full.py::test_top_seq_targets_full``
     - ``acquisition_from_reset`` with the firmware set and the channel
       record of ``scripts/targets_acq.py``, QPSK and 16QAM, with the CD
       provisioned (40,000-word record) and with the blind sweep
       (200,000-word record), words back to back for 20,000 cycles, seed 1.
       Firmware commits only ``SEQ_CTRL``, ``SEQ_CD`` and for 16QAM the
       format with its levels, and the bench fails if the script's set
       holds any other field.
     - as above, on the first 20,000 cycles of the run whose lock cycle
       ``make targets-acq`` reports. With the sweep, which lasts beyond
       those cycles, carrier lock is not required, but the sequencer must
       take at least two candidates in ``SWEEP`` and every LLR word must be
       zero.
   * - ``test_top_full.py::test_top_tone_full``
     - ``tone_matches_model`` of ``tb_top_acq.py`` at −3, 0 and +3 GHz with
       +25,000 ps/nm, and at 0 Hz with −25,000 ps/nm
     - every matrix and estimate of ``u_tone`` equal to the model, each
       estimate within one bin of the floating-point centroid of its blocks
       and within three bins of the offset
   * - ``test_top_cd.py::test_top_cd_full``
     - ``commits_under_traffic``, ``hard_reset_under_traffic`` and
       ``soft_reset_under_traffic`` of ``tb_top_cd.py``, seed 1
     - every FE and CD word equal to the model across the commits and on
       both sides of each reset, and the front-end status reads
       (``verification_fe_cd.rst``)
   * - ``test_top_acq.py::test_top_clock_lock_full``
     - ``clock_lock`` at +20 and −20 ppm, 4,000 words
     - every step equal to ``ClockLoop``, lock declared and held, wander
       within the lock threshold
   * - ``test_top_acq.py::test_top_sweep_full``
     - ``sweep`` with links at +25,000 and −25,000 ps/nm and the reset
       estimator fields
     - ``u_cd_est`` equal to its model at every tick, the result within
       125 ps/nm of the link and within 160,000 cycles

.. code-block:: text

   python3 -m pytest -m slow dv/tests/test_top_llr.py::test_top_llr_full \
       dv/tests/test_top_16qam.py::test_top_16qam_full dv/tests/test_top_full.py
   python3 -m pytest -m slow dv/tests/test_top_cd.py::test_top_cd_full
   python3 -m pytest -m slow dv/tests/test_top_acq.py -k full

The sweep alone takes about 49,500 words at full size
(``verification_seq.rst``), so the sweep cases of
``test_top_seq_targets_full`` compare the entry into ``SWEEP`` and its
first candidates but not the end of the sweep, the clock lock after it or
carrier lock. The bench generates the whole 200,000-word record of the
targets run, because a shorter record would not give the same words.

Results
~~~~~~~

The latest runs were made on 1bb26f1, which adds the slope limit and the
lost-track seed of the slip track to 09631fe and moves the fourth power of
the frequency estimator into ``dsc_foe_power``, with the same reset values.
Each case ran on its own by the commands above, at most two at a time,
under ``nice`` on two cores of a machine shared with layout, synthesis and
other simulations (load average 10 to 41 on eight cores). The build took
118 minutes on two compile jobs: Verilator generated the C++ in 9 minutes,
the two precompiled headers took 55 minutes, and the 1,751 objects
compiled and linked in 53 minutes. Its C++ differs from that of 09631fe in
183 of 2,178 files, but the precompiled headers include the changed root
and symbol headers, so none of the design's objects came from the compiler
cache. The wall times exclude the build.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Wall time
     - Outcome
   * - ``test_top_llr_full``
     - 1,364
     - 80 s
     - pass
   * - ``test_top_16qam_full``, ``qam16_reference_channel``
     - 1,169
     - 73 s
     - pass
   * - ``test_top_16qam_full``, ``qam16_grid_decisions``
     - 1,170
     - 78 s
     - pass
   * - ``test_top_seq_full``, QPSK
     - 20,077
     - 1,432 s
     - pass; 110 clock steps, 15,878 LLR words; ``CD_SET`` 727, ``CLOCK``
       737, ``CMA`` 2,087, ``DD`` 4,647, ``CARRIER`` 5,287, ``TRACK``
       6,397, the same words as on 09631fe
   * - ``test_top_seq_full``, 16QAM
     - 20,085
     - 1,477 s
     - pass; 43 clock steps, 15,878 LLR words; ``CD_SET`` 727, ``CLOCK``
       737, ``CMA`` 1,397, ``DD`` 3,957, ``CARRIER`` 4,597, ``TRACK``
       6,397, the same words as on 09631fe
   * - ``test_top_seq_targets_full``, 16QAM, CD provisioned
     - 20,038
     - 1,436 s
     - pass; 68 clock steps, 19,878 LLR words; ``CD_SET`` 727, ``CLOCK``
       737, ``CMA`` 1,897, ``DD`` 13,897, ``CARRIER`` 17,897, ``TRACK``
       19,707 (lock at cycle 19,711)
   * - ``test_top_seq_targets_full``, QPSK, CD provisioned
     - 20,030
     - 1,423 s
     - pass; 117 clock steps, 19,878 LLR words; ``CD_SET`` 727, ``CLOCK``
       737, ``CMA`` 2,147, ``DD`` 14,147, ``CARRIER`` 18,147, ``TRACK``
       19,707 (lock at cycle 19,711)

The two blind-sweep cases of ``test_top_seq_targets_full`` had not
finished on 1bb26f1 when this was written, and ``test_top_tone_full``,
``test_top_cd_full``, ``test_top_clock_lock_full`` and
``test_top_sweep_full`` were not run on it.

The runs before them were made on the RTL and models of 09631fe, which has the
reset values ``FOE_CTRL`` 0x4903, ``EQ_STEP`` 0x0203 and ``CPR_CTRL``
0x203, the 6-bit adaptation windows, the slip track's feed-forward and the
tracked-window rule of the frequency recovery, with the sweep cases added
to ``test_top_seq_targets_full``. Each case ran on its own by the
commands above (``pytest`` given the test's node), under ``nice``, at most
two at a time, on a machine shared with synthesis and layout runs (load
average 18 to 27 on eight cores). The build took 93 minutes on two compile
jobs: Verilator generated 562 MB of C++ in 10 minutes with a peak resident
memory of 3.1 GB, the two precompiled headers took 30 minutes, and the
other 1,744 files compiled and linked in 53 minutes. The wall times below
exclude the build and include the channel record, the model and the
comparison. A simulation held 1.6 GB with the 40,000-word channel record
and 3.6 GB with the 200,000-word record, bench and models included.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Wall time
     - Outcome
   * - ``test_top_llr_full``
     - 1,364
     - 119 s
     - pass
   * - ``test_top_16qam_full``, ``qam16_reference_channel``
     - 1,169
     - 75 s
     - pass
   * - ``test_top_16qam_full``, ``qam16_grid_decisions``
     - 1,170
     - 82 s
     - pass
   * - ``test_top_seq_targets_full``, 16QAM, CD provisioned
     - 20,038
     - 1,813 s
     - pass; 68 clock steps, 19,878 LLR words; ``CD_SET`` at word 727,
       ``CLOCK`` 737, ``CMA`` 1,897, ``DD`` 13,897, ``CARRIER`` 17,897,
       ``TRACK`` 19,707, which is carrier lock at 19,711 cycles by the
       count of ``targets_acq.py``
   * - ``test_top_seq_targets_full``, QPSK, CD provisioned
     - 20,030
     - 1,737 s
     - pass; 117 clock steps, 19,878 LLR words; ``CD_SET`` 727, ``CLOCK``
       737, ``CMA`` 2,147, ``DD`` 14,147, ``CARRIER`` 18,147, ``TRACK``
       19,707 (lock at cycle 19,711)
   * - ``test_top_seq_targets_full``, QPSK, blind sweep
     - 20,030
     - 1,944 s
     - pass; ``SWEEP`` at word 727 to the end, no clock step, 19,878 LLR
       words, all zero
   * - ``test_top_seq_targets_full``, 16QAM, blind sweep
     - 20,038
     - 1,953 s
     - pass; ``SWEEP`` at word 727 to the end, no clock step, 19,878 LLR
       words, all zero
   * - ``test_top_seq_full``, QPSK
     - 20,077
     - 1,636 s
     - pass; 110 clock steps, 15,878 LLR words; ``CD_SET`` 727, ``CLOCK``
       737, ``CMA`` 2,087, ``DD`` 4,647, ``CARRIER`` 5,287, ``TRACK``
       6,397
   * - ``test_top_seq_full``, 16QAM
     - 20,085
     - 1,617 s
     - pass; 43 clock steps, 15,878 LLR words; ``CD_SET`` 727, ``CLOCK``
       737, ``CMA`` 1,397, ``DD`` 3,957, ``CARRIER`` 4,597, ``TRACK``
       6,397

The sweep cases checked that at least two candidates were taken, but their
count was not logged in these runs. On 09631fe ``test_top_tone_full``,
``test_top_cd_full``, ``test_top_clock_lock_full`` and
``test_top_sweep_full`` were not run, for lack of time, and their last
results are those below.

Before that, the runs were made on e9497ed, whose RTL has the matched-filter start
taps, the carrier window field, the five-tap skew filter, the four-product
twiddles and the wait states after the soft reset, each test alone under
``nice``, against the models of the same tree. The wall times exclude the
build. The machine was shared with other builds and
layout runs (load average 24 to 30 on eight cores), so the times are
wall-clock times well above those of an idle machine. The build took 105
minutes: Verilator generated 551 MB of C++ in 5 minutes with a peak
resident memory of 3.2 GB, and the C++ compiled in 100 minutes, on two jobs
and on four for its last 28 minutes. A simulation held up to 5.6 GB, bench
and models included.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Wall time
     - Outcome
   * - ``test_top_llr_full``
     - 1,364
     - 83 s
     - pass
   * - ``test_top_16qam_full``, ``qam16_reference_channel``
     - 1,169
     - 66 s
     - pass
   * - ``test_top_16qam_full``, ``qam16_grid_decisions``
     - 1,170
     - 82 s
     - pass
   * - ``test_top_tone_full``, −3 GHz
     - 2,050
     - 134 s
     - every matrix and estimate equal to the model; estimates −96 and −95
       bins against centroids of −94.63 and −94.17 (expected failure)
   * - ``test_top_tone_full``, +3 GHz
     - 2,050
     - 139 s
     - every matrix and estimate equal to the model; estimates 95 and 95
       against centroids of 93.52 and 93.84 (expected failure)
   * - ``test_top_tone_full``, 0 Hz, +25,000 ps/nm
     - 2,050
     - 132 s
     - pass; estimates −1 and 0 against centroids of −0.74 and 0.11
   * - ``test_top_tone_full``, 0 Hz, −25,000 ps/nm
     - 2,050
     - 131 s
     - pass; estimates −1 and 0 against centroids of −0.55 and −0.38
   * - ``test_top_cd_full``, ``commits_under_traffic``
     - 1,215
     - 63 s
     - pass; 570 ADC words, 560 FE and 496 CD words exact over commits at
       blocks 2, 17, 32 and 47
   * - ``test_top_cd_full``, ``hard_reset_under_traffic``
     - 515
     - 37 s
     - pass; 125 and 189 ADC words on the two sides of the reset, 112 and
       179 FE words and 48 and 115 CD words exact
   * - ``test_top_cd_full``, ``soft_reset_under_traffic``
     - 646
     - 29 s
     - pass; 122 and 193 ADC words, 109 and 183 FE words and 45 and 119 CD
       words exact, with the commit after the release at block 1

The other full-size tests were not run on e9497ed for lack of time:
``test_top_seq_full``, ``test_top_seq_targets_full``,
``test_top_clock_lock_full`` and ``test_top_sweep_full``. Their last
results before 09631fe are those of 19f0393 below. The adaptation windows
of 6 bits (``adapt.rst``) came after e9497ed.

The earlier runs were made on two trees before those changes. The runs of
19f0393 did not compile the checker ``dsc_adapt_err_chk.sv``. 19f0393 was built
with ``-fno-inline`` in 20 minutes on two compile jobs and simulated at 30
to 55 s per 1,000 cycles, bench and models included. The earlier RTL of
c59dc4d, before the transform and multiplier folds, the phase-search and
sweep changes and ``QAM_DD``, was built inlined in 20.5 minutes and
simulated at 23 to 34 s per 1,000 cycles. The wall times below exclude the
build.

.. list-table::
   :header-rows: 1

   * - Test
     - RTL
     - Cycles
     - Wall time
     - Outcome
   * - ``test_top_16qam_full``, ``qam16_reference_channel``
     - 19f0393
     - 1,169
     - 64 s
     - pass
   * - ``test_top_16qam_full``, ``qam16_grid_decisions``
     - 19f0393
     - 1,170
     - 43 s
     - pass
   * - ``test_top_llr_full``
     - 19f0393
     - 1,364
     - 69 s
     - pass
   * - ``test_top_seq_full``, QPSK
     - 19f0393
     - 20,073
     - 907 s
     - pass; 110 clock steps, 15,878 LLR words; ``CD_SET`` at word 727,
       ``CLOCK`` 737, ``CMA`` 2,087, ``DD`` 4,647, ``CARRIER`` 5,287,
       ``TRACK`` 6,397
   * - ``test_top_seq_full``, 16QAM
     - 19f0393
     - 20,083
     - 890 s
     - pass; 43 clock steps, 15,878 LLR words; ``CD_SET`` 727, ``CLOCK``
       737, ``CMA`` 1,397, ``DD`` 3,957, ``CARRIER`` 4,597, ``TRACK``
       6,397
   * - ``test_top_seq_targets_full``, 16QAM
     - 19f0393
     - 20,048
     - 1,067 s
     - pass; 60 clock steps, 19,878 LLR words; ``CD_SET`` 727, ``CLOCK``
       737, ``CMA`` 1,897, ``DD`` 13,897, ``CARRIER`` 17,897, ``TRACK``
       at word 19,707, which is the lock at cycle 19,711 that ``make
       targets-acq`` reports
   * - ``test_top_tone_full``, −3 GHz
     - 19f0393
     - 2,050
     - 68 s
     - every matrix and estimate equal to the model; estimates −96 and −95
       bins against centroids of −94.63 and −94.17 (expected failure)
   * - ``test_top_tone_full``, +3 GHz
     - 19f0393
     - 2,050
     - 62 s
     - every matrix and estimate equal to the model; estimates 95 and 95
       against centroids of 93.52 and 93.84 (expected failure)
   * - ``test_top_tone_full``, 0 Hz, ±25,000 ps/nm
     - 19f0393
     - 2,050
     - 64 s each
     - pass; estimates −1 and 0 at either sign
   * - ``test_top_clock_lock_full``, +20 ppm
     - 19f0393
     - 5,776
     - 247 s
     - pass; lock at word 1,323, 792 steps, wander 0.0122 of a symbol
       (bound 0.0312)
   * - ``test_top_clock_lock_full``, −20 ppm
     - 19f0393
     - 5,776
     - 233 s
     - pass; lock at word 1,283, 792 steps, wander 0.0132
   * - ``test_top_16qam_full``, ``qam16_reference_channel``
     - c59dc4d
     - 1,169
     - 30 s
     - pass
   * - ``test_top_llr_full``
     - c59dc4d
     - 1,364
     - 32 s
     - pass
   * - ``test_top_seq_full``, QPSK
     - c59dc4d
     - 20,073
     - 670 s
     - pass; 88 clock steps, 15,878 LLR words; ``CD_SET`` 1,367, ``CLOCK``
       1,377, ``CMA`` 2,737, ``DD`` 5,297, ``CARRIER`` 5,937, ``TRACK``
       7,417
   * - ``test_top_seq_full``, 16QAM
     - c59dc4d
     - 20,083
     - 573 s
     - pass; 49 clock steps, 15,878 LLR words; ``CD_SET`` 1,367, ``CLOCK``
       1,377, ``CMA`` 2,467, ``DD`` 5,027, ``CARRIER`` 5,667, ``TRACK``
       7,417
   * - ``test_top_tone_full``, −3 GHz
     - c59dc4d
     - 2,050
     - 63 s
     - every matrix and estimate equal to the model; estimates −96 and −95
       bins, more than one bin from the offset scaled by S/(S + N)
       (−94.12), the bound of the bench at the time
   * - ``test_top_tone_full``, +3 GHz
     - c59dc4d
     - 2,050
     - 59 s
     - pass; estimates 95 and 95 against 94.12
   * - ``test_top_tone_full``, 0 Hz, ±25,000 ps/nm
     - c59dc4d
     - 2,050
     - 55 s each
     - pass; estimates −1 and 0 at either sign
   * - ``test_top_clock_lock_full``, +20 ppm
     - c59dc4d
     - 5,776
     - 191 s
     - pass; lock at word 1,323, 792 steps, wander 0.0122 of a symbol
       (bound 0.0312)
   * - ``test_top_clock_lock_full``, −20 ppm
     - c59dc4d
     - 5,776
     - 135 s
     - pass; lock at word 1,283, 792 steps, wander 0.0132

The model alone took 125 to 160 s of a ``test_top_seq_full`` case on
c59dc4d. The firmware set of ``test_top_seq_full`` has front-end gains of
2.0 with an ``EQ_STEP`` to suit them, shorter dwells (``SEQ_DWELL``
0x0040_0100), the 64-word frequency window (``FOE_CTRL`` 0x4603) and
accepts any slip count in a lock window (``SEQ_LOCK`` 0xFF02_6000), so its
lock words are not the acquisition figures of ``verification_seq.rst``.
``test_top_seq_targets_full`` runs the set and the channel record of
``make targets-acq``, so its match covers the first 20,000 cycles of the
run whose lock cycle that target reports.

The following full-size runs were not made:

- On 1bb26f1, the blind-sweep cases of ``test_top_seq_targets_full`` (not
  finished when this was written), ``test_top_tone_full``, ``test_top_cd_full`` and
  ``test_top_clock_lock_full``.
- ``test_top_sweep_full``, on any tree. Its sweep lasts about 49,500
  words (``scripts/sweep_time.py --size full``), which is about 62,000
  cycles at the bench's word density of 0.8. At 81 to 97 ms per cycle, the
  rates of the ``test_top_seq_full`` and ``test_top_seq_targets_full`` runs
  on 09631fe, each case would take an estimated 85 to 100 minutes once the
  build exists, less the share of the whole-chain model, which this bench
  does not run.
  The estimate does not come from a start of the test itself.
- The RTL beyond the first 20,000 cycles of a targets run. The end of the
  sweep, the clock lock after it and carrier lock with the sweep rest on
  the model alone, and so does every seed other than 1.

Targets on the model
--------------------

``make targets-16qam`` runs ``scripts/targets_16qam.py``, which measures the
16QAM penalty on ``ChainModel`` and on a floating-point chain built from
``floatchain.py``. Both chains take the same ADC words of the channel
generator at each Es/N0. The run is at the reduced size (16/256) with the
reference impairments at 5,300 ps/nm, the largest D·L whose spread fits the
reduced overlap. ``--size full`` runs the full size at 25,000 ps/nm (see
Full size below). ``make targets-slips`` counts the slips over 10⁷ symbols
on the carrier path alone (``cpr.rst``, Results), and ``make
targets-slips-chain`` counts them through the whole chain model (Slips
through the chain below).

The equalizer of both chains starts from the centre spike, and the receive
matched filter is part of the CD response (CD compensation, Receive matched
filter), so no tap is written before traffic. The
chain is provisioned and switched by commits as follows.

.. list-table::
   :header-rows: 1

   * - Block
     - Registers
   * - 0
     - ``CD_VALUE`` 5,300, ``CD_DELTA`` and ``FOE_NCO`` for 150 MHz,
       ``FOE_CTRL`` 0x0602, ``EQ_CTRL`` 1 (CMA), ``EQ_STEP`` 0x0010_0402,
       ``DEMAP_CTRL`` 1 with the levels left at 0, so ``EQ_CMA_RADIUS``
       is 13.2·A² and ``EQ_DD_LEVEL`` and ``DEMAP_LEVEL`` are 57, the
       16QAM levels of ``interface.rst``, ``DEMAP_SCALE`` 0x0200_0200,
       ``CPR_CTRL`` 0x43
   * - 500
     - ``EQ_CTRL`` 7 (RDE with ``QAM_DD``), ``EQ_STEP`` 0x0010_0203, other
       fields unchanged; with ``--track rde`` ``EQ_CTRL`` 3 and ``EQ_STEP``
       0x0010_0403

The 16QAM level of 57 keeps 13.2·A² within ``EQ_CMA_RADIUS`` and puts the mean
16QAM power near that of QPSK at the reset level. ``MU_CMA`` is one below
its reset value during CMA, because at reset the CMA had not converged
16QAM by block 400, and returns to reset for RDE, where the smaller step
gave a lower BER at 15 dB. RDE starts at block 500 because at 16 dB
(seed 3) a singularity re-seed near block 330 left the re-seeded output too
little CMA time before block 400, and that output then decayed under RDE.
A demapper scale of 1/2 is near 4·d/σ² at the threshold, so only ``D`` of
−1 and 0 give a zero LLR. The reset scale of 1/16 zeroes ``|D|`` below 8,
and the coin that decides the bits of a zero LLR added about 15 % to the
BER. ``CPR_CTRL`` 0x43 sets ``GAIN_SHIFT`` to 4, which averages the 16QAM
gain over about 500 words. ``FOE_CTRL.TRACK`` stays clear, so the NCO keeps
the provisioned offset (see Known issues).

The floating-point chain removes DC and corrects IQ imbalance by
Gram-Schmidt, compensates CD by overlap-save (1,024 points, overlap 512) with
the matched filter centred on the exact offset of 150 MHz, and adapts a
15-tap T/2 butterfly from the centre spike with CMA (step 10⁻³, radius 1.32)
for the same 40,000 symbols and then RDE (step 5·10⁻⁴). It normalizes the
power of the last 24,000 symbols, removes the offset found by the fourth
power of symbol differences over the second half of the record and the phase
found by the two-stage blind phase search, and decides by nearest point.
The search of the float chain averages over 4·(2·HB + 1) symbols, 52 with
the HB of 6 of ``dsc_cpr``, so its window is no shorter than that of the
block. On the carrier path alone (16QAM, 200 kHz combined linewidth, 400,000
symbols at 14 dB) a window of 28 symbols gave a BER of 1.048·10⁻², 36
symbols 1.021·10⁻² and 52 symbols 1.006·10⁻². With ``--track dd`` (the
default) a second pass from the CMA taps decides on the 16QAM grid with the
total phase that the first pass found, as the bit-accurate chain does with
``QAM_DD``.

Each point runs 10,000 words (80,000 symbols per polarization) and counts
the last 24,000 symbols of each polarization. The polarization and symbol
lag are those with the fewest errors over the last 2,000 symbols. The
quadrant is resolved in every segment of 256 symbols, and every change of
quadrant after the first segment is counted as a slip. The Es/N0 at a BER
of 1.2·10⁻² is interpolated in log BER between the first pair of points
that brackets it. The 99 % range of the penalty is taken from the ends of
the Clopper-Pearson intervals of both chains and covers counting noise
only. The bit-accurate chain then runs 12,000 words at 1 dB above the
floating-point threshold, and its quadrant changes are counted after block
600.

The target fails when the penalty exceeds 0.5 dB, when a chain does not
cross the threshold within the points, or when the chain slips in the
counted span at all (more than one per 10⁷ of about 10⁵ symbols).

Results
~~~~~~~

The figures below are from ``make targets-16qam`` (seed 1), run on the tree
with 10-bit MIMO taps, with the matched filter written into the taps and
without it in the CD response. Each BER is over 184,512 bits (bit-accurate)
or 190,976 bits (floating point). The penalty has not been measured with the
matched filter in the CD response and the centre-spike start, at either
size.

.. list-table::
   :header-rows: 1

   * - Es/N0 (dB)
     - BER bit-accurate
     - BER float
   * - 14.0
     - 1.507·10⁻²
     - 1.470·10⁻²
   * - 15.0
     - 7.853·10⁻³
     - 6.598·10⁻³
   * - 16.0
     - 3.393·10⁻³
     - 2.979·10⁻³
   * - 17.0
     - 1.116·10⁻³
     - 9.268·10⁻⁴
   * - 18.0
     - 3.740·10⁻⁴
     - 3.037·10⁻⁴

.. list-table::
   :header-rows: 1

   * - Result
     - Seed 1
     - Target
   * - threshold Es/N0, bit-accurate
     - 14.35 dB
     -
   * - threshold Es/N0, floating point
     - 14.25 dB
     -
   * - penalty (99 % range)
     - 0.10 dB (−0.06 to 0.25)
     - 0.5 dB
   * - quadrant changes of the chain at 15.25 dB
     - 0 in 94,128 symbols
     - none in the counted span

The bit-accurate chain did not change quadrant in the counted span at any
point. The floating-point chain changed quadrant once at 14 dB. The model
raised 88 ``CPR_SLIP`` events in the slip run, counted from reset and
therefore including acquisition. The same script with ``--seed 11
--slip-words 2000`` gave thresholds of 14.50 dB (bit-accurate) and 14.42 dB
(floating point), a penalty of 0.08 dB (99 % range −0.03 to 0.19), no
quadrant change of the bit-accurate chain and eight of the floating-point
chain at 14 dB. Its slip run was too short to reach block 600 and counted
nothing. The earlier
penalty of 1.5 to 2.1 dB had four causes, found by running both carrier
searches on the carrier input captured from the chain. On the same input
the bit-accurate and the floating-point search slipped alike, so the search
itself was not the cause. The grid of the RDE output sat below
``DEMAP_LEVEL``, and slicing that grid at ``d`` caused most of the slips and
errors, which the 16QAM gain of ``dsc_cpr`` removes. The reset
demapper scale gives a zero LLR for ``|D|`` below 8, and deciding those
bits by a coin raised the BER. The CMA step during RDE added gradient noise, and from the
centre spike the equalizer had not removed the noise outside the signal band
when counting began. A seven-group search window slipped more than the
nine-group window that ``dsc_cpr`` now uses.

Slips through the chain
~~~~~~~~~~~~~~~~~~~~~~~

``make targets-slips-chain`` runs ``scripts/targets_slips_chain.py``, which
sends the reference channel (25,000 ps/nm, 20 ps DGD, rotating
polarization at 50 krad/s, 150 MHz offset, 100 kHz on each laser, 8-bit
ADC) through ``ChainModel`` at the full size, in QPSK at 8.07 dB (1 dB above
the Es/N0 at which Q(√(Es/N0)) is 1.2·10⁻²) and in 16QAM at 15.08 dB (1 dB
above the floating-point threshold of ``make targets-16qam`` at full
size). Each format runs four records from reset, with seeds 1000 to 1003,
and every record counts 15,625 words (2,500,000 symbols over both
polarizations) from word 6,000 on, after the equalizer and the carrier
recovery have locked. The decisions of the LLR signs are aligned with the
transmitted bits once per polarization, and every segment of 256 symbols is
turned by the quarter turn that fits it best. A change of that quarter turn
from one segment to the next counts as a slip, so a slip that the slip
track misses is counted too. The ``CPR_SLIP`` events after the counted
start are reported beside it. The target fails when fewer than 10⁷ symbols
are counted or the slips exceed one per 10⁷ symbols.

.. list-table::
   :header-rows: 1

   * - Format
     - Registers
   * - QPSK
     - ``CD_VALUE``, ``CD_DELTA`` and ``FOE_NCO`` for the channel,
       ``FOE_CTRL`` 0x0602, ``EQ_CTRL`` 1, ``DEMAP_SCALE`` 0x0400_0400,
       and ``EQ_CTRL`` 2 from block 60
   * - 16QAM
     - the set of ``make targets-16qam`` with ``QAM_DD`` (``EQ_CTRL`` 3 with
       ``QAM_DD`` and ``EQ_STEP`` 0x0203 from block 500)

Both keep ``FOE_CTRL.TRACK`` clear, so the NCO holds the provisioned
offset, and both keep ``CPR_CTRL.VV_WINDOW`` at reset. ``FE_GAIN`` stays at
reset in QPSK. In probes of 9,000 words (seed 1000, not kept as a target)
the singularity check with ``FE_GAIN`` 0x2000 re-seeded the bank six times,
four of them after the DD commit, and the equalizer stayed in forced CMA.
In the same probes, with ``FOE_CTRL`` 0x4A01 from the DD commit, the
frequency estimate moved from 4,915 (150 MHz) to between 2,864 and 4,112
and the carrier recovery slipped. From the matched-filter start the
full-size QPSK equalizer needed about 5,000 words at 8.07 dB before the BER
of a 1,000-word span fell below 10⁻², because the bank takes one update per
word from four of 80 positions. The counts below were made with the matched
filter written into the taps before traffic. With the matched filter in the
CD response the script starts from the centre spike and writes no tap, and
it has not been run that way.

.. list-table:: Full size (160/2048), ``CPR_CTRL.VV_WINDOW`` at reset, four records of 2,501,120 counted symbols per format
   :header-rows: 1

   * - Format
     - Es/N0
     - Slips
     - ``CPR_SLIP`` after word 6,000
     - BER
     - Run time
   * - QPSK
     - 8.07 dB
     - 0 in 10,004,480 symbols
     - 0
     - 9.53·10⁻³
     - 2,219 s
   * - 16QAM
     - 15.08 dB
     - 2 in 10,004,480 symbols (seeds 1001 and 1002, one each)
     - 3
     - 6.98·10⁻³
     - 2,790 s

QPSK meets the limit of one slip per 10⁷ symbols. 16QAM misses it with two
slips, each seen by the slip track as well, while the carrier path alone
(``make targets-slips``) counted none in 10⁷ symbols at 14.79 dB. The QPSK
row ran as ``scripts/targets_slips_chain.py --format qpsk --jobs 4`` on
the tree before the present reset values and was not run again. The 16QAM
row ran as ``scripts/targets_slips_chain.py --format 16qam --jobs 2`` on
the tree with the present reset values, the 6-bit adaptation windows, the
slope limit of the slip track and the feed-forward of the NCO frequency
into it. The registers of the 16QAM set are written explicitly, so of
these changes only the adaptation windows reach the equalizer output. The
run on the earlier tree (``--jobs 4``, 2,265 s) gave the same two slips,
the same BER and four ``CPR_SLIP`` events after word 6,000. Both runs were
niced on a loaded machine, so the run times are wall-clock times well
above the model's own speed (about 8 ms per full-size word). The QPSK BER
is 1.68 times theory at 8.07 dB under the reference channel.

Cause of the 16QAM slips
~~~~~~~~~~~~~~~~~~~~~~~~

``scripts/slips_chain_probe.py --seed S`` runs one 16QAM record of the
target, keeps every word on the carrier input with the 16QAM gain of its
polarization, and measures the phase of that input against the
transmitted symbols over the nine groups of the search (the data-aided
phase). A slip is a change of the quarter turn between the unwrapped
estimate and the data-aided phase. For each slip it reports the SNR of the
carrier input, the estimates, coarse winners and coarse window metrics of
the groups around it and the gain. It then searches the same scaled input
again with the vectorized search of ``targets_slips.py`` at other window
lengths, and with ``floatchain.blind_phase_search`` over 28, 36 and 52
symbols on the 600 words before each slip. These searches are open-loop,
so the equalizer still sees the phase of the nine-group search. Seeds 1001
and 1002 were run again up to just past their slips (16,400 and 13,800
LLR words) on the tree that measured the earlier count, with the same
channel and registers, and the analysis of the probe was applied to the
carrier input kept from those runs. Both slips fell in the same polarization and within two words of
the LLR words given before. On the present tree ``scripts/slips_chain_probe.py
--seed 1002`` placed the slip of that record at the same group, with the
same outlier (−40 between 456 and 472, coarse winner 15) and the same
window results, so the adaptation windows did not change it. That run
searched in floating point with pieces that met at the slip word, before
the probe kept the span in one piece, so its floating-point result does not
count. Seed 1001 was not probed on the present tree.

.. list-table:: The two slips of the earlier count
   :header-rows: 1

   * - Record
     - Slip
     - Carrier input SNR: record, 1,000 words before, the word
     - Estimates of the groups around it (1/4096 turn)
     - Coarse winners
     - Coarse window metric, least and next
   * - 1002, X
     - word 13,550, group 4
     - 14.68, 14.65, 14.10 dB
     - 448, −40, 480, 456, 448
     - 7, 15, 8, 7, 7
     - 3,310 and 3,637 at the group of −40
   * - 1001, Y
     - word 16,136, group 17
     - 14.73, 14.73, 13.68 dB
     - 504, 56, −312, −424, −424
     - 8, 1, 11, 9, 9
     - 3,178 and 3,277, then 3,111 and 3,139

From word 6,000 on the estimate error of the slipping polarization is
14/4096 turn rms, and it reaches 256 only in the groups of the slip. At
each slip one or two groups took a coarse winner about 45° from the
data-aided phase. The window metric at the trial 45° from the winner is
2.9 times the least in the median group and 1.49 times at the 0.1 % point,
and it fell to 1.10 (seed 1002) and 1.03 (seed 1001) at the slips. No more
than two groups of either record came below 1.1. These ratios, and the
taps and ``FOE_FREQ`` below, were read from the same runs outside the
probe's report. In seed 1002 the step
into the outlier was −488 and the step out of it +520, so the unwrapping
counted one jump and kept it. In seed 1001 the estimate walked from 504 to
−424 in three steps of less than 512 each. The vectorized search, which
has no word boundaries, gives the same estimates, so neither the window
sums across words nor the carry of the quadrant between words plays a
part.

Nothing else moved at either slip. The 16QAM gain held 1,046 (seed 1002)
and 1,049 (seed 1001). The largest change per tick of the 30 taps of the
slipping output on the tap bus was 19 in the 60 ticks before each slip,
against 27 and 28 anywhere after word 6,000, and the phase of the largest
tap moved by 3 and 4/4096 turn in those ticks. ``FOE_FREQ`` held 4,915
and no re-seed occurred. The data-aided phase moved by 40/4096 turn over
the twelve groups around the seed 1001 slip, within the walk of the
100 kHz lasers (28/4096 turn rms over 48 symbols). The SNR of the word of
each slip was 0.6 and 1.0 dB below the record's, within the spread of an
80-symbol measurement. The floating-point search over 36 symbols slipped
at the same two words, and over 28 and 52 symbols it did not. The slips
are therefore noise events of a search over 36 symbols, not an error of
the fixed-point search, the unwrapping, the gain or the equalizer.

The carrier path alone does not show them because its input is cleaner.
The equalizer output of the chain has an SNR of 14.6 to 14.7 dB at 15.08 dB
on the channel, with noise shaped by the equalizer, while ``make
targets-slips`` feeds white noise at 14.79 dB. At its threshold of 13.79 dB
the same search slipped four times in 10,000,640 symbols on this tree
(five in the run that ``cpr.rst`` reports), so the rate falls steeply in
the range where the chain runs, and two slips in 10⁷ symbols are within
what the short window gives there.

A longer window removes both slips in the open-loop search of the same
input and lowers the BER, because the outliers it avoids outweigh its
slower following of the laser phase. Both columns count the polarization
that slipped, from word 6,000 to the end of the probe (3,339,520 bits for
seed 1001 and 2,507,520 for seed 1002).

.. list-table:: Window of the phase search on the captured carrier input
   :header-rows: 1

   * - BPS window
     - Seed 1001 Y: slips, BER
     - Seed 1002 X: slips, BER
   * - 9 groups (shipped)
     - 1, 6.849·10⁻³
     - 1, 7.031·10⁻³
   * - 11 groups
     - 0, 6.753·10⁻³
     - 0, 6.966·10⁻³
   * - 13 groups
     - 0, 6.657·10⁻³
     - 0, 6.889·10⁻³
   * - 17 groups
     - 0, 6.592·10⁻³
     - 0, 6.824·10⁻³

In the closed loop the longer window held as well. ``segment`` of
``scripts/targets_slips_chain.py``, called for seeds 1001 and 1002 with
``cpr.BPS_HALF`` set to 6 in the model, ran both whole records on the
present tree with no slip and no ``CPR_SLIP`` event after word 6,000. Over
their 2,501,120 counted symbols each the BER was 6.77·10⁻³ (seed 1001) and
7.14·10⁻³ (seed 1002), against 6.98·10⁻³ and 7.34·10⁻³ with nine groups
in the 16QAM row above. Both records raised 41 ``CPR_SLIP`` events from
reset, against 35 and 23 with nine groups, all of them before word 6,000.
The other two records were not run with 13 groups, so no count over 10⁷
symbols exists for it.

On the carrier path alone at its threshold of 13.79 dB
(``scripts/targets_slips.py --esn0 13.79`` with ``cpr.BPS_HALF`` set
before the script loads), 13 groups counted no slip in 10,000,640 symbols
at a BER of 1.193·10⁻², against four slips at 1.219·10⁻² for nine groups
on the same seed. The window can
grow to 29 groups at either size without a change of latency, because the
lookahead ``D`` is already set by the 29-group Viterbi-Viterbi window. The
coarse and fine window sums then add 13 terms in place of nine. The RTL
and ``cpr.rst`` still use nine groups. A longer window has not been
synthesized, and the 16QAM penalty and the 16/256 tests have not been run
with it.

Full size
~~~~~~~~~

At 160/2048 the RDE does not hold the equalizer under the reference
channel. The CMA converges, but after the RDE commit at block 500 the taps
shrink steadily with the equalizer output power, and the BER at 15 dB is
near 0.26. Without the polarization rotation the same chain converges, as
the table below shows.

The unit updates the taps once per word from four of 80 positions at full
size, against two of eight at the reduced size, so at the same step it
follows the channel five times more slowly in symbols. A 10,000-word run
also lasts ten times longer at full size (25 µs), in which the reference
rotation of 50 krad/s turns the polarization by 1.25 rad, against 0.13 rad
at the reduced size. The crosstalk left by the slow tracking moves the
output below the ring thresholds, and the radius decisions then pull it
further down. The CMA has no decisions and follows the same rotation at
the same rate, so a run that stays in CMA after block 500 converges, at a
penalty above the target.

.. list-table::
   :header-rows: 1

   * - Command (seed 1)
     - Result
   * - ``scripts/targets_16qam.py --size full --points 15``
     - BER 2.586·10⁻¹ bit-accurate, 6.964·10⁻³ floating point
   * - ``scripts/targets_16qam.py --size full --points 15 --rotation 0``
     - BER 7.303·10⁻³ bit-accurate, 6.802·10⁻³ floating point
   * - ``scripts/targets_16qam.py --size full --track cma``
     - thresholds 15.01 dB bit-accurate and 14.28 dB floating point,
       penalty 0.73 dB (99 % range 0.53 to 0.90), no quadrant change in
       940,480 symbols at 15.28 dB

With ``--track cma`` the bit-accurate BER is 2.063·10⁻², 1.208·10⁻²,
6.057·10⁻³, 3.116·10⁻³ and 2.177·10⁻³ from 14 to 18 dB, against
1.502·10⁻², 6.807·10⁻³, 3.016·10⁻³, 1.104·10⁻³ and 3.594·10⁻⁴ for the
floating-point chain. The bit-accurate chain counts 113,920 bits per point
at full size, because the 122 words of its latency fall inside the last
24,000 symbols of the record.

With ``QAM_DD`` from block 500 and the 6-bit adaptation windows of
``adapt.rst``, ``scripts/targets_16qam.py --size full --points 14 15 16
--seed 1`` gives the results below. The penalty is 0.26 dB (99 % range 0.08
to 0.45), against the earlier figure of 0.27 dB (0.09 to 0.45) on the same
seed with 10-bit windows, which was not measured again on this tree. The
narrower windows cost nothing measurable at full size. Each point took 15 to 19 minutes on the loaded machine. The slip run
of the script was stopped before it ended, so no quadrant changes were
counted with the 6-bit windows.
On the same tree at 16/256, with the 6-bit windows in both the RTL and the
model, ``python3 -m pytest -n 2 dv/tests/test_adapt.py
dv/tests/test_top_llr.py dv/tests/test_top_16qam.py`` gave 42 passed and
one unexpected pass (``slip_differential`` on seed 3, a non-strict expected
failure).

.. list-table::
   :header-rows: 1

   * - Es/N0 (dB)
     - BER bit-accurate (113,920 bits)
     - BER float (192,000 bits)
   * - 14.0
     - 1.483·10⁻²
     - 1.278·10⁻²
   * - 15.0
     - 8.014·10⁻³
     - 5.979·10⁻³
   * - 16.0
     - 3.380·10⁻³
     - 2.615·10⁻³
   * - threshold
     - 14.34 dB
     - 14.08 dB

Known issues
------------

- At full size the RDE loses the rotating polarization and the 16QAM chain
  does not converge (BER 0.26 at 15 dB). Staying in CMA
  (``--track cma``) gives a penalty of 0.73 dB, above the target.
- The 16QAM penalty at 16/256 was measured on two seeds with the matched
  filter loaded into the taps before traffic. From the centre spike,
  without the matched filter in the CD response, it was 0.70 dB (99 % range
  0.57 to 0.83, seed 1), above the target. With the matched filter in the
  CD response the penalty has not been measured at 16/256. At the full size
  it is 0.42 dB on seed 1 (99 % range 0.24 to 0.61 dB, thresholds 14.32 dB
  for the bit-accurate chain and 13.89 dB for the floating-point chain,
  points at 13, 14 and 15 dB, ``scripts/targets_16qam.py --size full
  --seed 1 --points 13 14 15``); seed 2 has not been run again.
- With ``FOE_CTRL.TRACK`` set in 16QAM (0x0A01 from block 500) a run of the
  same set-up at 16 dB found the frequency estimate far from the
  provisioned offset and many quadrant changes, so the penalty run keeps the
  NCO at the provisioned offset. That run is not part of a make target.
- Through the whole chain model at full size 16QAM slips twice in
  10,004,480 symbols at 1 dB above threshold (``make
  targets-slips-chain``), above the limit of one per 10⁷ symbols. Both are
  noise events of the nine-group phase search at the 14.7 dB SNR of the
  equalizer output (Cause of the 16QAM slips). A 13-group window removed
  both in the model, and the phase search now has 13 groups, but the
  count has not been measured again with it and the matched filter.
- The ADC model does not move its sampling instant on a clock step. The LLR
  comparison does not depend on it, because the model takes the same ADC
  words.
- At full size the tone estimates at ±3 GHz lie 1.4 to 1.5 bins from the
  floating-point centroid of their blocks, beyond the one-bin bound of
  ``tb_top_acq.py``, while every matrix and estimate equals the model.
  Both cases are expected failures.
