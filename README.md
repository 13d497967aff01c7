# dillard-demod

dillard-demod is a dual-mode DTMB demodulator IP in SystemVerilog for TV and
set-top SoCs. It takes 12-bit I/Q tuner samples in their own clock, and is
planned to deliver 188-byte MPEG-2 transport packets on an 8-bit port. The
time deinterleaver lives in DRAM behind a 128-bit AXI4 master, and software
configures the block and loads every standard table over APB4. The core clock
is 604.8 MHz (80 cycles per symbol).

Every unit is written and passes its own testbench. The chain does not yet
deliver packets end to end: see the known issues.

```
adc --> [frontend] --> [acq] --> [fring] --> [chest] <--> [hdrrm]
                                                |            |
                                                v            v
 TS <-- [outer] <-- [ldpc] <-- [demap] <-- [tdi] <-- [eq + fdi] <--> [xform]
                                             |
                                        AXI4 (DRAM)
          [ctrl]: APB4 registers and tables, counters, irq, lock
```

## Features

The features below are built and each is checked by its unit testbench.

| Unit | Built and tested |
| --- | --- |
| frontend | 16-deep asynchronous FIFO with joint two-domain reset, one sample per 16 cycles, AGC, cubic Farrow resampler, NCO, 129-tap loaded RRC filter |
| acq | Lag-1 differential header search in all three header modes, frame sync and loss, coarse carrier estimate, timing loop, ring writer |
| fring | 12,288-sample frame ring, write priority, two read ports, frame announcements, overrun |
| chest | Header correlation on 16 lanes, ghost cancellation of the header autocorrelation, threshold, 128-tap list, IIR tracking, noise and SNR, window correlation |
| hdrrm | Header echo synthesis, head correction and tail restoration of iteration 1 |
| xform | One in-place 3,780-point engine, forward and inverse, Winograd kernels of 3, 4, 5, 7 and 9, block floating point, read-modify-write passes, frame sequencer for both carrier modes |
| eq, fdi | MMSE with CSI and exponent folding, SI decoding over 64 patterns, MER, loaded frequency deinterleaving |
| tdi | 52-branch convolutional deinterleaver in DRAM, M from 1 to 720, 16 reads and 16 writes outstanding, error retry, timeout and clean restart |
| demap | CSI-weighted max-log LLRs for 4, 16 and 64QAM, 4QAM-NR over 256 loaded codewords, codeword phase search |
| ldpc | Layered offset min-sum QC-LDPC decoder, P = 32, loaded shift tables for three rates, zero-syndrome termination with the stable-decision rule, real-time abort |
| outer | BCH t = 1 or 2 with loaded polynomials, descrambler, TS sync with flywheel, 24-packet output FIFO |
| ctrl | APB4 register file, shadowed mode registers, table windows, interrupt, counters |

Two builds share the RTL. rtl/dld_large.f is the full design and
rtl/dld_small.f the cost-down build (multi-carrier only, M = 240, no 32QAM or
4QAM-NR).

## Use

The test command is

```
make lint test elab models mutants
```

It lints both builds, runs every cocotb suite, reads both builds through
synthesis lint, runs the reference model's self-checks and runs each drawn RTL
fault (dv/mutants) against its catching test. It needs Verilator, slang, the
simulator and the synthesis tool named in tools/README.rst, and the Python
packages of dv/requirements.txt. CI runs the same command through .ci/run, in
about 40 minutes on 8 cores, most of it in the top-level decode test. `make test-NAME` runs one suite,
`make synth` synthesizes both builds, and `make model` checks the protocol
model of the deinterleaver's DRAM traffic.

| Path | Content |
| --- | --- |
| rtl/ | RTL, one folder and file list per unit, one file list per build |
| dv/ | unit testbenches, bound checkers, top-level harness, Python models, mutants |
| doc/ | interface specification, unit specifications, design review, verification plan, synthesis, known issues |
| sw/dld_regs.h | register header |
| syn/ | synthesis constraints |
| formal/ | SymbiYosys proofs of the deinterleaver ordering and the LDPC scheduler |
| model/ | Murphi model of the deinterleaver's DRAM protocol |
| tools/ | everything that names the team's tools |

## Measured results

The figures below were measured by the make target named in each row. Targets
are those of the requirements.

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| Transform, loaded input to readable result | 19,754 cycles | at most 25,000 | make test-xform |
| Transform SQNR, full-scale random, forward / inverse | 59.9 / 59.7 dB | at least 50 dB | make test-xform |
| LDPC, three rate-0.8 codewords of 15 iterations at the table limits | 91,725 cycles | at most 336,000 | make test-ldpc |
| Front-end input rate, sustained | one sample per 16 cycles | one per 16 | make test-frontend |
| Frames to frame sync, carrier and timing lock, +-150 kHz, 25 dB | 3.1 | 30, including SI | make test-rx |
| Small / large standard-cell area | 97.6% | at most 75% | make synth |
| Standard-cell area, large build | 52,872 um2 | | make synth |
| On-chip RAM, large build | 1.30 Mbit | at most 1.5 Mbit | make synth |
| Worst setup slack at the slow corner before layout | -352 ps | 0 | make synth |

Equalized MER against the floating-point model and lock including SI were not
measured, because the chain does not run end to end.

## Known issues

doc/known_issues.rst lists every failing test, missed target and feature not
yet built.
