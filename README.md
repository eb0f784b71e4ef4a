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
            │            DC, skew,      framer, FFT,      ▲ taps      NCO      gain, VV,    max-log,
            │            IQ, gain       H_CD, IFFT,       │                    BPS          LLR gate
            │                           deframer     dsc_adapt ◄──── total phase ┘             ▲
            │                              │ spectrum  CMA, DD-LMS, RDE            dsc_monitor ┘ SNR scale
            │                              ▼                                       SNR, EVM, DGD, PDL
            │                          dsc_tone ─► dsc_timing ─► m_clk_step
            │                              │ C matrix, δ
            │                              ▼
            │                          dsc_cd_est (CD sweep)
         dsc_ctrl: APB3, shadow, pending and committed sets, owned-field commits, interrupt
         dsc_ctrl_seq: acquisition sequencer, loss of lock
```

## What works

Every unit is instantiated in `dsc_top`. DP-QPSK and DP-16QAM run from the
ADC port to the LLR port, and every LLR word and mode tag of `dsc_top` at
16/256 matches the bit-accurate closed-loop model under the reference
channel, gaps, format commits and resets. The acquisition sequencer runs the
chain from reset through coarse offset, CD (provisioned or swept), clock
lock, CMA, decision-directed mode and carrier lock to tracking, and owns the
switch to 16QAM grid decisions. The equalizer starts from the matched filter
at reset, so an acquisition needs from firmware only the format, the CD value
or the sweep, and the enable. The top-level acquisition tests compare every
clock step, sequencer and monitor status word and LLR word with the
closed-loop acquisition model. The LLRs are zero from the block that enables
the sequencer until carrier lock. The full-size figures come from the
bit-accurate models. At the full size the RTL of 1bb26f1 (the present RTL
but for the level selection of `dsc_ctrl`, with the levels written) matched
them word for word in the QPSK LLR case, both 16QAM cases, both
`test_top_seq_full` cases and the first 20,000 cycles of the two seed 1
runs of `scripts/targets_acq.py` with the CD provisioned (QPSK and 16QAM),
through carrier lock at 19,711 cycles. The blind-sweep runs of that script
matched over their first 20,000 cycles on 09631fe, before the slope limit
and the lost-track seed of the slip track. The CD, tone and clock-lock
cases matched on earlier trees still (see the known issues).

| Feature | State |
| --- | --- |
| Tick root: registered ADC word, tick and datapath reset fanned out at equal depth | in `dsc_top`, tested |
| Register file: APB3, shadow, pending and committed sets, commits at block boundaries, owned-field commits for the sequencer, adaptation and demapper levels that follow the committed format unless written, soft reset with wait states for datapath reads after it, identification and version, interrupt, C header | in `dsc_top`, tested against the register model |
| Front end: DC removal, fractional skew FIR (five least-squares taps), Gram-Schmidt IQ correction, gain control, IQ statistics | in `dsc_top`, tested |
| CD compensation: framer, FFT, H_CD from the CD in use and δ, IFFT, deframer, spectrum port | in `dsc_top`, tested |
| MIMO equalizer (`dsc_mimo`): four complex 15-tap T/2 FIRs with 10-bit taps, 2:1 decimation | in `dsc_top`, unit and top-level tests against the model |
| Adaptation (`dsc_adapt`): matched-filter start taps, CMA, DD-LMS (QPSK), RDE and grid decisions (16QAM), gradient from 6-bit windows, singularity re-seed, tap preload and snapshot | in `dsc_top`, unit and top-level tests against the model |
| Frequency recovery (`dsc_foe`): fourth-power estimator, smoothed tracking of estimates from tracked windows only, NCO with preload | in `dsc_top`, unit and top-level tests against the model |
| Carrier recovery (`dsc_cpr`): 16QAM gain, Viterbi-Viterbi over 7, 15 or 29 groups, two-stage blind phase search, unwrapping across positions and words, slip track with the NCO frequency step fed forward | in `dsc_top`, unit and top-level tests against the model |
| Demapper (`dsc_demap`): QPSK and 16QAM max-log Gray LLRs, differential decoding, mode tag | in `dsc_top`, unit and top-level tests against the model |
| Tone (`dsc_tone`): clock-tone matrices, coarse offset from the power centroid | in `dsc_top`, unit and top-level tests against the model |
| Clock recovery (`dsc_timing`): tone-matrix phase detector, second-order loop, step port, lock, hold | in `dsc_top`, closed-loop tests through the ADC clock model |
| CD estimator (`dsc_cd_est`): coarse and fine sweep through the CD datapath, parabola refinement of the result | in `dsc_top`, unit and top-level sweep tests against the model |
| Acquisition sequencer (`dsc_ctrl_seq`): states, timeouts, fallback, owned fields including the 16QAM grid decisions, loss of lock | in `dsc_top`, unit and top-level tests against the model, progress proof |
| Monitor (`dsc_monitor`): SNR, EVM, LLR scale, residual offset, DGD and PDL, counters, tap snapshot | in `dsc_top`, unit and top-level tests against the model |

## Measured results

Unless a row says otherwise, a figure was measured at the reduced size
(16/256). The statistical figures come from the bit-accurate models, which
the RTL matches word for word at 16/256 in `make test`.

| Figure | Value | Make target |
| --- | --- | --- |
| FFT against numpy.fft, worst error per component (stated bound) | forward 3.07 LSB (5.25), inverse 0.90 LSB (1.5) at N = 256 | `make test` |
| FFT against numpy.fft at N = 2048 | forward 3.72 LSB (6.75), inverse 0.99 LSB (1.5) | `make test-slow` |
| CD output against the floating-point overlap-save filter, peak / rms | 1.25 / 0.38 LSB (bound 2.5 / 0.5) | `make test` |
| LLR words of `dsc_top` equal to the model, QPSK: reference channel, gaps, commits, resets, ±3 GHz, re-seed, slips (7 cases on seed 1 and `slip_differential` on seed 3; seeds 2 to 5 in `make test-slow`) | every word equal | `make test` (`test_top_llr.py`) |
| LLR words and mode tags equal to the model, 16QAM (radius error and grid decisions), QPSK to 16QAM round trips, gaps, resets (6 cases on seed 1; seeds 2 to 5 in `make test-slow`) | every word equal | `make test` (`test_top_16qam.py`) |
| Clock steps, sequencer and monitor status and LLR words equal to the acquisition model: acquisition from reset values in QPSK and 16QAM with firmware writing only format, CD and enable, QPSK and 16QAM at 150 MHz, QPSK at +3 GHz, loss of lock by signal drop, polarization and phase jumps with the interrupt, timeouts with retry and fallback to the sweep, soft reset in `CLOCK` and `TRACK` and the first read after it, an early `QAM_DD` commit with the sequencer off and on, firmware commit during acquisition | every word equal | `make test` (`test_top_seq.py`); seed 2 and the sweep cases in `make test-slow` |
| Line and branch coverage of `rtl/`, merged over `make test`, and the test plan's cover points | 99.7 % of lines (4,175 of 4,189), 99.6 % of branches (1,468 of 1,474), every cover point hit, including those of the slope limit and the lost-track seed (exclusions in `doc/verification.rst`); measured on 1b2fc85, before seed 3 of the unit benches moved to `make test-slow` and before the cover point of the format levels was added | `make coverage` after `make test` |
| Overlap-save framing neither loses nor duplicates a sample: framer and deframer with input gaps and epoch changes, at P/N = 8/128 and 10/128 | proved, unbounded (PDR) | `make formal` |
| Sequencer leaves every state within its timeout, with the owned `QAM_DD` (unbounded proof at small parameters) | proved | `make formal` |
| QPSK BER over AWGN through the carrier-path models, 636,800 bits per point, seeds 1 to 3 | 29-group reset window: theory inside the 99 % interval at every point (1.02 to 1.09 of theory at 9 and 11 dB); 15-group window: outside at 9 dB on seeds 1 and 2 and at 10 dB on seed 2 (expected failures) | `make test` (`test_ber_qpsk.py`) |
| QPSK BER over pure AWGN through the whole chain model, seeds 1 to 3 at 9, 10 and 11 dB, 504,736 bits per point, floating-point chain with the same 15 taps beside it | theory outside the interval at 8 of 9 points with the 29-group window, 1.18 to 1.44 times theory (float chain 1.06 to 1.31); the 15-tap cut is most of the loss (missed, see the known issues) | `make test` (one point), `make test-slow` (`test_ber_chain.py`) |
| Carrier-path QPSK BER per window, pooled over seeds 1 to 3 at 9 / 10 / 11 dB, and slips at 8.07 dB with 1 MHz residual offset | 7 groups 1.15 / 1.18 / 1.26 of theory, 6 slips in 10^7 symbols; 15 groups 1.08 / 1.08 / 1.14, 0 slips; 29 groups 1.04 / 1.01 / 1.03, 0 slips; the cost follows the variance of the Viterbi-Viterbi estimate (`doc/cpr.rst`) | `make vv-window`, `make targets-slips`, `test_ber_qpsk.py` |
| Cycle slips of the carrier path at 1 dB above threshold: 16QAM (14.79 dB, 200 kHz linewidth, 1 MHz residual offset) and QPSK (8.07 dB) | 16QAM 0 in 10,000,640 symbols; QPSK 0 in 10,000,640 symbols with the 29-group reset window (and with the 15-group window) (target at most 1 per 10^7) | `make targets-slips` |
| Cycle slips through the whole chain model at the full size under the reference channel, 1 dB above threshold, counted against the transmitted symbols | QPSK (8.07 dB, 29-group window) 0 in 10,004,480 symbols; 16QAM (15.08 dB) 2 in 10,004,480 symbols (missed) | `make targets-slips-chain` |
| DP-16QAM penalty against the floating-point chain at BER 1.2e−2, whole reference channel at the full size, both chains deciding on the 16QAM grid, matched-filter start; bit-accurate model | 0.26 dB (99 % range 0.08 to 0.45) on seed 1 with the 6-bit adaptation windows, 0.27 dB before them, 0.29 dB on seed 2 before the skew filter (target 0.5 dB) | `scripts/targets_16qam.py --size full --points 14 15 16` |
| The same at 16/256 (reference channel at 5,300 ps/nm), measured before the start taps and the skew filter | 0.05 dB (99 % range −0.11 to 0.21), seed 1 | `scripts/targets_16qam.py --points 13 14 15 16 17` |
| Carrier lock from reset at 16/256, acquisition model, reset values, firmware writing only format, CD (or sweep) and enable, seeds 1 / 2 / 3 | CD provisioned (target 40,000): QPSK 18,688 / 18,688 / 18,688, 16QAM 18,688 / 18,688 / 17,668; blind sweep (target 200,000): QPSK 59,648 / 59,648 / 60,678, 16QAM 61,698 / 59,648 / 59,648; measured on 09631fe, where firmware also wrote the 16QAM levels that now follow the format and give the units the same set; on the present tree only 16QAM provisioned seed 1 ran again (18,688) | `make targets-acq` |
| Carrier lock from reset at the full size, acquisition model, reset values, the same firmware (16QAM levels written, as on 09631fe), seeds 1 / 2 / 3 | CD provisioned (target 40,000): QPSK 19,711 / 19,711 / 19,711, 16QAM 19,711 / 19,711 / 21,761; blind sweep (target 200,000): QPSK 68,861 / 68,861 / not run, 16QAM 68,861 / not run / not run; measured before the slope limit of the slip track, with which QPSK seeds 1, 2 and 5 and 16QAM seed 1 (provisioned) gave 19,711 | `scripts/targets_acq.py --size full --seed S --case M:provisioned --stop 26600`, `--case M:sweep --stop 200000` |
| Blind CD sweep over ±25,000 ps/nm at the full size, model, from the entry into `SWEEP` to `CLOCK` | 49,470 cycles (budget 160,000); results −17 to +1 ps/nm from links at +25,000 (two seeds), −25,000, 0, +20,170 and −10,160 ps/nm (bound 125) | `scripts/sweep_time.py --size full` |
| The same at 16/256 | 41,140 to 41,250 cycles; errors +3, −26, −79, +58 ps/nm, and +146 ps/nm at −5,300 ps/nm with seed 2 (missed) | `scripts/sweep_time.py --size reduced` |
| Width study: front end and CD widths at the 16QAM threshold | 0.013 dB of a 0.10 dB share | `make width-study` |
| Width study: skew filter against an exact delay over all 64 codes | five 9-bit least-squares taps 0.0235 dB at the worst code (0.0242 dB at the full size) of the front end's 0.03 dB share; the earlier seven 12-bit taps 0.0275 dB | `scripts/width_study.py --table skew --size reduced` |
| Width study: 10-bit MIMO taps in the closed loop | 0.05 dB in 16QAM, 0.00 dB in QPSK, of a 0.10 dB share | `make width-study` |
| Width study: carrier recovery against the floating-point search in 16QAM, full size | 0.12 dB of a 0.15 dB share (−0.02 dB when its output is decided by the nearest point) | `make width-study` |
| Worst slack at the slow corner, 2.5 ns, every unit row of `syn/units.tsv` (37), one `make synth` run on 09631fe, with `dsc_cpr_slip` and `dsc_foe_est` run again after their later changes | +169.1 ps in `dsc_adapt`, +218.7 ps in `dsc_fe_dc`, more in every other unit (`dsc_cpr_slip` +406.3 ps); no failing endpoint (table in `doc/synthesis.rst`) | `make synth`, `make synth-<unit>` |
| Area of every unit, scaled to full size | 5.56 mm², and 5.61 mm² with the window line of `dsc_adapt` estimated at 0.048 mm²; the transforms 1.58 mm², the MIMO filters 1.39 mm², the phase search 1.07 mm² | `make synth` (one run of every unit, `doc/synthesis.rst`) |
| Adaptation window flip-flops at the full size | 70,560 with 6-bit samples (117,600 with 10 bits), 60 % of `dsc_adapt`'s flip-flops | `yosys -c syn/flops.tcl` with `DSC_UNIT=dsc_adapt DSC_PARAMS="P=160 PH_DELAY=37"` |
| Layout at 16/256 of the runs that finished (19 of the 39 rows of `syn/pnr_units.tsv` on their present RTL, from five batches; table per batch with its tree in `doc/layout.rst`) | every net routed, 0 DRC, 0 antenna, setup and hold met at WC and BC; least setup slack 295.5 ps (`dsc_cpr_slip`, WC), least register hold slack 8.1 ps (`dsc_ctrl_seq`, BC) | `make pnr` |
| Gate-level reset from unknown state in Icarus, per unit | `dsc_ctrl`, `dsc_timing` and `dsc_demap` (134,746 cells) leave reset with every output known; `dsc_top` not run (its synthesis exceeds 12 GB) | `make gate-synth gate-reset GATE_TOP=<unit>` |
| `.ci/run` on a clean clone, empty HOME (target under 60 minutes on two cores; missed) | The CI run of 1bb26f1, the tree before the present cuts, took 4,226 s (70 minutes) in all. On 09631fe pinned to two cores of a shared machine under a load of 20 to 27: lint and elab 262 s, `make test` 5,885 s, `make coverage` 12 s, `make formal` 280 s, `make mutants` 3,204 s and failed on the wall-clock limit of M47. On the present tree pinned to two cores while the other six ran layout and full-size simulations (load about 10): lint and elab 299 s (503 s of CPU time); `make test` was stopped after 30 minutes, with 185 tests done and 16 of the 129 objects of the `dsc_top` coverage build compiled, so no two-core figure of the present tree exists | `.ci/run` |

## Running the checks

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
ccache, the OpenROAD flow scripts with the ASAP7 platform (for `make synth` and
`make pnr`), Icarus Verilog (for the gate-level reset check)
and Python 3.11 with the packages in `dv/requirements.txt`.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `dsc_top` at both sizes |
| `make elab` | Yosys reads the whole design at the reduced size and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | every cocotb and model test not marked slow, in parallel, with coverage data from every simulation; seeds 1 and 2 for the unit benches, seed 1 for most top-level cases (`doc/verification.rst` lists the seeds) |
| `make coverage` | merges the coverage data of the last `make test`, prints the per-file table and the cover points, and fails below 90 % of lines or branches, on a missing or unparsed data file or on a cover point not hit |
| `make test-slow` | the full-size tests, the long acquisition and sweep cases, seeds 2 to 5 of the top-level LLR, 16QAM, CD and smoke cases and seeds 3 to 6 of the unit benches |
| `make formal` | the sequencer's progress proof and the framing proof in SymbiYosys, side by side; an undecided proof fails |
| `make mutants` | every mutant of `dv/mutants/table.tsv` against its test |
| `make width-study` | the width sweeps of `doc/width_study.rst` |
| `make targets-16qam` | the 16QAM penalty on the bit-accurate and floating-point chains; fails while the target is missed |
| `make targets-slips` | the 16QAM and QPSK slip counts over 10^7 symbols of the carrier path; fails over the limit |
| `make targets-slips-chain` | the slip counts over 10^7 symbols through the whole chain model at the full size; fails over the limit |
| `make vv-window` | QPSK BER per carrier window length on the carrier path and the chain model |
| `make targets-acq` | cycles from reset to carrier lock on the acquisition model, QPSK and 16QAM, CD provisioned and swept; fails while a target is missed |
| `make chain-loss` | the stage-by-stage SNR of the QPSK chain from the center-spike and matched-filter starts |
| `make synth` | synthesis and slow-corner timing of every unit of `syn/units.tsv`; fails on a missing report or a negative slack |
| `make pnr` | layout of every unit of `syn/pnr_units.tsv` at 16/256 (`UNITS="..."` for a subset), signoff timing at both corners; fails on a missing report, a negative slack, a DRC violation or an unrouted net |
| `make gate-synth`, `make gate-reset`, `make gate-llr` | synthesis of `dsc_top` or of the unit in `GATE_TOP`, the reset check from unknown state in Icarus, and the QPSK LLR case on the netlist |
| `.ci/run` | installs the Python packages and ccache, then `make lint elab test coverage formal mutants` |

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | ports, word time, APB3, registers, commits, resets, LLR format |
| `doc/architecture.rst` | units, buses, epochs, latencies, adaptation loop, acquisition delays |
| `doc/frontend.rst`, `doc/fft.rst`, `doc/cd.rst` | arithmetic of the front end and CD compensation |
| `doc/mimo.rst`, `doc/adapt.rst`, `doc/foe.rst`, `doc/cpr.rst`, `doc/demap.rst` | arithmetic of the equalizer and carrier path |
| `doc/tone.rst`, `doc/timing.rst`, `doc/cd_est.rst` | tone, clock recovery and CD sweep |
| `doc/sequencer.rst`, `doc/monitor.rst` | acquisition sequencer and monitor |
| `doc/verification.rst` | test plan and its parts |
| `doc/width_study.rst` | width study of every unit of the chain |
| `doc/synthesis.rst` | synthesis method, results and area |
| `doc/layout.rst` | layout of the units at 16/256 and the gate-level runs |
| `doc/design_review.rst` | review findings and their tests |
| `sw/include/dsc_regs.h` | register header for software |

## Known issues

Each line is a missed target, a feature not built yet or a weakness found,
with its reason.

Targets and checks missed:

- QPSK BER over pure AWGN through the chain model lies 1.18 to 1.44 times
  above theory at 8 of 9 points (seeds 1 to 3, 9 to 11 dB, 504,736 bits
  each, measured with the 29-group window; `test_ber_chain.py` expected
  failures). The cut of the matched filter to the 15 equalizer taps is most
  of it (a least-squares 15-tap filter alone is 1.01 to 1.25 times theory)
  and the fixed-point loop adds about 6 %. Neither the DD step nor frequency
  tracking changes it measurably.
- 16QAM through the whole chain model at the full size slips 2 times in
  10,004,480 symbols at 15.08 dB (`make targets-slips-chain`, measured
  again with the present reset values), over the limit of one per 10^7.
  Both are noise events of the nine-group (36-symbol) phase search at the
  14.7 dB SNR of the equalizer output, and the floating-point search over
  36 symbols slips at the same words. A 13-group window removed both slips
  and lowered the BER of both records in the model
  (`doc/verification_top.rst`, Cause of the 16QAM slips), but the RTL keeps
  nine groups.
- At 16/256 the sweep of a −5,300 ps/nm link ends 146 ps/nm from it with seed
  2 (58 with seed 3), outside the 125 ps/nm of `doc/cd_est.rst`: the
  energies at that size are noisy and the cost is skewed towards zero near
  the size's CD reach. At the full size two QPSK sweeps of the acquisition
  runs ended one fine step (250 ps/nm) from the link.
- The coarse offset is not shown to be within one bin of the true offset in
  every window. Over the 64-block reset window at the full size the model's
  estimate scatters by 1.5 to 1.6 bins rms at 14 dB, with its mean within
  one bin. The top-level tone benches check each estimate against the
  floating-point centroid of its own blocks (one bin) and the true offset
  (three bins). In the full-size RTL runs the estimates were within one bin
  of the true offset at −3, 0 and +3 GHz, but 1.2 to 1.5 bins from the
  centroid at ±3 GHz (`test_top_tone_full`, expected failures, run again on
  the present RTL but for the feed-forward, the tracked-window rule and the
  6-bit windows).
- The width-study trims of the adaptation (error 8 bits, gradient sum
  18 bits, bank 20 bits), the phase bus (8 bits), the phase-search distance
  clamp (127) and the front end (10-bit samples after the skew filter) are
  measured but not taken. The adaptation trims were measured with the radius
  error, and the grid error of `QAM_DD` needs more than 8 bits (±726).
- At the reset `DEMAP_SCALE` (0x040) a metric from −8 to 7 gives a zero LLR.
  In the width study's 16QAM carrier path this costs 0.13 dB against
  nearest-point decisions, above the demapper's 0.05 dB share. In `TRACK`
  the sequencer's scale follows the monitor instead.
- The floating-point 16QAM reference decides on the grid with the carrier
  phase of a first pass over the whole record, an ideal phase about 0.2 dB
  stronger than the earlier radius-error reference. The full-size penalty
  rests on two seeds and three points (14 to 16 dB), and the seed 2 interval
  has no upper end within them.

Weaknesses found:

- With `CPR_CTRL.TRACK_SHIFT` 2, which `doc/cpr.rst` allows, the slip track
  model counts some quarter-turn slips spread over one to six words twice
  when the groups carry noise of 4 to 12 (in 1/4096 turn). The unit tests of
  the slip track use 3 and 4, and the reset value is 3.
- At a residual offset above about 26 MHz at the full size the spread of the
  groups in a word alone passes the 256 return band of the slip detector,
  so after a slip the outside flag never clears and later slips are not
  counted. The track is then seeded again every 128 words.
- With `VV_WINDOW` 0 (7 groups) the QPSK carrier path slips about 8 times
  in 10^7 symbols at 1 dB above threshold, over the limit
  (`test_floatchain_eq.py`, expected failure). With 15 groups the
  carrier-path BER is 1.08 to 1.12 times theory at 9 dB (seeds 1 and 2)
  and 10 dB (seed 2), outside the 99 % interval (`test_ber_qpsk.py`, three
  expected failures). The reset window is 29 groups.
- The clock-loop gains of the full size run off after about 2,400 words at
  16/256, so the reset gains depend on the size
  (`test_timing_loop.py::test_full_size_gains_hold_lock_reduced`, expected
  failure).

Runs not made:

- On the tree where the levels follow the format, `make lint` and
  `make elab` passed, and `test_regs.py`, `test_top_seq.py`,
  `test_top_16qam.py`, `test_seq.py`, `test_seq_model.py` and `test_cpr.py`
  (the tests of `make test` in those files) gave 49 passed and the 2
  listed expected failures, with `test_top_seq_reset_values` acquiring
  from reset in both formats with firmware writing only format, CD and
  enable. The model tests of `test_acq_model.py`, `test_eqchain_model.py`,
  `test_reseed_model.py`, `test_ber_16qam.py`, `test_cpr_model.py`,
  `test_widths.py`, `test_channel.py`, `test_floatchain_eq.py` and
  `test_eq_models.py` gave 207 passed and 2 expected failures, and the 19
  mutants whose test lost its third seed or whose line is in `dsc_ctrl.v`,
  with M47 on its new test, were killed but for the waived equivalents M26
  and M48. The rest of `make test`, `make coverage`, `make formal` and
  `make mutants` have not run whole on it.
- On 1bb26f1 the full-size RTL ran `test_top_llr_full`,
  `test_top_16qam_full`, `test_top_seq_full` and the two CD-provisioned
  cases of `test_top_seq_targets_full`, all passing. Its two blind-sweep
  cases (first 20,000 cycles) last passed on 09631fe, before the slope
  limit and the lost-track seed of the slip track, and did not run on
  1bb26f1 for lack of memory on the machine. `test_top_tone_full` and `test_top_cd_full` last
  ran on e9497ed and the clock-lock cases on 19f0393, before the slip
  track's feed-forward, the tracked-window rule and the 6-bit adaptation
  windows. The full-size RTL sweep (`test_top_sweep_full`) has never run.
  Each of its two cases simulates about 62,000 cycles at the bench's word
  density of 0.8, an estimated 85 to 100 minutes per case at the rates of
  the 09631fe runs once the build exists. The RTL has not run past 20,000
  cycles of a targets run, so the end of the sweep and lock after it rest
  on the model. The full-size build of 1bb26f1 took 118 minutes on two jobs
  on the loaded machine.
- The full-size acquisition figures are model runs. The provisioned runs
  stop at word 26,600 (`--stop`), after `TRACK` or after a `CARRIER`
  timeout, from which no case can lock within 40,000 cycles. Lock after
  `TRACK` is not followed there. The full-size sweep cases of QPSK with
  seed 3 and of 16QAM with seeds 2 and 3 were not run, and no full-size
  case ran again since the levels follow the format. `make targets-acq`
  passed whole on 09631fe, before the levels followed the format
  (`doc/verification_seq.rst`).
- `make pnr` has a complete run of 19 of its 39 rows on their present RTL,
  all passing (`doc/layout.rst`). Batch 5 ran the four rows changed since
  batch 1 and `dsc_fe_gain`; five more rows were still in detailed routing
  and fifteen not started when it was ended, and `dsc_ctrl` has changed
  since its tree. Slices stand for the MIMO filter (4 of
  15 taps), the phase search (three sub-blocks without the window sums), the
  transforms (16-point slices), the front-end statistics, the coefficient
  lanes, the tone pairs and the FOE estimator (one fourth power and the
  CORDIC, without the word and window sums); broadcast fan-out and the
  logic of the parent units are not laid out.
- The synthesized `dsc_top` at 16/256 does not fit in 12 GB (Yosys's
  technology mapping), and Icarus takes about 14 KB per cell, so the
  gate-level reset check and the LLR case have not run on it. Per unit,
  `dsc_ctrl`, `dsc_timing` and `dsc_demap` leave reset with every output
  known in Icarus.
- `.ci/run` misses its budget of 60 minutes on two cores. The CI run of
  1bb26f1 took 70 minutes, and no two-core run of the present tree has
  finished (Measured results). The largest item is the `dsc_top` coverage
  build: 129 objects from 185 MB of C++, each compiled against an 11.7 MB
  precompiled header, which ccache does not reuse. Since that run, the test
  of M47 is a bench of `dsc_cpr_vv` alone at 64 symbols a word
  (`test_cpr_vv_128`, killed in 40 s instead of a time-out on the whole
  `dsc_cpr` at the full size), seed 3 of the unit benches moved to
  `make test-slow` (seeds 1 and 2 stay in `make test`, below the three
  seeds the test plan asks for where time allows), the two formal proofs
  run side by side, and the equivalent mutants M26 and M48 run one seed.
  Earlier, seeds 2 and 3 of the top-level LLR, 16QAM, CD and smoke cases
  moved to `make test-slow` for the same reason.
- The adaptation-window study (6 bits) ran on a study build of the model.
  `make width-study` now sweeps the window width but has not been run with
  it, and the slip count of the full-size penalty run was stopped.

Weaknesses:

- At the word of an NCO frequency step the feed-forward lowers the track by
  the whole step while the early groups of the word move by only part of
  it, so the group distances spread by up to (P/2 − 1.5)·ΔF/256 and reach
  the slip limit at a step of about 50 MHz at the full size. With the reset
  `FOE_CTRL` (`AVG` 9) the steps are a few megahertz.
- At 16/256 the 29-group window spans 14.5 words, so it bends the phase
  estimate before an NCO step, and a step of 2,000 (61 MHz) still counts a
  slip with the feed-forward (`test_cpr_model.py::test_nco_steps_raise_no_slip[16-2000]`,
  expected failure). At the full size the window spans 1.45 words.
- The 29-group Viterbi-Viterbi window tolerates a residual offset of about
  30 MHz at 1 dB above threshold (31 slips in 2·10^6 symbols at 40 MHz,
  1,161 at 50 MHz), because the fourth power turns by 4·f·T per symbol and
  the window sum vanishes at 69 MHz. `FOE_CTRL.SMOOTH` must stay set
  whenever `TRACK` is. With the 15-group window the slip detector
  under-counts above 40 MHz (real slips rise while the count falls), which
  was not examined further.
- `test_top_seq_loss_of_lock_jump[phase-1]`: a field jump of 3π/8 looks to
  the fourth-power estimate like a step of −π/8, so loss of lock rests on
  chance slips during the re-convergence (declared 3,544 words after the
  jump with the 15-group window, none within 18,000 words with the
  29-group window in the model; expected failure).
- The slip margin of the 16QAM phase search is thin: 5 slips per 10^7
  symbols at the 16QAM threshold itself, and 1 in 4·10^6 with a 20 MHz
  residual offset.
- `slip_differential` on seeds 3 to 5 counted one or two symbol errors more
  than 32 symbols from a carrier step at 20 dB with the 29-group window
  (every LLR word equal to the model); they stay in as non-strict expected
  failures, and seed 3 passed in the last run. `frequency_offset_edge` on
  seed 5 reads `FOE_ESTIMATE` 4,480 from the −3 GHz target where the case
  allows 4,000, and its LLR words are not compared.
- `back_to_back_slips` of the carrier recovery bench on seed 3 makes X and Y
  slip in the same word, so the bench sees one pair of slip events where it
  asks for two (expected failure; every output equal to the model).
- The corner case of a wrong-sign CD caught by the timeout and recovered by
  the fallback sweep runs in the sequencer bench only (the clock never locks
  on the provisioned CD); no top-level run takes it through a sweep to lock.
  `c_shadow_write_at_latch` is hit by one seed of the control bench only.
- Coverage misses twelve skew-table entries never programmed, the 16QAM gain
  clamp at zero, the `SEQ_TIMEOUT` floor and the saturation of
  `SEQ_LOCK_WORDS` and of the good-window count.
- The framing proof connects the framer directly to the deframer, so the
  deframer's input timing from the inverse transform is checked only in
  simulation (`dsc_cd_chk`, `test_top_cd`). The register model has no wait
  states; they are checked by `tb_regs`, `test_top_seq` and `dsc_ctrl_chk`.
- At the full size and 8.07 dB, `FE_GAIN` 0x2000 makes the equalizer re-seed
  after the DD commit. The adaptation step grows with the square of the
  input level, so `EQ_STEP` must follow `FE_GAIN`.
- The worst slack of `dsc_adapt` fell to +169 ps with the 6-bit windows: one
  shared pre-add drives 180 loads unbuffered before placement.
- The skew filter holds the front end's 0.03 dB share with a thin margin
  (0.0235 dB at the worst code). No penalty run enables it, because the
  reference channel has no lane skew; it is covered by the width study and
  `test_top_channel`.
- Counter saturation is tested at the unit level only (65,535 events per
  run at the top level).
- Broadcast fan-out is timed per slice only. `dsc_tick`'s hold slack of
  0 ps at 16/256 is on port-to-port wires and says nothing about its
  registers.
- The CI time relies on ccache: without it every top-level mutant is a whole
  `dsc_top` build. Full-size Verilator builds are made without inlining
  (`-fno-inline`), because with inlining the generated C++ of the folded
  transforms and MIMO filters tripled and did not compile in the time
  available; simulation is about half as fast.
- Equivalent mutants: M19 and M48 (Yosys `equiv_*`), M26, M32, M33 and M39
  (eqy) are proved; M06 and M28 are waived by argument. M22, M36, M40, M46,
  M08 and M24 left the table because their lines are gone or, for M40, its
  loop never ends; M45, M43, M42, M48, M44 and M56 replace them. M51 to M53
  were drawn from the soft-reset wait states, M49 and M50 from `dsc_adapt`,
  M54 from the slip track's feed-forward and M55 from the tracked-window
  rule; M54 and M55 are caught by assertions of the bound checkers.
  `dsc_cpr_gain` has no mutant. M22 was labelled control and M23 datapath in
  draw order, and M47 is labelled control where its line is datapath.
- Repeated code remains: the `duplicates` command lists about 300 pairs in
  `rtl/` and 110 in `dv/`, most of them alike in shape only (port lists,
  register blocks). Among the identical runs are the FFT stage instances, the
  framer and deframer checkers, the twin paths of `dsc_tone_centroid` and
  `dsc_cpr`, and a few benches.
