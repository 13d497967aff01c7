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
top-level suites were run compiled by make test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - top_echo_modes_pn420.echo_40us_modes_pn420
     - The required 0 dB echo at 40 us at PN420 with two iterations: 0 of
       6 16QAM and 16 of 18 64QAM packets of the counted frames arrive
       correct (make test-top_echo_modes_pn420), while every unit boundary
       matches the model. Before the front end gained its half-band filter
       the same stream decoded every 64QAM packet and 2 of 6 16QAM ones,
       and the 16QAM loss was traced to a carrier phase step of about 62
       degrees between frames 4 and 5, just after lock, which iteration 1
       and the cleaned window follow with the previous frame's H. The
       present loss was not analysed again.
   * - chest.zero_db_echo_40us_pn420
     - The header-residual noise estimate of the ring step runs high when
       the taps carry error from body data in the correlation: 2,425
       against 1,012 at PN420 with a 0 dB echo at lag 302.
   * - top_causes_ts.noise_burst_aborts and outer.payload_sync_false_lock
     - After a noise burst the TS sync search hunts through clean decoded
       words, locks on a 0x47 pattern in the payload 70 bits off the packet
       start that repeats one packet later, and the flywheel bridges two
       wrong sync bytes, so four misframed packets leave unflagged. Every
       failed codeword's packets are flagged, and the decoder and outer
       decoder match their models. The sync rule confirms a lock with one
       sync byte and bridges wrong sync bytes without a flag, so each false
       start while hunting locks with a chance of 1/256. The outer unit
       test reproduces it with a planted pattern. Flagging bridged packets
       or confirming a lock over more sync bytes would need the
       specification's rule that ts_error follows only codeword failure to
       change.
   * - top_codeword_fail.codeword_fails_are_flagged
     - A noise burst 20 dB above the signal over one body. The SI now fails
       and the failing codewords leave flagged (6 flagged, no wrong
       packet), but after the burst acquisition places the next two headers
       one symbol early (4,199 symbols apart) and the frame processing of
       the frame after the lost one then differs from the model, so only 6
       of 12 packets arrive correct. The cause of the timing step was not
       found, and whether it predates the half-band filter and the AGC hold
       over headers was not checked.

   * - top_counters.counters_lock_and_frames
     - One SI decision fails after the silence begins (CNT_SI_FAIL reads 1),
       so lock falls 1.69 frames into the silence, on SI lock, where the
       test expects 3 to 4.5 frames, on frame sync. The SI has needed half
       the magnitude sum of its symbols since the noise-burst fix. Which
       frame failed, and whether lock should fall there, was not looked
       into.

   * - top_echo945_two_iter.echo_125us_two_iter
     - With the -6 dB echo at lag 944 and two iterations, one codeword fails
       after the first correct packet and its 3 packets leave flagged (21
       of 24 correct), while every unit boundary matches the model. On this
       channel the chain's MER is about 8 dB short of floating point (make
       mer), so the margin is thin. The one-iteration case passes.

   * - rx.lock_100ppm_fast_plus_150khz
     - The receiver unit test with the tuner 100 ppm fast at +150 kHz ends
       without timing lock. It first failed in the run after the front end
       gained its half-band filter and acquisition its AGC hold over
       headers, together with other changes to acquisition. The top-level
       suites top_ppm_fast and top_ppm_slow pass. The cause was not looked
       into.

   * - tput_overlap_mc2_pn945 (make throughput, outside CI)
     - Frames at PN945 with two iterations now finish within the frame
       time even with the DRAM stalled in 99.5% of cycles, so no frame is
       taken during its predecessor's readout and the case's premise no
       longer holds. The overlap itself is tested by fseq.readout_overlap.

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
     - 93.2% (make synth)
     - Everything the small build removes by generate (NR, 32QAM, the
       phase search, variable-M arithmetic) is about 4,600 um2 of 67,800.
       The rest of each unit is sized by modes both builds keep. At 16 LDPC
       lanes with the real-time budget the small build alone is 62,797 um2
       (make synth, small build only), 0.926 of the large build's figure at
       32 lanes, so the lane count alone does not close the gap. Every small-build unit but the demapper is
       over its area budget, so make synth fails on the budgets as well.
       Two attempts have been made and the miss stands.
   * - Core clock 604.8 MHz at the slow corner before layout
     - -105.2 ps large, -164.3 ps small (make synth)
     - After three rounds of pipelining the worst paths of the last run
       are the engine's twiddle lookup and products, header removal's data
       products of iteration 2, the NCO products, the channel estimator's
       noise and tracking products, the equalizer's multiply-by-H partial
       products and the acquisition timing and carrier products. A unit's
       worst slack moves by up to 150 ps from run to run, and no place and
       route run exists yet.
   * - On-chip SRAM at most 1.5 Mbit in the large build
     - 1,518,912 macro bits in 210 macros (make synth)
     - The memories were repacked twice and fit at 1,460,288 bits before
       iteration 2 and the slice pass added the decision memory (73,728
       bits) and the inverse permutation (49,152 bits). What remains is
       close to the bits used. The next saving needs the decision memory
       to share a RAM that is idle in its phase, such as the channel
       estimator's window. 210 macros are more than a floorplan holds well,
       and the engine buffer takes fifteen 256 x 32 macros for the bit
       limit rather than two 2048 x 39.
   * - Equalized MER within 0.5 dB of the floating-point chain at 25 dB
     - Top level (make mer): AWGN 24.40 against 24.52 dB and two-path 21.99
       against 22.34 meet it. The 0 dB echo at 40 us (PN945, two
       iterations) gives 12.40 against 13.60, the long PN945 echo 9.54
       against 17.92. Doppler at 20 Hz gives 21.65 against 20.45 on
       different fades. Model chain: 6.5 dB short on the dense channel
       (make models).
     - The front end now filters the input with a half-band ahead of the
       resampler and acquisition holds the AGC over each header, which
       closed the AWGN and two-path gaps (3 dB of folded noise and about
       0.6 dB of AGC pumping). On the long PN945 echo the loss lies in the
       frame processing: the model chain from ideal samples gives 11.2 to
       12.2 dB against 15.6 to 16.1. On the 0 dB echo the first two frames
       after lock are about 2.5 dB low while the second iteration starts.
       The Doppler figure compares different fades and is not like for
       like. At a tap threshold factor of 64 the -15 dB path at lag 71 of
       the dense profile is missed.
   * - Channel estimator step within 72,000 cycles at PN945
     - 61,823 cycles with two paths, 78,101 with 120 candidates (make
       test-chest_span)
     - The successive-cancellation sweeps take K + 1 passes of K + 9 cycles
       for K candidates, so beyond about 85 candidates the step exceeds
       its budget.
   * - Netlist leaves reset with every control output known
     - 10 of 13 known in every cycle, ts_start, ts_error and m_axi_wlast
       unknown in all 2,020 checked cycles (make gate-reset)
     - The three are fields of the words at the head of the outer
       decoder's output FIFO and the deinterleaver's write data FIFO, which
       have no reset. Their valid outputs are low and known. Gating the
       three with their valid, or resetting the head words, would close it.
   * - Netlist passes one top-level test
     - Not run
     - The netlist simulates at about 25 core cycles per second with the
       front end busy (make gate-rate), so the shortest stream test of 2.7
       million cycles would take about 30 hours. The harness also binds
       recorders to internal signals that the netlist does not keep.
   * - Every unit routed with no router violation and no negative setup or
       hold slack at the slow and fast corners
     - ctrl, outer, demap, frontend and xform pass at both corners (make
       pnr).
       acq, chest, eq, fdi, fring, hdrrm, ldpc and tdi leave 360 to 5,380
       router violations (ldpc and tdi also unrouted nets), and fring a
       setup slack of -719.6 ps after global route.
     - Every failing unit holds three or more fakeregfile macros. In fdi,
       the one examined, the violations gather at their pin edges, and a
       wider halo did not cure them. fring's worst path after clock tree
       synthesis passed a write-slot select net of 291 loads. The synthesis
       document, section 6, gives every unit's figures.
   * - Each routed netlist proved equal to its RTL
     - ctrl, outer, demap, frontend and xform are proved equal to their
       synthesized modules (make pnr-eq). The synthesized netlist against
       the RTL of dld_top gave no answer (make synth-eq).
     - Synthesis adds ports to the unit modules, so a unit netlist cannot be
       proved against its RTL alone. The whole-design proof found no relation
       between the registers in 1,893 s, and eqcheck asks for the resets to
       be named in its job, which the job does not do yet. The proof of a
       routed unit against its RTL is therefore incomplete.

Features not built
==================

Every feature of the requirements is built. The targets they miss and their
failing tests are listed above.

Weaknesses
==========

The weaknesses below were found by the unit testbenches, the top-level
testbench, synthesis or reasoning.

* Carrier: the frame processing has no carrier correction of its own, so the
  decode holds only while the residual offset that acquisition leaves stays
  below about 100 Hz. A model run gives an MER of 13.6 dB at 75 Hz and 7.9 dB
  at 150 Hz, where 16QAM fails. The medium and alias stages can recover a
  coarse error of at most 44 kHz at PN420 and 22 kHz at PN595 and PN945.
* Reset values: MODE.TDI_M resets to 240 and is used only while
  CTRL.AUTO_MODE is clear or before the first SI decision. LDPC.RT_ABORT
  resets set.
* Mode commit: each frame carries the mode committed at its header in its
  frame tag, and software has no frame-boundary indication of its own, so
  it must count from the stream to time a write inside the one-frame
  window. The top-level carrier-change test maps headers to sent frames by
  their write cycle, which assumes a ring delay under one frame (reasoned,
  not measured). The acquisition unit test drives a zero mode, so the tag's
  mode path is checked only by the frame ring unit test and the top level.
* Mode changes: the SI threshold is an absolute correlation, so noise far
  above the signal passes it with random modes. One frame whose SI is decided wrongly with another M
  restarts the deinterleaver twice, losing up to 2,652 x M symbols each
  time. At a header-mode change the frame before the change is
  reconstructed with the new header read in the old mode, and codewords
  with symbols in it leave flagged (frames 6 and 7 at M = 1); decoding
  resumed within about 9 frames at LOSS_FRAMES = 4. With HDR_AUTO clear a
  header change needs a stop and a new enable.
* LDPC real-time budget: at the reset iteration limit a codeword stops on
  the limit long before LDPC.RT_BUDGET, so only the unit tests (make
  test-ldpc) stop a codeword on the budget. The hold of the equalizer's
  final readout while a codeword spends its whole budget has not been run
  at the top level. Only lane counts that give an even number of chunks are
  supported.
* LDPC lanes: with the real-time budget, 16 lanes meet the real-time target
  at the top level (make test-top_newuser, test-top_realtime and
  test-top_realtime_limit on an image with DLD_LDPC_LANES at 16), and would
  take about 570 um2 off the decoder. Both builds still take 32 lanes,
  because the memory shapes, macro bits and throughput figures of the
  documents were measured at 32 and were not measured again.
* Acquisition, first path: the lag-1 differential correlation turns two
  overlapping headers into ghosts. With two equal paths 302 symbols apart at
  PN945, a ghost 35 symbols before the direct path can pass 27/32 of the
  peak when the phase between the paths is not near 0 or half a turn (4 to
  10 of 42 frames in NumPy runs made outside the project), and the frame
  timing is then 35 symbols early. In noise the direct path can fall below
  27/32 of the echo's peak (1 of 42 frames at half a turn), and the timing
  stays on the echo. With CONFIRM_FRAMES = 1 a first path more than about
  290 symbols before the search peak at PN945 is found after its header has
  left the delay line, so the first frame after sync is not written. A
  coherent check of each candidate would remove the ghosts.
* Front end: the FIFO read rate max(17/s, 6 + 4/s) cycles is a fit to a
  cycle model of the handshakes ahead of the resampler, checked at 17 steps
  of that model and 3 of the unit test, and not at the crossover near
  s = 2.17. It relies on the NCO taking each resampler output at once.
* Acquisition: the timing loop's gain scales with the square of
  AGC_TARGET. On the long PN945 echo its integrator wanders up to about 0.1
  symbol per 8,400 outputs, and the medium carrier stage left a -1 kHz
  error before the fine loop removed it. A 0 dB echo moves the echoed
  header into the body, which the AGC hold does not cover. The timing loop
  and the state machine have no model, and the
  front-end replay compares only the 7 to 13 outputs before the first
  steering change. Only the first front-end loss within 1,023 symbols is marked.
* Channel estimator: when no header pairs lie clear of every data echo,
  the noise comes from the last W header samples less the header echo
  synthesized from the taps, which reads high when the taps carry error
  from body data (listed above). When no window fits at all the noise
  variance keeps its value, which is zero after reset. That residual pass
  reads every tap for each sample, about W(K + 3) cycles for K taps (up to
  about 8,400 at K = 128). In the last synthesis run the unit's worst path
  is the noise product (-68.7 ps, make synth). Whether the echo accumulate
  path (tap read, lag subtract, header-bit lookup and 25-bit add in one
  cycle) is among the unit's 25 failing endpoints was not checked. The shorter pair windows are noisier (about 12%
  relative standard deviation at 32 pairs). Tap tracking is off at reset
  because the residual carrier offset turns the taps between frames.
* Header removal: the first two-iteration frame after a reset or a cleared
  enable has no decided tail of the previous body, so that body's data echo
  stays in the cleaned window. A word held on offer after the enable clears
  is taken only because the engine's load ready is high in that cycle.
* Equalizer: a slice in 32QAM or 4QAM-NR returns 0 in both carrier modes,
  so iteration 2 cancels no data echo in these constellations. The
  single-carrier slice pass adds about 7,800 engine cycles to the
  single-carrier two-iteration list (188,256 cycles, make test-fseq), and
  its MER gain on the 0 dB 40 us echo at PN945 is below 0.1 dB in the
  model. The multiply-by-H result exponent wraps once the buffer and H
  exponents sum past 19, with no saturation. The history holds four
  constellation changes and no change of M. Symbols mapped in the frame
  being sliced take the previous frame's constellation (72 symbols at M =
  240 on the first frame after a change). The inverse permutation is right
  only for a table that is a true permutation.
* Deinterleaver: at a 1,000-cycle DRAM latency a frame offered one symbol
  per cycle takes 9,659 cycles at M = 2 and 12,113 at M = 3 (make
  test-tdi), stretching the equalizer's final readout by up to 8,333
  cycles, well within the frame time. The formal model checks the local
  ring only inside the write buffer.
* Demapper: the count of decoder results still due in the phase search
  assumes at most three codewords in flight, reasoned from the decoder's
  two channel buffers, and nothing asserts it. The small build keeps the 32QAM codeword split and a gearbox
  sized 16 where 14 would do. The demapper replay of the top-level mode
  tests places a pending phase switch at the decoder's last output beat.
* Specifications leave open or disagree on: frame ring samples before the
  first header after reset, and a frame ring write and release in one cycle.
* Top-level tests: the small build is checked only up to the deinterleaver
  input, because at M = 240 its first output comes after about 170
  frames. Counters of 32 bits and LDPC_ITER_ACC are shown saturating only
  in the control unit test (ctrl.wide_counters_saturate), from counts
  written into the counter registers through the simulator, because no
  register can preload them. The shared stream configuration writes LDPC
  without RT_ABORT, so every stream test but noise_burst_aborts, the
  real-time suites and the top_newuser suites runs with the real-time abort
  off. The harness's slowest TS consumer takes one byte in 256 cycles, so a
  full stop cannot be driven. In the MODEQ_OVF test the restart comes
  before the deinterleaver's first output, so no packet is checked there. A
  DRAM holding every channel for two frames at M = 2 overran no ring, and
  four frames were needed. Cover points are reached by
  construction but not collected. The lead-in frames of the mode streams
  were taken from runs.
* CI time: in the last clean-clone run of .ci/run, make -j8 test took about
  32 minutes of wall time (266 passed, 9 listed failures), above the
  half-hour aim, on a machine that was also running a synthesis job at the
  start. The longest suites are the acquisition and receiver suites, which
  run in the simulator's slower form for the concurrent assertions of their
  checkers, and they finish last.
* Single carrier: MER is checked only on AWGN in the model, and no
  single-carrier case runs in make mer or on multipath at the top level.
  The top-level suites count one or two frames each. The small build's
  saving from removing the single-carrier logic is not measured, and fdi's
  bypass is removed by constant folding rather than a generate block.
* Channel tests: at 100 Hz Doppler every codeword still converges in two
  iterations, and the Doppler at which decoding fails was not sought. The
  channel noise is set against the nominal power, so fading puts the
  effective SNR at about 20 to 23 dB. In the PN945 echo suite lock came
  after 8.3 frames against a lead-in of 8, so a later lock would fail the
  test on timing. In the first frame after a constellation change every
  data symbol mapped in that frame is sliced in the previous constellation
  (2,418 of 3,744 at M = 1), as the equalizer specification says.
* Memories: the macro models hold their read data until the next read, and
  the wrappers rely on it; the platform's timing models do not specify it.
  Synthesis reads no macro timing, so paths to and from the macro pins are
  not timed.
* Layout corners: the fast-corner library has no group for the A-to-Y arc
  of the XOR2 and XNOR2 cells (x1 and x2) that the slow one has, and the
  timer passes it by, as every make pnr log warns. Whether this leaves
  hold paths through those cells untimed at the fast corner was not
  examined. The macros have one Liberty file for both corners.
* Layout budgets: each unit is laid out against port delays of a fifth of
  the period on each side, and dld_top was not laid out whole, so the paths
  between units are not timed in layout.
* Formal: the deinterleaver's cover_b4 proof reached its cover at step 58 of
  64 and did not finish writing its trace within 30 minutes.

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
   * - M01 to M16, M19, M20, M22, M25, M28 to M31
     - Killed by the test named in their row, or by the whole suite (M08).
       M31 is killed by a bound checker of the reciprocal's latency from
       reset.
   * - M17, M21, M32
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

Checks not yet run
==================

Line and branch coverage (make coverage builds one suite in Verilator and was
run by hand on four short top-level tests only) and the formal proofs in CI
have not been run as make targets. Place and route, equivalence checking and
the netlist reset test run outside CI (make pnr, make pnr-eq, make
synth-eq, make gate-reset), and the units and checks they leave out are
listed in the synthesis document, section 6. The formal proofs under formal/ were run by hand (sby).
The protocol model of the deinterleaver's DRAM traffic (make model, outside
CI) passes. Its cycle-by-cycle pipeline model is not written. make lock and
make mer run outside CI.
