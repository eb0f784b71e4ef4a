Front end and CD verification
=============================

The front end, the transforms, the framer and deframer, the coefficient
generator and the CD compensation as a whole are checked against one
bit-accurate reference model, ``dv/dsc_model``, written from ``interface.rst``,
``architecture.rst``, ``frontend.rst``, ``fft.rst`` and ``cd.rst``. Every
expected value comes from that model, from ``numpy.fft`` or from the H_CD
formula, never from the design. Every run starts from random initial state
(``+verilator+rand+reset+2``) with the bound checkers compiled in
(``--assert``).

Reference model
---------------

The model works on whole words and has no notion of cycles or gaps.
``DscModel(P, N).run(adc_words, configs)`` takes the ADC words of one reset
segment as an integer array of shape (W, 4, P) and the committed sets by the
block at which each takes effect. Block 0 is the set in force after the reset,
and registers that a set does not name take their reset values from
``dsc_model/regs.py``. It returns the FE words and the CD words of both
polarizations with their ``first`` and ``epoch`` markers, and the front-end
statistics windows and gains.

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``fixed.py``
     - wrap, saturation, rounding modes and bus packing on integer arrays
   * - ``frontend.py``
     - DC estimator and subtraction, skew FIR with its tap table computed
       from the formula, IQ correction, gain and AGC loop, power and
       statistics windows
   * - ``fft.py``
     - forward and inverse transforms step by step as ``fft.rst`` states them,
       in the row layout of the hardware
   * - ``cd.py``
     - block framing, coefficient generator with the magnitude T of the
       receive matched filter computed from its formula and the lane
       classes, H multiply, deframing, and the row schedule C_j and E_j
   * - ``chain.py``
     - the commit schedule (epoch of every word, set of every word and block)
       and the chain of units

The skew tap table that the model computes from the formula of
``frontend.rst`` equals ``rtl/include/dsc_skew_table.vh`` entry for entry,
which ``dv/tests/test_skew_table.py`` checks together with the response bound
of ``frontend.rst``.
Evaluated alone, the transform model stays within the bounds of ``fft.rst``
against ``numpy.fft`` and the coefficient model within the stated
quantization of the formula.

The model tests of ``test_coef.py`` compare the model's T(a) with the
root-raised-cosine formula (within half an LSB at every a) and with the band
start, band end, entry count and edge-lane count of ``cd.rst`` (Receive
matched filter). They compare every bin of the coefficient model at both
sizes with 1024·A·exp(−j·2π·β·(f_k − δ)²) written out bin by bin, for CD of
+25,000, −25,000 and 0 ps/nm and δ of 0, ±DM, −5, 2·DM + 3 and −2·DM − 5.
``cd.rst`` gives the error of the phase term and half an LSB for T, and the
product is rounded once more, so the bound per component is the phase-term
bound plus 1.5 LSB, and h equals the phase term exactly where A is 1 and
is 0 where A is 0. Beyond DM the outer lanes must be 0 and the inner lanes
the phase term.

Testbench
---------

``dv/dsc_tb/env.py`` is the top-level harness shared by all tests of
``dsc_top``. It runs the 2.5 ns clock, drives ``rst``, and sends ADC words
through a driver whose gaps follow a pattern: none, random with a seed and a
density, or bursts of random length separated by random idle runs. A test can
hold the stream before a chosen word, which is how commits are placed at a
block. The driver records the simulation time of every word it presents, so
the words dropped by a reset are known from the reset's start and end times
and the rules of ``interface.rst``.

Monitors collect the FE bus (``u_fe.m_fe_*``) and the CD bus
(``u_cd.m_cd_*``) in the cycles in which the unit's own tick is high. The
output registers change only on ticks, so each word is seen exactly once. A
watchdog fails the test when a monitored bus shows no valid word for a set
number of cycles while the driver still has words to send.

Tests
-----

Run times are wall-clock times on the shared development machine, first for
a run that builds the simulation and then for a run on an existing build. The
Verilator build dominates every test. The full-size transform and top-level
runs carry ``pytest.mark.slow`` and are left out of the default target.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Sizes
     - Run time
   * - ``test_fft.py``
     - ``dsc_fft`` and ``dsc_ifft`` alone, with random ticks and idle ticks:
       every output row exact against the model, with its ``m_row``,
       ``m_tag`` and the latency L of ``fft.rst`` to the tick. Noise blocks of
       RMS 8 to 64 LSB, white and band-limited, within the error bound of
       ``fft.rst`` against ``numpy.fft``. Edge inputs (zeros, impulses,
       full-scale constants and random signs, alternating signs, tones on and
       between bins, a full-scale tone) exact, and those that cannot saturate
       within the worst-case rounding bound plus seven standard deviations of
       the twiddle quantization. A reset in mid-block drops the rows in
       flight.
     - N = 256; N = 2048 slow
     - N = 256: 1 to 2 min built, 20 s simulated. N = 2048: 2 min on a
       partial build; a first build did not finish within 50 min on a
       loaded machine
   * - ``test_framer.py``
     - ``dsc_cd_framer`` and ``dsc_cd_deframer`` connected directly
       (``dv/tests/hdl/dsc_framer_pair.v``) with random tick gaps and random
       epoch changes. Every row leaves on word 10b + E_j with its samples and
       block epoch. The deframer output is the input stream delayed by
       OVL/2 samples, word w appearing on the tick of input word w + 5,
       with ``first`` on every tenth word, so no sample is lost or
       duplicated. A reset in mid-block restarts the stream with a zero
       overlap.
     - 16/256, 20/256 and 160/2048
     - about 35 s per size at 256 points, 2 to 6 min at 160/2048 built,
       3 s simulated
   * - ``test_coef.py``
     - ``dsc_cd_coef`` alone: sets loaded, prepared and requested in turn
       while the other set serves, with random tick gaps. Every answer on
       the tick that ``cd.rst`` gives after its request, with its row and
       epoch, exact against the model, and every bin within the stated
       quantization of A·exp(−j·2π·β·(f_k − δ)²) with the lane rule. Full size uses CD = ±25,000 ps/nm with
       δ = 0, 37 and −300 bins. The reduced size uses the largest values
       the fields hold (CD_VALUE −131,072 and 131,071, CD_DELTA −2048 and
       2047, CD_SCALE 0xFFFF_FFFF). Both add random sets.
     - N = 256 and N = 2048
     - 45 s at N = 256 and 2 to 5 min at N = 2048 built, 2 to 5 s
       simulated
   * - ``test_top_cd.py``
     - ``dsc_top``: FE and CD words exact against the model, with their
       ``first`` and ``epoch``, and exactly as many words as the latencies of
       ``frontend.rst`` and ``cd.rst`` allow. Commits change CD_VALUE,
       CD_DELTA and every front-end field at chosen blocks, and
       ``COMMIT_BLOCK`` is checked. The front-end status registers are read
       with the stream held and compared with the model. A hardware reset
       and a soft reset through ``CTRL.SRST`` are each applied alone while
       words keep arriving, and both sides of the reset are compared, the
       soft reset followed by a commit in the first cycle after its release.
     - 16/256 with seeds 1 and 2; 160/2048 slow
     - 16/256: 3 to 20 min for the build, depending on the load, and 4 to
       6 s per test simulated. 160/2048: 8 to 19 min built

Framing proof
-------------

``make formal`` proves with SymbiYosys that the framer and the deframer,
connected directly as in ``test_framer.py``, neither lose nor duplicate a
sample. The harness ``formal/dsc_cd_framing_formal.sv`` drives every input
freely: ``rst`` in any cycle (asserted in the first), any pattern of ticks
and gaps, ``s_valid`` low on ticks before word 0, and any data and epoch on
every word. It keeps a reference delay line of the last ceil(N/P) + 1 input
words, unwritten words reading as zero, and counts in samples relative to
the row and word on the outputs, so its own state is bounded. It asserts
on every tick that:

- a row leaves on the first word at which it is complete and only after a
  word, rows leave in order, and row j is taken when the input has run
  (E_j + 1)·P + OVL − j·ROW samples past its first sample;
- every row holds exactly the samples S(b, j) to S(b, j) + ROW − 1 of the
  delay line;
- output word w is on the port on the tick of input word w + 5 and on no
  earlier tick, ``first`` marks every tenth word, and every word holds
  exactly input samples 10·P·b + t − OVL/2, so each input sample leaves
  once, in order, at its own position;
- block 0 carries epoch 0 on its rows and words, and a block chosen freely
  by the solver carries the epoch of the word with its first sample.

The data width is one bit per component (W = 1), because the framing does not
depend on the values. The ``prove`` tasks use the PDR engine, so the proofs
are unbounded, at P = 8, N = 128 (the smallest size the parameters allow,
since P/8 sets the carrier recovery groups in ``dsc_params.vh``, with
N/P = 16) and at P = 10, N = 128 (N/P = 12.8, the schedule of 20/256 at half
the size). The ``cover`` task reaches a word with data and a word of the
chosen block with a nonzero epoch. The target fails unless every task
passes.

.. list-table::
   :header-rows: 1

   * - Task
     - Result
     - CPU time
   * - ``prove_8_128``
     - proved, unbounded (PDR)
     - 148 s
   * - ``prove_10_128``
     - proved, unbounded (PDR)
     - 84 s
   * - ``cover_10_128``
     - both cover points reached, at steps 9 and 17
     - 25 s

The CPU times are from one run of ``make formal`` on the shared development
machine under a load of about 50 on 8 cores, where SymbiYosys ran the three
tasks side by side and they took 50 s to 261 s of wall-clock time. The PDR
run time varies from run to run, and two earlier runs of the same proofs
took 46 s and 49 s. The whole target, with the sequencer proof (175 s), took
436 s of CPU time by the task logs and 15 minutes of wall-clock time in that
run.

The bound checkers state the same properties for simulation as concurrent
assertions. ``dsc_cd_framer_chk`` and ``dsc_cd_deframer_chk`` compare every
row and word with a shadow copy of the input, and each also follows one
tagged sample, drawn at random at every reset, which must leave once in
every block that holds it at its own lane (framer), or once at output sample
10·P·b + t − OVL/2 if it is kept and never if it is discarded (deframer).

Results
-------

The table gives the last run of each test, seed 1. The ``test_fft.py``,
``test_framer.py`` and ``test_top_cd.py`` rows are from the RTL before the
matched filter and were not run again with it.

.. list-table::
   :header-rows: 1

   * - Test
     - Size
     - Result
   * - ``test_fft.py``, forward
     - N = 256
     - 48 noise blocks, 10 edge blocks and 3 blocks after a reset exact;
       largest error against ``numpy.fft`` 3.07 LSB (bound 5.25)
   * - ``test_fft.py``, inverse
     - N = 256
     - the same block counts exact; largest error 0.90 LSB (bound 1.5)
   * - ``test_fft.py``, forward
     - N = 2048
     - 8 noise blocks, 10 edge blocks and 3 blocks after a reset exact;
       largest error 3.72 LSB (bound 6.75)
   * - ``test_fft.py``, inverse
     - N = 2048
     - the same block counts exact; largest error 0.99 LSB (bound 1.5)
   * - ``test_framer.py``
     - 16/256, 20/256
     - 307 words in, 302 words out exact, 246 and 245 rows on their words;
       65 words after a reset, 60 out exact
   * - ``test_framer.py``
     - 160/2048
     - 127 words in, 122 out exact, 101 rows; 65 words after a reset, 60
       out exact
   * - ``test_coef.py``
     - N = 256
     - with the matched filter, answers on the fourth tick after the
       request: 363 coefficient rows over 8 sets exact, seeds 1 and 2;
       largest error 0.76 of the formula bound
   * - ``test_coef.py``
     - N = 2048
     - with the matched filter: 332 coefficient rows over 7 sets exact;
       largest error 0.79 of the formula bound
   * - ``test_coef.py``, model tests
     - N = 256 and 2048
     - T, the band limits, the entry and edge-lane counts and the table of
       ``rtl/include/dsc_cd_rrc_table.vh`` equal to the formula; every bin
       of the 36 coefficient cases within the bound
   * - ``test_top_cd.py``
     - 16/256
     - Seed 1. Commits with random gaps and without gaps: 400 words, 390 FE
       and 333 CD words exact over commits at blocks 2, 11, 20 and 29, three reads of
       the front-end status exact. Hardware reset: 128 and 188 words on its
       two sides, every FE and CD word seen exact. Soft reset: 127 and 187
       words, likewise, with the commit after the release at block 1.
   * - ``test_top_cd.py``
     - 160/2048
     - Seed 1, on e9497ed. Commits with random gaps: 570 words, 560 FE and
       496 CD words exact over commits at blocks 2, 17, 32 and 47,
       CD_VALUE within ±25,000 ps/nm, the front-end status reads exact.
       Hardware reset: 125 and 189 words on its two sides, every FE and CD
       word seen exact. Soft reset: 122 and 193 words, likewise.
