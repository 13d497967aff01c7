=============
Design review
=============

.. sectnum::

Findings on the plan
====================

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a failing case.
The plan was fixed before units were designed, and each fix is carried by the
design and by the test or run named in the last column. A row whose test does
not exist yet says so.

The findings of the first review are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A linear correlation of a PN420 header has a ghost at lag 255 at about
       -8 dB (PN945 at 511, about -7 dB), so every real tap gets ghosts and
       16QAM fails on a clean channel.
     - high
     - The channel estimator cancels the header's known autocorrelation by
       successive cancellation of the strongest taps.
     - chest.one_path_pn420 and chest.one_path_pn945: no tap at the PN period above the threshold.
   * - DR-02
     - An inverse transform that expects natural order overwrites unread
       carriers when the equalizer writes back, and single-carrier chains give
       a result that is not the inverse DFT.
     - high
     - The inverse is the transposed flow. It takes the forward output order
       and returns natural order. Read-modify-write passes work in place.
     - xform.inverse_and_round_trip and xform.inverse_directed.
   * - DR-03
     - A tuner 100 ppm fast overflows a FIFO that is read at exactly the
       nominal rate after about 5 ms.
     - high
     - The front end accepts one sample every 16 core cycles sustained.
     - frontend.sustained_rate_16_cycles, frontend.fifo_read_rate,
       frontend.tuner_100ppm_fast and
       tuner_100ppm_slow, the rx suite over 6 frames, and top_ppm_fast and
       top_ppm_slow over 30 frames at the top level (144 of 144 packets
       correct each).
   * - DR-04
     - Bursty deinterleaver input fills a branch write buffer at a DRAM write
       latency over about 130 cycles, which restarted the deinterleaver every
       frame.
     - high
     - A full write buffer backpressures the equalizer. 16 reads and 16 writes
       are outstanding. Only a response timeout is an error.
     - tdi.order_m3_latency_1000, tdi.order_m52_latency_250,
       tdi_small.order_m240_generated, tdi.timeout_restart and
       tdi.rate_m1_latency_1000, rate_m2_latency_1000 and
       rate_m3_latency_1000.
   * - DR-05
     - Block exponents that differ between frames scale the equalized
       constellation by two and put the MMSE regularization off by 4^e.
     - medium
     - Every engine job returns its block exponent and the equalizer folds the
       exponents of H and the body into W.
     - eq.frames_auto_mode, eq.slice_pass_modes, eq.mul_h_pass,
       eq.mul_w_pass, xform.rmw_with_backpressure (the pass exponent
       returned to the engine), fseq.job_lists, top.decode_mc_16qam_pn420
       and top_two_iter, whose frame processing replays are bit for bit
       with the exponents of every job, and the 6 dB input step of
       top_counters.counters_lock_and_frames.
   * - DR-06
     - A tuner reset alone restarts the write pointer while the read pointer
       stays, so the core reads stale samples and the FIFO count is off.
     - high
     - Each reset is carried into the other domain and both FIFO sides restart
       together. The core sees a sample gap and reacquires.
     - frontend.tuner_reset_alone and frontend.core_reset_alone, with a
       sample in the first cycle after each reset, and
       top_tuner_reset.tuner_reset_mid_traffic, whose replays span the
       reset, acq.sample_gap_restarts_search, and
       top_resets.resets_alone_mid_traffic, where lock falls and
       acquisition restarts at an 8-cycle tuner reset.
   * - DR-07
     - A core reset alone with AXI traffic in flight leaves responses in the
       interconnect that the master takes as new ones.
     - high
     - rst_n is the AXI port's reset and resets the interconnect port. Clearing
       the enable bit drains all AXI traffic and reports idle.
     - tdi.reset_mid_traffic, tdi.enable_cleared_drains,
       ctrl.reset_mid_transfer, top_core_reset and the core reset in a run
       of AXI bursts of top_resets.resets_alone_mid_traffic.
   * - DR-08
     - With t = 2 a packet that straddles a dropped codeword is completed with
       bytes of the next codeword and leaves unflagged.
     - high
     - A discontinuity flag travels with the first symbol and codeword after
       any loss. The outer decoder discards the open packet, counts it and
       restarts TS sync.
     - outer.disc_discards_open_packet, and top_dram_hung.dram_never_answers
       at t = 2, where the open packet at the timeout restart is
       discarded.
   * - DR-09
     - Slicing a whole received frame with the new SI mode after a mode change
       gives a decision-error floor that corrupts iteration 2 and the CIR.
     - medium
     - The equalizer slices each symbol with the mode of the frame it was
       mapped in.
     - eq.slice_pass_mode_change, top_modechg_qam (two iterations at M = 2,
       16QAM to 64QAM to 4QAM, every counted packet correct and every unit
       replay bit for bit, the decision window included) and
       top_echo_modes_pn945 (make variants). MER and the CIR across the change were not
       measured separately.
   * - DR-10
     - The coarse carrier estimate cannot be handed to a fine loop of about
       +-800 Hz range.
     - high
     - A medium stage from the cyclic-extension correlation sits between the
       coarse and fine stages.
     - acq.pn420_lock_plus_150khz, pn595_lock_plus_150khz,
       pn945_lock_plus_150khz and acq.alias_with_echo, and make lock (lock
       including SI within 30 frames in ten cases over the three header
       modes, outside CI).
   * - DR-11
     - The estimated cells removed in the small build are far fewer than a
       quarter of the total.
     - high
     - No fix in the plan. The target stands and is measured by synthesis of
       both builds. A miss is listed with its figure.
     - make synth: 93.2%, a miss listed in the known issues. make synth
       also checks every unit against its area budget.
   * - DR-12
     - 32 circulants per layer allowed fewer than the plan's own budget and
       overflowed the min-index field.
     - medium
     - Limits of 40 circulants per layer and 440 per rate, with budgets
       computed at the limit.
     - ldpc.realtime_at_limits (11 layers of 40 circulants),
       ldpc.table_limits_refused for a table past the limits and
       ldpc.table_repeated_column for a block column repeated in a layer.
   * - DR-13
     - A whole transform job could exceed 25,000 cycles and the PN945
       single-carrier serial path came to 375,000 of 378,000 cycles.
     - medium
     - The transform target counts from loaded input to readable result. The
       single-carrier job list was shortened and frames are pipelined.
     - xform.forward_full_scale asserts the 25,000-cycle target.
       fseq.job_lists and the chest suite log per-job and per-step cycles.
       top_counters.counters_lock_and_frames measures the serial path of a
       PN420 frame with one iteration at the top level (about 72,000
       cycles, at most 85,452). make throughput times every list at PN420,
       PN595 and PN945 with frames back to back and the DRAM stalled in 99%
       of cycles: the worst frame times are 148,548 and 309,720 cycles
       (multi-carrier, one and two iterations) and 177,081 and 349,511
       (single carrier), all at PN945, within its 378,000. The sequencer
       can take the next frame when the readout is issued and run its ring
       correlation beside it (fseq.readout_overlap).

Cases from the second review
============================

A second review read the plan and the requirements and reported six cases.
Nothing was run for them. Each case was settled as shown in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - At 64QAM rate 0.8 the final readout delivers about twelve packets
       within 25,000 cycles once a frame. A consumer at 40 Mbit/s, faster
       than the payload, still overflows an 8-packet TS FIFO every frame.
     - high
     - The TS output FIFO holds 24 packets, two frames' worth.
     - outer.slow_consumer_two_frames (a byte every 120 cycles over two frames' bursts).
   * - SR-2
     - A codeword made wholly of erasures has all-zero LLRs. Its hard
       decision is the all-zero word, which satisfies every check, so it
       leaves as converged and unflagged.
     - high
     - A codeword with any zero APP value is never reported converged. It
       runs to the iteration limit and carries the failed flag.
     - ldpc.erased and ldpc.zero_app_not_converged.
   * - SR-3
     - With a 0 dB echo at 40 us the coarse carrier estimate has about 50 kHz
       rms error, so the medium stage settles on an alias and SI never
       decodes.
     - high
     - Every alias of the medium estimate within +-150 kHz is tested against
       the coherent PN correlation of a stored header, and the strongest is
       kept.
     - acq.alias_with_echo, with a 0 dB echo at 40 us at PN420, and
       top_echo (make variants) and top_echo_two_iter, which decode the
       0 dB echo at 40 us at PN945 at the top level.
   * - SR-4
     - After a deinterleaver restart on a timeout, old AXI responses with the
       same IDs answer new requests, so branches receive other branches'
       symbols.
     - high
     - On every restart the deinterleaver completes open write bursts, issues
       no new address and discards every outstanding response before it
       refills.
     - tdi.timeout_restart.
   * - SR-5
     - Stopping when every layer's check was zero as it was processed can
       accept a word in which a later layer flipped bits that break an
       earlier layer.
     - high
     - A word is converged only after a full iteration in which every layer's
       parity holds and no hard decision changed.
     - ldpc.later_layer_flip.
   * - SR-6
     - The plan's own estimate puts the small build above 75% of the large
       build's area.
     - high
     - The case holds. make synth measures 93.2%. The logic that only the
       large build's modes use is removed by generate, but it is about 6.8%
       of the large build, and the LDPC lanes cannot drop to 16 (codewords
       arrive in the equalizer's burst). yet designed.
     - make synth. The miss is listed in the known issues.

Case from the review of the memory plan
=======================================

A later review recomputed the on-chip SRAM with every memory over 4,096 bits
tiled from the platform's macros and counted as macro bits. Its case is
settled as shown in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-14
     - The memory shapes of the first RTL, tiled directly on the macros, take
       about 1.96 Mbit against the 1.5 Mbit limit, mostly two-port memories
       on 64-bit register files and 24-bit words on 32-bit macros.
     - high
     - One package function chooses the macro for every RAM wrapper,
       charging 1,024 bits a macro. The LDPC message, Q and sign memories
       and the frame ring take the macro widths. The acquisition delay line,
       the channel estimator's window, correlation, tracking and
       autocorrelation memories, the permutation table and its inverse, the
       H store, the decision memory, the LDPC shift table and, below 32
       lanes, the LDPC Q buffer are packed several words to a masked
       register-file row. The deinterleaver's buffers hold only the 416 rows
       of the 52 branches, on fourteen 64 x 64 register files each.
     - make synth tabulates the macro instances and fails above 1.5 Mbit. It
       measured 1,460,288 macro bits before iteration 2 and the slice pass,
       1,518,912 bits in 210 macros with them, and 1,493,696 bits in 216
       macros with 16 LDPC lanes, the packed Q buffer and the shorter
       deinterleaver buffers.

Findings of the design work
===========================

The failing cases below were found while the units were designed and run
together. Each is settled as shown in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-15
     - The channel estimator's step took 141,581 cycles at PN945 against its
       72,000-cycle budget, from ring stalls and a separate table pass.
     - medium
     - The ring span is copied into the window memory before the
       correlation, and the autocorrelation table is built in the same
       pass.
     - chest_span.step_cycles_per_mode (61,823 cycles at PN945).
       chest_span.paired_candidates_pn945 fails at 120 candidates (listed).
   * - DR-16
     - A path past lag 402 at PN945 put the previous body's echo into the
       noise pairs (noise 30,695 to 41,826 against 612 true), and the top
       level flagged 6 of 13 packets.
     - high
     - The noise variance is kept when no window clears every tap, and the
       cleaned window of iteration 2 ends its pairs N + 1 before the first
       late tap.
     - top_echo945 (make variants), top_echo945_two_iter and
       chest_span.echo_125us_*.
       The same case at PN420 (lag 302) still fails, listed.
   * - DR-17
     - Codewords arrive in the equalizer's burst, about 1,260 cycles per
       64QAM rate-0.8 codeword, so the real-time abort stopped 8 of 12
       codewords after two iterations and 32 of 48 packets were flagged.
     - high
     - LDPC.RT_BUDGET: the abort waits for the codeword's share of the
       frame, and the input is held meanwhile.
     - top_realtime, top_realtime_limit (make variants) and the budget
       tests of make test-ldpc.
   * - DR-18
     - MODE.CARRIER written at 7.5 frames applied from frame 7, because
       MODE_ACTIVE committed at header f before the processing of frame f-1
       and the carrier mode was sampled at several points.
     - high
     - The committed mode travels in the frame tag from the ring writer to
       every unit.
     - top_modechg_carrier, and the fring, fseq, chest and ctrl unit tests
       with the configuration bus set against the tag.
   * - DR-19
     - A noise burst 20 dB above the signal passed the SI's absolute
       threshold with random modes, so M changed by SI, the deinterleaver
       restarted twice and the packets around the burst were discarded
       rather than flagged (top_codeword_fail and noise_burst_aborts).
     - high
     - The SI is decided only when its metric also reaches half the
       magnitude sum of the 36 SI symbols, which noise alone stays well
       below.
     - eq.si_fail_and_manual (a frame at -20 dB), top_codeword_fail and
       top_causes_ts.noise_burst_aborts.

   * - DR-20
     - After a noise burst the TS sync search hunted through decoded words,
       met a 0x47 pattern in the payload 70 bits off the packet start that
       repeated one packet later, locked on it with one confirming sync
       byte, and the flywheel bridged two wrong sync bytes of decoded words,
       so four misframed packets left unflagged.
     - high
     - A lock is confirmed over OUTER.TS_CONFIRM sync bytes in a row (three
       at reset) and its packets are held in the FIFO until then. The
       flywheel bridges only sync bytes of failed BCH or LDPC codewords. A
       wrong sync byte in decoded BCH words is settled at the end of its
       LDPC codeword, with the packets since it held, and loses sync if
       that codeword converged.
     - outer.payload_sync_false_lock, outer.false_start_rejected_within_confirm,
       outer.clean_wrong_sync_byte_drops_lock,
       outer.unconverged_sync_byte_bridged and
       top_causes_ts.noise_burst_aborts.
   * - DR-21
     - A carrier phase step of about 60 degrees between two frames just after
       lock turned iteration 1, which equalizes with the previous frame's H,
       and the tail restored from the next header region, so the decisions
       and the cleaned window of iteration 2 failed (top_echo_modes_pn420, 0
       of 6 16QAM packets).
     - high
     - The channel estimator measures the common phase of each provisional
       step against the taps that the previous frame stored. Header removal
       turns the first body load back by it and the decision window forward,
       and turns the header k+1 region back by its own measured phase before
       it restores the tail.
     - chest.common_phase_step, hdrrm.common_phase_turns, make models
       (test_phase_step_echo_40us_pn420, which the chain without the remedy
       fails at 3.89 and 9.65 dB against 13.05 and 13.51),
       top_echo_modes_pn420 and top_phase_step.
   * - DR-22
     - The header residual of the ring step counted the error that body data
       leaves in the taps as noise, 2,425 against 1,012 at PN420 with a 0 dB
       echo at lag 302.
     - medium
     - With one to eight taps the part of the residual along each tap's
       header sequence is removed before the energy is scaled.
     - chest.zero_db_echo_40us_pn420.
   * - DR-23
     - The cancellation grows with the square of the candidate count, so a
       PN945 step with 120 candidates took 78,101 cycles against the
       72,000-cycle budget.
     - medium
     - The correlator has 32 lanes, which halves the correlation at PN945 to
       29,280 cycles, so a step with the full list of 128 candidates and the
       longest header residual stays within the budget.
     - chest_span.paired_candidates_pn945 (49,827 cycles) and the cycle
       budget of the channel estimator specification.
   * - DR-24
     - One frame whose SI is decided with another M, as a noise burst that
       passes both SI conditions can give, restarts the deinterleaver twice,
       once to the wrong M and once back, and loses up to 2,652 x M symbols
       each time.
     - medium
     - A new M is taken only once EQ.SI_M_CONFIRM frames in a row have given
       it (reset value 2), while the constellation and rate follow each
       frame's SI. A real change of M then costs one more frame.
     - eq_rules.si_m_confirm and top_modechg_m.
   * - DR-25
     - The iteration-1 slice returned 0 in 32QAM and 4QAM-NR in both carrier
       modes, so iteration 2 cancelled no data echo and repeated the
       estimate of iteration 1 in these constellations.
     - medium
     - The slice decides the 32QAM cross and slices 4QAM-NR symbols as 4QAM,
       in the slice pass of both carrier modes.
     - eq_rules.slice_pass_cross_and_nr, eq_sc.sc_slice_pass,
       top_echo_qam32_two_iter and top_echo_nr_two_iter (make variants).
   * - DR-26
     - The result exponent of a multiply by H wrapped once the window and H
       exponents summed past 19, so the data echo of iteration 2 took a
       wrong scale with no flag.
     - medium
     - The result exponent saturates to the range of the exponent field, and
       the words are shifted by the difference, so their value is kept
       (equalizer specification, section 9.3).
     - eq_rules.mul_h_exponent_limits.
   * - DR-27
     - The RAM wrappers add no register behind the macros, and several units
       read a word in later cycles than the one after its read. A macro
       whose read data change after a write or an idle cycle would hand
       those units another word, and the platform's timing models say
       nothing of it.
     - high
     - Holding the read data until the next read, and returning the old word
       on a same-address read and write, are stated as requirements on every
       macro in the memory section of the synthesis specification.
     - The macro simulation models behave so in every unit and top-level
       test. No test checks the macros used in layout.
   * - DR-28
     - The table-write request reaches every table of the block, and the
       matched filter's coefficient decode behind it missed timing.
     - low
     - Coefficient writes are registered once before their decode, so they
       land one cycle later. An APB transfer takes at least two cycles, so a
       read that follows a write still returns the new word.
     - frontend unit tests (make test-frontend), which read back written
       coefficients.
   * - DR-29
     - With two equal paths 302 symbols apart at PN945 and a phase of 0.5 rad
       between them, a ghost of the lag-1 differential correlation 35
       symbols before the direct path passed 27/32 of the peak, and the
       frame timing landed on it.
     - high
     - Each first-path candidate is correlated coherently with the PN core
       over the delay line, in blocks of 16 symbols with adds only, and is
       taken only when the block magnitudes reach 5/8 of the symbol
       magnitudes (acquisition specification, section 5.2).
     - acq.pn945_echo_ghost_rejected and acq.pn945_ghost_before_direct,
       with the first window compared with the model.
   * - DR-30
     - A noise burst 20 dB above the signal over one PN420 body made the AGC
       lower its gain inside the burst, the falling level biased the timing
       detector, and frame timing slipped by one symbol in the frames after
       it (two headers 4,199 symbols apart), so 6 of 12 packets were lost.
     - high
     - A burst detector on the on-time level holds the timing integrator,
       the AGC and the next fine carrier update while the level of the last
       64 symbols is 1.5 times that of the body (acquisition specification,
       section 5.4).
     - rx.burst_keeps_frame_timing and top_codeword_fail.
   * - DR-31
     - When the signal stopped, the SI of the frame before the first missing
       header failed, because header removal adds the missing header's
       region to the body, and lock fell 1.69 frames into the silence
       instead of at the loss of frame sync.
     - medium
     - A missed header also marks lost the frame before it, which then
       makes no SI decision. Lock falls at the loss of frame sync or at an
       SI failure of a frame received whole (interface specification,
       section Lock).
     - top_counters.counters_lock_and_frames.
   * - DR-32
     - timing_lock compared the sum of the timing error over a frame with a
       fixed 2^22, while the error grows with the square of the signal
       level. At an AGC target of 1,200 that left the integrator about
       7 ppm of wander, and the receiver test with the tuner 100 ppm fast
       ended without timing lock with the integrator 7% above the offset.
     - medium
     - timing_lock compares 128 times the magnitude of the frame's error
       sum with the sum of its magnitudes, which scales the same way
       (acquisition specification, section 5.4).
     - rx.lock_100ppm_fast_plus_150khz and rx.lock_100ppm_slow_minus_150khz.
   * - DR-33
     - With the -6 dB echo at lag 944 at PN945 and two iterations, the
       cleaned pairs of the first frames after lock held the uncancelled
       echo of the previous body and decisions made without a valid H
       (46,318 and 44,042 against about 870 once settled). The MMSE weights
       that followed shrank the constellation of the next iteration 1, and
       one codeword failed with its 3 packets flagged.
     - high
     - The cleaned pairs are taken only when the window steps of both
       previous frames ran in the same header mode, and the noise variance
       is kept otherwise (channel estimator specification, section 3.3.2).
     - top_echo945_two_iter and chest_span.echo_125us_window_pn945.
   * - DR-34
     - The synthesized netlist, started from X, left ts_start, ts_error and
       m_axi_wlast unknown after reset while ts_valid and m_axi_wvalid were
       low, because they were read from FIFO words that have no reset.
     - low
     - The three outputs are gated with their valid, and the interface
       specification states that they are low while the valid is low
       (sections Transport stream and AXI4 master).
     - make gate-reset, and the assertions ts_flags_low_when_idle and
       a_wlast_low_when_idle in the outer and tdi suites.
   * - DR-35
     - In a multi-carrier stream without a burst the burst hold rose for 3
       to 17 symbols after every header. The header's last symbol already
       moves the expected start to the next header, so the 32 symbols after
       the header were never kept, and the header's level (1.56 times the
       body's on the magnitude estimate) passed the ratio. Every window
       then skipped its fine carrier update, and carrier lock never rose.
       The changed carrier moved the DRAM traffic of top_dram_hung, whose
       core reset then fell at a symbol phase where reacquisition took 9.7
       frames, and no packet followed the reset.
     - high
     - The 32 symbols after each expected header are counted down from the
       header's last symbol (acquisition specification, section 5.4).
     - rx.no_hold_after_headers, the hold checks of the other receiver
       tests, and top_dram_hung.dram_never_answers.
   * - DR-36
     - At a tap threshold of 4 times the mean correlation magnitude the
       -15 dB path at lag 71 of the dense profile was missed in 49 of 72
       PN420 frames at 25 dB, and the model chain gave 9.68 dB against
       16.74 dB of the floating-point chain from ideal samples.
     - medium
     - THRESH_FACTOR resets to 56, a factor of 3.5 (channel estimator
       specification, section 3.4). Lower factors find the path more often
       but take false taps from the body data in the correlation window,
       each of which costs about 5.5 dB in its frame on AWGN. Over 72
       frames the factors 48, 52, 56 and 64 gave 9, 5, 2 and 1 false taps
       in AWGN and missed the dense path 0, 2, 12 and 49 times. At 52 the
       model check of the front end and chain on AWGN took a false tap and
       failed, so the highest factor that keeps every check passing was
       taken.
     - make mer-stages (dense, thresh_64 and the tap counts), make mer
       (mer_dense and mer_dense_sc), and the top_two_path, top_echo_two_iter,
       top_doppler and top_echo_modes_pn420 streams in CI and top_echo and
       top_echo_modes_pn945 under make variants.
   * - DR-37
     - With the enable cleared in the equalizer's readout, the deinterleaver
       took no symbol, so the readout, the equalizer and the engine never
       finished. The demapper kept a half-filled beat that no later symbol
       completed, and a codeword held by the LDPC decoder could not leave
       because the outer decoder took no new codeword. STATUS.IDLE never
       came and the tables stayed closed.
     - high
     - While rx_enable is low every stream consumer takes and drops what
       is offered. The demapper empties its gearbox and restarts its phase
       search, the LDPC decoder drops its buffered and decoding codewords,
       and the outer decoder drops beats between codewords. STATUS.IDLE is
       bounded from the write that clears the enable (interface
       specification, sections Unit boundaries and Operation).
     - top_stop_decoder.stop_with_busy_decoder, top_stop_readout.stop_in_readout,
       top_stop_eq.stop_in_equalizer_work, top_enable, outer.stop_inside_codeword,
       outer.stop_discards_and_idles, tdi.enable_cleared_drains,
       demap.stop_empties_gearbox and ldpc.stop_drops_codewords.
   * - DR-38
     - In the PN420 stream of the 0 dB echo at 40 us the search peak lay on
       the echo, and the direct path reached 0.825 of it, below the
       first-path fraction of 27/32. The frame timing stayed on the echo,
       every tap list held one tap at lag 0 and the equalized MER was
       2.07 dB against 13.80 dB of the floating-point chain.
     - high
     - The fraction is 5/8 (acquisition specification, section 5.2). The
       search peak is the largest result of a whole frame and is raised by
       noise, while the partial peaks of the cyclic extensions, which can
       pass the coherent check, stay below about 0.5 of a path peak.
     - acq.pn420_echo_first_path, the acq_echo suite, and
       make test-mer_echo_pn420.
   * - DR-39
     - The cover points were cover properties of a top-level checker bound
       only into an instrumented top-level image, which took about 630 CPU
       seconds to build and ran a stream at about 4,000 core cycles per CPU
       second, so no stream ran for coverage and every point stayed open.
       The simulator of make test counts no cover property, and a
       covergroup in its top-level image steps the image down to its slower
       form.
     - medium
     - Each point is a covergroup bin of a cover checker of the unit that
       produces it, bound into that unit's coverage image. Lock in a header
       mode counts frame sync in acquisition, and a mode change counts at
       the equalizer's SI decision (verification plan, section Cover
       points).
     - make coverage.
   * - DR-40
     - Once the fine carrier loop updated every frame (DR-35), the
       top_phase_step stream lost frames 6 to 8. The 60 degree phase step
       before header 7 and the 100 Hz step gave a delta of about 80 degrees,
       and the proportional term turned the NCO from 6 Hz to 437 Hz for the
       next frame. The header taps of frames 7 and 8 lay at 79.7 and 15.8
       degrees, so the body of frame 7 turned by about 64 degrees against
       its header, and 3 of the 18 packets of frames 6 to 8 were correct.
     - high
     - An update whose delta lies outside the lock range while carrier
       lock is high is skipped and only clears carrier lock. The next
       update is taken whatever its delta (acquisition specification,
       section 5.3).
     - top_phase_step.phase_step_after_lock and
       acq.pn420_phase_step_after_lock.
   * - DR-41
     - Every mutant row ran interpreted. The deinterleaver testbench fails at
       time zero when interpreted, on an undriven stream handshake, also
       without a fault, so M02, M06 and M15 were counted as killed by a
       failure that their faults did not cause.
     - medium
     - Each row runs in the form that make test gives its suite, in which
       the unchanged design is known to pass. M02 and M06 are killed on the
       compiled image. The deinterleaver testbench drives the DRAM model's
       handshake ports before the first edge, and tdi.order_m2 kills M15
       when its input wait runs out.
     - make mutants.
   * - DR-42
     - PN420, 0 dB echo at 40 us. One header's medium estimate has an error
       of about 450 Hz rms, and a residual of +1.0 kHz turns the header by
       0.556 of a turn per frame, which the fine loop reads as -0.444 and
       follows to +1.8 kHz, one turn per frame off. Frame sync holds and
       every SI fails, so the receiver never locks, and only a missed
       header would send it back to the search.
     - high
     - A receiver in frame sync that has not reached lock within
       ACQ_SEARCH.RELOCK_FRAMES frames (reset 12) returns to acquisition as
       after a sample gap and counts it in CNT_RELOCK (interface
       specification, section Lock).
     - ctrl.relock_without_lock and make lock
       (lock_relock_frame_rate_step, a carrier step of exactly the frame
       rate after lock).
   * - DR-47
     - The noise variance is zero after reset and was kept by every step
       that finds no noise window. A path past L-32 in every frame, the
       -6 dB echo at lag 944 with two iterations (its first two frames),
       and every PN595 frame after reset were therefore equalized with no
       noise term, so a carrier in a deep fade was amplified to the limit
       of the equalizer's reciprocal.
     - medium
     - Until the first estimate after reset or a cleared enable, a step
       without a noise window takes 2^-12 of its tap power, at least 1, a
       body SNR of about 18 dB (channel estimator specification, section
       3.3.3). No control register is added.
     - chest.noise_start_after_reset_pn420,
       chest.noise_start_after_enable_cleared, chest.pn595_two_path,
       chest_span.echo_125us_window_pn945, make models
       (test_fixed_chain_echo_125us, test_chest_noise_start) and the frame
       processing replay of top_echo945_two_iter.
   * - DR-48
     - The tap threshold is the same at every lag while the body data in
       the correlation window grows with the lag, so no single factor
       keeps the late lags free of false taps and still finds the -15 dB
       path at lag 71 of the dense profile. A threshold weighted by the
       square root of the lag was proposed against this.
     - medium
     - The weighted threshold was specified and modelled, and make
       mer-stages showed it losing 0.1 to 1.7 dB on every 0 dB echo in both
       carrier modes, where a late path brings the previous body into the
       early lags, so it was not taken. The candidate scan now also takes
       the larger of the mean threshold and a local one, the factor times
       the mean magnitude of each group of 32 lags and its neighbours, each
       magnitude counting at most the mean threshold (channel estimator
       specification, section 3.4), which follows the level that the data
       of any path brings to each lag and never lowers the threshold. In a
       NumPy trial of the estimator outside the make targets (60 seeds,
       three frames each, nine channel cases at 18.5 to 25 dB) the false
       taps fell from 40 to 7 and the missed paths stayed at 26, all of
       them the -15 dB path of the dense profile. Without the limit on each
       magnitude the local threshold also missed 2 of the 120 equal paths
       of chest_span.paired_candidates_pn945.
     - chest.late_lags_local_threshold (fails on the design before with a
       false tap at lag 410), chest_span.paired_candidates_pn945,
       top_realtime.realtime_budget_64qam, make mer-stages (the fixed stage
       of every channel in both carrier modes).
   * - DR-49
     - The packet ledger found 5 and 6 sent packets missing in
       codeword_fails_are_flagged and noise_burst_aborts with CNT_TS_DROP and
       CNT_PKT_DISCARD at zero. TS sync was lost at the flywheel's limit in
       the failed codewords, and the packets passed over while the sync was
       searched again were counted nowhere. A count given as the search
       went then counted 12 packets of noise, of which none was sent, after
       the silence of counters_lock_and_frames.
     - medium
     - The outer decoder counts the packets freed at a loss of TS sync and
       those that the search passes over, rounded from the distance to the
       new grid, and gives them in CNT_TS_DROP only at the next confirmed
       lock (outer decoder specification, sections 6.3 and 6.5).
     - outer.flywheel_search_counts_lost_packets,
       outer.cw_end_search_counts_lost_packets, outer.grid_slip_short_counted,
       outer.grid_slip_long_counted, outer.search_ends_at_discontinuity,
       outer.search_ends_at_stop, top_codeword_fail, top_causes_ts,
       top_ts_grid_slip and top_counters.
   * - DR-50
     - Lock rose on frame sync and a decided SI alone, while the fine
       carrier loop had not taken its first update. The frames received
       with the medium stage's residual (404 Hz on the PN420 echo, -64 Hz
       on the long PN945 echo) counted in the MER register and in make mer.
     - medium
     - Lock also needs STATUS.CARRIER_LOCK. The MER register keeps the MER
       of the last frame that left the equalizer in lock, and make mer
       counts the same frames while it lists every frame from frame sync
       (interface specification, section Lock).
     - ctrl.status_and_lock, make lock and make mer.
   * - DR-51
     - The fine carrier loop took its first update two frames after the
       alias header and three after the medium step, because the alias
       header's phase was never kept. The frames written before it carried
       the medium stage's residual, a common phase error of about 6 degrees
       in each of two frames on the long PN945 echo.
     - medium
     - The alias header's phase is the loop's first reference when the
       alias test keeps the NCO, so the first update comes one frame after
       the alias header, and one frame later after an alias step
       (acquisition specification, section 5.3).
     - acq (check_carrier in every carrier test compares the first
       update's reference with the model's choice) and make lock.
