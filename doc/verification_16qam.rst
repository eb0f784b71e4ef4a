16QAM path verification
=======================

The 16QAM path adds the radius-directed error of the adaptation
(``EQ_CTRL.MODE`` 3, with ``QAM_DD`` the grid decisions), the two-stage blind
phase search of the carrier recovery and the 16QAM metrics of the demapper.
They are tested at the top level against the closed-loop model of Top-level
LLR verification, and the phase search also alone against ``CprModel`` of
Carrier recovery verification.

Top level
---------

``tb_top_16qam`` reuses the harness of ``tb_top_llr``, so every rule of a
passing case given in Top-level LLR verification, Testbench holds here. 16QAM
runs use the reference channel at Es/N0 = 20 dB with the dispersion of the
built size. The level registers are never written, so each format commit
brings the levels of its format (Interface, Levels of the format): in 16QAM
``EQ_CMA_RADIUS`` 42,886 and ``EQ_DD_LEVEL`` and ``DEMAP_LEVEL`` 57. CD, δ and
the NCO are provisioned for 150 MHz, and ``FOE_CTRL.TRACK`` is clear in 16QAM.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Case
     - Stimulus
     - Checks beyond the exact comparison
   * - ``qam16_reference_channel``
     - 600 words at 60 % density, CMA, RDE at block 30, status every 29
       words
     - ``EQ_STATUS`` mode 3; every tag 1; LLRs 2 and 3 of both signs; at
       least 480 LLR words
   * - ``qam16_grid_decisions``
     - as above with ``EQ_CTRL`` 7 and ``EQ_STEP`` 0x0203 at block 30
     - as above
   * - ``qam16_burst_gaps``
     - 500 words under burst gaps, RDE at block 14
     - as above, at least 380 LLR words
   * - ``qpsk_16qam_round_trip``
     - QPSK CMA, DD at block 14, 16QAM CMA at 28, RDE at 42, QPSK DD at 56,
       random gaps; the transmitter changes format at blocks 28 and 56
     - modes 2, 1 and 3; tag 0 before LLR word 280, 1 to word 559, 0 after;
       LLRs 2 and 3 zero in QPSK
   * - ``round_trip_differential``
     - the round trip under burst gaps with ``DIFF`` set throughout
     - as above; the first QPSK word after 16QAM decodes against the last
       16QAM symbol
   * - ``qam16_resets_in_traffic``
     - a hard reset near word 195 with a ``STATUS`` read in the first cycle
       after it, then a soft reset with RDE written during it and committed
       in the first cycle after it
     - every segment exact with its tags; at least 250 LLR words

Commits are 14 blocks apart because a commit stays in flight for
``COMMIT_HOLD`` words. The transmitted format is switched by splicing two
records of the generator with the same seed, so fibre, lasers and
polarization match on both sides. ``test_top_16qam.py`` runs the six cases at
16/256 (seed 1 in ``make test``, seeds 2 to 5 in ``make test-slow``), and
``test_top_16qam_full`` is in Top-level LLR verification, Full-size runs.

Blind phase search
------------------

``tb_cpr_bps`` drives ``dsc_cpr`` with the bench of ``tb_cpr`` and words built
for the phase search, at d = 90 unless stated, track shift 4 and Gaussian noise
of 2 LSB. Every word carries the NCO state of a bench NCO that holds its
frequency, because the track takes a change of ``s_foe_freq`` as an NCO step.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Case
     - Stimulus
     - Checks beyond the model comparison
   * - ``bps_window_edges``
     - a step of 25° to 45° every second word; runs of 1 to D + 1 valid
       words between invalid ones with new levels; a lone word after each of
       three resets
     - the estimate moves by half a coarse step at 15 or more word
       boundaries
   * - ``bps_trial_ties``
     - words of one symbol whose coarse (X) or fine (Y) distances tie with
       the least index not 0, held for 2·D + 2 words, ties across the
       half-turn seam, at d = 90 and 64
     - at least 20 coarse and 20 fine windows with more than one minimum
   * - ``bps_ramp_across_quadrants``
     - a ramp of 4° per group that the search follows, then 14° to 38° per
       group after resets
     - no quarter-turn error on the followed ramp; a word with two quadrant
       changes on the fast ramps
   * - ``slip_counted_once``
     - a quarter turn in three 30° steps inside a group, on a group boundary
       and on a word boundary, in QPSK and 16QAM
     - one slip per polarization for each staircase

The tie symbols are found by an exhaustive search with the model's trial
rotation and distance, so the stimulus is checked to tie before it is sent.
``test_cpr_bps.py`` runs the four cases at P = 16 on seeds 1 and 2 and at
P = 32 on seed 1 in ``make test``, and at P = 160 (``test_cpr_bps_160``) in
``make test-slow``. P = 32 is not a shipped size, but it has the look-ahead of
the full size (D = 1) and four groups per word, so the unwrapping prefix sum
spans two levels. ``slip_counted_once`` at P = 16 on seed 1 is a strict
expected failure (Verification, Expected failures).

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Result
   * - ``test_cpr_bps.py`` at P = 16 (seeds 1 and 2) and P = 32
     - every output word, phase word, status word and slip event equal to
       the model; one expected failure
   * - ``test_cpr_bps_160``
     - not run: the Verilator build of ``dsc_cpr`` at P = 160 is too long
       for the machine time so far
   * - ``test_top_16qam.py`` at 16/256
     - every LLR word, tag and status read equal to the model; the tag
       changes exactly at LLR words 280 and 560 in both round trips

Not tested
----------

- No bit error rate or convergence is checked in the top-level 16QAM runs,
  which are far shorter than the RDE needs at the reduced size. The penalty
  and the slips are measured by ``make targets-16qam`` and ``make
  targets-slips-chain``.
- No top-level run places a cycle slip in 16QAM.
- Two quadrant changes inside one word on a followed ramp need more than 15
  groups per word, so only ``test_cpr_bps_160`` checks them.
- These cases slice at levels of 57, 64 and 80 to 100 only. Other levels
  reach the phase search in ``tb_cpr``.
