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
| `dsc_ctrl` | APB3 register file, shadow, pending and committed sets, commits at block boundaries, owned fields, levels that follow the committed format, soft reset with wait states, identification and version, interrupt; C header in `sw/include/dsc_regs.h` |
| `dsc_frontend` | DC removal, fractional skew FIR, Gram-Schmidt IQ correction, gain control, IQ statistics |
| `dsc_cd` | overlap-save framer, FFT, H_CD multiply, IFFT and deframer per polarization; the coefficients carry the dispersion and the root-raised-cosine receive filter, both centred on the coarse offset δ |
| `dsc_mimo` | four complex 15-tap T/2 FIRs with 10-bit taps, 2:1 decimation |
| `dsc_adapt` | centre-spike start, CMA, DD-LMS (QPSK), RDE and grid decisions (16QAM), tap leak, singularity re-seed, tap preload and snapshot |
| `dsc_foe` | fourth-power estimator, smoothed tracking, NCO with preload |
| `dsc_cpr` | 16QAM gain, Viterbi-Viterbi over 7, 15 or 29 groups, two-stage blind phase search over 13 groups, unwrapping across positions and words, slip track |
| `dsc_demap` | QPSK and 16QAM max-log Gray LLRs, differential decoding, mode tag, LLRs held at zero until carrier lock |
| `dsc_tone` | clock-tone matrices from the filtered spectrum, coarse offset from the power centroid of the forward spectrum |
| `dsc_timing` | tone-matrix phase detector, second-order loop, step port, lock, hold |
| `dsc_cd_est` | coarse and fine CD sweep through the CD datapath, parabola refinement |
| `dsc_ctrl_seq` | acquisition sequencer: coarse offset, CD set or sweep, clock lock, CMA, DD, carrier lock, tracking, timeouts, fallback, loss of lock |
| `dsc_monitor` | SNR, EVM, LLR scale, residual offset, DGD and PDL, slip and loss-of-lock counters, tap snapshot |

An acquisition from reset needs from firmware only the format, the CD value
(or the sweep) and the enable.

## State

Every unit is in `dsc_top`. DP-QPSK and DP-16QAM run from the ADC port to
the LLR port, and every LLR word and mode tag of `dsc_top` at 16/256 matches
the bit-accurate closed-loop model under the reference channel, gaps, format
commits and resets. The acquisition sequencer takes the chain from reset to
tracking with the CD provisioned or swept. The receive matched filter is part
of the H_CD coefficients and the equalizer starts from a centre spike. This
is not a release: the known issues below list the targets that miss and the
figures that have not been measured again since the matched filter moved.

## Measured results

A figure was measured at the reduced size (16/256) unless its row says
otherwise. The statistical figures come from the bit-accurate models, which
the RTL matches word for word at 16/256 in `make test`. Rows marked "before
the matched filter" were measured before the receive matched filter moved
into the CD coefficients and the phase search grew to 13 groups, and have not
been measured again since.

| Figure | Value | Make target |
| --- | --- | --- |
| FFT against numpy.fft, worst error per component (bound) | forward 3.07 LSB (5.25), inverse 0.90 LSB (1.5) at N = 256; 3.72 (6.75) and 0.99 (1.5) at N = 2048 | `make test`, `make test-slow` |
| CD output of the bit-accurate model against the floating-point overlap-save filter with the matched filter, peak / rms (bound 2.5 / 0.5 LSB) | 1.16 / 0.37 LSB at 16/256, 1.40 / 0.37 LSB at 160/2048 | `make test` (`test_top_channel.py`) |
| Coefficients against the formula at every bin, CD ±25,000 and 0 ps/nm, δ inside and beyond ±3 GHz | every bin within the bound, at both sizes | `make test` (`test_coef.py`) |
| LLR words and mode tags of `dsc_top` equal to the model: QPSK and 16QAM under the reference channel, gaps, commits, resets, ±3 GHz, re-seed, slips, QPSK-16QAM round trips | every word equal | `make test` (`test_top_llr.py`, `test_top_16qam.py`) |
| Clock steps, sequencer, monitor and LLR words equal to the acquisition model, from reset values with firmware writing only format, CD and enable | every word equal | `make test` (`test_top_seq.py`) |
| Line and branch coverage of `rtl/` merged over `make test`, and the test plan's cover points | 96.7 % of lines (4,165 of 4,308), 98.5 % of branches (1,462 of 1,484), every cover point hit; exclusions with their reasons in `doc/verification.rst` | `make coverage` after `make test` |
| Overlap-save framing loses and duplicates no sample (framer to deframer, gaps, epoch changes, P/N = 8/128 and 10/128) | proved, unbounded | `make formal` |
| Sequencer leaves every state within its timeout | proved, unbounded | `make formal` |
| QPSK BER over pure AWGN through the whole chain model, 504,736 bits per point, ratio to theory at 9 / 10 / 11 dB | seed 1: 1.12 / 1.06 / 0.91; seed 2: 1.08 / 1.15 / 1.31; seed 3: 1.10 / 1.06 / 1.18; inside the 99 % interval at 4 of 9 points (missed; floating-point chain inside at all 9) | `make test` (one point), `make test-slow` (`test_ber_chain.py`) |
| Coarse offset from δ = 0 with the carrier at ±3 GHz, seeds 1 and 2 | within one bin in 6 of 8 cases, two bins off in the other two (16/256 and 160/2048) | `make test` (`test_acq_model.py`) |
| Out-of-band tap norm of the adaptation loop after 2^17 words, by leak shift (0 / 12 / 14 / 16 / 18 / 20), and output SNR | 944 / 16 / 34 / 149 / 579 / 849, SNR 13.99 / 13.83 / 13.96 / 13.99 / 14.00 / 13.99 dB; the reset is 16 | `make leak-study` |
| Carrier lock from reset, acquisition model, firmware writing only format, CD or sweep, and enable, seeds 1 / 2 / 3 | CD provisioned (target 40,000): QPSK 18,688 / 17,668 / 19,718, 16QAM 18,688 / 18,688 / 18,688; blind sweep (target 200,000): QPSK 59,648 / 59,648 / 60,678, 16QAM 64,768 / 59,648 / 59,648 | `make targets-acq` |
| Carrier lock from reset at the full size, acquisition model, the same firmware, seeds 1 / 2 / 3 | CD provisioned (target 40,000): QPSK 19,711 / 19,711 / 19,711, 16QAM 19,711 / 24,831 / 19,711; blind sweep: not measured since the matched filter (before it QPSK 68,861 on seeds 1 and 2, 16QAM 68,861 on seed 1) | `scripts/targets_acq.py --size full --seeds S --case M:provisioned` |
| DP-16QAM penalty against the floating-point chain at BER 1.2e−2, reference channel, full size, points at 13, 14 and 15 dB | seed 1: 0.42 dB (99 % range 0.24 to 0.61; thresholds 14.32 and 13.89 dB); seed 2 not measured since the matched filter (0.29 dB before it) (target 0.5 dB) | `scripts/targets_16qam.py --size full --seed 1 --points 13 14 15` |
| Cycle slips through the whole chain model, full size, 1 dB above threshold (before the matched filter, nine-group phase search) | QPSK 0, 16QAM 2 in 10,004,480 symbols (target at most 1 per 10^7) | `make targets-slips-chain` |
| Cycle slips of the carrier path at 1 dB above threshold (nine-group phase search) | 16QAM 0 and QPSK 0 in 10,000,640 symbols | `make targets-slips` |
| Blind CD sweep, full size, model, entry into `SWEEP` to `CLOCK` (before the matched filter) | 49,470 cycles (budget 160,000), results within 17 ps/nm of the link | `scripts/sweep_time.py --size full` |
| Worst slack at the slow corner, 2.5 ns, every row of `syn/units.tsv` | +169.1 ps in `dsc_adapt`, positive in every row; the changed rows run again one by one (`doc/synthesis.rst`) | `make synth`, `make synth-<unit>` |
| Area at full size | about 5.60 mm² (5.65 mm² with the estimated window line of `dsc_adapt`), from the last whole run and the changed rows | `make synth` |
| Layout at 16/256 | 17 of 39 rows with a complete run on their present RTL, every net routed, 0 DRC, 0 antenna, setup and hold met at WC and BC; least setup slack 315.9 ps, least register hold slack 8.1 ps (both `dsc_ctrl_seq`) | `make pnr` |
| Gate level, reset from unknown state in Icarus, per unit | `dsc_tick`, `dsc_ctrl_seq`, `dsc_timing`, `dsc_cd_est`, `dsc_monitor`, `dsc_demap`, `dsc_fe_window`, `dsc_fe_agc` and `dsc_cd_framer` leave reset with every control output known | `make gate-units` |
| Gate level, QPSK LLR case with gaps, netlist in place of RTL | every LLR word equal with the netlists of `dsc_tick` and `dsc_ctrl_seq`, run with the RTL of the other units as it was before the matched filter | `make gate-llr` |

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
| `make vv-window`, `make chain-loss`, `make leak-study`, `make width-study` | carrier-window BER, stage-by-stage SNR of the QPSK chain, tap drift per leak shift, width sweeps |
| `make synth`, `make synth-<unit>` | full-size synthesis and slow-corner timing per unit of `syn/units.tsv` |
| `make pnr`, `UNITS="..."` | layout of each row of `syn/pnr_units.tsv` at 16/256, signoff at both corners |
| `make gate-synth`, `make gate-reset`, `make gate-llr` | per-unit netlist, reset from unknown state in Icarus, QPSK LLR case with the netlist in place |

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | ports, word time, APB3, registers, commits, resets, LLR format |
| `doc/architecture.rst` | units, buses, epochs, latencies, adaptation loop, acquisition delays |
| `doc/frontend.rst`, `doc/fft.rst`, `doc/cd.rst` | front end, transforms, CD compensation and the receive matched filter |
| `doc/mimo.rst`, `doc/adapt.rst`, `doc/foe.rst`, `doc/cpr.rst`, `doc/demap.rst` | equalizer and carrier path |
| `doc/tone.rst`, `doc/timing.rst`, `doc/cd_est.rst` | tone, clock recovery and CD sweep |
| `doc/sequencer.rst`, `doc/monitor.rst` | acquisition sequencer and monitor |
| `doc/verification.rst` and `doc/verification_*.rst` | test plan, models, benches, target measurements |
| `doc/width_study.rst` | word widths and their penalty |
| `doc/synthesis.rst`, `doc/layout.rst` | synthesis, area, layout and gate level |
| `doc/design_review.rst` | review findings and their tests |

## Known issues

Each line is a missed target, a check not made or a weakness, with its reason.

Targets and checks missed:

- QPSK BER over pure AWGN through the chain model is inside theory's 99 % interval at 4 of 9 points (1.06 to 1.31 times theory, `test_ber_chain.py`, expected failures), after two attempts (the carrier window, then the matched filter in the CD coefficients). The 15-tap bound now reaches theory, and the rest is the fixed-point adaptation and carrier loop, about 6 % over the floating-point chain on average; no width, step or leak setting tried moved it.
- The coarse offset is not within one bin of the true offset in every window: from δ = 0 at ±3 GHz two of eight model cases land two bins off (`test_acq_model.py`, expected failures), and at the full size at 14 to 16 dB the noise share pulls the estimate four to six bins short.
- The 16QAM penalty at the full size is 0.42 dB on seed 1 with the matched filter, inside the 0.5 dB target, but its 99 % range reaches 0.61 dB and seed 2 has not been measured again; the register set of the penalty script was not tuned again for the new chain.
- The full-size figures of the whole-chain slips, the blind-sweep acquisition and the sweep time, and the carrier-path slip counts, were measured before the matched filter moved into the CD coefficients and the phase search grew to 13 groups, and have not been measured again. The 16QAM whole-chain count then was 2 slips in 10,004,480 symbols with nine groups, over the limit; a model study found that 13 groups removed both (`doc/verification_top.rst`).
- The full-size RTL has not run on the present tree; its last word-exact runs predate the matched filter.
- At 16/256 the sweep of a −5,300 ps/nm link ended 146 ps/nm from it with seed 2, outside the 125 ps/nm of the CD estimator specification, measured before the matched filter: the energies at that size are noisy near the size's CD reach.
- The width-study trims (adaptation error, gradient sum and bank; the phase bus; the phase-search distance clamp; 10-bit front-end samples; H_CD coefficient, phase terms and ψ) are not taken: the width study's copy of the CD unit has no matched-filter magnitude yet (`test_widths.py`, expected failure), so no trim has been measured after the change of levels.
- `make pnr` has a complete run of 17 of its 39 rows on their present RTL; the other rows were not run or changed since their run (`doc/layout.rst`, Rows without a complete run). Gate level ran per unit only, and `dsc_frontend`, `dsc_mimo` and `dsc_cd_deframer`, whose sideband registers are now reset, were not run again.
- The time of `.ci/run` on two cores has not been measured on a quiet machine.
- At the reset `DEMAP_SCALE` (0x040) a metric from −8 to 7 gives a zero LLR, 0.13 dB against nearest-point decisions in the width study's 16QAM carrier path, above the demapper's share; in `TRACK` the sequencer's scale follows the monitor instead.
- The floating-point 16QAM reference decides with the carrier phase of a first pass over the whole record, an ideal phase; the full-size penalty rests on two seeds and three points.

Weaknesses:

- With the 13-group phase search, a 16QAM quarter turn spread over 16 groups or a staircase of three 30° steps is followed by the slip track without passing its limit, so no slip is counted (`test_cpr_bps.py`, `test_cpr_smoke.py`, expected failures), and a carrier ramp of 6° per group (133 MHz of residual offset) is not followed.
- The leak leaves any tap part within ±2^(LEAK−1) untouched (±8 on `m_tap` at the reset shift), so tap directions without restoring force still wander inside that band.
- The magnitude table covers N = 256 and 2048 only; another N takes the 256-point table without an elaboration error.
- The benches build with `-Wno-fatal`, so a checker bind to a signal that no longer exists becomes an implicit net with a warning, and its assertion checks nothing.
- With `CPR_CTRL.TRACK_SHIFT` 2 the slip-track model counts some quarter-turn slips spread over one to six words twice; the reset is 3.
- Above about 26 MHz of residual offset at the full size the spread of the groups in a word passes the slip detector's return band, so later slips are not counted until the track is seeded again.
- `VV_WINDOW` 0 (7 groups) slips about 8 times in 10^7 QPSK symbols at 1 dB above threshold, and 15 groups cost 8 to 12 % of BER at 9 and 10 dB (expected failures); the reset window is 29 groups, which tolerates about 30 MHz of residual offset, so `FOE_CTRL.SMOOTH` must stay set with `TRACK`.
- At an NCO frequency step the feed-forward moves the track by the whole step while the early groups of the word move by part of it, which reaches the slip limit at about 50 MHz per step at the full size (a few megahertz at the reset `FOE_CTRL`); at 16/256 a step of 61 MHz still counts a slip (expected failure).
- A field jump of 3π/8 reaches the fourth-power estimate as −π/8, so loss of lock after it rests on chance slips (`test_top_seq_loss_of_lock_jump`, expected failure).
- `slip_differential` on seeds 3 to 5 counts one or two symbol errors more than 32 symbols from a carrier step at 20 dB (every LLR word equal to the model), `frequency_offset_edge` on seed 5 reads an estimate 4,480 from the −3 GHz target where the case allows 4,000, and `back_to_back_slips` on seed 3 slips X and Y in one word (expected failures).
- The wrong-sign CD corner case recovered by the fallback sweep runs in the sequencer bench only.
- Coverage misses twelve skew-table entries never programmed, the 16QAM gain clamp at zero, the `SEQ_TIMEOUT` floor and two counter saturations; counter saturation is tested at the unit level only.
- The framing proof connects the framer directly to the deframer, so the deframer's input timing from the inverse transform is checked in simulation only; the register model has no wait states, which `tb_regs` and the checkers cover.
- The adaptation step grows with the square of the input level, so `EQ_STEP` must follow `FE_GAIN` (at `FE_GAIN` 0x2000 the DD step is two shifts too large).
- The worst slack of `dsc_adapt` is +169 ps, where one shared pre-add drives 180 loads before placement; broadcast fan-out is timed per slice only.
- The skew filter holds the front end's 0.03 dB share with a thin margin (0.0235 dB at the worst code), and no penalty run enables it.
- A random start of the tick tree's reset registers can arm the demapper checker before the hardware reset reaches the unit in a gate-level run.
- The CI time relies on ccache; full-size Verilator builds run without inlining.
- Equivalent mutants M19, M26, M32, M33, M39 and M48 are proved equivalent and M06 and M28 are waived by argument; the mutant labels of M49 and M50 still say start taps.
