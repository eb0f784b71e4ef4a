Equalizer, frequency recovery and demapper verification
=======================================================

The MIMO equalizer (``dsc_mimo``), its adaptation (``dsc_adapt``), the
frequency recovery (``dsc_foe``) and the demapper (``dsc_demap``) each have a
unit bench that drives the unit alone through its ports and compares every
output word exactly with a bit-accurate model written from the unit
documents, Interface and Architecture.

Reference models
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - File
     - Content
   * - ``dsc_model/mimo.py``
     - ``MimoModel``: four complex 15-tap T/2 FIRs with 2:1 decimation, 14
       samples of history per polarization that only valid words replace,
       ``clamp((acc + 512) >> 10, −512, 511)`` and the tap bus layout;
       ``direct`` convolves whole streams as a cross-check
   * - ``dsc_model/adapt.py``
     - ``AdaptModel``: the bank of 60 taps at 24 bits and its broadcast
       copy, the chosen positions and their 6-bit window samples, the CMA,
       RDE and DD errors with the 256-entry table computed from its formula,
       the exact gradient sums, the rounded step, the leak of
       ``EQ_STEP.LEAK``, the saturating add, the centre-spike start, the
       loop delays, the singularity check and re-seed, the tap commands and
       snapshot, and the loading of the ``EQ_*`` fields; stepped once per
       tick
   * - ``dsc_model/foe.py``
     - ``FoeModel``: NCO, cosine and sine table from its formula, rotation,
       fourth-power estimator over a window of 2^M valid words, scaling,
       vectoring CORDIC, the estimate to ``FOE_ESTIMATE`` and ``F``, and the
       loading of ``FOE_CTRL`` and ``FOE_NCO``
   * - ``dsc_model/demap.py``
     - ``DemapModel``: QPSK and 16QAM metrics, differential decoding across
       words, the per-polarization scale and clamp to ±15, the LLR word
       layout and the loading of the ``DEMAP_*`` fields

The models work on one word at a time, and the benches add the tick, the
pipeline latency, the tap broadcast delay and the reset. Where Equalizer
adaptation leaves the order of two events open, the model takes these
choices: a re-seed at the tick that captures a word which loaded new fields
leaves ``CMA_FORCED`` set, and a DD word without a valid phase word is forced
to CMA while ``CMA_FORCED`` is set.

Bench method
------------

The benches drive the unit once per cycle, sample the outputs on the falling
edge and apply the next inputs after it. Ticks come at random with a stated
density, some carry a word with ``valid`` low, and ``tick`` is low while
``rst`` is high. After a reset cycle the output valid must be low, after a
cycle without a tick no output may change, and ``m_llr_data`` and
``m_llr_mode`` change only with ``m_llr_valid``. A third of the field words
carry random bits outside their fields. At first words new fields are loaded
with a new epoch, and between loads the committed words also change without
one, which the unit must ignore.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Test (bench)
     - Sizes and seeds
     - Latency checked
   * - ``test_mimo.py`` (``tb_mimo``)
     - P = 16, seeds 1 and 2; P = 160 slow
     - the word of tick t − 6 filtered with the taps of tick t − 7; taps
       change in cycles with and without a tick
   * - ``test_foe.py`` (``tb_foe``)
     - P = 16, seeds 1 and 2; P = 160 slow
     - the word of tick t − 7 with the angle and frequency that rotated it,
       and ``stat_foe`` after tick t − 1
   * - ``test_demap.py`` (``tb_demap``)
     - P = 16, seeds 1 and 2; P = 160 slow
     - ``m_llr_valid`` in the cycle after tick t + 5 only
   * - ``test_adapt.py`` (``tb_adapt``)
     - P = 16 with the ``PH_DELAY`` of ``dsc_top`` (49) on seeds 1 and 2 and
       the default 12 on seed 3; P = 160 with 37 slow
     - every output in every cycle, ticks or not: ``m_tap`` = T(B[n − 2]),
       ``stat_eq``, ``evt_eq_reinit``, ``tap_busy``, ``tap_rdata``

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Stimulus and check beyond the model comparison
   * - MIMO ``center_spike``
     - unit taps on XX and YY; the output is input sample 2k − 7 and equals
       the direct convolution
   * - MIMO ``random_taps_and_gaps``
     - 360 words with invalid words, spike perturbations, full-range taps and
       rounding ties
   * - MIMO ``saturation``
     - full-scale samples and taps; both clamp limits reached
   * - MIMO ``reset_in_traffic``
     - four resets with words in flight, a tick in the first cycle after
       each; history restarts from zero
   * - FOE ``nco_rotation``, ``tracking``, ``smoothed_tracking``
     - random symbols and loads; QPSK at an offset with ``TRACK`` and every
       ``SMOOTH`` value; the final ``F`` within 4,000 of the offset
   * - FOE ``capture_edge``
     - QPSK at −98,304 and +98,304 (±3 GHz); ``F`` within 4,000 of each
   * - FOE ``longest_window``
     - ``AVG`` 15: no estimate after 4,095 words, one after 4,096
   * - FOE ``track_with_loads``, ``load_meets_estimate``,
       ``reset_in_traffic``
     - loads on the tick of an estimate, ``TRACK`` taken from the fields of
       the window, resets that load new fields
   * - demapper ``qpsk_llrs``, ``qam16_llrs``, ``differential_qpsk``
     - both formats at levels of 20 to 199 and edge symbols; differential
       history across positions, words and a reset
   * - demapper ``mode_switch``, ``port_rule_and_saturation``
     - 400 words mixing formats with new epochs; both LLR limits, valid in
       consecutive cycles, a reset in traffic
   * - adaptation ``modes_by_epoch``, ``step_shifts``
     - random modes, steps, radii, levels, thresholds and periods at new
       epochs; HOLD, CMA, DD and RDE seen; every step shift 0 to 31
   * - adaptation ``bank_saturation``
     - large steps and full-scale inputs; both bank limits reached
   * - adaptation ``tap_commands``, ``start_setting``
     - every command pattern, addresses 0 to 63, commands on ticks; SNAP
       after reset and INIT reads the centre spike
   * - adaptation ``forced_singularity``, ``reseed_storm``
     - singular preloads re-seed, no re-seed under HOLD, ``CMA_FORCED`` and
       ``EQ_REINIT_COUNT``; a threshold above the spike's metric re-seeds at
       every check
   * - adaptation ``rde_levels``, ``closed_loop``
     - RDE at eight levels; ``MimoModel`` fed by the unit's own ``m_tap``
       separates mixed QPSK polarizations under CMA then DD
   * - adaptation ``leak_shifts``
     - zero errors over preloaded taps: with a leak every part ends within
       2^(L−1) of zero, without one (``LEAK`` 0 or HOLD) the bank is
       unchanged
   * - adaptation ``reset_in_traffic``
     - five resets with words in flight and commands before and after

Model checks
------------

``test_eq_models.py`` and ``test_adapt_model.py`` check the models against
independent formulas without simulation:

- the MIMO words against whole-stream convolution, and an invalid word that
  changes nothing;
- the 16QAM metric against the max-log distance over four levels, the
  differential Gray bits of a quarter-turn step, and the LLR clamp;
- the frequency recovery table without rounding ties and with quarter-wave
  symmetry, the rotation within 1.6 LSB of ``y·exp(−j·2π·a/1024)·511/512``,
  the CORDIC within 64 of ``atan2``, and the estimate of a clean tone within
  8;
- the adaptation table without ties, the DD error range and decision, the RDE
  ring choice, the window samples as the middles of their 16-code intervals,
  and the gradient as error times conjugate window;
- step rounding, no update for shifts of 25 and more, the re-seed of a
  singular bank, CMA separation in a closed loop and the centre-spike start
  (metric 4,096);
- the leak ``B ← B − round(B·2^−L)`` once per update, with the clamp taken on
  ``B + u − k``.

Tap drift and leak
------------------

``make leak-study`` runs ``test_adapt_drift.py`` as a script. ``MimoModel``
and ``AdaptModel`` run in a closed loop at P = 16 with ``PH_DELAY`` 49 on CD
words built without the rest of the chain: two 16QAM polarizations through
the raised-cosine response (the transmit filter times A), 20 ps DGD and a
fixed rotation, noise through A, at 14.25 dB and an inner level of 57,
quantized to 10 bits. Five of the 15 eigenvalues of each input's window
correlation lie more than 25 dB below the largest, and their eigenvectors are
the undriven directions. The loop starts from the centre spike under CMA and
switches to RDE with ``QAM_DD`` at word 3,000. The undriven norm is the norm
of all four filters' taps in those directions (1.0 = 1024), and the centre
spike alone has about 975 there. The output SNR is a least-squares fit over the
second half of the run, worse output.

.. list-table:: ``make leak-study``, 2^17 words, seed 1
   :header-rows: 1

   * - ``LEAK``
     - Undriven norm at the end
     - Output SNR (dB)
   * - 0
     - 943.8, still growing
     - 13.994
   * - 12
     - 15.8, settled
     - 13.832
   * - 14
     - 34.4, settled
     - 13.958
   * - 16 (reset)
     - 148.8, still falling
     - 13.991
   * - 18
     - 579.4, still falling
     - 13.995
   * - 20
     - 849.0, still falling
     - 13.994

The settled norms grow as 2^(L/2), a random walk held by a leak of time
constant 2^L updates, which puts the settled norm near 64 at the reset shift
for a few thousandths of a dB. ``test_undriven_directions_of_the_matched_filter``
checks the five weak eigenvalues, ``test_leak_bounds_undriven_taps`` (slow)
that the norm ends below 256 over 2^17 words with ``LEAK`` 16 and above it
without the leak, and ``test_leak_bounds_undriven_taps_short`` the same over
2^13 words with ``LEAK`` 12. Neither runs the whole chain, a rotating
polarization, a carrier offset or the full size. The leak leaves a tap part
within ±2^(LEAK−1) untouched, so undriven directions still wander inside that
band.

Bit error rate through the chain
--------------------------------

``test_ber_chain.py`` sends QPSK over pure AWGN (8-bit ADC, no other
impairment) through the chain model at 16/256, 17,100 words at 9, 10 and
11 dB on seeds 1 to 3. Seed 1 at 10 dB runs in ``make test`` and the other
points are slow. The equalizer starts from the centre spike with the matched
filter in the CD coefficients, and no tap is written.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Block
     - Registers
   * - 0
     - ``CD_VALUE`` 0, ``CD_DELTA`` 0, ``FOE_NCO`` 0, ``FOE_CTRL`` 0x0602,
       ``DEMAP_SCALE`` 0x0400_0400 (1.0, so every sign reaches the LLR),
       every other field at reset (CMA, 29-group carrier window)
   * - 60
     - ``EQ_CTRL`` 2 (DD-LMS) and ``FOE_CTRL`` 0x4A01 (tracking, 1,024-word
       windows, ``SMOOTH`` 4)

Bits are decided from the LLR signs (a zero LLR by a fair coin) from word
1,200, at the symbol lag and quarter turn with the fewest errors, 504,736 bits
per point. The test passes when Q(√(Es/N0)) lies in the 99 % interval and at
least 500,000 bits were counted. Beside it the float chain runs the same
15 T/2 taps from the centre spike with A in its CD response, CMA (step 10⁻³)
to block 60, DD-LMS (step 10⁻⁴) after it and the same carrier window.

.. list-table:: ``make test-slow`` (``test_ber_chain.py``), BER divided by theory
   :header-rows: 1

   * - Seed
     - 9 dB
     - 10 dB
     - 11 dB
   * - 1
     - 1.12*
     - 1.06
     - 0.91
   * - 2
     - 1.08*
     - 1.15*
     - 1.31*
   * - 3
     - 1.10*
     - 1.06
     - 1.18

An asterisk marks theory outside the 99 % interval, an expected failure.
The floating-point chain lies inside the interval at all nine points (1.02 to
1.16 of theory at the five missed points). The least-squares 15-tap filter
reaches theory with A in the CD response, so the loss is the fixed-point
adaptation and carrier loop, about 6 % over the floating-point chain on
average.

``test_top_qpsk_ber_matches_theory`` (slow) sends 2,500 words of the 10 dB
stimulus of seed 1 to ``dsc_top`` through ``tb_top_ber`` with random gaps. It
provisions the same registers under the soft reset, requires every LLR word to
equal the chain model and then counts the bits. It has not run on the present
RTL.

``make chain-loss`` runs the same stimulus and measures the SNR of every stage
against the sent symbols, with a complex gain fitted by least squares from
word 1,200: the ADC, front-end and CD samples through the floating-point
matched filter, the least-squares 15-tap bound, the float-chain equalizer, the
equalizer, the carrier recovery and the LLR signs. The front end and the CD
compensation lose nothing measurable (the CD output is within 0.01 dB of the
ADC samples). Its figures have not been recorded with the matched filter in
the CD coefficients.

With ``TRACK`` set and ``SMOOTH`` 0 a single 1,024-word estimate at 9 dB can
leave a residual offset above 100 MHz at 16/256, after which the carrier
recovery slips, so ``SMOOTH`` resets to 4 and must stay set while ``TRACK``
is.

Not tested
----------

- The adaptation bench drives no tap command during a reset. No tap command
  reaches the equalizer while it is in reset, because the register file
  completes no transfer while ``rst`` is high, refuses *dp* transfers during
  the soft reset and holds them with wait states until the unit level has
  left either reset.
- The adaptation bench runs ``PH_DELAY`` of 12, 37 and 49 only.
- The data of the first MIMO word after a reset is not compared, because its
  taps are unknown.
- A tick while ``rst`` is high is not driven.
- The adaptation step grows with the square of the input level, so
  ``EQ_STEP`` must follow ``FE_GAIN``, and no test varies both.
