============
Known issues
============

.. sectnum::

Every failing test, missed target, feature not yet built and weakness known
to the team is listed here, one line and reason each. A failing test listed
here is also named in dv/known_failures.txt, so that it stays in the suite
without failing CI.

Failing tests
=============

The tests that fail on the current design are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - top.decode_mc_16qam_pn420
     - No TS packet leaves the block. Every LDPC codeword fails at 15
       iterations. The replays of acquisition, frame ring, tap lists, engine
       loads, deinterleaver, demapper and LDPC decoder agree with their models,
       but the equalized symbols differ from the chained models on every
       frame. No specification gives the body's level relative to the header
       through the channel estimator, the engine and the equalizer, and the
       chained models put the body about 61 times (the square root of 3,780)
       too high, so the symbols saturate.

Missed targets
==============

The targets of the requirements that are missed or not yet measured are
listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Target
     - Best figure
     - Reason
   * - Small build at most 75% of the large build's standard-cell area
     - 97.6% (make synth)
     - Only the demapper and the deinterleaver shrink in the small build.
       Reaching 75% needs smaller LDPC, correlator and transform datapaths in
       the small build, which is an architecture change not yet made.
   * - Core clock 604.8 MHz at the slow corner
     - -352 ps worst setup slack before layout (make synth)
     - Paths in the echo lanes of header removal, the counter clear of
       control, the 9-point kernel of the engine, the acquisition CORDIC, the
       MMSE, the AGC, the ghost cancellation and the deinterleaver's branch
       state miss before layout repair. No place and route run exists yet.
   * - Equalized MER within 0.5 dB of the floating-point model at 25 dB
     - not measured
     - The chain does not run end to end.
   * - Lock including SI within 30 frames from +-150 kHz
     - 3.1 frames without SI (make test-rx)
     - The medium and fine carrier stages are not built and SI lock is not
       reached at the top level.
   * - Serial path of one frame within the frame time
     - not measured
     - The frame sequencer does not overlap frames. The engine alone takes
       49,197 cycles for the one-iteration multi-carrier list and 152,983 for
       the two-iteration list (make test-fseq), and the channel estimator's
       correlation step takes up to 141,564 cycles at PN945 against a budget
       of 72,000 (make test-chest).

Features not built
==================

The features below are not built yet.

* Acquisition: the medium carrier stage from the cyclic-extension
  correlation, the second-order fine carrier loop, and the alias test of the
  medium estimate against a stored header for a 0 dB echo at 40 us.
  Acquisition does not react to FIFO overflow or a sample gap, because it has
  no port for those events.
* Header removal: the iteration-2 steps (decision read, window load, echo
  read) and the cleaned window toward the channel estimator. The sequencer's
  two-iteration lists therefore hang at the top level.
* Equalizer: the in-place slice, multiply-by-H and multiply-by-W passes,
  which return the words unchanged. The single-carrier path and iteration 2
  do not work. A pass also cannot return a block exponent, so the ports need
  an exponent from the equalizer to the engine before these passes can be
  built.
* Equalizer: slicing each symbol with the mode of the frame it was mapped in.
* Demapper: 32QAM, whose symbols are consumed with no output.

Weaknesses
==========

The weaknesses below were found by the unit testbenches, the top-level
testbench, synthesis or reasoning.

* Reset values: MODE.TWO_ITER resets to two iterations, whose job lists hang
  because iteration 2 is not built, and the reset header search threshold
  lies above the correlation peak of the team's test streams, so the receiver
  never locks with reset values. Software must clear TWO_ITER and lower the
  threshold, as the top-level tests do.
* PN595: acquisition and the channel estimator treat the PN595 header as 595
  symbols without cyclic extensions, while the header table holds
  42 + 511 + 42 symbols, so no noise estimate is made at PN595.
* Specifications leave open: frame ring samples before the first header after
  reset, a frame ring write and release in one cycle, the MER of an error-free
  frame, the 32QAM bit labelling and the single-carrier use of the
  permutation. The deinterleaver specification states the output order per
  visit in a way that holds only for branch 0.

* Time deinterleaver: M is taken from the input frame's mode rather than the
  mode register. Branches of depth 17 to 48 use DRAM although they would fit
  on chip. The timeout measures the time since the last response, not the age
  of each transaction. A DRAM that never answers leaves a restart draining
  until reset. At M = 3 with a 1,000-cycle DRAM latency a symbol takes about
  7.5 cycles, which backpressures the equalizer.
* Channel estimator and header removal: clearing the enable withdraws a tap or
  load word on offer without a transfer, against the stream rule. The noise
  variance is not measured at PN595. A second correlation in one frame
  restarts the tracked taps.
* Outer decoder: a codeword start that does not fall on a BCH word boundary is
  not realigned. A failed BCH word keeps the corrections it found.
* LDPC decoder: a shift table outside the limits (more than 40 circulants per
  layer or 440 per rate) is not detected.
* Control: the QAM field of the small build accepts 4QAM-NR and 32QAM.
* Memories: the outer decoder holds about 38 kbit (the plan's table says 14),
  acquisition about 43 kbit (12) and the LDPC decoder 353 kbit (345). The
  total of 1.30 Mbit stays within the limit. Fourteen one-read one-write
  wrappers are larger than the platform's largest two-port macro and five
  wrappers are wider than the widest one-port macro, so the RAM wrappers do
  not yet map to macros.
* Synthesis lint warns that reads of RAM wrappers and arrays whose depth is
  not a power of two can pass the end. The addresses are wrapped or guarded
  in the RTL.
* CI time: the acquisition, receiver and small-build deinterleaver suites
  take 12 to 20 minutes each, above the ten-minute aim.

Mutants
=======

Thirty one-line RTL faults were drawn once across the units and committed in
dv/mutants/mutants.tsv before any run. Seventeen are killed by the test named
in their row, or by the whole suite where the row names a suite alone (M08,
whose named test passes when it runs alone), and make mutants runs each of
them against that test or suite. An error line of the simulator during the
run counts as a failure, as it does in make test. The other
thirteen are open and are listed in the table below. They are named by make
mutants and not run.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Rows
     - State
   * - M02, M04, M10, M15, M20
     - The first run of their unit's suites ended at the wall-clock limit,
       which is no kill. The deinterleaver and LDPC suites have since had a
       simulated-time watchdog added to every test, and the rerun of M02,
       M04, M15 and M20 against it had not finished when this list was made.
       The transform engine's suite has no watchdog yet (M10).
   * - M09, M17, M21, M24, M26
     - Survived. Each changes the reset value of a register that the unit
       writes before it reads it, so the fault is probably equivalent, but
       no equivalence proof has been run.
   * - M18, M27
     - Survived. M18 changes the default of a combinational variable that
       every path assigns, and M27 the default of a constant table whose
       index never leaves its range. Both are probably equivalent, with no
       proof run.
   * - M22
     - Survived. The negative saturation bound of the header echo in header
       removal is never reached by the header removal tests, which need a
       test with an echo that saturates.

Checks not yet run
==================

The long top-level suite (make test-top_long: resets, enable, mode change,
AXI errors and stalls, 100 ppm clock offsets and lock at 150 kHz over many
frames) has not been run, because each test takes 20 minutes to over an hour.
Fixed-point models of acquisition's search and loops, the frame sequencer,
the read-modify-write passes, iteration 2, single carrier, 32QAM and NR are
not written.

Line and branch coverage, the formal proofs in CI, place and route,
equivalence checking and gate-level simulation have not been run as make
targets. The formal proofs under formal/ were run by hand (sby) and passed.
The protocol model of the deinterleaver's DRAM traffic (make model, outside
CI) passes. Its cycle-by-cycle pipeline model is not written.
