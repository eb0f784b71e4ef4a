16QAM path verification
=======================

The 16QAM path adds three things to the QPSK chain: the radius-directed error
of the adaptation (``EQ_CTRL.MODE`` 3), the two-stage blind phase search of
the carrier recovery and the 16QAM metrics of the demapper. They are tested
at the top level, where every LLR word and mode tag of ``dsc_top`` is
compared exactly with the closed-loop model ``eqchain.ChainModel``, and the
blind phase search is also tested alone in ``dsc_cpr`` against
``cpr.CprModel``. The models are those described in
``verification_top.rst`` and ``verification_cpr.rst``, and no expected value
is taken from the design.

Top level
---------

``dv/tests/tb_top_16qam.py`` reuses the harness of ``tb_top_llr.py`` (the
LLR monitor, the provisioning under the soft reset, the commits at a chosen
block, the status reads and the segment-by-segment comparison), so every rule
that ``verification_top.rst`` lists for a passing case also holds here. Each
case runs in a simulation of its own from random initial state with the
bound checkers compiled in.

16QAM runs use the reference channel of the requirements at Es/N0 = 20 dB,
with the dispersion of the built size (5,300 ps/nm at 16/256, 25,000 ps/nm at
160/2048). The configuration for 16QAM is the one of ``make targets-16qam``.
The level registers are never written, so each format commit brings the
levels of its format (``interface.rst``), which the table gives as they are
in use.

.. list-table::
   :header-rows: 1

   * - Register
     - 16QAM
     - QPSK
   * - ``EQ_CMA_RADIUS``, in use
     - 13.2·A² = 42,886
     - 0x8000
   * - ``EQ_DD_LEVEL``, ``DEMAP_LEVEL``, in use
     - A = 57
     - 0x80, 0x40
   * - ``EQ_STEP``
     - 0x0402
     - 0x0403
   * - ``DEMAP_CTRL``
     - 1 (``FORMAT``), 3 with ``DIFF``
     - 0, 2 with ``DIFF``

``CD_VALUE``, ``CD_DELTA`` and the NCO preload for 150 MHz are provisioned as
in the QPSK cases. ``FOE_CTRL.TRACK`` is clear in 16QAM because of the known
slips of the tracking NCO in that format.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Checks beyond the exact comparison
   * - ``qam16_reference_channel``
     - 600 words at 60 % random density, provisioned in 16QAM with CMA, RDE
       committed at block 30, status read every 29 words after the commit
     - ``EQ_STATUS`` mode 3 after the commit; every mode tag 1; LLRs 2 and 3
       carry both signs; at least 480 LLR words
   * - ``qam16_grid_decisions``
     - as ``qam16_reference_channel`` with another channel seed, and
       ``EQ_CTRL`` 0x7 (RDE with ``QAM_DD``) and ``EQ_STEP`` 0x0203
       committed at block 30, so the words with a valid phase take the
       16QAM grid decisions
     - as above
   * - ``qam16_burst_gaps``
     - 500 words under burst gaps, RDE committed at block 14
     - as above, at least 380 LLR words
   * - ``qpsk_16qam_round_trip``
     - QPSK with CMA, DD with ``TRACK`` at block 14, 16QAM with CMA at block
       28, RDE at block 42, QPSK with DD at block 56, random gaps; the
       transmitter changes format at the first word of blocks 28 and 56
     - ``EQ_STATUS`` modes 2, 1 and 3 after the commits; the mode tag of
       every LLR word is 0 before word 280, 1 from word 280 to 559 and 0
       from word 560; LLRs 2 and 3 are zero in every QPSK word
   * - ``round_trip_differential``
     - the round trip under burst gaps with ``DIFF`` set in every commit
     - as above; ``DIFF`` has no effect in 16QAM, and the first QPSK word
       after 16QAM decodes against the last 16QAM symbol
   * - ``qam16_resets_in_traffic``
     - 620 words provisioned in 16QAM; ``rst`` for 4 to 9 cycles near word
       195 with a ``STATUS`` read in the first cycle after it, 16QAM
       committed again for block 3; ``CTRL.SRST`` for 3 to 9 cycles near
       word 195 of the new segment, RDE written during it and committed in
       the first cycle after its release
     - every segment exact; mode tag 1 in the first segment, 0 up to LLR
       word 29 and 1 from word 30 after the hardware reset, 1 after the soft
       reset; at least 250 LLR words

The commits are 14 blocks apart because a commit stays in flight for
``COMMIT_HOLD`` words and the next one must wait for its release. The
transmitted format is switched by splicing two records of the channel
generator with the same seed, so fibre, lasers and polarization are the same
on both sides of the switch.

``dv/tests/test_top_16qam.py`` runs the six cases at 16/256 with seeds 1 and
2, and ``test_top_16qam_full`` runs ``qam16_reference_channel`` and
``qam16_grid_decisions`` at 160/2048 with 500 words and the 16QAM mode
committed at block 25 (marked slow).

Blind phase search
------------------

``dv/tests/tb_cpr_bps.py`` drives ``dsc_cpr`` with the bench of
``tb_cpr.py``, which compares every output word, phase word, status word and
slip event with ``CprModel`` in the cycle after every tick. The cases below
add the situations of the search that the general carrier bench reaches only
by chance. The level is d = 90 unless stated, the track shift is 4, and the
stimulus is 16QAM with Gaussian noise of 2 LSB per component.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Checks beyond the model comparison
   * - ``bps_window_edges``
     - 80 words with a phase step of 25 to 45 degrees every second word;
       runs of 1 to D + 1 valid words between 1 to D + 1 invalid words on a
       slow ramp, with a new ``DEMAP_LEVEL`` of 80 to 100 at half of the
       first words; three times a lone valid word after a reset
     - the estimate moves by half a coarse step or more at 15 or more word
       boundaries; at least 120 words compared
   * - ``bps_trial_ties``
     - words filled with one symbol whose coarse distances tie at several
       trials, the least of them not trial 0 (X), or whose coarse minimum is
       unique and whose fine distances tie, the least not trial 0 (Y), each
       held for 2·D + 2 words so that whole windows tie; ties across the
       half-turn seam (trials 7 and 8); at d = 90 and d = 64
     - at least 20 coarse and 20 fine windows with more than one minimum
   * - ``bps_ramp_across_quadrants``
     - a ramp of 6 degrees per group that the search follows (120 words at
       P = 16, 40 at P = 160), then ramps of 14, 22, 30 and 38 degrees per
       group after resets, 100 words each
     - no quarter-turn error of the unwrapped phase on the followed ramp;
       the quadrant changes inside a word (twice inside one word at
       P = 160); a word with two quadrant changes on the fast ramps
   * - ``slip_counted_once``
     - a quarter turn in three steps of 30 degrees, 24 symbols apart, with
       the middle step inside a group, on a group boundary and on a word
       boundary (and mid-word at P = 160), in QPSK and in 16QAM, each after
       a reset; Y turns the other way
     - exactly one slip per polarization and one or two slip events for
       each staircase, in both formats

The tie symbols are found by an exhaustive search over every symbol value
with the model's trial rotation and distance, so the stimulus itself is
checked to tie before it is sent. Every word of this bench carries the
``s_foe_nco`` and ``s_foe_freq`` of a bench NCO that holds its frequency,
because the slip track takes a change of ``s_foe_freq`` as a step of the
NCO. ``dv/tests/test_cpr_bps.py`` runs the four
cases at P = 16 with seeds 1 and 2 and at P = 32 with seed 1, and
``test_cpr_bps_160`` runs them at P = 160 (marked slow). P = 32 is not a
shipped size, but it has the look-ahead of the full size (D = 1) and four
groups per word, so the prefix sum of the unwrapping spans two levels.

Mutants
-------

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Test
     - Outcome
   * - M31
     - ``dsc_cpr_bps.v``, fine search index below the centre
     - ``test_cpr_bps.py::test_cpr_bps_16[1]``
     - killed, every case fails on ``CPR_PHASE`` within 46 ticks
   * - M32
     - ``dsc_adapt_err.v``, lower clamp of the real CMA error
     - ``test_adapt.py::test_adapt_16[1]``
     - survived, proved equivalent by ``dv/mutants/M32.eqy`` and waived
   * - M33
     - ``dsc_demap_sym.v``, upper saturation of the LLR
     - ``test_demap.py::test_demap_16[1]``
     - survived, proved equivalent by ``dv/mutants/M33.eqy`` and waived
   * - M39
     - ``dsc_adapt_err.v``, lower clamp of the imaginary CMA error
     - ``test_adapt.py::test_adapt_16[1]``
     - survived, proved equivalent by ``dv/mutants/M39.eqy`` and waived
   * - M41
     - ``dsc_adapt_err.v``, the power sum yr² + yi² of the CMA and RDE
       errors
     - ``test_adapt.py::test_adapt_16[1]``
     - killed, ``modes_by_epoch`` and ``rde_levels`` fail on ``m_tap``
   * - M42
     - ``dsc_demap_sym.v``, reset value of the fourth metric register
     - ``test_demap.py::test_demap_16[1]``
     - killed, four cases fail on LLR 3 of a QPSK word

M32, M33 and M39 make a clamp also catch the value that it would write
anyway, so no test can kill them, and every partition of their ``eqy`` runs
is proved by k-induction. M39, M41 and M42 were drawn after them, because
the radius error and the 16QAM demapper each need a mutant that a test
kills. M32 and M33 were drawn with
``test_top_16qam.py::test_top_16qam[round_trip_differential-1]`` as their
test and given the unit benches of their modules before their first run,
because a ``dsc_top`` test costs a Verilator build of the whole block in
``make mutants``.

A row drawn as M40 (the loop index of the demapper's output load counting
down instead of up) left the table because it does not build into anything
that finishes: Yosys did not finish ``prep`` in 120 s, and its ``dsc_demap``
simulation grew past 12 GB within a minute of its first load and was
stopped, which is no kill.

Results
-------

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``python3 -m pytest -q -n 2 dv/tests/test_cpr_bps.py``
     - all three runs pass (P = 16 with two seeds, P = 32): every output
       word, phase word, status word and slip event equals the model, and
       every case meets its own checks
   * - ``python3 -m pytest -q -m slow dv/tests/test_cpr_bps.py::test_cpr_bps_160``
     - not run: the Verilator build of ``dsc_cpr`` at P = 160 had compiled
       25 of 184 MB of generated C++ after about 20 minutes, and was stopped
   * - ``python3 -m pytest -q -n 2 dv/tests/test_top_16qam.py``
     - all ten cases pass: every LLR word, mode tag and status read of
       every segment equals the model, the mode tag changes exactly at LLR
       words 280 and 560 in both round trips, and no checker assertion fails
   * - ``python3 -m pytest -q -m slow dv/tests/test_top_16qam.py::test_top_16qam_full``
     - not run at the time: the full-size Verilator build of ``dsc_top``
       had compiled 33 of 433 MB of generated C++ after about 30 minutes on
       two compile jobs of a loaded machine, and was stopped. Both cases
       passed later, last on 1bb26f1 (Top-level LLR verification,
       Full-size runs)
   * - ``python3 scripts/mutants.py run`` with M31, M32 and M33, M39, M41
       and M42
     - M31, M41 and M42 killed; M32, M33 and M39 survived, and ``eqy``
       proved all three equivalent

The two pytest runs above and the M31 run were repeated after the phase
search window grew to nine groups and the 16QAM gain stage was added at the
carrier recovery input, with the same outcome. At 16/256 the first top-level
case took 26 minutes, of which the Verilator
build on two compile jobs of a loaded machine took most. With the build in
place the ten cases and the two unit seeds take about seven minutes on two
workers.

Not tested
----------

- No bit error rate or convergence is checked in the top-level 16QAM runs.
  The runs are far shorter than the RDE needs at the reduced size: in a
  model run on the reference impairments with the polarizations unmixed and
  the symbols on the centre tap, at 26 dB, the error vector magnitude after
  the carrier recovery stayed near 0.24 over 1,200 words of CMA. The 16QAM
  penalty and slips are measured by ``make targets-16qam``.
- The top-level runs do not place a cycle slip in 16QAM, and the 16QAM slip
  count at the top level is compared with the model only as it comes.
- On the followed ramp, two quadrant changes inside one word need more than
  15 groups per word, so only ``test_cpr_bps_160`` checks them, and it has
  not run. At P = 16 and 32 the fast ramps put two changes into one word
  (counting the jump from the word before).
- These tests slice at levels of 57 (top level), 64 and 80 to 100 only.
  Other levels reach the phase search in ``tb_cpr.py``.

Running
-------

.. code-block:: text

   python3 -m pytest -n 2 dv/tests/test_cpr_bps.py dv/tests/test_top_16qam.py
   python3 -m pytest -m slow dv/tests/test_cpr_bps.py dv/tests/test_top_16qam.py
   python3 scripts/mutants.py run M31 M32 M33 M39 M41 M42
   eqy -f dv/mutants/M32.eqy -d build/eqy_M32
   eqy -f dv/mutants/M33.eqy -d build/eqy_M33
   eqy -f dv/mutants/M39.eqy -d build/eqy_M39
