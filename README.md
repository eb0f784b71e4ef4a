# Deschutes-DSP

Deschutes-DSP is the receive DSP of a dual-polarization coherent receiver for
100G DP-QPSK and 200G DP-16QAM at 32 Gbaud. It takes four 8-bit ADC lanes
(XI, XQ, YI, YQ) at 64 GSa/s as words of P samples per lane on one 400 MHz
clock and is to deliver 5-bit max-log LLRs to an SD-FEC decoder. The RTL is
Verilog-2005, parameterized by P (samples per lane per word) and N (FFT
points), and built at the full size (P = 160, N = 2048) and the reduced size
(P = 16, N = 256).

```
s_adc ─► dsc_tick ─► dsc_frontend ─► dsc_cd (X, Y) ─► [dsc_mimo ─► dsc_foe ─► dsc_cpr ─► dsc_demap] ─► m_llr
            │            DC, skew,      framer, FFT,        ▲ taps
            │            IQ, gain,      H_CD, IFFT,      [dsc_adapt]
            │            statistics     deframer
         dsc_ctrl: APB3, shadow, pending and committed sets, commit tracker, interrupt
```

Units in brackets are not part of the build yet.

## What works

The path from the ADC port through the front end and the CD compensation is
built and checked at both sizes. The equalizer, frequency and carrier
recovery and demapper exist as separate units with their own documents and
are not yet part of `dsc_top`, so the LLR port and the clock-step port stay
idle (`m_llr_valid` and `m_clk_step_valid` are never asserted).

| Feature | State |
| --- | --- |
| Tick root: registered ADC word, tick and datapath reset fanned out at equal depth | in `dsc_top`, tested |
| Register file: APB3, shadow, pending and committed sets, commits at block boundaries, soft reset, interrupt, C header | in `dsc_top`, tested |
| Front end: DC removal, fractional skew FIR, Gram-Schmidt IQ correction, gain control, IQ statistics | in `dsc_top`, tested |
| CD compensation: framer, FFT, H_CD from the provisioned CD and δ, IFFT, deframer | in `dsc_top`, tested |
| MIMO equalizer (`dsc_mimo`) | unit only, unit test against the model |
| Adaptation (`dsc_adapt`): CMA, DD-LMS, singularity re-seed, tap preload and snapshot | unit only, lint only |
| Frequency recovery (`dsc_foe`): fourth-power estimator, NCO with preload | unit only, unit test against the model |
| Carrier recovery (`dsc_cpr`): Viterbi-Viterbi, unwrapping across positions and words, slip count | unit only, lint only |
| Demapper (`dsc_demap`): max-log Gray LLRs, differential decoding, one-cycle LLR valid | unit only, unit test against the model |
| Tone, CD estimator, clock recovery, monitor, acquisition sequencer | not built |

Every FE and CD word of `dsc_top` matches the bit-accurate model exactly
under random valid gaps, commits at every word position of a hop, and each
reset in mid-traffic, from random initial state with the bound checkers on.

## Measured results

| Figure | Value | Make target |
| --- | --- | --- |
| FFT against numpy.fft, worst error per component (stated bound) | forward 3.07 LSB (5.25), inverse 0.90 LSB (1.5) at N = 256 | `make test` |
| FFT against numpy.fft at N = 2048 | forward 3.72 LSB (6.75), inverse 0.99 LSB (1.5) | `make test-slow` |
| CD output against the floating-point overlap-save filter, peak / rms | 1.25 / 0.38 LSB at 16/256 (bound 2.5 / 0.5) | `make test` |
| the same at 160/2048, 25,000 ps/nm | 1.55 / 0.38 LSB | `make test-slow` |
| In-band error with provisioned +D on a +D fibre / with −D | −34.4 dB / +2.7 dB at 16/256, 5,300 ps/nm | `make test` |
| the same at 160/2048, 25,000 ps/nm | −39.9 dB / +2.9 dB | `make test-slow` |
| Front-end error after IQ correction from the statistics registers (before) | −33.9 dB (−19.4 dB) at 16/256 | `make test` |
| Penalty of the front-end and CD widths at the 16QAM threshold | 0.009 dB of a 0.10 dB share | `make width-study` |

The requirements' targets for the whole chain (DP-16QAM within 0.5 dB of the
floating-point chain at a BER of 1.2e-2, acquisition within 40,000 and
200,000 cycles, at most one slip per 10^7 symbols) are not measured yet,
because the chain is not complete. No synthesis or layout has been run, so
there is no timing figure for 400 MHz yet (`make synth` and `make pnr` do not
exist yet).

## Running the checks

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11
with the packages in `dv/requirements.txt`.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `dsc_top` at both sizes, and on each unit that is not in `dsc_top` yet |
| `make elab` | Yosys reads the whole design at the reduced size and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | every cocotb and model test not marked slow, in parallel |
| `make test-slow` | the full-size tests |
| `make mutants` | every mutant of `dv/mutants/table.tsv` against its test |
| `make width-study` | the width sweeps of `doc/width_study.rst` |
| `.ci/run` | installs the Python packages, then `make lint elab test mutants` |

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | ports, word time, APB3, registers, commits, resets |
| `doc/architecture.rst` | units, buses, epochs, latencies |
| `doc/frontend.rst`, `doc/fft.rst`, `doc/cd.rst` | arithmetic of the front end and CD compensation |
| `doc/mimo.rst`, `doc/adapt.rst`, `doc/foe.rst`, `doc/cpr.rst`, `doc/demap.rst` | arithmetic of the equalizer and carrier path |
| `doc/verification.rst` | test plan and its parts |
| `doc/width_study.rst` | width study of the front end and CD compensation |
| `doc/design_review.rst` | review findings and their tests |
| `sw/include/dsc_regs.h` | register header for software |

## Known issues

Each line is a missed target, a feature not built yet or a weakness found, with
its reason.

- The equalizer, frequency and carrier recovery and demapper are not wired
  into `dsc_top`, so the LLR port is idle and no LLR word is compared with the
  model at the top level yet. `dsc_adapt` and `dsc_cpr` have no test of their
  own yet.
- The register map already decodes the equalizer, frequency, carrier and
  demapper registers. Their writes are stored and committed, but no unit reads
  them, the tap read data reads 0 and their status words read 0.
- The phase returned by frequency and carrier recovery reaches the
  adaptation 34 words (35 at the reduced size) after its equalizer word,
  while `dsc_adapt` was written for a delay of 12 (`PH_DELAY`); the
  adaptation loop delay and `PH_DELAY` must be set to the longer figure when
  the units are wired together.
- With the default track shift, a residual frequency offset of about 16 MHz
  after the FOE makes the slip detector declare a false slip.
- Blind phase search, radius-directed updates for 16QAM, the tone unit, the
  CD estimator, clock recovery, the monitor and the acquisition sequencer are
  not built. The clock-step port is idle.
- No synthesis, timing or layout has been run (`make synth` and `make pnr`
  are not written), so pipelining for 400 MHz rests on the designers' stage
  budgets only. The stages named as tightest are the transforms' product sums
  (an add of about 30 bits with rounding and saturation), the coefficient
  generator's set select with a 4x16 multiply, the H_CD multiply's 27-bit
  rounding add with saturation and the adaptation's bank update.
- Coverage, formal proofs (framer, commit tracker) and a gate-level run from
  X are not built.
- The LSB bound of each transform against numpy.fft is a statistical bound
  (seven standard deviations of the rounding error); the guaranteed worst case
  is looser and is stated next to it in `doc/fft.rst`.
- At 16/256 up to three complete rows wait in the framer, where the plan had a
  two-row queue; the framer keeps a window of words that holds every waiting
  row.
- The width study finds several widths wider than needed (IQ coefficients,
  manual gain, H_CD coefficient and phase, forward output); the trims are not
  taken.
- One clean run of `.ci/run` on 8 cores took 19 minutes: lint and elab about
  4, `make test` 5.5 and `make mutants` 9. On 2 cores the Verilator builds of
  `dsc_top` take several times longer. Full-size runs are in `make test-slow`
  and take 10 to 20 minutes each.
- Tests run on one or two fixed seeds.
- Mutant M06 (deframer start counter) survives and is waived as equivalent;
  a partitioned eqy run did not finish, so the equivalence is argued, not
  proved.
- The transforms, their checkers and parts of the width-study model repeat
  code between the forward and inverse variants.
