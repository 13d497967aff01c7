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

No test of make test, make lock, make soak, make long-streams or make
throughput is known to fail on the current design. make small-decode was
last run, and passed, on an earlier design. The cases of make mer that miss
their bound are listed under missed targets. A test that fails is listed here with its
reason and in dv/known_failures.txt, which make test reads.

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
       small-build unit but the demapper is over its area budget, and so
       are the large u_acq, u_fring, u_chest, u_hdrrm, u_xform, u_eq,
       u_outer and the glue, so make synth fails on the budgets as well. Two attempts have been made and
       the miss stands.
   * - Core clock 604.8 MHz at the slow corner before layout
     - -2.1 ps large, -164.9 ps small, with 1 and 67 failing endpoints
       (make synth)
     - Synthesis keeps a margin of 8% on paths between registers. The outer
       decoder, the engine, the LDPC decoder, the front end, the demapper,
       the channel estimator's noise scale and residual echo sum, header
       removal's load rotation and acquisition's first-path check were
       pipelined or restructured, and each of the first five and the
       equalizer meets the clock alone in two runs of make synth-unit, with
       the same figures in both (synthesis document, section 4.6). In the
       last make synth, on the current design, the large build fails only
       at the LDPC decoder's write path (1 endpoint, -2.1 ps), which met in
       the run before the stop rule. The small build fails at header
       removal's iteration-2 echo input (34 endpoints, -164.9 ps, against
       32 and -95.4 ps in the run before, with no change to that unit) and
       acquisition's carrier loop integrator (33, -99.5 ps), neither of
       which fails in the large build. The channel estimator's correlator,
       acquisition's carrier product and the engine's 7-point product, which
       failed in the run before, now meet in both builds. A unit's worst
       slack still moves between builds with no change to that unit. Two
       attempts and more have been made. The units laid out are given in the
       synthesis document, section Layout.
   * - Equalized MER within 0.5 dB of the floating-point chain at 25 dB
     - make mer at 25 dB, top level against the floating-point chain
       in dB, all fourteen cases from one run on the current design.
       Within 0.5 dB: mer_awgn 24.40 against 24.58, mer_awgn_sc 24.37
       against 24.61, mer_two_path 21.99 against 22.10, mer_two_path_sc
       21.81 against 22.08, mer_dense 16.51 against 16.68, mer_dense_sc
       15.90 against 15.03, mer_echo_0db_40us 12.95 against 13.44,
       mer_echo_0db_40us_sc 13.12 against 13.47, mer_doppler_20hz_sc
       22.32 against 22.65. Short by more: mer_echo_pn420 10.91 against
       13.80, mer_echo_pn420_sc 12.75 against 13.89, mer_long_pn945 15.50
       against 16.61, mer_long_pn945_sc 12.14 against 17.52,
       mer_doppler_20hz 22.10 against 22.70.
     - The floating-point chain is now the design's frame processing in
       floating point, with the same threshold factor, tap limit and
       iterations, on the same sent frames of the same channel output, so
       the Doppler case compares the same fades (verification plan, section
       Accuracy bounds). On mer_echo_pn420 the frame timing had stayed on
       the echo, because the direct path reached only 0.825 of the echo's
       search peak against a first-path fraction of 27/32, and every tap
       list held one tap at lag 0 (2.07 dB, 1.76 in single carrier). At a
       fraction of 5/8 the timing lands on the direct path and every tap
       list after the first frame holds lags 0 and 302. The loss left lies
       in the first two frames after lock. Per frame (sent frame: top
       against float) the multi-carrier run gives 4: 0.87 / 13.86,
       5: 11.93 / 14.03, 6: 12.70 / 13.80, 7: 13.54 / 13.57, 8: 13.54 /
       13.76 and 9: 12.89 / 13.79, and the single-carrier run 4: 8.69 /
       14.12 and then 0.1 to 0.6 dB short. The alias stage left the NCO
       404 Hz off, the residual of a medium estimate from one header in
       which the echo at 302 symbols, beyond the core length of 255, adds
       noise of the direct path's power to the extension pairs (reasoned,
       not measured). The first
       fine update came two frames later, so frame 3 (not counted, the
       first after lock) was received 404 Hz off, and its own tap list,
       from a window that was not cleaned, held lags 255 and 302 but not
       lag 0. Frame 4 was received within about 50 Hz. Its loss was not
       traced, and the second iteration and the channel tracking, which
       both take frame 3's estimate, are the likely path. The model chain
       reaches 13.38 dB against 13.43 on this channel from ideal samples.
       From ideal samples the model chain stands within
       0.25 dB of the floating-point chain on every channel in both carrier
       modes (make mer-stages), so the top-level losses lie ahead of the
       frame processing or in the frames after lock. On the long PN945 echo
       with one iteration the model chain from ideal samples gives 17.25 dB
       against 17.26 (four frames, seed 7, run by hand with the mer-stages
       script). Per frame make test-mer_long_pn945 gives 6: 12.90 / 16.64,
       7: 13.07 / 16.76, 8: 17.15 / 13.89, 9: 17.20 / 17.55, 10: 15.87 /
       17.44 and 11: 16.79 / 17.39. The stream has no carrier offset. The
       medium stage left the NCO frequency at -71 (about -64 Hz at two
       samples per symbol) at cycle 1,987,421, and the fine loop took its
       first update at cycle 3,104,547 and then one every frame, ending
       within 1 Hz. The two frames delivered before that first update
       carry the medium stage's residual, which turns the middle of a body
       by about 6 degrees from its header. An earlier run, in which the
       recorded ring replayed through the model chain gave each frame a
       common phase error of 5.8 to 6.5 degrees and 13.57 dB in all, held
       the NCO at -72 from cycle 1,987,421 to its end, about nine frames
       with no fine update. That fits the burst hold that rose after every
       header and skipped the fine update of every window (design review,
       DR-35), whose fix this design carries, and that run is taken to
       predate it. The first fine update came about three frames after the
       medium step here and two frames after the alias step on the PN420
       echo, and the frames delivered before it carry the residual of the
       medium stage. Letting the fine loop start earlier was not tried. On
       the long echo the loss of frame 10 (1.6 dB) was not traced. In
       single carrier the long echo loses most in sent frames 6 and 7
       (-5.55 and 10.83 dB against 17.61 and 17.76) and 1.9 dB in frame 11,
       and the multi-carrier Doppler case loses 2.0 dB in sent frames 4 and
       5 while frames 6 to 8 lie above the floating-point chain. In both runs
       the bodies of those two frames were received before or across the
       fine loop's first update (cycle 2,064,991 for the Doppler case,
       3,104,547 for the long echo), with the NCO at the medium stage's
       value of -28 (about -25 Hz, against 6 to 11 after the update) and
       -116 (about -105 Hz, against -2 to 21), as the loop steering records
       of make mer show. The single-carrier Doppler run, whose medium stage
       left +3, loses nothing in those frames. How the residual costs this
       much in these frames was not traced. Single-carrier AWGN and
       two-path, which fell short in the run before the burst-hold fix, now
       pass. On mer_dense_sc the floating-point chain itself missed the weak path in one frame, so
       that bound is low.

   * - Coverage step within the CI-time budget
     - 1,026 CPU seconds (about 17 CPU minutes) for make coverage in the
       final run of .ci/run on eight cores, at 92.0% of lines and 90.8% of
       branches, against the 10 to 15 CPU minutes that the budget leaves
       for it
     - The images take 656 CPU seconds and the suites 363, after the longer
       suites were cut to lists of their tests, the engine and FIFO suites
       were left out and the unit testbenches stopped waking Python at
       every edge. The LDPC image alone takes 150 CPU seconds. An image of
       the header removal suite that opened to cocotb only the modules
       whose signals its tests touch ran the suite in 16 CPU seconds
       instead of 18, but took no less to build, because the modules were
       then inlined into larger code, so it was not kept.
   * - Cover points of the test plan, each hit
     - 23 of 34 hit in the unit suites, the other 11 listed open (make
       coverage)
     - PN595 and PN945 frame sync are reached only by acquisition suites
       left out of the set. Seven constellation and rate pairs are used by no
       stream of the demapper suite, and the AW and AR pauses never occur
       behind the deinterleaver testbench's address delay line. The
       top-level streams are not counted, because the simulator counts no
       cover points and a covergroup slows its top-level image.
   * - Every unit routed with no router violation and no negative setup or
       hold slack at the slow and fast corners
     - acq, chest, eq, fdi, fring, hdrrm and tdi pass at both corners on
       a netlist from before the timing pass, and ctrl, outer, demap,
       frontend and xform passed on an earlier netlist (make pnr). ldpc routes with no
       violation and no unrouted net but misses setup by 737.2 ps at the
       slow corner and 125.9 ps at the fast one.
     - The router violations came from the register files' LEF views,
       whose pins lie 0.024 um from wide VDD and VSS stripes on M4. The
       layout now reads copies of those views with the M4 obstruction over
       the whole macro, as the RAMs' views have it (synthesis document,
       section 6.1). fring's write-slot select of 291 loads was split into
       one slot register per bank. ldpc's worst path runs from u_read.tok_s4
       to u_rows.rows, whose fix belongs in the decoder's RTL. The five
       units of the earlier netlist were not run again.
   * - Each routed netlist proved equal to its RTL
     - The routed ctrl, outer, demap, frontend and xform were proved equal to
       their modules in an earlier netlist, and acq, chest, eq, fdi, fring,
       hdrrm, ldpc and tdi to theirs in the netlist of those layout runs (make
       pnr-eq). The netlist against the RTL of dld_top, with both resets
       named, gave no answer within 3,000 s (make synth-eq).
     - Synthesis adds ports to the unit modules, so a unit netlist cannot be
       proved against its RTL alone, and the whole-design proof ran out of
       its budget. No routed unit is therefore proved equal to its RTL.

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
* Carrier, fine loop: a locked loop skips the first update whose delta
  lies outside the lock range (design review, DR-40), so a phase step costs
  no NCO excursion, but a true frequency step beyond 1/16 turn per frame is
  followed one frame late, and the frame after a combined phase and
  frequency step is received with the whole frequency step. A phase step
  while carrier lock is low, during pull-in or in the frame after a skip,
  is still taken as one frame of frequency error. Two phase steps in
  consecutive frames were not tested.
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
  no real-time abort (make test-top_realtime_limit). At 16 lanes every
  case of make throughput passes, the worst frame being 295,598 cycles of
  the 378,000 of a PN945 frame (tput_sc2_pn945).
* Acquisition, first path: the lag-1 differential correlation turns two
  overlapping headers into ghosts. Each candidate is now checked coherently
  against the PN core, which rejects the ghost 35 symbols before the direct
  path of two equal paths 302 symbols apart at PN945 (make test-acq_echo,
  one channel phase and two search starts). The check's threshold of 5/8
  was set from NumPy runs outside the project on two-path channels at
  25 dB and up to 150 kHz, and its margin at low SNR and with more than two
  paths was not measured. A rejected candidate costs the next two results,
  which are not scanned. The fraction of 5/8 of the search peak was chosen
  from the peaks of one recorded PN420 stream (make test-mer_echo_pn420)
  and NumPy runs outside the project on three seeds each at PN420 and
  PN945, in which the direct path of a 0 dB echo reached 0.825 to 1.0 of
  the search peak and partial peaks that pass the check reached 0.5. Its
  margin on either side at low SNR was not measured. An echo about 2 dB
  or more above the direct path keeps the timing on the echo. With
  CONFIRM_FRAMES = 1 a first path more than about 290 symbols before the
  search peak at PN945 is found after its header has left the delay line,
  so the first frame after sync is not written.
* Acquisition, carrier at lock: the frames written before the fine loop's
  first update are received with the residual of the medium stage, which
  the top-level streams take from one header. On the 0 dB echo at 40 us at
  PN420 it was 404 Hz, and the first frame after lock was lost to it, and
  on the long PN945 echo -64 Hz, a common phase error of about 6 degrees
  in each of the first two frames (make test-mer_echo_pn420 and make
  test-mer_long_pn945, figures in the accuracy row).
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
* Acquisition, restart phase: the timing loop starts from zero at every
  restart and pulls in from whatever symbol phase the samples then have.
  The top-level streams begin at the phase their stimulus is built with,
  and only a core or tuner reset in mid-stream starts elsewhere. In one run
  of top_dram_hung, before the burst hold stopped rising after every header
  and so moved its core reset by 21 cycles, the loop's step reached about
  -150 ppm, averaged over a quarter frame, in the second frame after the
  reset. The search peak and the
  first two confirmation windows gave 24,264, 18,311 and 12,225 (about
  50,000 in lock), and the third window had no result above the threshold.
  With HDR_AUTO set the failed confirmation sent the search through PN595
  and PN945, so frame sync came 9.5 frames after the reset, against 3.5
  frames in the present run (make test-top_dram_hung). How often a restart
  meets such a phase was not measured.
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
  reads every tap for each sample, about W(K + 4) cycles for K taps (about
  16,900 at W = 128 and K = 128). The shorter pair windows are noisier (about 12%
  relative standard deviation at 32 pairs). Tap tracking is off at reset
  because the residual carrier offset turns the taps between frames. The
  pairs of the cleaned window are taken only after window steps in both
  previous frames, so a channel that leaves only those pairs (the -6 dB
  echo at lag 944) keeps the noise variance for the first two frames with
  two iterations, which is zero after reset, and those frames are
  equalized without a noise term. Decision errors of later frames, after a
  noise burst for example, still raise that estimate, and the MMSE weights
  of the next iteration 1 then shrink its constellation. This was reasoned,
  not run.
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
  per cycle takes 9,660 cycles at M = 2 and 12,114 at M = 3 (make
  test-tdi), stretching the equalizer's final readout by up to 8,334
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
* Top-level tests: the small build's unit replays stop at the
  deinterleaver input, because at M = 240 its first output comes after
  about 170 frames. Its end-to-end decode is checked by packets alone, in
  the 192-frame stream of make small-decode outside CI, which passed once
  on the frame ring as it was before its RAM was split by bank. Counters
  of 32 bits and LDPC_ITER_ACC are shown saturating only in the control
  unit test (ctrl.wide_counters_saturate), from counts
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
* Top-level checking: the gaps below were found by reading the test plan
  against the requirements and are not closed by a test. After a core reset
  or a stop no unit replay runs, so the flags of the packets that follow
  and the packets missing among them are not compared with a model, and
  only unflagged packets are checked to be sent ones in order. The streams
  with a disturbance accept missing packets without comparing them with
  CNT_PKT_DISCARD, CNT_CW_DROP or CNT_TS_DROP, except ts_consumer_stalls,
  so a packet lost without a count would pass there. The deinterleaver
  replay does not run across a restart, an AXI error, an erasure or a lost
  frame, so the order of symbols around these events is checked at the top
  level only through the decoded packets. No stream resets the core or
  clears the enable while the TS consumer is stopped or inside a packet,
  and the specification does not say what the consumer sees of a packet
  cut by a core reset.
* TS grid slip: when a wrong sync byte ends the lock, the packet that
  starts on the new grid inside the same codeword is lost without a count,
  and only TS_SYNC_LOST reports the event. The design and the outer decoder
  model agree on this (ts_grid_slip, first run with the slip after packet
  49, make long-streams).
* CI time: clean-clone runs of .ci/run with an empty HOME took 19.1
  minutes (5,820 CPU seconds) on the eight-core machine and 58.0 minutes
  (6,500 CPU seconds) limited to two of its CPUs (verification plan,
  section Measured CPU time), against aims of about 30 and at most 60. The
  two-CPU run is within its aim by 2 minutes only, and the machine's CPU
  time for the same suite moved by up to a fifth between runs, so a slower
  two-core machine can exceed 60 minutes, though not the 120-minute limit.
  The simulator's evaluation of the design takes about three quarters of a
  stream's CPU time, each stream spends 5 to 8 frames reaching lock before
  it counts a packet, and no streams were merged. The harness changes took
  about 15% from top_two_path and less from longer streams, short of the
  fifth that was aimed at. Thirteen variant streams run under make variants
  outside CI.
* Single carrier: make mer runs every channel in single carrier as well,
  and make mer-stages runs the model chain on every channel in both carrier
  modes. The top-level stream suites count one or two single-carrier frames
  each, all on AWGN.
* Tap threshold: the threshold follows the mean correlation magnitude over
  every lag, while the body data that the correlation window reaches grows
  with the lag. No single factor keeps the late lags free of false taps and
  still finds the -15 dB path of the dense profile (make mer-stages, tap
  counts: 2 false taps in 72 AWGN frames and 12 missed paths in 72 dense
  frames at the reset value of 56). A threshold that grows with the square
  root of the lag, T max(0.4, 1.5 sqrt((l + 1) / L)) at a factor of 48, gave
  no false tap and no missed path over 36 frames each of awgn, two_path and
  dense, and none in the long PN945 echo, in a floating-point trial outside
  the make targets. It is not in the specification, the model or the RTL.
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
* Transform sequencer checks: no test of the fseq suite raises the
  antecedent of the engine checker's load_held and rmw_in_held properties
  (a load word, or a read-modify-write word returned by the equalizer, on
  offer while the engine's ready is low). This was found by counting every
  property's antecedent over the whole suite in a copy of the immediate
  checks. Every other property of the sequencer, engine and pass checkers
  is raised by enable_cleared, the test of the fseq_sva suite. Whether the
  engine suite raises the two was not measured.

* Netlist stream: make gate-stream sees the netlist at its ports only, on
  one 16QAM rate 0.6 PN420 stream in which 4 codewords and 12 packets reach
  the TS port, in two states from one seed and without cell delays. The
  units' internal streams are not compared on the netlist, X propagation is
  checked only over the first 2,020 cycles after reset (make gate-reset),
  and the 336,000 quiet cycles that end its drain check nothing in that
  stream.

Checks not yet run
==================

make coverage and make formal run in CI. make pnr, make pnr-eq, make
synth-eq, make gate-reset and make gate-stream run outside CI, with the
results given in the rows above. make gate-reset passes, with every control
output known in every checked cycle. make gate-stream was run once, on the
netlist of the RTL of its own commit, and passed (verification plan,
section Netlist simulation). The protocol model of the deinterleaver's DRAM traffic
(make model, outside CI) passes. Its cycle-by-cycle pipeline model is not
written. make lock, make mer, make soak, make throughput, make long-streams
and make small-decode run outside CI. make lock, make soak, make
long-streams, make throughput and make mer were run again, one after the
other, on the current design, which carries the burst-hold fix (DR-35), the
stop rule (DR-37), the first-path fraction of 5/8 (DR-38), the fine carrier
loop's skip (DR-40) and the timing pass. make lock, make soak, make
long-streams and make throughput passed in every case, and make mer passed
9 of its 14 cases, the other five being the MER row above. make
small-decode passed before the frame ring's banked writes and was not run
again, because it takes several hours of a shared machine.
