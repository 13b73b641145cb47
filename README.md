# Serval-DSP

Serval-DSP is a dual-polarization coherent receiver DSP for DP-QPSK and
DP-16QAM. It takes four 8-bit ADC lanes at two samples per symbol and delivers
soft bits to an FEC decoder over AXI4-Stream. One 320 MHz clock runs the ADC
interface, the datapath and the APB4 register port. The small build (P = 32)
serves 10.24 GBd and the large build (P = 96) 30.72 GBd.

```
adc -> fe -> cd -> interp -> ebuf -> eq -> foe -> cpr -> pilot -> demap -> AXI4-Stream
              |       ^        |      ^              |
              |       +-tloop<-+      +--- error ----+
              +-------------^ (spectral line)
regs (APB4, shadow and commit, CD banks, irq)        mon (status, interrupt sources)
```

## Features

- Front end: per-lane integer deskew, DC removal, AGC.
- Overlap-save CD compensation: fully parallel radix-2^2 FFT and IFFT with block
  floating point, two coefficient banks swapped hitlessly, bypass at the same
  latency.
- Timing recovery: cubic Farrow interpolator with skip control, elastic buffer,
  Gardner loop with frequency-aided acquisition.
- 2x2 fractionally spaced equalizer: CMA then DD-LMS, block-averaged delayed
  gradient.
- Fourth-power frequency offset estimator with feedforward derotation.
- Carrier recovery: Viterbi-and-Viterbi and the low-latency parallel
  second-order DPLL.
- Pilot search and lock, max-log demapper, 8-beat output FIFO.
- APB4 registers with a data-aligned configuration commit and a C header
  (`sw/svl_regs.h`).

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
simulator of record and on Verilator), `formal`, the coverage report and the
mutants. `.ci/run` installs the Python packages of
`dv/requirements.txt` first. Single tests run as `make sim-NAME` or
`make sim-verilator-NAME`. The tools and their versions are listed in
`tools/README.rst`. On an 8-core machine `.ci/run` took 1,037 s from a clean
clone, with 218 test results passed and 4 known failures.

## Measured results

Small build (P = 32) unless stated. Figures come from the runs named, on the
simulator of record; target figures not listed here have not been measured
yet (see `doc/known_issues.rst`).

| result | figure | target | make target |
|---|---|---|---|
| end-to-end QPSK (CD, 300 ppm, rotation, offset, phase noise, 16 dB) | hard decisions equal to the transmitted bits on about 19,000 symbols per polarization after lock | | `sim-top` |
| chain model against the RTL | bit-exact at every unit boundary and on all 1,062 beats | | `sim-top_bittrue` |
| ADC-to-LLR latency, EB excluded | 134 cycles, equal to the LATENCY register | at most 200 (large build) | `sim-top` |
| CD SQNR against numpy.fft, random / low level / dispersed | 53.4 / 44.0 / 52.5 dB | 35 dB | `sim-cd_sqnr` |
| CD SQNR, large build | 52.9 / 43.2 / 52.8 dB | 35 dB | `sim-cd_sqnr96` |
| timing lock at 100 / 300 / 500 ppm, 12 dB | 5,856 / 9,311 / 12,254 symbols | 20,000 | `sim-timing` |
| RMS timing error after lock, 100 / 300 / 500 ppm | 1.06 / 1.47 / 1.08 % UI | 2 % UI | `sim-timing` |
| frequency estimate up to +/-0.123/T with jitter | residual at most 0.0016/T | range +/-1/(8T) | `sim-foe` |
| DPLL capture at 0.1/T, Kp = 2^-4, Ki = 2^-7, L = 32 | not captured | 0.1/T | `sim-cpr` |

Verification beyond the tests, each run by `make ci`:

| check | result | make target |
|---|---|---|
| line and branch coverage on Verilator, all tests | 99.4% of lines and 98.7% of branch arms; four cover points of the test plan have unhit bins (known issues) | `coverage-report` (`doc/coverage.rst`) |
| SymbiYosys proofs at P = 4 (EB conservation and order, atomic commit, pilot lock) | all proved by induction | `formal` (`doc/formal.rst`) |
| 30 deliberate RTL faults | 24 killed, 1 proved equivalent, 2 waived, 3 survive (known issues) | `mutants`, `mutants-equiv` (`doc/mutants.rst`) |

Slow-corner synthesis of each unit alone is in `doc/timing.rst`
(`make synth-unit`).

## Known issues

See `doc/known_issues.rst`.
