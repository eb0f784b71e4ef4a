Front end and CD verification
=============================

The front end, the transforms, the framer and deframer, the coefficient
generator and the CD compensation as a whole are checked against the
bit-accurate model, ``numpy.fft`` and the H_CD formula.

Reference model
---------------

``DscModel(P, N).run(adc_words, configs)`` of ``dv/dsc_model/chain.py``
takes the ADC words of one reset segment, shape (W, 4, P), and the committed
sets by the block at which each takes effect. Block 0 is the set in force
after the reset, and fields that a set does not name take their reset values
from ``dsc_model/regs.py``. It returns the FE words and the CD words of both
polarizations with their ``first`` and ``epoch`` markers, and the front-end
statistics windows and gains.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - File
     - Content
   * - ``fixed.py``
     - wrap, saturation, rounding and bus packing on integer arrays
   * - ``frontend.py``
     - DC estimator, skew FIR with its tap table computed from the formula,
       IQ correction, gain and AGC loop, power and statistics windows
   * - ``fft.py``
     - forward and inverse transforms step by step in the row layout of the
       hardware
   * - ``cd.py``
     - framing, coefficient generator with the matched-filter magnitude T
       computed from its formula and the lane classes, H multiply,
       deframing and the row schedule
   * - ``chain.py``
     - the commit schedule (epoch and set of every word and block) and the
       chain of units

``test_skew_table.py`` checks that the skew tap table computed from the
formula of the front end equals ``rtl/include/dsc_skew_table.vh`` entry for
entry, with the response bound of Front end, Skew correction. The model tests
of ``test_coef.py`` compare T(a) with the root-raised-cosine formula (within
half an LSB), the band limits, entry count and edge-lane count of CD
compensation, Receive matched filter, and every bin of the coefficient model
at both sizes with 1024·A·exp(−j·2π·β·(f_k − δ)²) for CD of ±25,000 and
0 ps/nm and δ of 0, ±DM, −5, 2·DM + 3 and −2·DM − 5. The bound per
component is the phase-term bound plus 1.5 LSB. Where A is 1 the coefficient
equals the phase term exactly, where A is 0 it is 0, and beyond DM the outer
lanes are 0.

Testbench
---------

``dv/dsc_tb/env.py`` is the harness of every ``dsc_top`` test. It runs the
2.5 ns clock, drives ``rst`` and sends ADC words through a driver whose gaps
are none, random with a density, or bursts separated by idle runs. A test can
hold the stream before a chosen word, which places a commit at a block. The
driver records when it presents every word, so the words that a reset drops
follow from the reset's times and the rules of Interface, Resets.

Monitors collect the FE bus and the CD bus on the unit's own tick, so each
word is seen exactly once. A watchdog fails the test when a bus shows no
valid word for a set number of cycles while words are still offered.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Test
     - Checks
     - Sizes
   * - ``test_fft.py``
     - ``dsc_fft`` and ``dsc_ifft`` alone with random and idle ticks: every
       row exact against the model with its row, tag and the latency of FFT
       and IFFT, Row order and timing. White and band-limited noise of 8 to
       64 LSB rms within the bound of FFT and IFFT, Accuracy against
       ``numpy.fft``. Edge inputs (zeros, impulses, full-scale constants,
       alternating signs, tones on and between bins) exact, and within the
       rounding bound plus seven standard deviations of the twiddle
       quantization where they cannot saturate. A reset in mid-block drops
       the rows in flight.
     - N = 256; N = 2048 slow
   * - ``test_framer.py``
     - ``dsc_cd_framer`` and ``dsc_cd_deframer`` connected directly
       (``dv/tests/hdl/dsc_framer_pair.v``) with random tick gaps and epoch
       changes: every row leaves on its word with its samples and block
       epoch, and the output is the input delayed by OVL/2 samples with
       ``first`` on every tenth word, so no sample is lost or duplicated. A
       reset in mid-block restarts with a zero overlap. 20/256 has a
       non-integer N/P.
     - 16/256, 20/256; 160/2048 slow
   * - ``test_coef.py``
     - ``dsc_cd_coef`` alone: sets loaded, prepared and requested in turn
       while the other set serves, with random tick gaps. Every answer on
       its tick, with its row and epoch, exact against the model and within
       the quantization of A·exp(−j·2π·β·(f_k − δ)²). Full size uses
       ±25,000 ps/nm with δ of 0, 37 and −300 bins, the reduced size the
       extreme field values (``CD_VALUE`` −131,072 and 131,071,
       ``CD_DELTA`` −2048 and 2047, ``CD_SCALE`` 0xFFFF_FFFF), both with
       random sets.
     - N = 256; N = 2048 slow
   * - ``test_top_cd.py``
     - ``dsc_top``: FE and CD words exact against the model with ``first``
       and ``epoch``, and exactly as many words as the latencies allow.
       Commits change ``CD_VALUE``, ``CD_DELTA`` and every front-end field
       at chosen blocks, and ``COMMIT_BLOCK`` is checked. The front-end
       status is read with the stream held. A hardware reset and a soft
       reset are each applied alone under traffic, the soft reset followed
       by a commit in the first cycle after its release.
     - 16/256 seeds 1 and 2; 160/2048 slow

Framing proof
-------------

``make formal`` proves with SymbiYosys that the framer and deframer,
connected directly, neither lose nor duplicate a sample. The harness
``formal/dsc_cd_framing_formal.sv`` leaves every input free: ``rst`` in any
cycle (asserted in the first), any pattern of ticks and gaps, ``s_valid`` low
on ticks before word 0, and any data and epoch on every word. It keeps a
reference line of the last ceil(N/P) + 1 input words and counts samples
relative to the row and word on the outputs, so its own state is bounded. It
asserts on every tick that:

- a row leaves on the first word at which it is complete, rows leave in
  order, and row j leaves when the input has run (E_j + 1)·P + OVL − j·ROW
  samples past its first sample;
- every row holds exactly the samples S(b, j) to S(b, j) + ROW − 1;
- output word w leaves on the tick of input word w + 5 and no earlier,
  ``first`` marks every tenth word, and every word holds exactly input
  samples 10·P·b + t − OVL/2, so each sample leaves once, in order, at its
  own position;
- block 0 carries epoch 0, and a block chosen by the solver carries the epoch
  of the word with its first sample.

The data is one bit per component, because the framing does not depend on
the values. The sizes are P = 8, N = 128 (the smallest the parameters allow,
N/P = 16) and P = 10, N = 128 (N/P = 12.8, the schedule of 20/256 at half
size).

.. list-table::
   :header-rows: 1

   * - Task
     - Result
   * - ``prove_8_128``
     - proved, unbounded (PDR)
   * - ``prove_10_128``
     - proved, unbounded (PDR)
   * - ``cover_10_128``
     - a word with data and a block with a nonzero epoch reached, at steps
       9 and 17

``dsc_cd_framer_chk`` and ``dsc_cd_deframer_chk`` state the same properties
for simulation. Each also follows one tagged sample, drawn at random at every
reset, which must leave once at its own lane or output position, or never if
it is discarded.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Test
     - Size
     - Result
   * - ``test_fft.py``
     - N = 256
     - 48 noise, 10 edge and 3 post-reset blocks exact; largest error
       against ``numpy.fft`` 3.07 LSB forward (bound 5.25) and 0.90 LSB
       inverse (bound 1.5)
   * - ``test_fft.py``
     - N = 2048
     - 8 noise, 10 edge and 3 post-reset blocks exact; 3.72 LSB forward
       (bound 6.75) and 0.99 LSB inverse (bound 1.5)
   * - ``test_framer.py``
     - 16/256, 20/256
     - 302 output words exact, 246 and 245 rows on their words; 60 words
       exact after a reset
   * - ``test_framer.py``
     - 160/2048
     - 122 output words exact, 101 rows; 60 words exact after a reset
   * - ``test_coef.py``
     - N = 256
     - 363 coefficient rows over 8 sets exact on seeds 1 and 2; largest
       error 0.76 of the formula bound
   * - ``test_coef.py``
     - N = 2048
     - 332 rows over 7 sets exact; largest error 0.79 of the bound
   * - ``test_coef.py``, model tests
     - both
     - T, the band limits, the counts and ``rtl/include/dsc_cd_rrc_table.vh``
       equal to the formula; every bin of the 36 cases within the bound
   * - ``test_top_cd.py``
     - 16/256
     - 390 FE and 333 CD words exact over commits at blocks 2, 11, 20 and
       29; every FE and CD word exact on both sides of each reset
   * - ``test_top_cd.py``
     - 160/2048
     - 560 FE and 496 CD words exact over commits at blocks 2, 17, 32 and
       47; every word exact on both sides of each reset. Not run on the
       present RTL.
