# dillard-demod

dillard-demod is a dual-mode DTMB demodulator IP in SystemVerilog for TV and
set-top SoCs. It takes 12-bit I/Q tuner samples in their own clock and delivers
188-byte MPEG-2 transport packets on an 8-bit port. The
time deinterleaver lives in DRAM behind a 128-bit AXI4 master, and software
configures the block and loads every standard table over APB4. The core clock
is 604.8 MHz (80 cycles per symbol).

Every unit is written and passes its own testbench. The chain decodes the
multi-carrier 16QAM rate-0.6 PN420 mode end to end at the top level, with
every unit boundary checked bit for bit against the reference model, and
from the reset values of the registers. Lock at 150 kHz, a core reset, a
cleared enable, AXI errors and stalls and a mode change pass at the top level.
The other modes, iteration 2, the 100 ppm tuner offsets and the long echo do
not work yet: see the known issues.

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
The top-level test decode_mc_16qam_pn420 runs them together.

| Unit | Built and tested |
| --- | --- |
| frontend | 16-deep asynchronous FIFO with joint two-domain reset, one sample per 16 cycles, AGC, cubic Farrow resampler, NCO, 129-tap loaded RRC filter |
| acq | Lag-1 differential header search in all three header modes with a threshold relative to the input energy, frame sync and loss, coarse, medium and fine carrier stages with the alias test, timing loop, reaction to front-end losses, ring writer |
| fring | 12,288-sample frame ring, write priority, two read ports, frame announcements, overrun |
| chest | Header correlation on 16 lanes, ghost cancellation of the header autocorrelation, threshold, 128-tap list, IIR tracking, noise and SNR, window correlation |
| hdrrm | Header echo synthesis, head correction and tail restoration of iteration 1 |
| xform | One in-place 3,780-point engine, forward and inverse, Winograd kernels of 3, 4, 5, 7 and 9, block floating point, read-modify-write passes, frame sequencer for both carrier modes |
| eq, fdi | MMSE with CSI and exponent folding, H store scaled to the CFR peak, SI decoding over 64 patterns, MER, loaded frequency deinterleaving |
| tdi | 52-branch convolutional deinterleaver in DRAM, M from 1 to 720, 16 reads and 16 writes outstanding, error retry, per-burst timeout, bounded drain and hung-DRAM report, clean restart |
| demap | CSI-weighted max-log LLRs for 4, 16, 32 and 64QAM, 4QAM-NR over 256 loaded codewords, codewords that straddle symbols and frames, codeword phase search |
| ldpc | Layered offset min-sum QC-LDPC decoder, P = 32, loaded shift tables for three rates checked against the limits, zero-syndrome termination with the stable-decision rule, real-time abort |
| outer | BCH t = 1 or 2 with loaded polynomials, realignment at every codeword start, descrambler, TS sync with flywheel, 24-packet output FIFO |
| ctrl | APB4 register file, shadowed mode registers, table windows, interrupt, counters, small-build refusal of absent constellations |

Two builds share the RTL. rtl/dld_large.f is the full design and
rtl/dld_small.f the cost-down build (multi-carrier only, M = 240, no 32QAM or
4QAM-NR). RAM wrappers over 4,096 bits are built from the platform's SRAM
macros, with the team's own simulation models of the macros.

## Use

The test command is

```
make lint test elab models mutants
```

It lints both builds, runs every cocotb suite (the top-level and long unit
suites in the simulator's compiled mode), reads both builds through synthesis
lint, runs the reference model's self-checks, runs each drawn RTL fault
(dv/mutants) against its catching test and checks the equivalent ones. It
needs Verilator, slang, SymbiYosys and eqy, the simulator and the synthesis
tool named in tools/README.rst, and the Python packages of
dv/requirements.txt. CI runs the same command through .ci/run. `make
test-NAME` runs one suite, `make speed` reports simulated cycles per second,
`make synth` synthesizes both builds and tabulates the memories, `make
coverage` builds one suite in Verilator with coverage, and `make model` checks
the protocol model of the deinterleaver's DRAM traffic.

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
| Transform, loaded input to readable result | 19,758 cycles | at most 25,000 | make test-xform |
| Transform SQNR, full-scale random, forward / inverse | 59.9 / 59.7 dB | at least 50 dB | make test-xform |
| LDPC, three rate-0.8 codewords of 15 iterations at the table limits | 91,725 cycles | at most 336,000 | make test-ldpc |
| Front-end input rate, sustained | one sample per 16 cycles | one per 16 | make test-frontend |
| Frames to frame sync at PN420, +150 kHz, 25 dB | 3.08 | 30, including SI | make test-acq |
| Carrier error after an 11.5-frame run at PN420, +150 kHz, 25 dB | below 1 Hz | | make test-acq |
| Equalized MER, fixed-point chain against floating point, 25 dB AWGN | 24.5 against 24.4 dB | within 0.5 dB | make models |
| Small / large standard-cell area | 93.6% | at most 75% | make synth |
| Standard-cell area, large build, memories in flops included | 71,074 um2 | | make synth |
| On-chip SRAM, large build, counted as macro bits | 1.67 Mbit in 305 macros | at most 1.5 Mbit | make synth |
| Worst setup slack at the slow corner before layout, large / small | -148 / -233 ps | 0 | make synth |
| Top-level simulation speed, compiled | 7,700 to 12,700 core cycles per second | | make speed |

MER at the top level and lock including SI were not measured by a named
target.

## Known issues

doc/known_issues.rst lists every failing test, missed target and feature not
yet built.
