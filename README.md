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
and PN945 with two iterations (at PN945 also in 32QAM and 4QAM-NR) and a
-6 dB echo at the end of the PN945 span with one and two iterations, with
every unit boundary checked bit for bit against the reference model. Lock
from +-150 kHz, changes of constellation, rate, M and header mode signalled
in mid-stream, a single frame whose SI signals another M, core and tuner
resets alone, a cleared enable at any point (an equalizer readout and a
codeword held by the LDPC decoder included), which reaches idle within the
bound of the interface specification, AXI write and read errors, stalls, a
DRAM that never answers followed by a core reset, cocotbext-axi's AxiRam as
the DRAM, a noise burst whose codewords fail and leave flagged, a TS
consumer stopped for three frames, a TS grid slip, the LDPC real-time budget
at 64QAM rate 0.8 and every interrupt cause pass at the top level. Every
stream with a disturbance checks that the packets sent equal those
delivered plus those counted lost. The small build decodes end to end at
M = 240 in a long run outside CI. A carrier step of 100 Hz with a 60 degree
phase step after lock decodes with every packet correct. The missed targets
listed in the known issues are not met.

```
adc --> [frontend] --> [acq] --> [fring] --> [chest] <--> [hdrrm]
                                                |            |
                                                v            v
 TS <-- [outer] <-- [ldpc] <-- [demap] <-- [tdi] <-- [eq + fdi] <--> [xform]
                                             |
                                        AXI4 (DRAM)
          [ctrl]: APB4 registers and tables, counters, irq, lock
```

## Release 1.0

This is release 1.0. It holds every feature of the requirements (section
Features below), make test passes with no listed failure, and no data
corruption or hang is known. Its figures are given in Measured results, each
with the make target that measured it, and it ships with the missed targets
and weaknesses of doc/known_issues.rst, chiefly these:

* The equalized MER misses the 0.5 dB bound on the 0 dB echo at PN420 and
  the long PN945 echo in both carrier modes, and on multi-carrier Doppler,
  by 0.6 to 5.4 dB. The model chain meets it from ideal samples on
  every channel, so the losses lie in acquisition and the frames after lock.
* The core clock misses by 2.1 ps in the large build and 164.9 ps in the
  small build before layout, and the LDPC decoder misses setup by 737.2 ps
  after layout. Every unit routes with no router violation, and the other
  twelve meet both corners.
* The small build takes 93.5% of the large build's area against 75%.
* The synthesized netlist is not proved equal to the RTL, and no top-level
  stream runs on the netlist.
* CI took 19.1 minutes on eight cores and 58.0 minutes on two CPUs, within
  the aim of 60 by only 2 minutes.

## Changes since release 1.0

The changes below close or narrow misses of release 1.0. No feature was
added or taken out.

* Timing: the failing paths of release 1.0 (the LDPC decoder's read and
  write phases, header removal's echo input and load rotation, acquisition's
  carrier integrator and timing-lock sum, the phasor iteration, and the
  channel estimator, engine, equalizer and front-end paths that failed in
  some runs) are pipelined or restructured with the same results, and
  synthesis aims at 95% of the period. Both builds meet the core clock
  before layout with the 8% margin (make synth).
* Layout and equivalence: make pnr synthesizes each unit alone with its
  port budgets, lays out all thirteen units and proves each routed unit
  against its own RTL, with the inner stages of the unit's synthesis as
  hints to the proof. Every unit routes clean and
  meets setup and hold at both corners, and dld_top timed from the routed
  units meets both corners. The fast corner's missing
  XOR2 and XNOR2 arc group leaves no hold path untimed (synthesis document,
  section Fast-corner arcs of XOR2 and XNOR2).
* Netlist simulation: make gate-stream runs one top-level stream on the
  large build's netlist in two states from a random start, at the ports
  only.
* Formal: the deinterleaver's visit and pointer arithmetic is proved
  unbounded at 52 branches for every M from 1 to 720, beside the bounded
  data-path proofs. The top-level streams count the cover points of frame
  sync, codewords and AXI pauses, so every cover point of the test plan is
  hit.
* Lock: the lock output and STATUS.LOCK now also need the fine carrier loop
  locked, the MER register counts frames that end in lock, and a receiver in
  frame sync without lock for ACQ_SEARCH.RELOCK_FRAMES frames (reset 12)
  returns to acquisition and counts it in CNT_RELOCK. The fine loop takes
  its first update one frame earlier where the alias test keeps the NCO.
* Channel estimator: the noise variance starts at 2^-12 of the tap power
  (a body SNR of about 18 dB) until the first estimate after reset or a
  cleared enable, so no frame is equalized without a noise term. A lag is
  taken as a tap candidate only if it also reaches the threshold factor
  times the mean magnitude around its group of 32 lags, so the body data
  that the late lags of the header window reach no longer gives false taps
  at high SNR, which cost three codewords of a 64QAM frame at 18.5 dB. A
  tap threshold weighted by the square root of the lag was tried and not
  taken.
* Area: the large build takes 59,481 um2 and the small build 47,895 um2 of
  standard cells (make synth), against 73,708 and 68,896 in release 1.0.
  Every unit but the deinterleaver was reduced with the same values and
  cycles at its ports: the engine shares its 9- and 15-point kernels, the
  channel estimator and header removal hold only each mode's header
  symbols, the decoder rotates its APP words per chunk, the multiply-by-H
  pass takes the MMSE products, and registers that only carry
  valid-qualified data lose their reset. The correlator window sits on
  macros for half its lanes in the large build, and the small build holds
  the whole window, the SI tables and header removal's header copy on
  macros, because only the large build has an SRAM limit. The correlator
  keeps its differences in 11 bits.
* Lost packets: the outer decoder counts in CNT_TS_DROP the packets freed at
  a loss of TS sync and those passed over until the next lock, exact while
  the packet grid does not move. Every stream with a disturbance checks the
  packets against that count (verification plan, section Packet ledger),
  and the unit replays restart after a core reset or a stop.
* Low SNR: make threshold finds each tested mode's decoding threshold in the
  floating-point chain and plays the top level at 1 dB above it.
* Frame timing after an enable: the look-back floor is the search peak
  taken to the present AGC gain, and a look-back path is dropped by any
  later result of the first window above 8/5 of it. A search peak taken
  while the AGC still raises its gain no longer lets the next frame's
  partial peak move the frame timing one PN period early, and a strong
  input pulled down from unity no longer keeps the timing on the echo of a
  0 dB echo, where every codeword failed while locked.
* Deinterleaver restart: no AXI address is loaded in the cycle that decides
  a restart or a stop, so the drain raises none.
* Resampler and timing loop: the resampler applies each timing step to the
  two spacings after an on-time output, so a step no longer counts for one
  or three spacings at an input phase slip, which cost 0.9 dB of MER at
  100 ppm. Until frame sync the timing loop runs at four times its gain,
  and a search span is restarted when the loop moves the symbol instants
  by a quarter symbol, counting the integrator's change once the loop has
  held frame sync, so a core reset at any input sample phase is followed
  by lock within about 6.6 frames and a tuner reset at any sample shift
  within about 5.6.
* Stop: acquisition's ring write and events and the matched filter's
  output are gated with the enable, so no word is offered in the first
  cycle of a stop. The demapper clears its NR group, input queue and LLR
  pipeline while stopped, so a stop in a 4QAM-NR stream reaches idle. A
  frame lost before the first SI decision leaves the equalizer in the mode
  of its own tag.
* Layout constraints: each unit port takes its share of the period from
  the timing of dld_top, and the tuner FIFO's crossings are bounded to one
  core period. make pnr-top times dld_top from the routed units with their
  extracted parasitics at both corners.
* Documents: the reset values of AGC_GAIN, TBL_RRC and TBL_OUTER, the legal
  values of RELOCK_FRAMES (0, or 6 to 15), the first sample after a tuner
  reset, unused table bits, the DRAM writes of a deinterleaver fill and the
  order of an AXI retry are given.

The present design still misses these targets, among those that
doc/known_issues.rst lists:

* The equalized MER misses the 0.5 dB bound on two channels, the 0 dB echo
  at PN420 and the long PN945 echo in multi-carrier (0.89 and 0.83 dB
  short).
* One restart test of make test fails and is listed: a receiver start at
  the timing loop's unstable zero (frame sync 0.09 frame later than the
  test's bound).
* Multi-carrier 4QAM rate 0.4 locks but decodes no codeword 1 dB above the
  floating-point threshold, and decodes from 1.5 to 2.0 dB above it.
* The small build takes 80.5% of the large build's area against 75%, and
  four large and seven small units are over their area budgets, so make
  synth fails.
* CI on a clean clone with an empty HOME took 35.1 minutes on the
  eight-core machine (5,642 CPU seconds), beside make mer and the netlist
  stream, and was not measured on two CPUs.

## Features

The features below are built and each is checked by its unit testbench.
The top-level suites (doc/verification.rst) run them together.

| Unit | Built and tested |
| --- | --- |
| frontend | 16-deep asynchronous FIFO with joint two-domain reset, read at one sample per 8.5 cycles at the nominal resampler step and at least one per 16 at every step, multiplier-free half-band filter ahead of the resampler, AGC, cubic Farrow resampler, NCO, 129-tap loaded RRC filter |
| acq | Lag-1 differential header search on 11-bit differences in all three header modes with a threshold relative to the input energy, frame timing on the earliest strong path that passes a coherent check against the PN core, frame sync and loss (a missed header also loses the frame before it), coarse, medium and fine carrier stages with the alias test, timing loop with a level-independent lock rule, AGC held over each expected header, timing loop, AGC and fine carrier loop held through noise bursts, restart at a front-end loss or sample gap, return to the search after a register-set number of frames in frame sync without lock, ring writer with each frame's committed mode in its tag |
| fring | 12,288-sample frame ring, write priority, two read ports, frame announcements, overrun |
| chest | Header span copied from the ring, correlation on 32 lanes with the autocorrelation table built in the same pass, ghost cancellation, threshold on the mean and on the local correlation level of each group of 32 lags, 128-tap list, IIR tracking refined by the second correlation, noise from header pairs clear of every path, from the header residual with the taps' error projected out, or from the cleaned window's pairs once window steps ran in both previous frames, with a start value from the tap power until the first estimate, common carrier phase between frames, SNR |
| hdrrm | Header echo synthesis, head correction and tail restoration, iteration 2 (decision memory, decision window, data echo and cleaned header window), first body load and decision window turned by the common phase, phase of the next header region removed before the tail is restored |
| xform | One in-place 3,780-point engine, forward and inverse, Winograd kernels of 3, 4, 5, 7 and 9, block floating point, read-modify-write passes, frame sequencer for both carrier modes that takes the next frame's correlation beside the final readout |
| eq, fdi | MMSE with CSI and exponent folding, H store scaled to the CFR peak, slice, multiply-by-H and multiply-by-W passes with the pass exponent returned to the engine and saturated, slicing of every constellation (32QAM cross, 4QAM-NR as 4QAM) with the mode of the frame each symbol was mapped in, single-carrier output and time-domain slice with a per-frame CSI, SI decoding over 64 patterns with a new M confirmed over EQ.SI_M_CONFIRM frames, MER, loaded frequency deinterleaving and its inverse, time-order bypass for single carrier |
| tdi | 52-branch convolutional deinterleaver in DRAM, M from 1 to 720 taken from each frame's mode (the SI in automatic mode) with a restart at a new M, branches of up to 63 words held on chip, 16 reads and 16 writes outstanding, error retry, exact per-burst age timeout, bounded drain and hung-DRAM report, clean restart |
| demap | CSI-weighted max-log LLRs for 4, 16, 32 and 64QAM, 4QAM-NR over 256 loaded codewords, codewords that straddle symbols and frames, codeword phase search whose count restarts at a switch, symbols and gearbox dropped on a cleared enable |
| ldpc | Layered offset min-sum QC-LDPC decoder, P = 16 in both builds, loaded shift tables for three rates checked against the limits and for repeated columns, zero-syndrome termination with the stable-decision rule, real-time abort after a per-codeword cycle budget, codewords dropped on a cleared enable |
| outer | BCH t = 1 or 2 with loaded polynomials, realignment at every codeword start, failed words left uncorrected, descrambler, TS sync confirmed over OUTER.TS_CONFIRM sync bytes with the confirmation window held in the FIFO, flywheel on sync bytes of failed codewords only, packets lost at a loss of TS sync counted at the next lock, 0x47 on every packet, 24-packet output FIFO, packet flags low while no byte is offered |
| ctrl | APB4 register file, shadowed mode registers, table windows, interrupt, counters, lock from frame sync, SI and the fine carrier loop, small-build refusal of absent constellations |

Two builds share the RTL. rtl/dld_large.f is the full design and
rtl/dld_small.f the cost-down build (multi-carrier only, M = 240, no 32QAM or
4QAM-NR). RAM wrappers over 4,096 bits are built from the platform's SRAM
macros, with the team's own simulation models of the macros.

## Use

The test command is

```
make lint test elab models coverage formal mutants
```

It lints both builds, runs every cocotb suite (the top-level and long unit
suites and most unit suites in the simulator's compiled mode), reads both builds through synthesis
lint, runs the reference model's self-checks, measures line, branch and
cover-point coverage of the unit suites in Verilator beside the cover-point
counts of the top-level streams, runs every SymbiYosys
proof, runs each drawn RTL fault (dv/mutants) against its catching test and
checks the equivalent ones. It needs Verilator, slang, SymbiYosys and eqy,
GNU time, ccache, the simulator and the synthesis tool named in
tools/README.rst, and the Python packages of dv/requirements.txt. CI runs
the same steps through .ci/run. `make test-NAME` runs one suite and
`make speed` reports the simulated cycles, wall and CPU seconds of every
suite from its last run. The stream tests load the tables through the
harness's table loader and end once the chain has drained, and its units
report idle, after the last sample.

Outside CI, `make variants` runs thirteen streams that repeat a CI stream
with another iteration count, input level, constellation, header mode, field
value or DRAM model, `make soak` runs the 100 ppm tuner streams, `make lock` and
`make mer` measure frames to lock and the equalized MER at the top level
over the channel set in both carrier modes, `make bounds` prints the
floating-point chain's figures, `make mer-stages` tabulates the model
chain's MER with one stage at a time in floating point, `make throughput`
measures frame times, `make threshold` finds the decoding threshold of four
modes in the floating-point chain and plays each at the top level 1 dB above
it, `make long-streams` runs a TS grid slip, a DRAM stall
absorbed without loss and three stops, `make small-decode` plays 192 frames of
the small build through the whole deinterleaver delay, `make synth`
synthesizes both builds and tabulates area, flops and memories, `make
synth-unit SYNTH_UNIT=name` synthesizes one unit, and `make model` checks the
protocol model of the deinterleaver's DRAM traffic. `make pnr` lays out the
large build unit by unit on ASAP7, because it is far past 40,000 cells: each
unit is synthesized alone, with each unit port given its budget from the
timing of dld_top (make pnr-budgets), taken from floorplan to the final
report under the stock OpenROAD-flow-scripts, from one flow configuration
and one SDC in pnr/ (PNR_UNITS picks the units, all thirteen by default),
and proved equal to its own RTL with the stages of its synthesis as hints, `make pnr-top` times dld_top from the routed units and their extracted
parasitics,
`make synth-eq` proves the whole netlist against the RTL, `make gate-reset`
runs the large build's netlist from X through reset, and `make gate-stream`
runs one top-level stream on that netlist at its ports. tools/README.rst names the tools
behind each step.

| Path | Content |
| --- | --- |
| rtl/ | RTL, one folder and file list per unit, one file list per build |
| dv/ | unit testbenches, bound checkers, top-level harness, netlist reset bench and stream test, Python models, mutants, coverage rules |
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
| LDPC at the top level, 64QAM rate 0.8, PN420, reset values | no codeword aborted, 66 of 66 packets correct | | make test-top_realtime |
| Front-end input rate, sustained | one sample per 16 cycles or faster | one per 16 | make test-frontend |
| Frames to lock including SI at +150 kHz, PN420 | 5.7 | at most 30 | make test-top_lock |
| Frames to lock including SI and the fine carrier loop, ten cases over +-150 kHz, 100 ppm, the three header modes and the 0 dB echo | 5.7 to 8.2 | at most 30 | make lock |
| Residual carrier left to the fine loop at its first update, same cases | -19 to +11 Hz | | make lock |
| Lock again after a carrier step of one frame rate, which leaves frame sync with every SI failing | 18.7 frames after the step, one return to the search | at most 30 | make lock |
| Decoding threshold, top level against the floating-point chain: multi-carrier 4QAM 0.4 PN945 / 16QAM 0.6 PN420 / 64QAM 0.8 PN420, single-carrier 4QAM 0.4 PN945 | 1.5 to 2.0 / 0 to 0.5 / 0 to 0.5 / 0 to 0.5 dB above 1.75 / 9.00 / 19.75 / 3.25 dB | | make threshold |
| Lock from +150 kHz and decoding with no unflagged wrong packet at 1 dB above the floating-point threshold | 3 of 4 modes (multi-carrier 4QAM 0.4 locks and decodes no codeword) | 4 of 4 | make threshold |
| Tuner clock 100 ppm fast and slow, 30 frames | 144 of 144 packets correct each | | make soak |
| Small build end to end at M = 240, 192 frames (before the frame ring's banked writes) | 102 of 102 packets correct, lock after 5.7 frames | | make small-decode |
| Equalized MER at the top level against the floating-point chain, 25 dB, frames in lock, multi-carrier: AWGN / two-path / dense / 0 dB echo at 40 us PN945 / 20 Hz Doppler | 24.40 vs 24.58 / 22.01 vs 22.10 / 16.58 vs 16.68 / 13.31 vs 13.44 / 22.58 vs 22.70 dB | within 0.5 dB | make mer |
| Same, single carrier | 24.40 vs 24.61 / 21.93 vs 22.08 / 16.07 vs 15.03 / 13.35 vs 13.47 / 22.88 vs 22.65 dB | within 0.5 dB | make mer |
| Equalized MER at the top level against the floating-point chain, 0 dB echo at 40 us at PN420, multi-carrier / single carrier | 12.90 vs 13.79 / 13.50 vs 13.89 dB | within 0.5 dB | make mer |
| Equalized MER at the top level against the floating-point chain, long PN945 echo, multi-carrier / single carrier | 16.37 vs 17.20 / 17.29 vs 17.44 dB | within 0.5 dB | make mer |
| Equalized MER at the top level against the floating-point chain, multi-carrier PN945 64QAM rate 0.6, two iterations, 27 dB, transmitter 100 ppm slow, frames in lock | 25.71 vs 25.97 dB | within 0.5 dB | make mer |
| Equalized MER, model chain against the floating-point chain from ideal samples, every channel in both carrier modes | within 0.25 dB | within 0.5 dB | make mer-stages |
| Serial path of one PN420 frame, one iteration, worst of 11 frames | 68,327 cycles | at most 336,000 | make test-top_counters |
| Channel estimator step at PN945, two paths / 120 candidates | 34,740 / 51,049 cycles | at most 72,000 | make test-chest_span |
| Frame time with frames back to back, worst list at PN945: multi-carrier one / two iterations, single carrier one / two | 129,873 / 258,365 / 147,047 / 295,598 cycles | at most 378,000 | make throughput |
| Cleared enable to STATUS.IDLE, stops in an equalizer readout, with a codeword in the decoder and between readouts, against the interface specification's bound of 40,000 | 4,111 / 3,084 / 8,219 cycles | | make long-streams, make test-top_stop_decoder |
| Small / large standard-cell area | 80.5% | at most 75% | make synth |
| Standard-cell area, large / small build, memories in flops included | 59,481 um2 in 83,839 flops / 47,895 um2 in 63,396 flops | | make synth |
| On-chip SRAM, large build, counted as macro bits | 1,499,584 bits in 220 macros | at most 1.5 Mbit | make synth |
| Worst setup slack at the slow corner before layout, macro pins timed, 8% margin on paths between registers, large / small | +99.0 / +84.9 ps | 0 | make synth |
| Units laid out with every net routed, no router violation and no negative slack at both corners, each unit synthesized alone with its port budgets from the timing of dld_top | 13 of 13 (worst setup slack at the slow corner 70.1 ps, fdi; worst hold slack at the fast corner 13.3 ps, fring) | 13 of 13 | make pnr |
| dld_top timed from the routed units and their parasitics, unit trees balanced, setup / hold worst slack at the slow and at the fast corner | +139.4 / +48.7 ps and +882.4 / +13.3 ps | 0 | make pnr-top |
| Routed units proved equal to their own RTL, SRAM macros as black boxes, the stages of each unit's synthesis as hints | 13 of 13 (the longest 102 s, xform) | 13 of 13 | make pnr |
| Top-level stream on the large build's netlist, two states from a random start, 16QAM 0.6 PN420 | 12 of 12 packets correct, end-of-run registers as expected, 1,264 core cycles per CPU second, 44 minutes beside other runs | passes one top-level test | make gate-stream |
| Whole synthesized netlist proved equal to the whole RTL | no answer within 3,000 s on release 1.0, not run again | | make synth-eq |
| Control outputs of the netlist known after reset from X | 13 of 13 | 13 of 13 | make gate-reset |
| Formal proofs, the deinterleaver's visit and pointer arithmetic unbounded at 52 branches for every M from 1 to 720 | 11 of 11 tasks pass | | make formal |
| Line / branch coverage over the RTL, 13 unit suites, the longer ones on test lists | 91.8% / 90.6% | at least 90% | make coverage |
| Cover points of the test plan, unit suites and top-level streams | 34 of 34 hit | each hit or listed | make coverage |

The figures of make synth, make pnr, make pnr-top, make gate-reset, make
gate-stream, make lock and make mer come from the present design and its
netlist. make threshold was run before the new lock rule, make soak and make
throughput on release 1.0, the five streams of make long-streams one at a
time on an earlier design, and make small-decode on an earlier design still.
The missed figures are listed in the known issues.

## Known issues

doc/known_issues.rst lists every failing test, missed target and feature not
yet built.
