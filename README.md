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
tool's elaboration check on both builds) and `test` (every cocotb test on the
simulator of record and on Verilator). `.ci/run` installs the Python packages of
`dv/requirements.txt` first. Single tests run as `make sim-poppy-NAME` or
`make sim-verilator-NAME`. The tools and their versions are listed in
`tools/README.rst`.

## Measured results

None yet. Results are added here with the make target that measured them.

## Known issues

See `doc/known_issues.rst`.
