Verification
============
The block is verified against one transaction-level reference model,
``dv/dsc_model``, a bit-accurate NumPy model that works on whole words and
knows nothing of cycles or gaps. The model, the floating-point chain and the
channel generator are written from the specification. Expected values come
from them, from ``numpy.fft`` or from a closed formula, never from the design.

Every simulation runs on Verilator through cocotb, from random initial state
(``--x-initial unique`` and ``+verilator+rand+reset+2``), with the bound
checkers of ``rtl/sva`` compiled in (``--assert``). ``dv/dsc_tb/runner.py``
builds each distinct configuration once and shares it among the tests that use
it. Tests run on fixed seeds.

The runner compiles the model's hot code with ``-O1`` where Verilator's
makefile uses ``-Os`` (``OPT_FAST``). On the ``dsc_top`` model at 16/256 one
of its largest files compiled in 21 s of CPU time at ``-O1`` against 81 s at
``-Os``, and the ``qpsk_reference_channel`` case of ``tb_top_llr`` took 8 s of
CPU time against 9 s. Where ``ccache`` is installed (``.ci/run`` installs
it) every build goes through one cache in ``build/ccache``, shared by the
mutant copies, so the Verilator runtime library and the model files that a
mutant leaves unchanged are compiled once. Two mutants of ``dsc_ctrl`` run
one after the other took 46 s and 16 s.

Test sets
---------

.. list-table::
   :header-rows: 1

   * - Document
     - Content
   * - ``verification_fe_cd.rst``
     - reference model of the front end and CD path, FFT and IFFT against
       numpy.fft, framer and deframer, coefficient generator, FE and CD words
       of ``dsc_top`` against the model
   * - ``verification_regs.rst``
     - APB3 master, register model, register, commit and reset tests
   * - ``verification_channel.rst``
     - channel generator, floating-point chain, CD sign, CD output against
       the floating-point filter, front-end correction from the statistics
       registers
   * - ``verification_eq.rst``
     - models and unit tests of the MIMO equalizer, the demapper and
       frequency recovery
   * - ``verification_cpr.rst``
     - reference model and unit tests of the carrier recovery, equalizer and
       carrier algorithms of the floating-point chain, bit error rate of the
       carrier path against theory and the floating-point chain
   * - ``verification_top.rst``
     - closed-loop model of the chain to the LLR words, every LLR word and
       mode tag of ``dsc_top`` against it under gaps, commits, each reset and
       the corner cases of the equalizer and carrier path
   * - ``verification_16qam.rst``
     - 16QAM LLR words and mode tags of ``dsc_top`` against the model under
       gaps, format commits and resets, and the phase-search unit cases
   * - ``verification_acq.rst``
     - models of the tone unit, clock recovery and CD estimator, the ADC
       clock model, clock lock and CD sweeps at the top level
   * - ``verification_seq.rst``
     - models of the sequencer and monitor, the closed-loop acquisition
       model, acquisition and loss of lock at the top level, ``make
       targets-acq``
   * - ``width_study.rst``
     - penalty of each width of the front end and CD compensation, and of
       every width and decimation of the equalizer, its adaptation, the
       frequency and carrier recovery and the demapper

``make formal`` runs two SymbiYosys proofs, each unbounded (PDR) and each
with a cover task: the progress of the acquisition sequencer
(``sequencer.rst``) and the framing of the CD compensation, which neither
loses nor duplicates a sample (``verification_fe_cd.rst``). An undecided or
failed task fails the target.

``make test`` runs every test not marked slow. ``make test-slow`` runs the
full-size tests, which take 10 to 20 minutes each because of the Verilator
build. Both print the 20 longest tests. The tests of ``dsc_top`` (every test
with "top" in its file or test name) share one build per size, so
``dv/tests/conftest.py`` runs the first of them before every other test and
the rest after all the unit tests. One worker then compiles ``dsc_top`` while
the others run the unit tests.

Mutants
-------

``make mutants`` runs one-line faults that are deliberate test bugs. Each row
of ``dv/mutants/table.tsv`` gives the unit, the file and line, the old and the
new text and the test that must fail on it. ``scripts/mutants.py draw`` picks
the lines of a unit with ``shuf`` from a seeded random source and the fault of
each line from a fixed list of operators. ``scripts/mutants.py run`` applies
each fault to a copy of ``rtl/`` under ``build/mutants`` and runs the named
test there. A mutant that fails its test is killed. A mutant whose test passes
has survived and needs a new test, or a waiver with its reason in
``dv/mutants/waivers.tsv``. A mutant whose Verilator build fails (the runner
raises ``BuildError``) is no kill and leaves the table, as does one whose
line is gone. A run that passes the 30-minute limit is no kill either.

A mutant whose test is in a ``test_top_*.py`` file (M09 to M11 and M44) needs a build
of ``dsc_top`` of its own. Under ``ccache`` that build takes most of its
objects from the build of ``make test``, which runs first in CI. Run that
way, M09 took 69 s in all, build included. ``scripts/mutants.py run
--scope unit`` or ``--scope top`` runs only one of the two kinds.

The 30 mutants of the block are allocated across the units in
``dv/mutants/allocation.tsv``, half in control logic. A unit's share is drawn
when its own tests first pass.

Planned checks
--------------

The following checks are not yet made at the top level.

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - ``m_clk_step_valid`` asserted for exactly one cycle per step across
       ADC gaps
     - top level, once clock recovery is wired in
   * - QPSK BER over AWGN against theory within its confidence interval
     - top level and model
