# Deschutes-DSP

Deschutes-DSP is the receive DSP of a dual-polarization coherent receiver for
100G DP-QPSK and 200G DP-16QAM at 32 GBd. It takes four 8-bit ADC lanes
(XI, XQ, YI, YQ) at 64 GSa/s as words of P samples per lane on one 400 MHz
clock and delivers 5-bit max-log LLRs to an SD-FEC decoder. The RTL is
Verilog-2005, parameterized by P (samples per lane per word) and N (FFT
points). It is built at the full size (P = 160, N = 2048), which `make synth`
times, and at the reduced size (P = 16, N = 256), which most tests simulate
and `make pnr` lays out unit by unit.

```
s_adc ─► dsc_tick ─► dsc_frontend ─► dsc_cd (X, Y) ─► dsc_mimo ─► dsc_foe ─► dsc_cpr ─► dsc_demap ─► m_llr
            │            DC, skew,     framer, FFT,       ▲ taps      NCO      gain, VV,    max-log,
            │            IQ, gain      H_CD and matched   │                    BPS          LLR gate
            │                          filter, IFFT,  dsc_adapt ◄──── total phase ┘             ▲
            │                          deframer       spike, CMA, DD-LMS,      dsc_monitor ──┘ SNR scale
            │                           │       │     RDE, leak                SNR, EVM, DGD, PDL
            │              forward rows ▼       ▼ filtered rows
            │                          dsc_tone ─► dsc_timing ─► m_clk_step
            │                              │ C matrix, δ
            │                              ▼
            │                          dsc_cd_est (CD sweep)
         dsc_ctrl: APB3, shadow, pending and committed sets, owned-field commits, interrupt
         dsc_ctrl_seq: acquisition sequencer, loss of lock
```

## Features

| Unit | Function |
| --- | --- |
| `dsc_tick` | registered ADC word, tick and datapath reset fanned out at equal depth |
| `dsc_ctrl` | APB3 register file, shadow, pending and committed sets, commits at block boundaries, owned fields, levels that follow the committed format, dp wait states after either reset, identification and version, interrupt; C header in `sw/include/dsc_regs.h` |
| `dsc_frontend` | DC removal, fractional skew FIR, Gram-Schmidt IQ correction, gain control, IQ statistics |
| `dsc_cd` | overlap-save framer, FFT, H_CD multiply, IFFT and deframer per polarization; the coefficients carry the dispersion and the root-raised-cosine receive filter, both centred on the coarse offset δ |
| `dsc_mimo` | four complex 15-tap T/2 FIRs with 10-bit taps, 2:1 decimation |
| `dsc_adapt` | centre-spike start, CMA, DD-LMS (QPSK), RDE and grid decisions (16QAM), tap leak, singularity re-seed, tap preload and snapshot |
| `dsc_foe` | fourth-power estimator, smoothed tracking, NCO with preload |
| `dsc_cpr` | 16QAM gain, Viterbi-Viterbi over 7, 15 or 29 groups, two-stage blind phase search over 13 groups, unwrapping across positions and words, slip track |
| `dsc_demap` | QPSK and 16QAM max-log Gray LLRs, differential decoding, mode tag, LLRs held at zero until carrier lock |
| `dsc_tone` | clock-tone matrices from the filtered spectrum, coarse offset from the power centroid of the forward spectrum above a noise floor |
| `dsc_timing` | tone-matrix phase detector, second-order loop, step port, lock, hold |
| `dsc_cd_est` | coarse and fine CD sweep through the CD datapath, parabola refinement |
| `dsc_ctrl_seq` | acquisition sequencer: coarse offset, CD set or sweep, clock lock, CMA, DD, carrier lock, tracking, timeouts, fallback, loss of lock |
| `dsc_monitor` | SNR, EVM, LLR scale, residual offset, DGD and PDL, slip and loss-of-lock counters, tap snapshot |

An acquisition from reset needs from firmware only the format, the CD value
(or the sweep) and the enable.

## Status

Every unit of the requirements is built and in `dsc_top`. DP-QPSK and
DP-16QAM run from the ADC port to the LLR port, and every LLR word and mode
tag of `dsc_top` at 16/256 equals the bit-accurate closed-loop model under the
reference channel, gaps, format commits and resets. This is not a release:
the known issues below list the targets that miss and the checks not yet run.

## Measured results

A figure was measured at the reduced size (16/256) unless its row says
otherwise. The statistical figures come from the bit-accurate models, which
the RTL matches word for word at 16/256 in `make test`. Method and run details
are in the verification, synthesis and layout documents.

| Figure | Value | Make target |
| --- | --- | --- |
| FFT against `numpy.fft`, worst error per component (bound) | forward 3.07 LSB (5.25), inverse 0.90 LSB (1.5) at N = 256; forward 3.72 (6.75), inverse 0.99 (1.75) at N = 2048 | `make test`, `make test-slow` |
| CD output of the model against the floating-point overlap-save filter with the matched filter, peak / rms (bound 2.5 / 0.5 LSB) | 1.36 / 0.40 LSB at 16/256, 1.46 / 0.40 LSB at 160/2048 | `make test` (`test_top_channel.py`) |
| LLR words and mode tags of `dsc_top` equal to the model: QPSK and 16QAM under the reference channel, gaps, commits, resets, ±3 GHz, re-seed, slips, format round trips | every word equal | `make test` |
| Clock steps, sequencer, monitor and LLR words equal to the acquisition model, from reset values with firmware writing only format, CD and enable | every word equal | `make test` (`test_top_seq.py`) |
| Line and branch coverage of `rtl/` over `make test`, and the test plan's cover points | 96.5 % of lines (4,084 of 4,230), 98.5 % of branches (1,482 of 1,504), every cover point hit; exclusions with their reasons in Verification, Coverage | `make coverage` |
| Overlap-save framing loses and duplicates no sample; the sequencer leaves every state within its timeout | proved, unbounded | `make formal` |
| Mutants (deliberate test bugs applied to copies of the RTL) | 51 rows run: 43 killed, the proved-equivalent and waived rows survive, none fails | `make mutants` |
| QPSK BER over pure AWGN through the whole chain model, 504,736 bits per point, ratio to theory at 9 / 10 / 11 dB, seeds 1 / 2 / 3 | inside theory's 99 % interval at 4 of 9 points (seeds 1 and 3 at 10 and 11 dB, 0.93 to 1.18 times theory), outside at the other five (expected failures) | `make test` (one point), `make test-slow` |
| Coarse offset from δ = 0 with the carrier at ±3 GHz, seeds 1 and 2, both sizes | within one bin in 8 of 8 cases (12, 12, −12, −12 bins at 16/256; 96, 95, −96, −97 at full size) | `make test`, `make test-slow` (`test_acq_model.py`) |
| Out-of-band tap norm after 2^17 adaptation words, at the reset leak shift and without the leak (bound 256) | passes: below the bound at the reset shift of 16, above it without the leak | `make test-slow` (`test_adapt_drift.py`), `make leak-study` |
| Carrier lock from reset, acquisition model, firmware writing only format, CD or sweep, and enable, seeds 1 / 2 / 3 | CD provisioned (target 40,000): QPSK 18,688 / 19,718 / 18,688, 16QAM 18,688 / 18,688 / 18,688; blind sweep (target 200,000): QPSK 59,648 / 60,678 / 59,648, 16QAM 62,718 / 59,648 / 59,648 cycles; every case past `TRACK` to lock | `make targets-acq` |
| Carrier lock from reset at the full size (targets 40,000 provisioned, 200,000 sweep) | CD provisioned: QPSK 21,761 / 21,761 / 21,761, 16QAM 21,761 / 20,731 / 21,761 cycles; blind sweep: QPSK 70,911 / 70,911 / 69,881 cycles, 16QAM not measured; seeds 1 / 2 / 3, each past `TRACK` to lock | `python3 scripts/targets_acq.py --size full --seed S --case M:provisioned` (or `M:sweep`) |
| DP-16QAM penalty against the floating-point chain at BER 1.2e−2, reference channel, full size (target 0.5 dB) | seed 1: 0.50 dB, just above the target (thresholds 14.38 and 13.87 dB; 99 % range from 0.29 dB, its upper end beyond the points); seed 2: 0.40 dB (0.22 to 0.58; 14.28 and 13.87 dB); points at 13.5 and 14.5 dB | `python3 scripts/targets_16qam.py --size full --seed S --points 13.5 14.5` |
| Cycle slips through the whole chain model, full size, 1 dB above threshold (target at most 1 per 10^7 symbols) | QPSK 0 and 16QAM 0 in 10,004,480 symbols each, and no `CPR_SLIP` event after word 6,000 | `make targets-slips-chain` |
| Cycle slips of the carrier path at 1 dB above threshold, full size | QPSK 0 and 16QAM 0 in 10,000,640 symbols, and no `CPR_SLIP` event | `make targets-slips` |
| Width budget of the front end and CD compensation at full size, with the trims taken (shares 0.03 and 0.07 dB) | front end 0.0112 dB, CD 0.0053 dB, together 0.0134 dB | `make width-study` |
| Worst slack at the slow corner, 2.5 ns, every row of `syn/units.tsv` | positive in every one of the 37 rows; least +218.7 ps in `dsc_fe_dc`, then +369.1 ps in `dsc_cpr_gain`; `dsc_ctrl` +1,020.6 ps and `dsc_adapt` +895.2 ps on the present RTL | `make synth`, `make synth-<unit>` |
| Area at full size | about 5.47 mm² over the rows (5.52 mm² with the estimated input window line of `dsc_adapt`) | `make synth` |
| Layout at 16/256 | 26 of 39 rows with a complete run on their present RTL, every net routed, 0 DRC, 0 antenna, setup and hold met at WC and BC; least setup slack 173.9 ps (`dsc_cpr_gain`, WC), least hold slack 6.1 ps (`dsc_ctrl`, BC, input to register) | `make pnr` |
| Gate level, reset from unknown state in Icarus, per unit | every unit of `dsc_top`, or its control cone, leaves reset with every checked control output known (21 rows), among them the transforms, coefficients, H multiply, tone, frequency and carrier recovery after their sideband registers were reset; `dsc_adapt` not checked | `make gate-units` |
| Gate level, QPSK LLR case with gaps, netlists in place of RTL | every LLR word equal with the netlists of `dsc_tick` and `dsc_ctrl` and the present RTL of every other unit; in earlier runs, on RTL of the other units that was not always the present one, also with the netlists of `dsc_ctrl_seq`, `dsc_cd_est`, `dsc_timing`, `dsc_cd_framer`, `dsc_cd_deframer`, `dsc_fe_window` and `dsc_fe_agc`, and of `dsc_foe` before its sideband resets | `make gate-llr` |
| `.ci/run` on two cores, clean clone, empty HOME | every step passed in 2,402 s (40 minutes; lint and elab 151 s, `make test` 1,700 s with 475 passed, 11 expected failures and 1 unexpected pass under a non-strict mark (`test_full_size_gains_hold_lock_reduced`), coverage 8 s, formal 99 s, mutants 442 s), 4,664 s of CPU time | `.ci/run` |

## Running the checks

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
ccache, the OpenROAD flow scripts with the ASAP7 platform (`make synth`,
`make pnr`), Icarus Verilog (gate level) and Python 3.11 with the packages of
`dv/requirements.txt`. `.ci/run` installs the Python packages and ccache and
runs `make lint elab test coverage formal mutants`.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `dsc_top` at both sizes |
| `make elab` | Yosys reads the whole design at 16/256 and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | every cocotb and model test not marked slow, in parallel, with coverage data |
| `make coverage` | merges the coverage data of the last `make test`; fails below 90 % of lines or branches or on a cover point not hit |
| `make test-slow` | the full-size tests, long acquisition and sweep cases, further seeds |
| `make formal` | the sequencer's progress proof and the framing proof; an undecided proof fails |
| `make mutants` | every mutant of `dv/mutants/table.tsv` (deliberate test bugs, each applied to a copy of the RTL) against its test |
| `make targets-16qam`, `make targets-slips`, `make targets-slips-chain`, `make targets-acq` | the penalty, slip and acquisition targets on the models; each fails while its target is missed |
| `make sweep-error` | the blind CD sweep on the acquisition model at 16/256, eleven links across its reach and eight seeds; fails while a result lies beyond 125 ps/nm of its link |
| `make vv-window`, `make chain-loss`, `make leak-study`, `make width-study` | carrier-window BER, stage-by-stage SNR of the QPSK chain, tap drift per leak shift, width sweeps |
| `make synth`, `make synth-<unit>` | full-size synthesis and slow-corner timing per unit of `syn/units.tsv` |
| `make pnr`, `UNITS="..."` | layout of each row of `syn/pnr_units.tsv` at 16/256, signoff at both corners |
| `make gate-synth`, `make gate-reset`, `make gate-llr` | per-unit netlist, reset from unknown state in Icarus, QPSK LLR case with the netlist in place |

## Documents

| Document | Content |
| --- | --- |
| Interface (`doc/interface.rst`) | ports, word time, APB3, commits and epochs, owned fields, resets, the register map |
| Architecture | units, tick tree, buses, latencies, adaptation loop, acquisition connections |
| Front end, FFT and IFFT, CD compensation | DC, skew, IQ and gain; bit-exact transforms; overlap-save, H_CD with the matched filter |
| MIMO equalizer, Equalizer adaptation | 2x2 15-tap T/2 filter; start, CMA, DD-LMS, RDE, leak, re-seed |
| Frequency recovery, Carrier recovery, Demapper | NCO and fourth-power estimator; gain, VV, phase search, unwrap, slip track; max-log LLRs |
| Spectral tone, Clock recovery, CD estimator | tone matrices and coarse offset; timing loop and lock; CD sweep |
| Acquisition sequencer, Monitor | owned fields, states, timeouts, progress proof; SNR, EVM, DGD, PDL, counters |
| Verification and its eight parts | test plan, models, benches, coverage, proofs, mutants, target measurements |
| Width study | word widths, their penalty and the trims |
| Synthesis and timing, Layout and gate level | `make synth`, `make pnr`, gate-level runs |
| Design review | review findings with their tests and results |

Each document is a file of `doc/` named after its unit (for example
`doc/cpr.rst` for Carrier recovery and `doc/verification_top.rst` for
Top-level LLR verification).

## Known issues

Each line is a missed target, a check not made or a weakness, with its reason.

Targets and checks missed:

- QPSK BER over pure AWGN through the chain model is inside theory's 99 % interval at 4 of 9 points (`test_ber_chain.py`, expected failures), after two attempts (the carrier window, then the matched filter in the CD coefficients). The 15-tap bound reaches theory, and the rest is the fixed-point adaptation and carrier loop; no width, step or leak setting tried moved it.
- The DP-16QAM penalty at the full size is 0.40 dB on seed 2 but 0.50 dB on seed 1, just above the 0.5 dB target: the 99 % ranges span about ±0.15 dB, and the register set of the penalty run (step shifts, the DD commit at block 500) has not been tuned for the present chain.
- The full-size blind-sweep acquisition of 16QAM (three cases) has not been measured with the present models; the three QPSK sweep cases and the six CD-provisioned cases pass.
- The full-size RTL has not run on the present tree; its last word-exact runs predate the matched filter.
- At 16/256 the blind CD sweep can end a whole fine step (250 ps/nm) from the link, beyond the 125 ps/nm that the CD estimator specification gives for the full size: over eleven links from −5,300 to +5,300 ps/nm and seeds 1 to 8, 82 of 88 sweeps end within 125 ps/nm and the errors span −215 to +250 ps/nm (`make sweep-error`, QPSK at 14 dB, reset estimator fields). With 13 bins in the wide range the fine energies are flat within about ±500 ps/nm of the link and scatter as much as they fall there, so the best fine candidate can land two steps away, or the fitted vertex can move a best candidate on the link by most of a step.
- The adaptation trims of the width study (an 8-bit error, an 18-bit gradient sum and a 20-bit bank) are not taken: with a 20-bit bank the leak's dead band leaves the undriven taps at a norm of 353 against the bound of 256 at the reset shift, and a shift of 14 that holds them costs 0.04 dB of SNR, which with the trims' own 0.033 dB passes the adaptation's 0.05 dB share (Width study, Trims).
- `make pnr` has a complete run of 26 of its 39 rows on their present RTL; the other 13 (the transforms, framer and deframer, H multiply, coefficient lane, tone, timing, CD estimator, equalizer FIR slice, carrier VV slice and monitor) have no complete run on their present RTL (Layout and gate level, Results), so `make pnr` as a whole fails.
- Gate level: `dsc_adapt` has no reset check (its flat synthesis stalls in Yosys's resource sharing), and the LLR case has not run with the netlists of `dsc_frontend` as a whole, `dsc_mimo`, `dsc_adapt`, `dsc_cpr`, `dsc_demap`, `dsc_monitor`, `dsc_tone` or the transforms, nor with `dsc_foe` since its resets.
- `.ci/run` takes 40 minutes on two cores, inside the 120-minute limit of CI but above the half hour the requirements aim at; `make test` is most of it.
- At the reset `DEMAP_SCALE` (0x040) a metric from −8 to 7 gives a zero LLR, 0.13 dB against nearest-point decisions in the width study's 16QAM carrier path, above the demapper's share; in `TRACK` the sequencer's scale follows the monitor instead.
- The floating-point 16QAM reference decides with the carrier phase of a first pass over the whole record, an ideal phase; the full-size penalty rests on two seeds and three points.

Weaknesses:

- A 16QAM quarter turn of the carrier within 48 to 64 symbols can leave the 13-group phase search on the nearer quadrant, so no slip is counted and the symbols stay a quarter turn off (`test_cpr_bps.py`, `test_cpr_smoke.py`, expected failures), and a carrier ramp of 6° per group (133 MHz of residual offset) is not followed; the window of 52 symbols spans those stimuli.
- Near threshold the settling of the slip track after an abrupt slip can count it again (1 of 5 slips at 12 dB in the model), and at 16/256 a run of outlier groups from the phase search can still count one.
- The leak leaves any tap part within ±2^(LEAK−1) untouched (±8 on `m_tap` at the reset shift), so tap directions without restoring force still wander inside that band.
- The magnitude table covers N = 256 and 2048 only; another N takes the 256-point table without an elaboration error.
- The benches build with `-Wno-fatal`, so a checker bind to a signal that no longer exists becomes an implicit net with a warning, and its assertion checks nothing.
- At 16/256 the slip track can follow a quarter turn spread over 20 groups (`TRACK_SHIFT` 2) or 30 (`TRACK_SHIFT` 3, the reset) without counting it.
- Above about 26 MHz of residual offset at the full size the spread of the groups in a word passes the slip detector's return band, so later slips are not counted until the track is seeded again.
- `VV_WINDOW` 0 (7 groups) slips about 8 times in 10^7 QPSK symbols at 1 dB above threshold, and 15 groups cost 8 to 12 % of BER at 9 and 10 dB (expected failures); the reset window is 29 groups, which tolerates about 30 MHz of residual offset, so `FOE_CTRL.SMOOTH` must stay set with `TRACK`.
- At an NCO frequency step the feed-forward moves the track by the whole step while the early groups of the word move by part of it, which reaches the slip limit at about 50 MHz per step at the full size (a few megahertz at the reset `FOE_CTRL`); at 16/256 a step of 61 MHz still counts a slip (expected failure).
- At the reset carrier window (29 groups) no loss of lock is declared within 18,000 words after six field jumps of 3π/8, by the RTL and the model alike, because such a jump reaches the fourth-power estimate as −π/8, which the slip detector does not count (`test_top_seq_loss_of_lock_jump[phase]`, expected failure).
- `back_to_back_slips` on seed 3 slips X and Y in one word (expected failure).
- The wrong-sign CD corner case recovered by the fallback sweep runs in the sequencer bench only.
- `test_full_size_gains_hold_lock_reduced` (`test_timing_loop.py`) passes under a non-strict expected-failure mark without `raises`, which would take any failure; the mark is kept until the full-size loop gains have held lock at 16/256 on more seeds than one.
- Coverage misses twelve skew-table entries never programmed, the 16QAM gain clamp at zero, the `SEQ_TIMEOUT` floor and two counter saturations; counter saturation is tested at the unit level only.
- The framing proof connects the framer directly to the deframer, so the deframer's input timing from the inverse transform is checked in simulation only; the register model has no wait states, which `tb_regs` and the checkers cover.
- The adaptation step grows with the square of the input level, so `EQ_STEP` must follow `FE_GAIN` (at `FE_GAIN` 0x2000 the DD step is two shifts too large).
- Broadcast fan-out is timed per slice only: before placement an error register of `dsc_adapt` drives 243 loads (+895 ps) and the enable of `dsc_fe_dc` 160 samples through one gate (+218.7 ps), which placement buffers.
- The skew filter holds the front end's 0.03 dB share with a thin margin (0.026 dB at the worst code with the 10-bit skew output), and no penalty run enables it.
- A random start of the tick tree's reset registers can arm the demapper checker before the hardware reset reaches the unit in a gate-level run.
- The CI time relies on ccache, and `dsc_top` is built without module inlining at both sizes.
- No mutant covers the block parity that selects the tone floor; a wrong parity would show only in the word-for-word comparison of the tone benches.
- Equivalent mutants M19, M26, M32, M33, M39 and M48 are proved equivalent and M06 and M28 are waived by argument; the mutant labels of M49 and M50 still say start taps.
