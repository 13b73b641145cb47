# Serval-DSP

Serval-DSP is a dual-polarization coherent receiver DSP for DP-QPSK and
DP-16QAM. It takes four 8-bit ADC lanes at two samples per symbol and delivers
soft bits to an FEC decoder over AXI4-Stream. One 320 MHz clock runs the ADC
interface, the datapath and the APB4 register port. The small build (P = 32)
serves 10.24 GBd and the large build (P = 96) 30.72 GBd. Each build has a
15-tap time-domain equalizer or, with the top parameter `EQ_FD = 1`, a 65-tap
frequency-domain one for longer DGD, so there are four builds.

This is release 1.0. Every feature of the requirements is in the RTL and has a
top-level test ([Test plan](doc/test_plan.rst)). It misses the DPLL jitter
penalty at the stated gains, the RMS timing error after one large-build
relock, a passing layout of `svl_fe`, `svl_cd`, `svl_eq` and `svl_cpr` as
whole units, the equivalence proof of three routed blocks, and a top-level
test and reset check on a whole-design netlist. `svl_cpr` meets the clock
only when synthesis aims at 2,750 ps, as does `svl_foe`. These misses and the verification gaps are listed
under Known issues with their best figures.

The frequency-domain equalizer and the determinant form of the timing
detector are the first later work. Both are in the RTL with unit tests that
are bit-exact with their models, and the FD builds run from end to end
bit-exact with the chain model. The FD builds do not yet reach lock at their
reset equalizer steps, and their targets, synthesis as a whole unit and
layout are open (Known issues).

```
adc -> fe -> cd -> interp -> ebuf -> eq|fdeq -> foe -> cpr -> pilot -> demap -> AXI4-Stream
              |       ^        |      ^              |
              |       +-tloop<-+      +--- error ----+
              +-------------^ (spectral line)
regs (APB4, shadow and commit, CD banks, irq)        mon (status, interrupt sources)
```

## Features

- Front end: lane deskew, DC removal, IQ correction, AGC, loss of signal.
- Overlap-save CD compensation: parallel radix-2^2 FFT and IFFT with block
  floating point, two coefficient banks swapped hitlessly, bypass.
- Timing recovery: Gardner loop with frequency-aided acquisition, cubic Farrow
  interpolator, elastic buffer, tap-centroid feedback, and a determinant form
  of the detector (`TL_CTRL.TED_DET`) that keeps its slope at any DGD.
- 2x2 equalizer at T/2: CMA with a conjugate-reversed Y seed, RDE and DD-LMS,
  either 15 taps in the time domain or 65 taps applied and adapted in the
  frequency domain on the CD unit's shared transform (`svl_fdeq`).
- Fourth-power frequency offset estimator with feedforward derotation.
- Carrier recovery: Viterbi-and-Viterbi and the low-latency parallel DPLL,
  with a frequency aid and a 16QAM nearest-point detector.
- Pilot lock, quadrant-slip correction, X/Y realignment (+/-7 symbols,
  +/-15 in the FD builds), differential
  decoding, and a max-log demapper with pilot flags in `tuser`.
- APB4 registers with a data-aligned commit, a monitor with loss-of-lock
  interrupts, and a C header (`sw/svl_regs.h`).

## Running

`make ci` runs `lint` and `elab` (all four builds), `test`, `formal`, `mutants`,
`mutants-equiv` and the coverage report. `.ci/run` installs the Python
packages of `dv/requirements.txt` first. A single test runs as `make sim-NAME`
or, on Verilator, `make sim-verilator-NAME`, and `make test-verilator` runs
every test on Verilator. A test listed in `dv/known_failures.txt` fails CI
unless it fails with the message its entry gives. `.ci/run` from a clean
clone, with an empty environment but PATH, on 8 cores, passed in 20:21 with
440 test results passed and 8 known failures, and its processes used 6,622 s
of CPU time (commit `93f6210`).

Long measurements run outside CI by name. On the bit-true DPLL: `cpr-capture`,
`cpr-jitter`, `cpr-aid`, `cpr-reach`, `cpr-gate`, `cpr-step`, `cpr-gate-qam`,
`cpr-step-qam`, `cpr-replay`. On the chain model: `cpr-event`, `ber-sweep`,
`ber-sweep-16qam`, `acq-sweep`, `acq-sweep-16qam`, `startup-16qam`,
`startup-16qam96`, `startup-ber`, `monitor-accuracy`, `pn-burst-pick`,
`float-chain`. On the RTL: `timing-sweep`, `timing-sweep96`,
`sim-top_acq_seeds`, `sim-top_qam_seeds`, `sim-top_offset_qam_search`,
`sim-eq45_sweep`, `sim-eq96_seeds`, `sim-top_qam96`, `sim-top_qam_bittrue96`,
`sim-top_offset_record96`, `sim-top_noise_record`, `sim-top_step_record`,
`sim-top_foe_edge96`, `foe-edge-sweep`, `xy-sweep`, `sim-top_xy_pol96`,
`xy-pol-sweep`.
The determinant form and the FD builds add `timing-sweep` and `ber-sweep`
with `DGD=` and `FORM=det`, `fd-steps`, `sim-fdeq_converge`,
`sim-top_fd_long`, `sim-tloop_det96`, `sim-tloop_scurve96` and
`sim-timing_dgd_trace`.
Sign-off: `synth`, `synth-unit`, `synth-part`, `boundary-check` (paths that
cross a unit boundary) and `pnr`.

CI runs reduced versions of the timing, DPLL and BER measurements, which fail
on a missed target. The tools behind each step, and their versions, are
listed in `tools/`.

## Results

Small build unless stated. [Measured targets](doc/targets.rst) has the full
tables, [Synthesis and timing](doc/timing.rst) and [Layout and netlist
checks](doc/layout.rst) the sign-off runs.

| result | figure | target | make target |
|---|---|---|---|
| DPLL capture, Kp = 2^-4, Ki = 2^-7, L = 32, estimator off, frequency aid off | BER 1e-3 at 0/T only (10.51 dB), not reached by 16 dB at any offset from 0.025/T on (missed) | 0.1/T | `cpr-capture AID_EN=0` |
| the same with the design's frequency aid on (0.1/T is captured only with the aid) | -0.125/T to +0.1/T at 10.51 to 10.72 dB | 0.1/T | `cpr-capture` |
| DPLL penalty against the serial loop, fj = 1 MHz, Aj 0 / 25 / 50 MHz | 0.54 / 0.48 / 3.25 dB, BER 1e-3 not reached from 75 MHz (missed) | 0.3 dB | `cpr-jitter` |
| the same, large build at the small build's loop bandwidth | -0.02 / -0.06 / 0.18 dB, 2.36 dB at 75 MHz, not reached at 100 MHz | reported | `cpr-jitter` |
| whole-chain penalty against the float twin at BER 1e-3, QPSK / 16QAM | +0.02 / +0.27 dB | 0.5 / 1.0 dB | `ber-sweep`, `ber-sweep-16qam` |
| timing lock at 100 to 500 ppm with jitter, 12 dB, small / large | 11,072 / 19,387 symbols | 20,000 symbols | `timing-sweep`, `timing-sweep96` |
| samples lost or repeated in 200,000 symbols a seed | none | none | `timing-sweep`, `timing-sweep96` |
| RMS timing error after lock, small / large | 1.09% / 0.82% UI, and 2.05% UI after the large build's odd-parity relock (missed) | 2% UI | `timing-sweep`, `timing-sweep96`, `sim-tlock96` |
| timing at DGD 0.5, determinant form, seed 1 of the grid, small / large | lock by 15,872 / 15,069 symbols but 22,080 at 200 ppm and 3 MHz in the small build (missed), none lost, RMS at most 1.50% / 0.94% UI | 20,000 symbols, none, 2% UI | `timing-sweep DGD=0.5 FORM=det`, `timing-sweep96 DGD=0.5 FORM=det` |
| whole-chain penalty at DGD 0.5, QPSK, determinant form, one seed | +0.09 dB; the trace form does not lock there | 0.5 dB | `ber-sweep DGD=0.5 FORM=det BER_SEEDS=1` |
| ADC-to-LLR latency, EB excluded, small / large | 137 / 132 cycles, equal to `LATENCY`, constant across reset, relock, mode change and LOS | 200 cycles (large) | `sim-top_gaps`, `sim-top_reset`, `sim-top96` |
| ADC-to-LLR latency, FD builds, small / large | 168 / 163 cycles, equal to `LATENCY`, measured at two commits; at the reset FD steps the small build never leaves X-only CMA (missed) and the large build was not run to lock | 200 cycles (large) | `sim-top_fd`, `sim-top_fd96` |
| equalizer outputs at `EQ_CTRL.MU_CMA_SHIFT` two below reset, 500 ppm, small / large | no locked stretch on one polarization in 16 / 12 seeds; 15 / 12 end on their own tributaries, seed 4 of the small build stays in X-only CMA with no lock | never both outputs on one polarization | `xy-pol-sweep`, `sim-top_xy_pol` |
| CD SQNR against numpy.fft, worst input, small / large | 44.0 / 43.2 dB | 35 dB | `sim-cd_sqnr`, `sim-cd_sqnr96` |
| FD filter path SQNR against numpy.fft overlap-save, random 65-tap 2x2 filter, RMS 128 / 32, small / large | 61.6 / 50.0 dB, 61.5 / 50.2 dB | 35 dB | `sim-fdeq_filt`, `sim-fdeq_filt96` |
| FD equalizer against its model, with idles, reset, relock, U and mode commits, tap access | bit-exact, loop delay 167 steps | | `sim-fdeq`, `sim-fdeq96` |
| FD equalizer settings over commit epochs shorter than U blocks, unit and top | bit-exact with the model, `SNAP_EQ` update counts as the marking rule gives | | `sim-fdeq_epoch`, `sim-top_fd_epoch` |
| line and branch coverage, coverage set `COV_TESTS` | 98.8% of lines, 97.0% of branch arms, every cover point hit | 90% | `coverage-report` |
| formal proofs at P = 4 (EB conservation and order, atomic commit, pilot lock and slip) | all proved by induction | proved | `formal` |
| 39 one-line RTL faults, 9 of them in the FD equalizer | 29 killed, 7 proved equivalent, 2 waived, M48 survives (known issues) | at most 2 waived | `mutants`, `mutants-equiv` |
| synthesis at the slow corner, small build, unit by unit | every unit meets 3,125 ps, worst +12.4 ps (`svl_demap`), `svl_cpr` +64.9 ps and `svl_foe` +119.1 ps only when built for 2,750 ps (built for the clock, -317 ps on an earlier commit and -42.7 ps) | no negative slack | `synth-unit`, `synth-part RUN=glue` |
| synthesis at the slow corner, large build, bottom-up | every row meets 3,125 ps (`svl_cpr` and `svl_foe` built for 2,750 ps), worst +29 ps, 22,082,020 cells and 208 macros | no negative slack | `synth P=96` |
| layout at P = 32, WC and BC | every block routed with 0 DRC and no negative slack, but `svl_fe`, `svl_cd`, `svl_eq` and `svl_cpr` only by their sub-modules (missed) | every net routed, no DRC violation, no negative slack | `pnr` |
| paths across unit boundaries, small build and `svl_regs` at P = 96 | none but the budgeted port pairs, which meet; every unit reset pin and carrier-recovery tag pin from a register | none unbudgeted | `boundary-check` |
| routed netlist equal to its RTL | every block but `svl_eq_fir`, `svl_cpr_vv` and `svl_cpr_dpll` (no answer, missed) | every routed netlist | `pnr`, `pnr-equiv-steps` |
| synthesized netlist from X leaves reset with every control output known | every unit that drives a control output or status of the top, whole or by the sub-modules that drive it. The whole design not run (missed) | whole design | `netlist-reset`, `pnr-gate-reset` |
| synthesized netlist passes a top-level test | not run (130 to 145 GB). One unit test passes on each netlist of seven units (missed) | one test | `sim-timing_gate`, `sim-fe_gate`, `sim-foe_gate`, `sim-demap_gate`, `sim-pilot_gate` |

## Known issues

[Known issues](doc/known_issues.rst) lists every failing test, missed target
and gap with its reason. None is a hang or a corruption of data at the reset
values or the 16QAM bring-up ([Interface specification](doc/interface.rst),
Bring-up). The main ones:

- The DPLL at the stated gains (Kp = 2^-4 at P = 32) has a block-recursion
  pole at -1 and misses the 0.3 dB jitter penalty (`cpr-jitter`,
  `sim-cpr_targets`). The small build's reset gain is Kp = 2^-5.
- The DPLL captures 0.1/T at the stated settings only with the design's
  frequency aid. With `CPR_AID.AID_EN` 0 it reaches BER 1e-3 at none of the
  sweep's offsets from 0.025/T on (`cpr-capture AID_EN=0`, `sim-cpr_targets`).
- After the odd-parity relock of the large build the RMS timing error is
  0.0205 UI (`sim-tlock96`).
- Three top-level runs at 16 dB show one wrong symbol in about 19,200, each
  traced to channel noise (`cpr-event`). Under jitter at the 16QAM bring-up
  values the aid gate reopens (`cpr-gate-qam`).
- `svl_fe`, `svl_cd`, `svl_eq` and `svl_cpr` are laid out only by their
  sub-modules, three routed blocks are not proved equal to their RTL, no
  test runs on a whole-design netlist, and most synthesis and layout figures
  predate the last logic change to `svl_pkg` ([Layout](doc/layout.rst)).
- The FD builds do not reach lock at their reset equalizer steps
  (`sim-top_fd`, `fd-steps`), their targets are not measured, and
  `svl_fdeq` is not synthesized or laid out as a whole unit.
- In the determinant form at DGD 0.5 one point of the small build's grid
  locks after 22,080 symbols (`timing-sweep DGD=0.5 FORM=det`).
