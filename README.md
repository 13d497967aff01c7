# dillard-demod

dillard-demod is a dual-mode DTMB demodulator IP in SystemVerilog for TV and
set-top SoCs. It takes 12-bit I/Q tuner samples in their own clock and delivers
188-byte MPEG-2 transport packets on an 8-bit port. The
time deinterleaver lives in DRAM behind a 128-bit AXI4 master, and software
configures the block and loads every standard table over APB4. The core clock
is 604.8 MHz (80 cycles per symbol).

Every unit is written and passes its own testbench. At the top level the
multi-carrier chain decodes 4, 16 and 64QAM at rates 0.4, 0.6 and 0.8,
32QAM with its codeword phase search and 4QAM-NR, and the single-carrier
chain decodes 4, 16, 32 and 64QAM and 4QAM-NR, in the PN420, PN595 and PN945
header modes, with one or two reconstruction iterations, on AWGN, a short
two-path channel with and without Doppler, a 0 dB echo at 40 us at PN420
and PN945 with two iterations (at PN945 also in 32QAM and 4QAM-NR) and (with
one iteration) a -6 dB echo at the end of the PN945 span, a carrier phase
step of 60 degrees and a 100 Hz carrier step after lock, with every unit boundary checked bit
for bit against the reference model. Lock from +-150 kHz, changes of
constellation, rate, M and header mode signalled in mid-stream, a single
frame whose SI signals another M, core and tuner resets alone, a cleared
enable, AXI write and read errors, stalls, a DRAM that never answers and
cocotbext-axi's AxiRam as the DRAM, a noise burst whose codewords fail and
leave flagged, a TS consumer stopped for three frames, the LDPC real-time
budget at 64QAM rate 0.8 and every interrupt cause pass at the top level.
The small build runs its own top-level test up to the deinterleaver. The
long PN945 echo with two iterations, the resumption of decoding within the
test's stream after a hung DRAM and a core reset, and the missed targets
listed in the known issues do not work yet.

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
The top-level suites (doc/verification.rst) run them together.

| Unit | Built and tested |
| --- | --- |
| frontend | 16-deep asynchronous FIFO with joint two-domain reset, read at one sample per 8.5 cycles at the nominal resampler step and at least one per 16 at every step, multiplier-free half-band filter ahead of the resampler, AGC, cubic Farrow resampler, NCO, 129-tap loaded RRC filter |
| acq | Lag-1 differential header search in all three header modes with a threshold relative to the input energy, frame timing on the earliest strong path that passes a coherent check against the PN core, frame sync and loss (a missed header also loses the frame before it), coarse, medium and fine carrier stages with the alias test, timing loop with a level-independent lock rule, AGC held over each expected header, timing loop, AGC and fine carrier loop held through noise bursts, restart at a front-end loss or sample gap, ring writer with each frame's committed mode in its tag |
| fring | 12,288-sample frame ring, write priority, two read ports, frame announcements, overrun |
| chest | Header span copied from the ring, correlation on 32 lanes with the autocorrelation table built in the same pass, ghost cancellation, threshold, 128-tap list, IIR tracking refined by the second correlation, noise from header pairs clear of every path or from the header residual with the taps' error projected out, common carrier phase between frames, SNR |
| hdrrm | Header echo synthesis, head correction and tail restoration, iteration 2 (decision memory, decision window, data echo and cleaned header window), first body load and decision window turned by the common phase, phase of the next header region removed before the tail is restored |
| xform | One in-place 3,780-point engine, forward and inverse, Winograd kernels of 3, 4, 5, 7 and 9, block floating point, read-modify-write passes, frame sequencer for both carrier modes that takes the next frame's correlation beside the final readout |
| eq, fdi | MMSE with CSI and exponent folding, H store scaled to the CFR peak, slice, multiply-by-H and multiply-by-W passes with the pass exponent returned to the engine and saturated, slicing of every constellation (32QAM cross, 4QAM-NR as 4QAM) with the mode of the frame each symbol was mapped in, single-carrier output and time-domain slice with a per-frame CSI, SI decoding over 64 patterns with a new M confirmed over EQ.SI_M_CONFIRM frames, MER, loaded frequency deinterleaving and its inverse, time-order bypass for single carrier |
| tdi | 52-branch convolutional deinterleaver in DRAM, M from 1 to 720 taken from each frame's mode (the SI in automatic mode) with a restart at a new M, branches of up to 63 words held on chip, 16 reads and 16 writes outstanding, error retry, exact per-burst age timeout, bounded drain and hung-DRAM report, clean restart |
| demap | CSI-weighted max-log LLRs for 4, 16, 32 and 64QAM, 4QAM-NR over 256 loaded codewords, codewords that straddle symbols and frames, codeword phase search whose count restarts at a switch |
| ldpc | Layered offset min-sum QC-LDPC decoder, P = 16 in both builds, loaded shift tables for three rates checked against the limits and for repeated columns, zero-syndrome termination with the stable-decision rule, real-time abort after a per-codeword cycle budget |
| outer | BCH t = 1 or 2 with loaded polynomials, realignment at every codeword start, failed words left uncorrected, descrambler, TS sync confirmed over OUTER.TS_CONFIRM sync bytes with the confirmation window held in the FIFO, flywheel on sync bytes of failed codewords only, 0x47 on every packet, 24-packet output FIFO |
| ctrl | APB4 register file, shadowed mode registers, table windows, interrupt, counters, small-build refusal of absent constellations |

Two builds share the RTL. rtl/dld_large.f is the full design and
rtl/dld_small.f the cost-down build (multi-carrier only, M = 240, no 32QAM or
4QAM-NR). RAM wrappers over 4,096 bits are built from the platform's SRAM
macros, with the team's own simulation models of the macros.

## Use

The test command is

```
make lint test elab models formal mutants
```

It lints both builds, runs every cocotb suite (the top-level and long unit
suites in the simulator's compiled mode), reads both builds through synthesis
lint, runs the reference model's self-checks, runs every SymbiYosys proof,
runs each drawn RTL fault (dv/mutants) against its catching test and checks
the equivalent ones. It needs Verilator, slang, SymbiYosys and eqy, GNU time,
the simulator and the synthesis tool named in tools/README.rst, and the
Python packages of dv/requirements.txt. CI runs the same steps through
.ci/run. `make test-NAME` runs one suite and `make speed` reports the
simulated cycles, wall and CPU seconds of every suite from its last run.
Outside CI, `make soak` runs the 100 ppm tuner streams, `make lock` and
`make mer` measure frames to lock and the equalized MER at the top level,
`make mer-stages` tabulates the model chain's MER with one stage at a time
in floating point, `make throughput` measures frame times, `make coverage`
merges line and branch coverage of a set of suites run in Verilator,
`make synth` synthesizes both builds and tabulates area, flops and memories,
`make synth-unit SYNTH_UNIT=name` synthesizes one unit, and `make model`
checks the protocol model of the deinterleaver's DRAM traffic. `make pnr`
lays out the large build unit by unit on ASAP7 under the stock
OpenROAD-flow-scripts, from one flow configuration and one SDC in pnr/
(PNR_UNITS picks the units), `make pnr-eq` proves each routed unit equal to
its synthesized module, `make synth-eq` the netlist against the RTL, and
`make gate-reset` runs the large build's netlist from X through reset.
tools/README.rst names the tools behind each step.

| Path | Content |
| --- | --- |
| rtl/ | RTL, one folder and file list per unit, one file list per build |
| dv/ | unit testbenches, bound checkers, top-level harness, netlist reset bench, Python models, mutants, coverage rules |
| doc/ | interface specification, unit specifications, design review, verification plan, synthesis, known issues |
| sw/dld_regs.h | register header |
| syn/ | synthesis constraints |
| pnr/ | layout configuration, constraints and report reader |
| formal/ | SymbiYosys proofs of the deinterleaver ordering and ownership and the LDPC scheduler |
| model/ | Murphi model of the deinterleaver's DRAM protocol |
| tools/ | everything that names the team's tools |

## Measured results

The figures below were measured by the make target named in each row. Targets
are those of the requirements.

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| Transform, loaded input to readable result, forward / inverse | 19,787 / 19,569 cycles | at most 25,000 | make test-xform |
| Transform SQNR, full-scale random, forward / inverse | 59.9 / 59.7 dB | at least 50 dB | make test-xform |
| LDPC, three rate-0.8 codewords of 15 iterations at the table limits, 16 lanes | 176,874 cycles | at most 336,000 | make test-ldpc |
| LDPC at the top level, 64QAM rate 0.8, PN420, reset values | 66 of 66 packets, no codeword aborted | | make test-top_realtime |
| Front-end input rate, sustained | one sample per 16 cycles or faster | one per 16 | make test-frontend |
| Frames to lock including SI at +150 kHz, PN420 | 5.7 | at most 30 | make test-top_lock |
| Frames to lock including SI, ten cases over +-150 kHz, 100 ppm, the three header modes and the 0 dB echo (before the last acquisition changes, not run again) | 5.7 to 9.7 | at most 30 | make lock |
| Tuner clock 100 ppm fast and slow, 30 frames (before the last acquisition changes, not run again) | 144 of 144 packets correct each | | make soak |
| Equalized MER, fixed-point model chain against floating point, from ideal samples, long PN945 echo / 0 dB echo at 40 us | 17.88 against 17.48 dB / 13.50 against 13.09 dB | within 0.5 dB | make mer-stages |
| Equalized MER at the top level against floating point, long PN945 echo | 14.35 against 17.92 dB | within 0.5 dB | make test-mer_long_pn945 |
| Equalized MER at the top level against floating point, 25 dB AWGN / two-path / 0 dB echo at 40 us (PN945, two iterations), before the frame-processing changes, not run again | 24.40 against 24.52 dB / 21.99 against 22.34 dB / 12.40 against 13.60 dB | within 0.5 dB | make mer |
| Serial path of one PN420 frame, one iteration, worst of 11 frames | 67,730 cycles | at most 336,000 | make test-top_counters |
| Channel estimator step at PN945, two paths / 120 candidates | 33,520 / 49,827 cycles | at most 72,000 | make test-chest_span |
| Frame time with frames back to back, worst list at PN945: multi-carrier one / two iterations, single carrier one / two (at 32 LDPC lanes and 16 correlator lanes, not run again) | 148,548 / 309,720 / 177,081 / 349,511 cycles | at most 378,000 | make throughput |
| Small / large standard-cell area | 93.5% | at most 75% | make synth |
| Standard-cell area, large build, memories in flops included | 72,642 um2 in 102,087 flops | | make synth |
| On-chip SRAM, large build, counted as macro bits | 1.49 Mbit in 216 macros | at most 1.5 Mbit | make synth |
| Worst setup slack at the slow corner before layout, macro pins timed, large / small | -348 / -336 ps | 0 | make synth |
| Units laid out with every net routed, no router violation and no negative slack at both corners | 5 of 13 (ctrl, outer, demap, frontend, xform) | 13 of 13 | make pnr |
| Routed units proved equal to their synthesized modules | 5 of 5 | | make pnr-eq |
| Control outputs of the netlist known after reset from X | 10 of 13 | 13 of 13 | make gate-reset |
| Formal proofs | 7 of 7 tasks pass | | make formal |
| Line / branch coverage over the RTL, suites run one by one, not every suite of the set | 79.3% / 76.1% | at least 90% | make coverage |

The layout figures were taken on a netlist from before the last changes to
the equalizer, channel estimator, header removal and acquisition. The missed figures are listed in the known issues.

## Known issues

doc/known_issues.rst lists every failing test, missed target and feature not
yet built.
