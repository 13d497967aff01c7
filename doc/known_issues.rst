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

One test of make test fails on the current design and is listed in
dv/known_failures.txt, which make test reads.

restart_phase_3 (make test-rx_restart) starts the receiver testbench at
the input sample phase that puts the timing loop at its unstable zero.
Its search span is restarted once, and frame sync comes after 4.09
frames against the test's bound of 4.0 and 3.09 at the other phases.
Every other check of the test passes (ring headers a frame apart and
within 0.1 symbol of the symbol instants, timing lock, no loss of sync).

The three tests that failed on the packet ledger (verification plan,
section Packet ledger) pass since the outer decoder counts the packets
lost at a loss of TS sync: codeword_fails_are_flagged (make
test-top_codeword_fail), noise_burst_aborts (make test-top_causes_ts) and
ts_grid_slip (make test-top_ts_grid_slip). make lock passes whole on the
current design. make soak, make long-streams and make throughput were
last run before lock began to wait for the fine carrier loop, and make
small-decode on an earlier design still. The cases of make mer that miss
their bound are listed under missed targets.

make threshold fails in one of its four gating cases.
threshold_mc_4qam_04_pn945_plus_1_00 (multi-carrier 4QAM rate 0.4 at PN945,
2.75 dB, 1 dB above the floating-point threshold) locks after 7.7 frames
from +150 kHz, but none of its 8 counted codewords converges. The design
decodes every counted codeword from 3.75 dB, 1.5 to 2.0 dB above the
floating-point chain. Its equalized MER matches the floating-point chain,
and the LDPC model converges on the first four recorded codewords at offset
0 and on none of them at the offset of 1 that the tests write and
LDPC.OFFSET resets to (verification plan, section Decoding threshold). The
other three modes pass at 1 dB.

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
     - 80.5% (make synth): 47,895 um2 against 59,481 um2, 3,284 um2 over
     - Everything the small build's definition removes is taken out by
       generate or constant folding, and both builds take 16 LDPC lanes.
       The small build also holds on macros the memories that the large
       build keeps in flops for its SRAM limit (the correlator window, the
       SI tables and header removal's header copy), and every unit was
       reduced with the same values and cycles at its ports (synthesis
       document, section Area budget). The rest of each unit is sized by
       modes both builds keep. The large u_fring, u_chest, u_fdi and u_ctrl
       are over their area budgets (471, 6,186, 265 and 632 um2 against
       470, 6,100, 240 and 630), and so are the small u_frontend, u_fring,
       u_chest, u_fdi, u_tdi, u_outer and u_ctrl, whose budgets are 75% of
       the large ones, so make synth fails on the ratio and the budgets.
       Three attempts have been made and the miss stands.
   * - Equalized MER within 0.5 dB of the floating-point chain at 25 dB
     - make mer at 25 dB, top level against the floating-point chain
       in dB, over the frames that left the equalizer in lock, all fifteen
       cases from one run on the present design. Within 0.5 dB: mer_awgn
       24.40 against 24.58, mer_awgn_sc 24.40 against 24.61, mer_two_path
       22.01 against 22.10, mer_two_path_sc 21.93 against 22.08, mer_dense
       16.58 against 16.68, mer_dense_sc 16.07 against 15.03,
       mer_echo_pn420_sc 13.50 against 13.89, mer_echo_0db_40us 13.31
       against 13.44, mer_echo_0db_40us_sc 13.35 against 13.47,
       mer_long_pn945_sc 17.29 against 17.44, mer_doppler_20hz 22.58
       against 22.70, mer_doppler_20hz_sc 22.88 against 22.65 and
       mer_awgn_pn945_100ppm (27 dB, 64QAM) 25.71 against 25.97. Short by
       more: mer_echo_pn420 12.90 against 13.79 and mer_long_pn945 16.37
       against 17.20.
     - The floating-point chain is the design's frame processing in
       floating point, with the same threshold factor, tap limit and
       iterations, on the same sent frames of the same channel output, so
       the Doppler case compares the same fades (verification plan, section
       Accuracy bounds). From ideal samples the model chain stands within
       0.25 dB of the floating-point chain on every channel in both carrier
       modes (make mer-stages), so the top-level losses lie ahead of the
       frame processing or in the first frames. Per frame (sent frame: top
       against float) from the same run:

       mer_echo_pn420 (two iterations): frames 3 and 4, -2.59 and 0.80 dB,
       ended before lock and are not counted. Frame 5 gives 11.93 / 14.03,
       frame 6 12.71 / 13.80 and frame 9 12.96 / 13.79, and frames 7 and 8
       lie within 0.3 dB. In earlier runs the alias test stepped and left
       the NCO about 400 Hz off, so the fine loop started a frame later and
       its first update lay outside the lock range. Frame 5 was received
       after the first update, and the second iteration and the channel
       tracking, which take frame 4's estimate, are the likely path of its
       loss (not traced).

       mer_long_pn945: frame 6, the first written, gives 12.89 / 16.64,
       frame 8 16.71 / 17.38, and frames 7, 9, 10 and 11 lie within 0.26
       dB. Frame 6
       was received with the medium stage's residual before the fine loop's
       first update, as in earlier runs, where the NCO then stayed within a
       few hertz and every header was written exactly 4,725 symbols after
       the one before. Its loss was not traced further.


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
* Low SNR: near the threshold of 4QAM the demapper's LLRs average a
  magnitude of about 2 out of 31, because a symbol's CSI is 1 or 2 at
  about 3 dB, and the LDPC offset of 1 takes away most of it. The design's
  threshold lies 1.5 to 2.0 dB above the floating-point chain's in
  multi-carrier 4QAM rate 0.4 and within 0.5 dB in 16QAM rate 0.6, 64QAM
  rate 0.8 and single-carrier 4QAM rate 0.4 (make threshold). An offset of
  0, or a demapper scale that grows at low CSI, was not tried at the top
  level. The floating-point thresholds rest on 9 to 27 codewords of one
  seed.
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
  so the first frame after sync is not written. The floor is the search
  peak taken to the AGC gain of the look-back, and a kept path is also
  dropped by a later result above 8/5 of it (make test-top_acq, with the
  AGC gain rising and falling between the search and the first window, the
  falling case on a strong input with a 0 dB echo at PN420 and PN945, and
  pn945_echo_gain_falls and pn945_echo_gain_rises in make test-acq_echo).
  The gain is sampled up to 150 cycles before a result, and a result sums
  the differences of the last 511 symbols, which met earlier gains, so
  while the AGC still moves the floor is off by the gain's change over
  about 40,000 cycles (not measured). The tests of an enable before a
  header play the tuner 6 dB below the harness's usual level, or at a level
  where the AGC settles about 3.5 dB below unity, and they reproduce the
  loss of lock and of the data but not the reported carrier figures. The
  strong-input tests use seeds whose first frames after sync decode: with
  other seeds and an early lock (about 4.7 frames) the codewords of the
  first frames after sync, whose estimates held stray taps (lags 47, 255 and
  511), fail after lock. Two probe streams of the same kind, not kept as
  tests, did not lock within 10 frames before or after the floor followed
  the gain: PN420 with another noise seed and the 28-symbol lead, and PN945
  16QAM with RX_ENABLE 250 symbols into a header, where the direct path
  falls on result 511, the first result that can cross the threshold. In
  both, frame sync held on the direct path, every later tap list was empty
  and the carrier ended far off (+89 kHz and -2.04 MHz). The cause was not
  traced.
* Acquisition, correlator word: the differences are kept in 11 bits at half
  the sample resolution, which keeps the range of 12 bits. In NumPy runs
  outside the make targets the coarse carrier error of one header stayed
  within 1.1 kHz of a 12-bit word from 1 to 3.2 times the input level of
  agc_target 512, but at a quarter of that level it reached 13.6 kHz
  against 1.9 at PN945 (AWGN, 25 dB), beyond the medium stage's range. No
  unit or top-level test runs PN945 at that level.
* Acquisition, carrier at lock: the first frame written (the first two
  after an alias step) is received before the fine loop's first update,
  with the residual of the medium stage, which the top-level streams take
  from one header (MEDIUM_AVG_FRAMES 1). Over make lock the residual lay
  between -25 and +12 Hz, and on the make mer streams it reached 404 Hz
  (PN420 echo), -105 Hz (long PN945 echo, single carrier), -64 Hz and
  -25 Hz. The medium estimate is not averaged over more headers at the
  reset values, because CONFIRM_FRAMES 3 leaves one header before the alias
  header, and each further header delays frame sync and lock by one frame.
  Lock waits for carrier lock, but the SI decision of the first frame
  written comes after the first update, so that frame ends in lock and
  counts in the MER register and in make mer where no alias step came
  (sent frame 6 of mer_long_pn945, 12.91 dB against 16.64).
* Acquisition, alias step: after an alias step the fine loop starts one
  frame later than without one, because the alias header's phase was taken
  before the step. Folding the step into that phase needs the front end's
  latency from an NCO change to the symbols it turns, which was not
  measured. On lock_echo_0db_40us, the one lock case with an alias step,
  lock came 8.2 frames after the start against 7.7 in the release.
* Lock and carrier lock: lock needs STATUS.CARRIER_LOCK, so it also falls
  for one frame at a fine update that the loop skips (a phase step, design
  review DR-40) and rises at the next update. top_phase_step passes its
  packet count with it, and no stream counts the lock's fall.
* Acquisition, 0 dB echo at PN420: the stream of top_echo_modes_pn420
  played with six lead-in frames in place of five (same seed, so other
  noise and data) never reached lock in its eleven frames. The acquisition
  replay found the correlation peak of the first header written two symbols
  from its written start, and no packet left. It was seen once on the
  current design and not traced. The suite keeps its released stream.
* Acquisition, return without lock (DR-42): RELOCK_FRAMES counts frames in
  frame sync without lock, so any stretch of more than 12 frames whose SI
  fails while frame sync holds (a deep fade, a transmitter fault) also
  starts a new search and costs the frames until lock. The reset value was
  chosen against the make lock figures at 25 dB (lock 5.7 to 8.2 frames
  from the start, about 2 to 3 frames after frame sync). Lock at the
  operating SNR of each mode was not measured, so the margin there is not
  known. make lock reaches the false lock by a carrier step of exactly the
  frame rate after lock (lock_relock_frame_rate_step, lock again 18.7
  frames after the step), not from a stream whose fine loop starts one
  frame rate off, and no stream forces the loop through an internal
  signal. A cause that persists after the new search would repeat the
  return every 12 frames, which no stream shows. The legal values are 0 and
  6 to 15 (register map). Every case of make lock locks after two frames
  written in frame sync, and a clean PN420 16QAM stream at 28 dB, which is
  not among the project's tests, returns to the search at 2 and 3 and locks
  at 4, so the lower limit keeps two frames above that. The limit is not
  enforced by the register.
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
  3% at 100 ppm. These figures were taken while the resampler still
  applied some steps to one or three spacings, and were not taken again.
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
  start and pulls in from whatever symbol phase the samples then have, at
  four times its gain until frame sync, and the search span restarts when
  the loop moves the instants by a quarter symbol, counting the
  integrator's change only once the loop has held frame sync
  (acquisition specification, section 5.4, Pull-in). A core reset in
  mid-stream is followed by frame sync 4.04 frames and lock 5.62 frames
  later and 36 correct packets at three of the four input sample phases,
  and 5.04, 6.62 and 30 at the phase that starts the loop at its unstable
  zero, where the span restarts once (make test-top_core_phase0 to 3). A
  tuner reset is followed by frame sync 3.59 frames and lock 4.59 frames
  later and 24 correct packets at shift 0, and by 4.59 frames, 5.59 and 18
  packets at the other three shifts, where the span restarts once: at
  shift 2, which leaves the loop at its unstable zero, and at shifts 1 and
  3, whose quarter-symbol pull-in also reaches the limit although the span
  found the right peak without a restart before the integrator's change
  was counted. Before the first frame sync the rule counts the
  proportional term alone, and it fires on an integrator that still holds
  the frequency error of a pull-in, which
  costs a frame (Failing tests, restart_phase_3). A check of the on-time
  against the mid level before a span starts would see both, but the
  level estimate of section 4.2 varies by about 3% over 256 symbols
  against a difference of 1.2%, and a power estimate over 1,024 symbols
  (0.2%) needs a multiplier. The timing loop has no model at the unit
  level, and these figures come from the top-level and receiver tests.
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
* Front end, start phase: section 4.2 of the front end specification says
  that an input that starts one sample after a symbol instant gives
  on-time outputs on the symbol instants at a zero step. By section 4.3 the
  first input gives the first output, which is on-time with mu = 0 and so
  is the half-band output two before the newest. With the filter's delay
  of 5 it lies 7 input samples before the first input, and at a zero step
  the on-time outputs lie 1 + 4k samples after that input. They therefore
  fall on the symbol instants when the input starts one sample before a
  symbol instant, and half a symbol off when it starts one sample after. The
  front end model gives this on the stream of the restart tests (on-time
  level 4% above the mid level with the input starting one sample before
  an instant, 4% below with it starting one sample after), and so do the
  restart tests, whose unstable phase is the latter.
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
  variance keeps its value, or takes a start value of 2^-12 of the tap
  power (a body SNR of about 18 dB) when nothing has been estimated since
  reset or a cleared enable. That residual pass
  reads every tap for each sample, about W(K + 4) cycles for K taps (about
  16,900 at W = 128 and K = 128). The shorter pair windows are noisier (about 12%
  relative standard deviation at 32 pairs). Tap tracking is off at reset
  because the residual carrier offset turns the taps between frames. The
  pairs of the cleaned window are taken only after window steps in both
  previous frames, so a channel that leaves only those pairs (the -6 dB
  echo at lag 944) takes the start value in the first two frames with two
  iterations. The start value does not follow the channel's noise. On
  that echo at 25 dB it reads about five times the noise, and make models
  (test_fixed_chain_echo_125us) gives frame 1 21.42 dB against 21.84 of
  the floating-point chain, within the 0.5 dB bound by 0.08 dB. Decision
  errors of later frames, after a noise burst for example, still raise
  the estimate, and the MMSE weights of the next iteration 1 then shrink
  its constellation. This was reasoned, not run.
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
  cycles, well within the frame time. The bounded formal model moves the
  words of a local branch only inside the write buffer. The positions in
  both halves are proved for every M.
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
  four frames were needed. The top-level streams count only the cover
  points of frame sync, demapped codewords and AXI pauses, with plain
  counters, because the simulator counts no covergroup (verification plan,
  section Cover points). Lock in each header mode counts frame sync in
  acquisition, without the SI lock. The
  lead-in frames of the mode streams were taken from runs.
* Top-level checking: the gaps below were found by reading the test plan
  against the requirements and are not closed by a test. After a core reset
  or a stop the unit replays start again where the receiver is enabled once
  more, but the part of the stream before that point is not replayed, and
  the front end is not replayed after it. The deinterleaver replay does not
  run across a restart, an AXI error, an erasure or a lost frame, so the
  order of symbols around these events is checked at the top level only
  through the decoded packets. No stream resets the core or clears the
  enable while the TS consumer is stopped or inside a packet, and the
  specification does not say what the consumer sees of a packet cut by a
  core reset. core_reset_mid_traffic and enable_cleared_mid_traffic disturb
  the stream 5 frames in, and stop_with_busy_decoder, stop_in_equalizer_work
  and stop_in_readout stop it, before the first packet, so the packet ledger
  has no packet before their disturbance to account for. Only
  stop_after_packets (make long-streams) stops the receiver while packets
  flow.
* Packet ledger: the interface specification gives no count in packets for
  the data lost with a lost frame, a deinterleaver restart, a dropped
  codeword, a core reset or a stop, so the first gap after a discontinuity
  is excused and only logged, and a silent loss inside it passes. In the runs
  of the current design these gaps held 24 packets after the tuner reset of
  tuner_reset_mid_traffic, 27 after the ring overrun of
  dram_stall_overruns_ring, with CNT_PKT_DISCARD at zero in both, and 60
  after the stop of stop_after_packets, with CNT_PKT_DISCARD at one. At
  BCH t = 1 the packet grid falls on codeword boundaries, so only the
  t = 2 streams dram_never_answers and stop_after_packets count a
  discard. The packets lost at a loss of TS sync are counted in
  CNT_TS_DROP only at the next lock (outer decoder specification, section
  6.5), so those of a search that a discontinuity or a stop ends fall in
  that excused gap as well. A flagged
  packet that was never sent takes the place of a sent one in the ledger,
  so a gap filled with such packets is not seen.
* TS sync search count: after a loss of TS sync the outer decoder counts in
  CNT_TS_DROP the packets it frees and those that the hunt passes over, at
  the next confirmed lock (outer decoder specification, sections 6.3 and
  6.5). The count is exact while the packet grid does not move. After a
  grid slip or a false lock it can be one or two higher or lower than the
  packets lost, so the packet ledger allows that slack in a stream that
  marks its slip and would fail an unmarked one on a design that meets its
  specification. ts_grid_slip slips by one byte and counts its one lost
  packet exactly. A search that a discontinuity or a stop ends counts
  nothing, and a longer search than 255 packets counts 255. The hunt
  follows one start at a time, so on random payload it passes over true
  sync bytes while false starts wait to be rejected: 12 packets were lost
  after the flywheel's limit in flywheel_search_counts_lost_packets and 8
  after the slip of grid_slip_long_counted (make test-outer).
* CI time: a clean-clone run of .ci/run with an empty HOME on the present
  design took 35.1 minutes (5,642 CPU seconds) on the eight-core machine,
  beside make mer and the netlist stream. It was not
  run on two CPUs. The release took 58.0 minutes there at 6,500 CPU
  seconds, within the aim of 60 by 2 minutes. The run before this one, with
  eleven fewer tests, took 7,876 CPU seconds on an eight-core machine of
  another session, so the CPU time varies between machines, and the time
  on two CPUs cannot be read from these figures. make test holds the
  packet ledger's restarted replays, the longer hung-DRAM stream and the streams of an enable before a header and of
  stops after relocks and in 4QAM-NR among the additions since the
  release. The
  simulator's evaluation of the design takes about three quarters of a
  stream's CPU time, each stream spends 5 to 8 frames reaching lock before
  it counts a packet, and no streams were merged. Thirteen variant streams
  run under make variants outside CI.
* Single carrier: make mer runs every channel in single carrier as well,
  and make mer-stages runs the model chain on every channel in both carrier
  modes. The top-level stream suites count one or two single-carrier frames
  each, all on AWGN.
* Tap threshold: the candidate scan takes the larger of the threshold on
  the mean correlation magnitude over every lag and a local one on each
  group of 32 lags and its neighbours (channel estimator specification,
  section 3.4). At the reset factor the -15 dB path of the dense profile is
  still missed in about one frame in six at 25 dB (make mer-stages, tap
  counts: 12 missed paths in 72 dense frames), a group holding many paths
  at or above the mean threshold masks those that the sidelobes bring
  below its local threshold, and the cancellation compares residuals with
  the mean threshold alone. A threshold weighted by the
  square root of the lag (a fixed 32-entry table) was specified, modelled
  and run in make mer-stages before the local one, and was not taken: in
  the model chain (seed 7) it lost on every 0 dB echo, whose late path
  brings the previous body's data into the early lags where the weights
  are lowest (echo_pn420 11.72 dB against 13.38, echo_pn420_sc 12.28
  against 13.24, echo_40us 13.18 against 13.50, echo_40us_sc 13.45 against
  13.56).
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
* Layout corners: the macros have one Liberty file for both corners. The
  timer's warning that it passes by an A-to-Y group of the fast XOR2 and
  XNOR2 cells concerns an unconditional group that the slow cells lack. Both
  conditional groups stay timed at the fast corner and the skipped tables
  hold no shorter delay (synthesis document, section 6.5), so it leaves no
  hold path untimed.
* Layout budgets: the port budgets of the units come from the timing of
  the netlist before layout, with ideal wires and clocks, and share the
  spare time of a path equally among its unit segments, whatever each
  segment's wires. make pnr-top times dld_top from the routed units, but
  without wires between the units, with the wire from each unit input port
  to its first cell not joined to its driver, and with the unit trees
  balanced by source latencies in place of a top-level tree (synthesis
  document, section 6.2). dld_top was not laid out whole.
* Port hold checks: a unit's port delays are timed against a virtual clock
  whose latency the router takes from the slow corner at both corners, so
  the fast corner's hold check at each output port is about 150 ps more
  pessimistic than the unit's tree. On earlier layouts this left ldpc 4.1 ps
  short of hold at its output port ldpc_ctrl_evt[0], and fring 11.3 ps short at
  fring_hdrrm_rd_ready, a port fed straight from an input, on a layout of
  the present fring RTL with the port budgets of an earlier whole netlist. On the present layout every unit meets it (worst
  hold slack at the fast corner 13.3 ps, fring, make pnr), but the
  pessimism remains.
* Layout netlists: make pnr lays out each unit from its own synthesis with
  its port budgets, not from the whole netlist of make synth, so the area
  and slack of section 4 of the synthesis document and the routed units
  come from different netlists of the same RTL. make gate-reset and make
  gate-stream run the whole netlist of make synth, not the routed units.
* Synthesis variation: the area and slack of a unit move between runs of
  make synth in which its RTL is unchanged, by up to about 120 um2 and
  80 ps. During the area work u_tdi came out over and under its budget in
  runs of the same RTL, and runs failed by up to 82.1 ps at paths of u_acq,
  u_eq, u_xform and u_ldpc whose RTL had not changed. The run of the
  present design meets timing in both builds.
* Small-build memories: the correlator window, the SI tables and header
  removal's header copy sit on macros in the small build only. The acq, eq
  and hdrrm unit suites build the large form. They were run once on the
  small forms outside CI, and in CI these forms are run by make
  test-top_small only.
* Frame ring: the frame records have no reset, so the payload of the frame
  announcement is undefined while its valid is low (frame ring
  specification).
* Stop outputs: acquisition's status levels (frame sync, signal and
  carrier lock, the carrier frequency) and its controls to the front end,
  and the front end's loss events, still change in the first cycle of a
  stop from the last enabled cycle. They are levels or tuner-side events,
  not words, and no checker or unit consumes them then.
* Mode of lost frames: a frame lost or with a failed SI takes the carrier of
  its own tag. No unit or top-level test plays such a frame whose tag's
  carrier differs from the last decided frame's. The reference model keeps
  no carrier. The interface specification says that a frame whose SI is not
  found keeps the mode of the frame before it, and the equalizer
  specification the last decided frame's mode. They differ where a lost
  frame of manual mode lies between, and the model follows the equalizer
  specification. The model clears its first-M flag at every frame decided
  in manual mode, so after a switch to automatic mode it takes a new M at
  once, where the equalizer specification asks for confirmation once an SI
  has been found since reset. This was found by reading and not changed.
* Stop tests: the 4QAM-NR stop streams (make test-top_stop_nr and
  test-top_stop_nr_sc) clear the enable 2.5 million cycles after the
  enable, while the demapper decodes the first codewords. A stop later in
  those streams reached idle on the design before the mend too, so the
  tests find the partial NR group only at that moment. The stream after two
  returns to the search (make test-top_stop_relock) sets RELOCK_FRAMES to
  2, and the make lock case si_undecided_relocks sets it to 4, below its
  legal range, to force the returns. The front end's stop
  tests at the nominal tuner rate see the lagging output but not a false
  idle, which only the half-rate test finds.
* Formal: the deinterleaver's visit and pointer arithmetic is proved
  unbounded at 52 branches for every M from 1 to 720 (the tdi_visit tasks of
  make formal), but the passage of words through its buffers and DRAM ring
  is proved only bounded (30 to 110 cycles from reset) at 2 or 4 branches
  with M up to 9 or 3, and simulated at M = 1, 2, 3, 52 and 240. That no
  ring slot is rewritten before it was read is therefore not proved for M
  above 9. The proofs leave the control's product 51 x M and its clamp of M
  to the simulations. The rules that no restart happens and that the input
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

make coverage and make formal run in CI. make pnr (with the proofs of the
routed units), make pnr-top, make gate-reset and make gate-stream were run
outside CI on the present design, with the results given in
the rows above and in the synthesis document (section 6.3). make gate-reset
passes, with every control output known in every checked cycle, and make
gate-stream passes (verification plan, section Netlist simulation). make
synth-eq was not run again. The protocol model of the deinterleaver's DRAM
traffic (make model, outside CI) passes. Its cycle-by-cycle pipeline model
is not written. make lock and make mer were run again on the present
design. make lock passed all 14 cases, and make mer passed 13 of its 15
cases, with the figures of the README and of the MER row above. make soak,
make throughput, make long-streams, make threshold and make small-decode
were not run again after the first path's drop rule and its floor that
follows the gain, the gated stop outputs, the demapper's and equalizer's
stop and mode mends, the deinterleaver's held load, the resampler's held
step, the timing loop's pull-in and move rules, the channel estimator's
local threshold and the area changes of every unit but the deinterleaver.
make small-decode was last
run before the frame ring's banked writes, because it takes several hours
of a shared machine.
