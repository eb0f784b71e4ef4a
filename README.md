# Deschutes-DSP

Deschutes-DSP is the receive DSP of a dual-polarization coherent receiver for
100G DP-QPSK and 200G DP-16QAM at 32 Gbaud. It takes four 8-bit ADC lanes
(XI, XQ, YI, YQ) at 64 GSa/s as words of P samples per lane on one 400 MHz
clock and delivers 5-bit max-log LLRs to an SD-FEC decoder. The RTL is
Verilog-2005, parameterized by P (samples per lane per word) and N (FFT
points), and built at the full size (P = 160, N = 2048) and the reduced size
(P = 16, N = 256).

```
s_adc ─► dsc_tick ─► dsc_frontend ─► dsc_cd (X, Y) ─► dsc_mimo ─► dsc_foe ─► dsc_cpr ─► dsc_demap ─► m_llr
            │            DC, skew,      framer, FFT,      ▲ taps      NCO      VV / BPS    max-log
            │            IQ, gain       H_CD, IFFT,       │                      │
            │                           deframer     dsc_adapt ◄──── total phase ┘
            │                              │ spectrum  CMA, DD-LMS, RDE
            │                              ▼
            │                          dsc_tone ─► dsc_timing ─► m_clk_step (held)
         dsc_ctrl: APB3, shadow, pending and committed sets, owned-field commits, interrupt

 built, not yet in dsc_top: dsc_cd_est (CD sweep), dsc_ctrl_seq (acquisition sequencer), dsc_monitor
```

## What works

DP-QPSK runs from the ADC port to the LLR port through the whole equalizer
and carrier path, and every LLR word of `dsc_top` at 16/256 matches the
bit-accurate closed-loop model. The 16QAM units (radius-directed adaptation,
two-stage blind phase search, 16QAM demapping) are in the chain and match
their models in unit tests. The acquisition front, the sequencer and the
monitor are built with their specifications and smoke benches, but have no
reference model yet, and the sequencer, monitor and CD estimator are not in
`dsc_top`.

| Feature | State |
| --- | --- |
| Tick root: registered ADC word, tick and datapath reset fanned out at equal depth | in `dsc_top`, tested |
| Register file: APB3, shadow, pending and committed sets, commits at block boundaries, owned-field commits for the sequencer, soft reset, interrupt, C header | in `dsc_top`, tested against the register model |
| Front end: DC removal, fractional skew FIR, Gram-Schmidt IQ correction, gain control, IQ statistics | in `dsc_top`, tested |
| CD compensation: framer, FFT, H_CD from the provisioned CD and δ, IFFT, deframer, spectrum port | in `dsc_top`, tested |
| MIMO equalizer (`dsc_mimo`): four complex 15-tap T/2 FIRs, 2:1 decimation | in `dsc_top`, unit test and top-level test against the model |
| Adaptation (`dsc_adapt`): CMA, DD-LMS (QPSK), RDE (16QAM), singularity re-seed, tap preload and snapshot | in `dsc_top`, unit test and top-level test against the model |
| Frequency recovery (`dsc_foe`): fourth-power estimator, NCO with preload | in `dsc_top`, unit test and top-level test against the model |
| Carrier recovery (`dsc_cpr`): Viterbi-Viterbi, two-stage blind phase search, unwrapping across positions and words, second-order slip track | in `dsc_top`, unit test against the model, QPSK top-level test |
| Demapper (`dsc_demap`): QPSK and 16QAM max-log Gray LLRs, differential decoding, mode tag | in `dsc_top`, unit test and QPSK top-level test against the model |
| Tone (`dsc_tone`): clock-tone matrices, coarse offset from the power centroid | in `dsc_top`, smoke bench only |
| Clock recovery (`dsc_timing`): determinant phase detector, second-order loop, step port, lock | in `dsc_top` with the loop held, smoke bench only |
| CD estimator (`dsc_cd_est`): coarse and fine sweep with the sequencer handshake | unit only, smoke bench only |
| Acquisition sequencer (`dsc_ctrl_seq`): states, timeouts, fallback, loss of lock | unit only, smoke bench and a progress proof |
| Monitor (`dsc_monitor`): SNR, EVM, LLR scale, DGD and PDL figures, counters | unit only, smoke bench only |

## Measured results

| Figure | Value | Make target |
| --- | --- | --- |
| FFT against numpy.fft, worst error per component (stated bound) | forward 3.07 LSB (5.25), inverse 0.90 LSB (1.5) at N = 256 | `make test` |
| FFT against numpy.fft at N = 2048 | forward 3.72 LSB (6.75), inverse 0.99 LSB (1.5) | `make test-slow` |
| CD output against the floating-point overlap-save filter, peak / rms | 1.25 / 0.38 LSB at 16/256 (bound 2.5 / 0.5) | `make test` |
| In-band error with provisioned +D on a +D fibre / with −D | −34.4 dB / +2.7 dB at 16/256, 5,300 ps/nm | `make test` |
| LLR words of `dsc_top` equal to the closed-loop model, QPSK under the reference channel, gaps, commits, resets, ±3 GHz, re-seed, slips (14 cases) | every word equal at 16/256 | `make test` (`test_top_llr.py`) |
| The same at 160/2048, QPSK under the reference channel (`test_top_llr_full`) | every word equal; 45 s of simulation after a 31-minute build | `make test-slow` |
| QPSK BER over AWGN through the carrier-path models, 636,800 bits per point | 8.57e−4 at 10 dB (theory 7.83e−4, float chain 8.64e−4) | `make test` (`test_ber_qpsk.py`) |
| QPSK BER over pure AWGN through the whole chain model at 16/256, 10 dB | 5.6e−3 against 7.8e−4 from theory (missed, see known issues) | `make test` (`test_ber_chain.py`) |
| DP-16QAM penalty against the floating-point chain at BER 1.2e−2, reference channel at 5,300 ps/nm (16/256, bit-accurate model) | 2.12 dB and 1.54 dB on two seeds (target 0.5 dB, missed) | `make targets-16qam` |
| Cycle slips at 1 dB above threshold, 16QAM, model | 2 in 110,128 symbols (target at most 1 per 10^7 over 10^7, not measured) | `make targets-16qam` |
| Width-study penalty of the front end and CD widths at the 16QAM threshold | 0.009 dB of a 0.10 dB share | `make width-study` |
| Width-study penalty of the carrier recovery / demapper / MIMO taps against the float chain | 0.17 dB (16QAM), 0.00 dB, about 0.00 dB with fixed taps | `make width-study` |
| Sequencer leaves every state within its timeout (unbounded proof at small parameters) | proved | `make formal` |
| Worst slack at the slow corner, 2.5 ns, 14 of 36 unit slices | −266 ps in `dsc_cd_coef`, positive elsewhere (table in `doc/synthesis.rst`) | `make synth` |
| Area of the 14 synthesized units, scaled to full size | 3.04 mm², of which the MIMO filters 1.58 mm² | `make synth` |

The acquisition targets (carrier lock within 40,000 cycles with CD
provisioned and within 200,000 cycles with the sweep) are not measured,
because the sequencer is not in `dsc_top`.

## Running the checks

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
the OpenROAD flow scripts with the ASAP7 platform (for `make synth`) and
Python 3.11 with the packages in `dv/requirements.txt`.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `dsc_top` at both sizes, and on each unit that is not in `dsc_top` yet |
| `make elab` | Yosys reads the whole design at the reduced size and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | every cocotb and model test not marked slow, in parallel |
| `make test-slow` | the full-size tests |
| `make formal` | the sequencer's progress proof in SymbiYosys; an undecided proof fails |
| `make mutants` | every mutant of `dv/mutants/table.tsv` against its test |
| `make width-study` | the width sweeps of `doc/width_study.rst` |
| `make targets-16qam` | the 16QAM penalty and slip count on the bit-accurate and floating-point models; fails while a target is missed |
| `make synth` | synthesis and slow-corner timing of every unit of `syn/units.tsv`; fails on a missing report or a negative slack |
| `.ci/run` | installs the Python packages, then `make lint elab test formal mutants` |

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | ports, word time, APB3, registers, commits, resets, LLR format |
| `doc/architecture.rst` | units, buses, epochs, latencies, adaptation loop |
| `doc/frontend.rst`, `doc/fft.rst`, `doc/cd.rst` | arithmetic of the front end and CD compensation |
| `doc/mimo.rst`, `doc/adapt.rst`, `doc/foe.rst`, `doc/cpr.rst`, `doc/demap.rst` | arithmetic of the equalizer and carrier path |
| `doc/tone.rst`, `doc/timing.rst`, `doc/cd_est.rst` | tone, clock recovery and CD sweep |
| `doc/sequencer.rst`, `doc/monitor.rst` | acquisition sequencer and monitor |
| `doc/verification.rst` | test plan and its parts |
| `doc/width_study.rst` | width study of the front end, CD compensation and carrier path |
| `doc/synthesis.rst` | synthesis method, results and area |
| `doc/design_review.rst` | review findings and their tests |
| `sw/include/dsc_regs.h` | register header for software |

## Known issues

Each line is a missed target, a feature not built yet or a weakness found, with
its reason.

- The sequencer, monitor and CD estimator are not instantiated in `dsc_top`,
  so the `SEQ_*` and `MON_*` status words read 0, the clock loop is held and
  the step port stays idle, the LLRs are not zeroed before carrier lock, and
  the acquisition targets are not measured.
- The tone unit, clock recovery, CD estimator, sequencer and monitor have no
  reference model yet. Their smoke benches check properties stated in their
  documents and hand-computed values only, and the top-level offset-estimate
  test (`test_acq_smoke.py`) checks δ against the channel's offset within a
  bound, not against a model.
- The DP-16QAM penalty is missed: 1.5 to 2.1 dB against the floating-point
  chain at 16/256 on two seeds, where the target is 0.5 dB. The bit-accurate
  blind phase search slips often below 17 dB, and where it does not slip the
  BER is still 2 to 3.5 times the float chain's. The full size has not been
  run. With `FOE_CTRL.TRACK` set in 16QAM the bit-accurate chain slips 65 to
  120 times per 48,000 symbols.
- The 16QAM slip target is not measured: 110,128 symbols were counted, not
  10^7. In QPSK over pure AWGN, Viterbi-Viterbi over 28 symbols slips about
  8·10^−7 per symbol at 1 dB above the threshold, above the limit.
- QPSK BER over pure AWGN through the whole chain model at 16/256 lies about
  1.8 dB from theory (`test_ber_chain.py`, expected failure), and the loss
  arises before the carrier recovery. Through the carrier-path models alone
  the BER lies 10 to 20 % above theory because of the Viterbi-Viterbi
  window's phase noise (`test_ber_qpsk.py`, expected failure at 9 dB).
- No top-level 16QAM run is compared with the model yet, and the mode-tag
  check across a QPSK to 16QAM commit covers only the format commit in
  `cma_to_dd_burst_gaps`. RDE convergence is not tested at the top level.
- The BER at the RTL LLR port (`test_top_qpsk_ber_matches_theory`, slow) has
  not run to the end.
- A quarter-turn phase excursion faster than the 28-symbol window can follow
  leaves the 16QAM output rotated without a jump in the unwrapped phase, so
  that slip is not counted (found with a model).
- In the width study the carrier recovery costs 0.17 dB in 16QAM against the
  floating-point search, above the 0.15 dB share it was given
  (`test_widths.py`, expected failure). The adaptation widths, the number of
  gradient positions and the NCO phase width have no figures yet, and the
  MIMO tap width is measured with fixed taps only. The trims found for the
  front end and CD are not taken.
- `make synth` has completed 14 of the 36 unit slices of `syn/units.tsv`, so
  it fails. `dsc_cd_coef` misses 400 MHz by 266 ps at the slow corner (epoch
  select, 4x16 multiply and row-term sum in one stage). Broadcast fan-out is
  timed per slice only. `make pnr` is not written, and no gate-level run has
  been made.
- `dsc_tick` registers the whole ADC word three times (about 15,000
  flip-flops), where only the tick and reset need the fan-out stages.
  `dsc_adapt` keeps its input windows for `PH_DELAY` + 12 words, about 118,000
  flip-flops at full size.
- `.ci/run` restricted to two cores took 68 minutes up to the start of the
  mutants on a loaded machine, above the 60-minute aim, and no two-core run
  has finished. On eight cores a clean run took 31.5 minutes (lint and elab
  168 s, `make test` 498 s, `make formal` 118 s, `make mutants` 1,104 s). The
  cost is mostly the Verilator builds of `dsc_top`, one per top-level mutant.
- Coverage is not measured, and the framer's no-loss proof is not built.
- Four mutants survive as equivalent: M19 (proved with Yosys `equiv_*`) and
  M26 (proved with eqy), and M06 and M28, which are waived by argument
  because their eqy runs did not finish or left a partition unproven.
- Mutant kinds: M22 is labelled control and M23 datapath in draw order, where
  their lines are datapath and control.
- The tone unit's reset offset window at full size is 128 blocks (1,280
  cycles), above the 1,000 cycles that the acquisition budget gives the coarse
  offset, and the estimate is pulled toward zero by S/(S + N) (about 0.91 of
  the true offset at 13 dB). Its loop gains, lock threshold and cost shifts
  are chosen analytically, not measured against the channel.
- `cd_est.rst` keeps the sweep result as the provisioned CD, while
  `sequencer.rst` sweeps again at a later acquisition unless `CD_PROV` is set;
  one of the two must change.
- Tests run on one or two fixed seeds.
- The transforms repeat code between the forward and inverse variants, and
  several unit benches and checkers repeat harness code.
