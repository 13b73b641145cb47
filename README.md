# Serval-DSP

Serval-DSP is a dual-polarization coherent receiver DSP for DP-QPSK and
DP-16QAM. It takes four 8-bit ADC lanes at two samples per symbol and delivers
soft bits to an FEC decoder over AXI4-Stream. One 320 MHz clock runs the ADC
interface, the datapath and the APB4 register port. The small build (P = 32)
serves 10.24 GBd and the large build (P = 96) 30.72 GBd.

This is release 1.0. Every feature of the requirements is in the RTL and
has a top-level test (`doc/test_plan.rst`). The sign-off steps that fall
short of the requirements, and the verification gaps, are named under Known
issues with their best figures.

```
adc -> fe -> cd -> interp -> ebuf -> eq -> foe -> cpr -> pilot -> demap -> AXI4-Stream
              |       ^        |      ^              |
              |       +-tloop<-+      +--- error ----+
              +-------------^ (spectral line)
regs (APB4, shadow and commit, CD banks, irq)        mon (status, interrupt sources)
```

## Features

- Front end: per-lane integer and 4-tap fractional deskew, DC removal,
  Gram-Schmidt IQ correction, AGC and loss-of-signal detection with hysteresis.
- Overlap-save CD compensation: fully parallel radix-2^2 FFT and IFFT with block
  floating point, two coefficient banks swapped hitlessly, bypass at the same
  latency.
- Timing recovery: cubic Farrow interpolator with skip control, elastic buffer,
  Gardner loop with frequency-aided acquisition that starts again on its own
  until lock, lock detector and tap-centroid feedback.
- 2x2 fractionally spaced equalizer: X-only CMA with a dispersion test,
  time-out and perturbed restart, conjugate-reversed Y seed and correlation
  re-seed, joint CMA, RDE (16QAM) and DD-LMS, block-averaged delayed gradient,
  freeze and tap snapshot.
- Fourth-power frequency offset estimator with feedforward derotation.
- Carrier recovery: Viterbi-and-Viterbi (QPSK-partitioned for 16QAM) and the
  low-latency parallel second-order DPLL with a 16QAM nearest-point detector,
  an integral path whose block sum stays a carry-save pair into the next
  block, a frequency-aided pull-in whose gate closes on a block average and
  reopens only on a slow average or a loss of pilot lock, a frequency clamped
  to +/-1/(8T), and a clear after a programmable time without lock.
- Pilot search and lock, quadrant-slip correction, X/Y exchange and
  realignment of up to +/-2 symbols, optional differential decoding.
- Max-log demapper for QPSK and 16QAM, pilot flags, format and pilot-lock bits
  in tuser, 8-beat output FIFO on register-file macros.
- APB4 registers with a data-aligned configuration commit, a monitor with
  per-polarization SNR, timing, carrier and pilot loss-of-lock interrupts,
  and a C header (`sw/svl_regs.h`). `doc/interface.rst` gives the 16QAM
  bring-up writes.

## Layout

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog, `rtl/svl.f` lists the design |
| `dv/` | models, channel, cocotb tests (`dv/tests/`) |
| `doc/` | interface, registers, microarchitecture, unit specifications, review, known issues |
| `sw/` | register header |
| `tools/` | everything that names the simulator, synthesis, layout and equivalence tools |

## Running

The test command is

```
make ci
```

which runs `lint` (Verilator and slang on both builds), `elab` (the synthesis
tool's elaboration check on both builds), `test` (every cocotb test on the
simulator of record, and the coverage set `COV_TESTS` on Verilator as well),
`formal`, the coverage report and the mutants. `make test-verilator` runs
every test on Verilator. `.ci/run` installs the Python packages of
`dv/requirements.txt` first. Single tests run as `make sim-NAME` or
`make sim-verilator-NAME`. The tools and their versions are listed in
`tools/README.rst`. A test listed in `dv/known_failures.txt` fails CI
unless it fails with the message its entry gives. `.ci/run` from a clean
clone, with an empty environment but PATH and on all six cores of a machine
shared with other jobs, took 1,427 s with 330 test results passed and 6 known
failures, and its processes used 6,659 s of CPU time (commit `0273663`). An
earlier tree, held to two cores of an otherwise busy 8-core machine
(`taskset`), took 3,016 s and 5,970 s of CPU time.

Long measurements run outside CI: `make timing-sweep`, `make timing-sweep96`,
`make cpr-capture`, `make cpr-jitter`, `make cpr-aid`, `make cpr-reach`,
`make cpr-gate`, `make cpr-step`, `make cpr-gate-qam`, `make cpr-step-qam`,
`make cpr-replay`, `make cpr-event`, `make ber-sweep`,
`make ber-sweep-16qam`, `make acq-sweep`, `make acq-sweep-16qam`,
`make startup-16qam`, `make startup-16qam96`, `make startup-ber`,
`make monitor-accuracy`, `make pn-burst-pick`, `make sim-top_acq_seeds`,
`make sim-top_qam_seeds`, `make sim-top_offset_qam_search`, `make float-chain`,
`make sim-eq45_sweep`, `make sim-eq96_seeds`, `make sim-top_qam96`,
`make sim-top_qam_bittrue96`, `make sim-top_offset_record96`,
`make sim-top_noise_record` and `make sim-top_step_record`. The CI set holds reduced versions of the timing,
DPLL and BER measurements (`timing_targets`, `timing_targets96`,
`cpr_targets`, `top_ber`), which fail on a missed target, and a shorter
large-build 16QAM run (`top_qam96_short`). Synthesis (`make synth`,
`make synth-unit`) and layout (`make pnr`) also run outside CI.

## Measured results

Small build (P = 32) unless stated. Figures come from the runs named, on the
simulator of record or, where stated, on a bit-true model that a test in the
same suite shows equal to the RTL (QPSK at P = 32 by `sim-top_bittrue` and
`sim-top_ber`, 16QAM at P = 96 up to pilot lock by `sim-top_qam_bittrue96`). `doc/targets.rst` has the full tables.

| result | figure | target | make target |
|---|---|---|---|
| end-to-end QPSK (CD, 300 ppm, rotation, offset, phase noise, 16 dB) | hard decisions equal to the transmitted bits after lock | | `sim-top` |
| end-to-end 16QAM (CD, 300 ppm, rotation, T/4 DGD, offset, phase noise) | 19,200 symbols per polarization equal to the transmitted ones; QPSK to 16QAM and back under traffic | | `sim-top_qam` |
| end-to-end QPSK, large build | hard decisions equal to the transmitted bits after lock | | `sim-top96` |
| end-to-end 16QAM, large build | 19,200 symbols per polarization equal, lock 1,776 cycles after the commit; QPSK to 16QAM and back under traffic | | `sim-top_qam96` (long), `sim-top_qam96_short` |
| quadrant slip at the top, QPSK and 16QAM, S up to 256, across an EB idle | wrong decisions only from the slip to the first pilot after it | one pilot period | `sim-top_slip_reach`, `sim-top_slip_reach96`, `sim-top_slip_qam`, `sim-top_slip_idle` |
| differential decoding with a quarter-turn slip | one wrong data symbol per polarization, pilots right | | `sim-top_diff` |
| whole-chain penalty against the float twin at BER 1e-3, QPSK, each point acquiring from reset at its own SNR, band-limited CD set | +0.02 dB (twin 10.33 dB, chain 10.36 dB) | 0.5 dB | `ber-sweep` |
| whole-chain penalty against the float twin at BER 1e-3, 16QAM, each point acquiring from reset at its own SNR, band-limited CD set and the bring-up writes | +0.27 dB (twin 17.46 dB, chain 17.73 dB), no seed lost | 1.0 dB | `ber-sweep-16qam` |
| chain model against the RTL | bit-exact on the QPSK scenario and at the BER setting | | `sim-top_bittrue`, `sim-top_ber` |
| acquisition from reset with the BER setting's impairments, QPSK at 11.4 dB, 5 seeds (bit-true model) | 5 of 5 seeds acquire, pilot lock held from clock 1,256 at the latest; also 5 of 5 at 10.9 dB | every seed | `acq-sweep` |
| the same, 16QAM at 19.4 dB with the bring-up writes | 5 of 5 seeds acquire, pilot lock held from clock 1,988 at the latest; also 5 of 5 at 21.0 dB | every seed | `acq-sweep-16qam` |
| the same on the RTL, QPSK seeds 1 and 2 | bit-exact with the chain model, both acquire (BER 4.3e-4 and 5.5e-4) | | `sim-top_acq_seeds` (long) |
| 16QAM bring-up from reset at 30 dB with the writes of `doc/interface.rst` | RTL 5 of 5 seeds lock (P = 32); chain model 20 of 20 seeds usable at P = 32 and 5 of 5 at P = 96, no bit error | every seed | `sim-top_qam_seeds` (long), `startup-16qam`, `startup-16qam96` |
| 45 degree equal-power CMA start | 20 of 20 seeds recover both polarizations on their own outputs on the bit-true model, 3 of them on the RTL | every seed | `sim-eq45` |
| large-build equalizer start-up at the reset steps, mixes of 1.6 to 88 degrees | 5 of 5 seeds separate, SNR 26.8 dB or more, bit-exact with the model | every seed | `sim-eq96_seeds` (long) |
| ADC-to-LLR latency, EB excluded | 137 (small) and 132 (large) cycles, equal to the LATENCY register, constant across reset, relock, mode change and loss of signal | at most 200 (large build) | `sim-top_gaps`, `sim-top_reset`, `sim-top96`, `sim-top_frontend` |
| loss-of-lock interrupts at the top: pilots stop, then the signal | PILOT_LOSS and CPR_LOSS set with their counts, TL_LOSS clear; then LOS and TL_LOSS set, one timing-lock loss counted | | `sim-top_frontend` |
| register header against the register map, and every write field written to the RTL and read back | every offset, bit and field macro equal | | `sim-regs_header` |
| timing recovery, 100 to 500 ppm with the jitter mask at 100 kHz, 1 MHz and 3 MHz, 200,000 symbols a seed | 5 seeds at KI_SHIFT 6: worst lock 12,512 symbols, worst RMS error 1.40% UI; at the reset KI_SHIFT 7, 5 seeds: worst lock 11,072 symbols, worst RMS error 1.09% UI; no sample lost or repeated | 20,000 symbols, 2% UI | `timing-sweep` |
| timing recovery, large build, 100, 300 and 500 ppm with the same mask, 3 seeds, 200,000 symbols a seed | worst lock 19,387 symbols, worst RMS error 0.82% UI, no sample lost or repeated | 20,000 symbols, 2% UI | `timing-sweep96` |
| timing acquisition after a start at -3 dB SNR that clears to 12 dB, and after a loss of lock without LOS | locks on its own through the acquisition time-out, 42,419 (small) and 50,673 (large) symbols after the clear; after a loss 27,346 and 26,675 symbols after the far end returns (time-out 640 and 320 blocks) | | `sim-tlock`, `sim-tlock96` |
| CD SQNR against numpy.fft, random / low level / dispersed, worse polarization | 53.0 / 44.0 / 52.5 dB | 35 dB | `sim-cd_sqnr` |
| CD SQNR, large build | 52.8 / 43.2 / 52.7 dB | 35 dB | `sim-cd_sqnr96` |
| CD at 4.0 T^2 with noise, error power per output position against an ideal compensator, band-limited set | worst position -22.1 dB (small), -22.0 dB (large); the whole-band set reaches -12.0 dB at the block ends | -18 dB (a quarter of the channel noise) | `sim-cd_wrap`, `sim-cd_wrap96` |
| frequency estimate at +/-(1/8 - 0.002)/T, 0.05/T and 0 with frequency jitter, 12 dB | worst error 0.00096/T (small), 0.00076/T (large) | 0.002/T, range +/-1/(8T) | `sim-foe_offset`, `sim-foe_offset96` |
| DPLL capture with the frequency aid, Kp = 2^-4, Ki = 2^-7, L = 32, estimator and V&V off (bit-true model) | -0.125/T to +0.1/T at 10.51 to 10.72 dB | 0.1/T | `cpr-capture` |
| DPLL capture at Kp = 2^-5 / large build | +/-0.125/T (+0.125/T at 15.75 dB) / +/-0.1/T | | `cpr-capture` |
| DPLL jitter penalty against the serial model, fj = 1 MHz, Aj 0 / 25 / 50 MHz | 0.54 / 0.48 / 3.25 dB, BER 1e-3 not reached from 75 MHz | 0.3 dB | `cpr-jitter` |
| DPLL jitter penalty at Kp = 2^-5 (the small build's reset) | -0.11 to 0.41 dB up to 75 MHz, 2.41 dB at 100 MHz | | `cpr-jitter` |
| DPLL jitter penalty, large build at the small build's bandwidth | -0.02 dB at Aj 0, 0.18 dB at 50 MHz, 2.36 dB at 75 MHz | | `cpr-jitter` |
| plain loop's pull-in reach, aid disabled after lock | 0.00275/T (small), 0.0008/T (large) | | `cpr-reach` |
| aid gate reopens after a true lock at the SNR of BER 1e-3, QPSK and 16QAM, from +/-0.1/T, after a restart and after a re-arm | none in 10^6 symbols, both builds | none | `cpr-gate` |
| carrier step beyond the plain loop's reach after lock, QPSK | gate reopens and the loop ends on the step in 24 of 24 runs per build | relock | `cpr-step` |
| chain at +/-0.1/T, estimator and V&V off, QPSK, 16 dB | data equal, pilot and carrier lock held, latency equal to LATENCY (P = 32); P = 96 equal at -0.1/T, one wrong symbol in 19,200 at +0.1/T, traced to channel noise | 0.1/T | `sim-top_offset`, `sim-top_offset96`, `cpr-event` |
| chain, 16QAM, largest offset captured with the estimator off | +/-0.08/T (+0.1/T also, -0.1/T not) | report | `sim-top_offset_qam`, `sim-top_offset_qam_search` (long) |
| noise alone above the LOS threshold, then the far end at +0.1/T | locks on its own 1,056 cycles after the far end appears; one wrong symbol in 19,200 after lock, traced to channel noise | correct data | `sim-top_noise_start`, `cpr-event` |
| start at -3 dB that clears to 16 dB, no register write | timing, EQ, CPR and pilot lock on their own, data equal, bit-exact with the chain model | | `sim-top_acq_noisy` |
| Wiener phase-noise burst, QPSK and 16QAM | one slip counted, wrong decisions only from the burst to the next pilot, pilot lock held | one pilot period | `sim-top_pn_burst`, `sim-top_pn_burst96` |

The DPLL misses at the stated settings follow from the block-recursion pole at
-1 of P*Kp = 2. The aid's gate closes on a block average and reopens only on a
slow average above a threshold below the plain loop's reach, so after a true
lock the small-signal figures are those of the plain loop (see the known
issues for the 16QAM false locks).

Verification beyond the tests, each run by `make ci`:

| check | result | make target |
|---|---|---|
| line and branch coverage on Verilator, coverage set `COV_TESTS` | 98.9% of lines and 97.8% of branch arms; every cover point of the test plan hit | `coverage-report` (`doc/coverage.rst`) |
| SymbiYosys proofs at P = 4 (EB conservation and order, atomic commit, pilot lock and slip path) | all proved by induction | `formal` (`doc/formal.rst`) |
| 30 deliberate RTL faults | 23 killed, 5 proved equivalent (three by a miter in SymbiYosys), 2 waived, none survive | `mutants`, `mutants-equiv` (`doc/mutants.rst`) |

Slow-corner synthesis of each unit alone is in `doc/timing.rst`
(`make synth-unit`, and `make synth P=96` for the large build bottom-up).
Every unit meets the clock by the report slack at the small build. The
carrier recovery does so only when synthesis aims at 2,750 ps (+152 ps at the
3,125 ps clock, `make synth-unit UNIT=svl_cpr P=32 SYNTH_PERIOD=2750`), and
aimed at the clock itself it misses by 317 ps (known issues). Every row of
the bottom-up large build meets the clock, with 22,065,851 cells and 208
macros in all, the carrier recovery rows again built for 2,750 ps. Sixteen
of its rows predate the last change to `svl_pkg`, and `svl_eq` at P = 96 is
judged by its sub-modules (known issues). The
tightest rows are `svl_demap` (+26 ps) and the equalizer's filter lane group
(+29 ps).

Layout (`make pnr`, `doc/layout.rst`) runs block by block under the OpenROAD
flow scripts on ASAP7, from one config and one SDC, with every block a row of
`syn/pnr/runs.tsv`. `svl_interp` (with the NCO), `svl_ebuf` (with the write
rotator), `svl_tloop`, `svl_regs`, `svl_mon`, `svl_pilot`, `svl_demap` and
`svl_cpr_loop` are laid out whole at P = 32 and `svl_foe` at P = 8.
`svl_fe`, `svl_cd`, `svl_eq` and `svl_cpr` accept no smaller P that would fit
one layout, so they are laid out by their sub-modules at the small build's
parameters. `svl_eq_fir` runs with fewer identical symbols, and `svl_cd_cmul`
and `svl_cd_coef` both with fewer copies and at full size. Blocks with more
ports than the die of their cells holds get a die edge set by their port
count. Every block laid out by itself has every net routed, no router DRC
violation and positive setup and hold slack at WC and BC. `svl_fe` and
`svl_cpr` were also laid out whole over their sub-modules as hard blocks
(`make pnr-unit RUN=svl_fe_P32`, `RUN=svl_cpr_P32`), which does not pass yet
(known issues). The routed netlists are proved equal to their RTL by the
equivalence checker, directly or in two steps through the synthesized
netlist (`make pnr-equiv-steps`), but for `svl_cpr_vv` and the current
`svl_cpr_dpll` (no answer). The
whole-design netlist has not been simulated (it would need 130 to 145 GB).
The synthesized netlists of `svl_demap`, `svl_pilot`, `svl_fe`, `svl_foe` and
the timing loop with its interpolator and EB pass one unit test each, and
the netlists of every unit that drives a control output or status of the
top, or of the sub-modules that drive it in `svl_cd`, `svl_eq` and
`svl_cpr`, leave reset with every control output known from an unknown
start.

## Known issues

`doc/known_issues.rst` lists every failing test, missed target and weakness
with its reason and the make target that shows it. None of them is a hang or
a corruption of data at the reset values or the bring-up of
`doc/interface.rst`. The main ones:

- The DPLL at the stated gains (Kp = 2^-4 at P = 32) has a pole at -1 and
  misses the 0.3 dB jitter penalty (`cpr-jitter`, `sim-cpr_targets`). The
  small build's reset gain is Kp = 2^-5.
- `svl_cpr` meets 320 MHz at P = 32 only when synthesis aims at 2,750 ps
  (`make synth-unit UNIT=svl_cpr P=32 SYNTH_PERIOD=2750`).
- After the odd-parity relock of the large build the RMS timing error is
  0.0205 UI against 0.02 UI (`sim-tlock96`).
- Three top-level runs at 16 dB show one wrong symbol in about 19,200, each
  traced to channel noise on the bit-true model and the floating-point
  receiver (`cpr-event`).
- A pilot error limit near the window size (`PILOT_CTRL.ERR_LIMIT` 63) lets a
  slipping carrier loop keep every lock bit set until the reopen rule acts.
  The reset limit of 8 does not (`doc/interface.rst`).
- Sign-off: the logic between the sub-modules of `svl_fe`, `svl_cd`,
  `svl_eq` and `svl_cpr` has no passing layout. Over its sub-modules as hard
  blocks `svl_fe` routes clean and meets timing at both corners, but its
  grid reaches none of the 26 block supply pins after two attempts, and
  `svl_cpr` stopped in global placement. `svl_cpr_vv` and the current
  `svl_cpr_dpll` are not proved equal to their RTL, no top-level test runs on a whole-design netlist, and sixteen
  rows of the large build's bottom-up synthesis predate the last change to
  `svl_pkg`.
