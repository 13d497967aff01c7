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
   * - top_dram_hung.dram_never_answers
     - After the core reset that follows the hung DRAM, the next frame is
       announced about 11 frames after the reset (make test-top_dram_hung),
       where it took about 5 frames before the acquisition unit gained its
       burst hold, coherent first-path check, level-independent lock rule
       and lost-frame rule. The stream then ends with none of the 6 packets
       it expects after the reset. The same stream passes with the earlier
       acquisition unit and the rest of the design unchanged, so the delay
       lies in acquisition, but which of the four changes causes it was not
       found. Decoding before the hang, the timeout restart, the hung report
       and the reset values all pass their checks.

   * - top_echo945_two_iter.echo_125us_two_iter
     - With the -6 dB echo at lag 944 and two iterations, one codeword fails
       after the first correct packet and its 3 packets leave flagged (21
       of 24 correct, make test-top_echo945_two_iter), while every unit
       boundary matches the model. The echo leaves no noise window in the
       ring, so the noise comes from the pairs of the cleaned window, which
       hold the decision errors of iteration 1. In the first frames after
       lock they read 46,318, 44,042, 5,525 and 5,353 against 870 once the
       decisions settle (model replay of the recorded ring), and the MMSE
       weights of those frames are regularized far too much (12.7 dB
       against 17.7 to 20.0 dB by their own decisions). The one-iteration
       case passes.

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
     - 93.5% (make synth)
     - Everything the small build's definition removes is now taken out by
       generate or constant folding (the single-carrier path, NR, 32QAM,
       the phase search, the fdi bypass, two demapper gearbox slots and the
       variable-M arithmetic), and both builds take 16 LDPC lanes. The rest
       of each unit is sized by modes both builds keep. Half of the
       acquisition unit is a 12,288-bit correlator window in flops, which
       the on-chip SRAM limit leaves no room to move to a macro. Every
       small-build unit but the demapper is over its area budget, so make
       synth fails on the budgets as well. Two attempts have been made and
       the miss stands.
   * - Core clock 604.8 MHz at the slow corner before layout
     - -347.9 ps large, -335.6 ps small, with 537 and 1,842 failing
       endpoints (make synth)
     - Synthesis now times the macro pins and buffers nets to eight or more
       data pins. The engine's twiddle path, the front end's products, the
       decoder's row update and the equalizer's multiply by H were
       pipelined. In the last run of the merged design the worst path of
       each failing unit is the TS output RAM address (outer, -347.9 ps),
       the first-path check of acquisition (-238.8 ps), the channel
       estimator's noise window (-194.6 ps), the engine's 4-point kernel
       (-172.2 ps), header removal's phase rotation (-146.8 ps), the LDPC
       write stage (-81.5 ps), the AGC product (-44.9 ps), the SI
       correlator (-40.1 ps) and the 32QAM metric (-22.4 ps). A unit's
       worst slack moved by up to 276 ps between two runs with no change to
       that unit. The units laid out so far are given in the synthesis
       document, section Layout.
   * - Equalized MER within 0.5 dB of the floating-point chain at 25 dB
     - Top level (make mer): AWGN 24.40 against 24.52 dB and two-path 21.99
       against 22.34 meet it. The 0 dB echo at 40 us (PN945, two
       iterations) gives 12.40 against 13.60 (not run again). The long
       PN945 echo gives 14.35 against 17.92 (12.86, 13.08 and 17.12 per
       frame), where it gave 9.54 before the common phase and the 32
       correlator lanes. Doppler at 20 Hz gives 21.65 against 20.45 on
       different fades. Model chain from ideal samples (make mer-stages):
       dense 9.68 against 16.74, every other channel within 0.5 dB.
     - The front end now filters the input with a half-band ahead of the
       resampler and acquisition holds the AGC over each header, which
       closed the AWGN and two-path gaps (3 dB of folded noise and about
       0.6 dB of AGC pumping). From ideal samples the model chain matches
       the floating-point chain on the long PN945 echo (17.88 against 17.48)
       and on the 0 dB echo (13.50 against 13.09), so the top-level loss on
       these channels lies ahead of the frame processing or in the frames
       after lock. On the long echo the first two frames lose most: their
       noise comes from the cleaned window, which holds the decision
       errors of iteration 1 (listed with top_echo945_two_iter). On
       the dense profile the whole gap is the tap threshold: at a factor of
       4 (THRESH_FACTOR 64) the -15 dB path at lag 71 is missed, and at 3
       the chain reaches 16.68 dB with no loss on AWGN and two-path, but the
       reset value and the tests' configuration were not changed. The
       floating-point chain averages its estimate over the whole run and
       thresholds on the true noise, so it is a bound, not the same
       algorithm.

   * - Coverage step within the CI-time budget
     - 1,148 CPU seconds (about 19 CPU minutes) for make coverage, against
       the 10 to 15 that the budget leaves for it, at 92.2% of lines and
       91.0% of branches (make coverage, run once as one command)
     - The images take 537 CPU seconds and the suites 603, after the longer
       suites were cut to lists of their tests and the engine and FIFO
       suites were left out. The LDPC image alone takes 119 CPU seconds and
       the demapper suite, which runs whole for its NR cover points, 137.
       Building the images with port-only access for cocotb, as the
       top-level image is, was not tried, because several unit tests read
       internal signals.
   * - Cover points of the test plan, each hit
     - 23 of 34 hit in the unit suites, the other 11 listed open (make
       coverage)
     - PN595 and PN945 frame sync are reached only by acquisition suites
       left out of the set. Seven constellation and rate pairs are used by no
       stream of the demapper suite, and the AW and AR pauses never occur
       behind the deinterleaver testbench's address delay line. The
       top-level streams are not counted, because the simulator counts no
       cover points and a covergroup slows its top-level image.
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

* Carrier: the frame processing removes the common phase between
  consecutive headers (a phase step or the turn of a residual offset) from
  iteration 1 and from the restored tail, but not the turn within a body.
  On the 0 dB echo at PN420 with two iterations (16QAM, make mer-stages) a
  62-degree step costs nothing (13.52 against 13.50 dB), while a residual
  offset of 50 Hz gives 12.33 dB and one of 100 Hz 9.96 dB, where 16QAM
  fails (8.5 dB at 100 Hz before the change). The body phase is taken from header k
  alone, because a step and an offset look alike at the next header, and a
  turn ramped across the body would need a phase generator per sample. The
  medium and alias stages can recover a coarse error of at most 44 kHz at
  PN420 and 22 kHz at PN595 and PN945.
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
* Mode changes: a new M found by the SI is taken only once EQ.SI_M_CONFIRM
  frames in a row have given it, so at the reset value of 2 a real change of
  M loses the data mapped in its first frame as well (top_modechg_m counts
  from the second frame). One frame whose SI is decided with another M is
  shown to keep M only in the equalizer unit test (eq_rules.si_m_confirm),
  and no top-level stream forces it yet. Two frames in a row decided wrongly
  with the same new M still restart the deinterleaver. At a header-mode
  change the frame before the change is reconstructed with the new header
  read in the old mode, and codewords with symbols in it leave flagged
  (frames 6 and 7 at M = 1); decoding resumed within about 9 frames at
  LOSS_FRAMES = 4. With HDR_AUTO clear a header change needs a stop and a
  new enable.
* LDPC real-time budget: at the reset iteration limit a codeword stops on
  the limit long before LDPC.RT_BUDGET, so only the unit tests (make
  test-ldpc) stop a codeword on the budget. The hold of the equalizer's
  final readout while a codeword spends its whole budget has not been run
  at the top level. Only lane counts that give an even number of chunks are
  supported.
* LDPC lanes: both builds take 16 lanes, which meet the real-time target
  with the real-time budget. With the file lists at 16 lanes,
  top_realtime decodes its 12 codewords in 3 or 4 iterations each with no
  real-time abort and 66 of 66 packets correct (make test-top_realtime),
  and top_realtime_limit runs its 12 codewords to 15 iterations each with
  no real-time abort (make test-top_realtime_limit). make throughput was
  not run again at 16 lanes.
* Acquisition, first path: the lag-1 differential correlation turns two
  overlapping headers into ghosts. Each candidate is now checked coherently
  against the PN core, which rejects the ghost 35 symbols before the direct
  path of two equal paths 302 symbols apart at PN945 (make test-acq_echo,
  one channel phase and two search starts). The check's threshold of 5/8
  was set from NumPy runs outside the project on two-path channels at
  25 dB and up to 150 kHz, and its margin at low SNR and with more than two
  paths was not measured. A rejected candidate costs the next two results,
  which are not scanned. In noise the direct path can still fall below 27/32
  of the echo's peak, and the timing then stays on the echo. With
  CONFIRM_FRAMES = 1 a first path more than about 290 symbols before the
  search peak at PN945 is found after its header has left the delay line,
  so the first frame after sync is not written.
* Acquisition, frame length: a window in sync whose peak lies one or two
  symbols off the expected position ends a frame of F - 2 to F + 2 symbols,
  which is processed as whole although a symbol was gained or lost in it.
  Header removal then reads the following header at next_base, as its
  specification says, while the top-level frame replay takes it at
  hdr_base + N + 3,780, so such a frame differs from the model in the replay
  (seen before the burst hold, make test-top_codeword_fail). The burst hold
  removed the timing slip that produced it there.
* Acquisition, timing loop wander: with the tuner 100 ppm fast at +150 kHz
  and the AGC target of 1,200 the integrator I / 2^12 went 3,517, 3,799,
  3,876, 5,340, 3,069 and 3,599 at successive window ends (3,355 for the
  offset), and at 0 ppm on the burst test's signal it wandered by up to
  about 20 ppm (make test-rx). A NumPy model of the same chain (front-end
  model, timing loop and AGC hold, outside the project) stays within about
  3% at 100 ppm. The difference was not explained, and the front-end replay
  compares too few outputs to show whether the front end departs from its
  model under steering.
* Acquisition, burst hold: the ratio of 1.5 over 64 symbols was set from
  NumPy runs of the front end and timing loop outside the project. A burst
  is seen only as far as it stands above the body after the matched filter,
  and the tuner's own clipping limits that. In rx.burst_keeps_frame_timing
  (signal 11 dB below the ADC's full scale per rail) the AGC gain still fell
  from 140 to 43 across the burst, so the hold did not stay on throughout,
  while the timing integrator stayed within about 14 ppm after it and the
  headers kept their spacing (make test-rx, before the change of the timing
  lock rule). Bursts shorter than about 30 symbols are not seen.
* TS sync: the search follows one start at a time and rejects a false start
  only at the next grid position, 188 bytes later, so a hunt through
  decoded payload can pass over several true sync bytes. In
  outer.false_start_rejected_within_confirm the first packet of the new
  lock is the seventh after the rejection. A 0x47 pattern in decoded
  payload that repeats at the packet distance OUTER.TS_CONFIRM times still
  locks falsely, and its packets leave unflagged up to the first grid
  position without it. In random payload that is a chance of 256^-(C-1)
  for each false start (reasoned, not measured).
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
  synthesized from the taps. With one to eight taps the error of the taps
  is projected out, which leaves the estimate low by about K / W. With more
  than eight taps the residual still counts the taps' error from body data
  as noise. When no window fits at all the noise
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
* Equalizer: the single-carrier slice pass adds about 7,800 engine cycles to
  the single-carrier two-iteration list (188,256 cycles, make test-fseq),
  and its MER gain on the 0 dB 40 us echo at PN945 is below 0.1 dB in the
  model. A multiply by H whose exact exponent passes 31 keeps exponent 31
  and saturates its words at 16 bits. The history holds four constellation
  changes and no change of M. Symbols mapped in the frame being sliced take
  the previous frame's constellation (72 symbols at M = 240 on the first
  frame after a change). The inverse permutation is right only for a table
  that is a true permutation.
* Deinterleaver: at a 1,000-cycle DRAM latency a frame offered one symbol
  per cycle takes 9,659 cycles at M = 2 and 12,113 at M = 3 (make
  test-tdi), stretching the equalizer's final readout by up to 8,333
  cycles, well within the frame time. The formal model checks the local
  ring only inside the write buffer.
* Demapper: the count of decoder results still due in the phase search
  assumes at most three codewords in flight. The bound checker asserts the
  demapper's share of that bound (at most one codeword complete in the unit
  and not yet passed on), which holds in make test-demap. The decoder's
  share, at most two codewords passed on and not reported, is not asserted
  in any suite, because the demapper testbench reports results of its own
  choosing and the top-level image binds no unit checker. A single run of
  the top_modes_qam32 stream on an image built by hand with the checker and
  a full-bound assertion bound, outside the make targets, held the bound,
  and the count reached three, its limit. The demapper
  replay of the top-level mode tests places a pending phase switch at the
  decoder's last output beat.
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
  off. In the MODEQ_OVF test the restart comes
  before the deinterleaver's first output, so no packet is checked there. A
  DRAM holding every channel for two frames at M = 2 overran no ring, and
  four frames were needed. The cover points are counted in the unit
  testbenches of make coverage, not in the top-level streams, because the
  simulator counts none and a covergroup slows its top-level image
  (verification plan, section Cover points). Lock in each header mode
  therefore counts frame sync in acquisition, without the SI lock. The
  lead-in frames of the mode streams were taken from runs.
* CI time: in a clean-clone run of .ci/run with an empty HOME on eight
  cores, which another job shared for its first half hour at a load
  average of 10 to 20, make -j8 test took 2,698 s of wall time and 14,161
  CPU seconds (293 passed, the two listed failures failed), and lint 55 s.
  Its last ten minutes ran the receiver suite alone (467 CPU-s), whose
  monitor wakes at every clock, so that suite now starts first. The other
  steps ran from the same clone once the known-failure list had taken the
  hung-DRAM stream, with the test results kept: elab 8 s, models 122 s,
  formal 76 s (258 CPU-s) and mutants as given in the verification plan.
  At about 240 CPU minutes in all, a two-core machine would pass the
  120-minute limit. The APB master of the top-level harness now stops its
  bus loop between transfers (top_newuser 99 CPU-s, 145 before). The
  largest remaining costs are the AxiRam stream (674 CPU-s, its bus model
  runs Python every cycle), the LDPC unit suite (887 CPU-s, interpreted),
  the interpreted deinterleaver and sequencer suites, and the two-frame
  wait at the end of every stream. The acquisition suites run in the fast
  form, and the two 100 ppm tuner soaks run under make soak, outside CI.
* Single carrier: MER is checked only on AWGN in the model, and no
  single-carrier case runs in make mer or on multipath at the top level.
  The top-level suites count one or two frames each.
* Channel tests: at 100 Hz Doppler every codeword still converges in two
  iterations, and the Doppler at which decoding fails was not sought. The
  channel noise is set against the nominal power, so fading puts the
  effective SNR at about 20 to 23 dB. In the PN945 echo suite lock came
  after 8.3 frames against a lead-in of 8, so a later lock would fail the
  test on timing. In the first frame after a constellation change every
  data symbol mapped in that frame is sliced in the previous constellation
  (2,418 of 3,744 at M = 1), as the equalizer specification says.
* Memories: the wrappers rely on the macros holding their read data until
  the next read, which the synthesis specification states as a requirement
  on the macros because their Liberty models do not. Only the simulation
  models are known to meet it.
* Layout corners: the fast-corner library has no group for the A-to-Y arc
  of the XOR2 and XNOR2 cells (x1 and x2) that the slow one has, and the
  timer passes it by, as every make pnr log warns. Whether this leaves
  hold paths through those cells untimed at the fast corner was not
  examined. The macros have one Liberty file for both corners.
* Layout budgets: each unit is laid out against port delays of a fifth of
  the period on each side, and dld_top was not laid out whole, so the paths
  between units are not timed in layout.
* Formal: the deinterleaver proofs are bounded (30 to 110 cycles from reset)
  and run at 2 or 4 branches with M up to 9 or 3, so M above 9 is checked by
  simulation only. Its rules that no restart happens and that the input
  waits under 24 cycles hold only with a DRAM that never errs or stalls, and
  have no concurrent SVA counterpart, because the unit tests stall the DRAM
  and answer with errors on purpose.
* Mutants: M27 is waived. The default arm of the twiddle table that it
  changes is reached only for an exponent of 3,780 or more, which the pass
  avoids only while its configuration stays fixed for the whole pass. A
  proof needs the engine with its 3,780-word RAM and was not attempted.

Checks not yet run
==================

make coverage and make formal run in CI. make pnr, make pnr-eq, make synth-eq and make gate-reset
run outside CI, with the results given in the rows above. The protocol model of the deinterleaver's DRAM traffic (make model, outside
CI) passes. Its cycle-by-cycle pipeline model is not written. make lock,
make mer and make soak run outside CI.
