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

The tests that fail on the current design are listed in the table below. The
top-level stream suites were run compiled by make test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - top_ppm_fast.tuner_100ppm_fast, top_ppm_slow.tuner_100ppm_slow
     - Every packet is flagged with the tuner 100 ppm off. The acquisition
       replay finds a header 4,201 (or 4,199) symbols after the last one, and
       the frame processing replays differ from there. The cause is not
       established.
   * - top_tuner_reset.tuner_reset_mid_traffic
     - Every packet after the reset is correct, but the acquisition and frame
       replays are not built to span a tuner reset and report differences.
   * - top_echo.echo_0db_40us
     - Every packet is flagged with a 0 dB echo at 40 us at PN945. Long
       echoes need iteration 2, which is not built.
   * - top_codeword_fail.codeword_fails_are_flagged
     - A flagged packet of a codeword that failed leaves the TS port with a
       first byte other than 0x47, which the harness asserts against. The
       outer decoder specification does not say whether the sync byte of a
       flagged packet is restored.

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
     - 93.6% (make synth)
     - Only the demapper, the deinterleaver and the control unit shrink in
       the small build. The 75% needs smaller LDPC, correlator and transform
       datapaths in the small build, which is an architecture change not yet
       made.
   * - Core clock 604.8 MHz at the slow corner before layout
     - -148.1 ps large, -232.6 ps small (make synth)
     - After two rounds of pipelining the paths still failing are the
       ready from the LDPC input into the demapper's gearbox, the channel
       estimator's noise and mean products and the sweep compare, the
       engine's 3- and 5-point kernels and pass scaling, the Farrow operand
       multiplexer, the lone 12 x 12 multiplies of the acquisition
       correlator, the equalizer's reciprocal, and the deinterleaver's
       timeout expiry. Synthesis builds ripple adders to its own layout
       estimate, so stages with carry chains over about 24 bits fail, and a
       unit's worst slack moves by up to 150 ps from run to run. No place
       and route run exists yet.
   * - On-chip SRAM at most 1.5 Mbit in the large build
     - 1,665,408 macro bits in 305 macros (make synth)
     - The acquisition delay line, the channel estimator's window,
       correlation, tracking and autocorrelation memories, the H store, the
       permutation table, the deinterleaver's write buffers and the LDPC
       shift table are not yet repacked to the macro widths. The proposed
       packing saves about 297 kbit. 305 macros are more than a floorplan of
       this block can hold well.
   * - Equalized MER within 0.5 dB of the floating-point model at 25 dB
     - met on AWGN and two-path, 6.5 dB short on the dense channel
       (make models)
     - At a tap threshold factor of 64 the -15 dB path at lag 71 of the dense
       profile is missed, and at 48 the AWGN case picks up spurious taps.
       The MER is not yet measured at the top level by a named target.
   * - Lock including SI within 30 frames from +-150 kHz
     - frame sync after 3.08 frames, carrier within 1 Hz after 11.5 frames
       at PN420 (make test-acq)
     - SI lock is not measured at the top level, and the carrier stages have
       been run to lock at PN420 only.
   * - Serial path of one frame within the frame time
     - not measured
     - The frame sequencer does not overlap frames, and the channel
       estimator's correlation step takes up to 141,564 cycles at PN945
       against its budget of 72,000 (make test-chest).

Features not built
==================

The features below are not built yet.

* Header removal: the iteration-2 steps (decision read, window load, echo
  read) and the cleaned window toward the channel estimator, so MODE.TWO_ITER
  must stay clear.
* Equalizer: the read-modify-write passes (slice, multiply by H, multiply by
  W) in RTL. They are specified and modelled, but the engine's
  read-modify-write port has no exponent field and slicing needs the inverse
  permutation. Slicing each symbol with the mode of the frame it was mapped
  in is not built either.
* The single-carrier path and the mode change at the top level.
* Deinterleaver: small M with a long DRAM latency does not keep the symbol
  rate (M = 3 at 1,000 cycles takes about 7.5 cycles per symbol, make
  test-tdi).

Weaknesses
==========

The weaknesses below were found by the unit testbenches, the top-level
testbench, synthesis or reasoning.

* Carrier: the frame processing has no carrier correction of its own, so the
  decode holds only while the residual offset that acquisition leaves stays
  below about 100 Hz. A model run gives an MER of 13.6 dB at 75 Hz and 7.9 dB
  at 150 Hz, where 16QAM fails. The medium and alias stages can recover a
  coarse error of at most 44 kHz at PN420 and 22 kHz at PN595 and PN945.
  Frames received before the medium and alias stages finish carry the
  coarse error (2 to 3 kHz rms at 25 dB), which before frame sync holds only
  when CONFIRM_FRAMES is at least MEDIUM_AVG_FRAMES + 2.
* Reset values: M resets to 240 and is always taken from MODE.TDI_M, never
  from the system information, so software must write M when the stream
  uses another depth. LDPC.RT_ABORT resets set, while the stream tests run
  with it clear.
* Acquisition: the state machine and the ring writer have no model. Only the
  first front-end loss within 1,023 symbols is marked, and a loss near a
  header start can also mark the neighbouring frame.
* Channel estimator and header removal: clearing the enable withdraws a tap
  or load word on offer without a transfer, against the stream rule. A
  second correlation in one frame restarts the tracked taps. Tap tracking is
  off at reset because the residual carrier offset turns the taps between
  frames.
* Deinterleaver: timeout stamps are 17 bits, so a burst older than 65,536
  ticks left over from a time with TIMEOUT = 0 can be measured short. Short
  branches still use DRAM.
* LDPC decoder: the table check does not detect a block column repeated
  within a layer.
* Outer decoder: a BCH word that fails only the generator check keeps its
  corrections.
* Memories: the macro models hold their read data until the next read, and
  the wrappers rely on it; the platform's timing models do not specify it.
  Synthesis reads no macro timing, so paths to and from the macro pins are
  not timed.
* CI time: make -j8 test took 37 minutes of wall time in the last run,
  above the half-hour aim, with synthesis lint, the model checks and the
  mutants running beside it on the same eight cores. The top-level stream
  suites take most of it, and about 72% of their CPU time is spent in the
  Python bus models.
* Formal: the deinterleaver's cover_b4 proof reached its cover at step 58 of
  64 and did not finish writing its trace within 30 minutes.
* Specifications leave open: frame ring samples before the first header
  after reset, a frame ring write and release in one cycle and the
  single-carrier use of the permutation.

Mutants
=======

Thirty one-line RTL faults were drawn once across the units and committed in
dv/mutants/mutants.tsv before any run. M23 left the table because its line
was rewritten when the acquisition gained its medium stage, and two rows
(M31, M32) were drawn in its place by the same script. make mutants runs
every row that names a catching test, four rows at a time, and then runs the
equivalence checks of the rows marked equiv, together with their control
faults (dv/mutants/README.rst describes both). An error line of the simulator
during a run counts as a failure, as it does in make test.

The state of each row is given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rows
     - State
   * - M01 to M16, M19, M20, M22, M25, M28 to M30
     - Killed by the test named in their row, or by the whole suite (M08).
   * - M17, M21
     - Proved equal to the RTL by k-induction on a miter of both copies,
       unbounded from reset. The register that each changes is written
       before it is read.
   * - M18
     - Proved equal to the RTL by eqy.
   * - M24, M26
     - Equal to the RTL for 40 cycles from reset only. Their k-induction did
       not finish within 30 minutes. A first sample that arrives late after
       reset is not covered.
   * - M27
     - Waived. The default arm of the twiddle table is reached only for an
       exponent of 3,780 or more. The pass keeps it at 3,658 or less only
       while its configuration stays fixed for the whole pass, which the
       engine guarantees. A proof needs the engine with its 3,780-word RAM
       and was not attempted.
   * - M31, M32
     - Survived every test of their units' suites (run.py --find). M31
       changes the reset value of the reciprocal's valid chain and M32 that
       of a pass index. Neither has a test or a proof yet.

Checks not yet run
==================

Line and branch coverage (make coverage builds one suite in Verilator and was
run by hand on four short top-level tests only), the formal proofs in CI,
place and route, equivalence checking and gate-level simulation have not been
run as make targets. The formal proofs under formal/ were run by hand (sby).
The protocol model of the deinterleaver's DRAM traffic (make model, outside
CI) passes. Its cycle-by-cycle pipeline model is not written.
