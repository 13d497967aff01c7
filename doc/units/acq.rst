===================================
Acquisition and tracking (dld_acq)
===================================

1. Design
=========

The acquisition unit finds the frame headers in the front end's output, keeps
frame sync, steers the front end's NCO and writes one sample per symbol with
frame tags into the frame ring. It contains the header table, a lag-1
differential correlator with 8 add lanes, a receiver state machine, the three
carrier stages and the ring writer.

The built subset is listed below. The rest of the unit is not built yet and is
listed in section 8.

* header table (TBL_HDR) with readback
* differential correlation against the PN core in all three header modes
* automatic search over the three modes, or a forced mode
* peak confirmation at the frame period, loss of sync
* coarse carrier estimate from the correlation angle at detection
* medium carrier stage from the cyclic-extension pairs, with its alias test
* second-order fine carrier loop on the header phase from frame to frame
* second-order timing loop steering the resampler
* AGC hold over every expected header
* burst hold of the timing loop, the AGC and the fine carrier loop
* coherent PN check of every first-path candidate
* ring writer with frame tags, frame numbers since lock and lost marks

2. Ports
========

The ports are listed below. All are in the core clock domain.

==================== ====== ================== ==============================================
Port                 Dir    Type               Meaning
==================== ====== ================== ==============================================
clk                  in     logic              core clock
rst_n                in     logic              core reset, synchronized, active low
cfg_rx               in     dld_cfg_rx_t       rx_enable, hdr_auto, hdr_forced, two_iter, mode
cfg_acq              in     dld_cfg_acq_t      search_thresh, confirm_frames, loss_frames,
                                               carrier_kp_shift, timing_kp_shift,
                                               timing_ki_shift (other fields unused)
tbl_req              in     dld_tbl_req_t      table bus, region TBL_HDR
acq_ctrl_tbl_rdata   out    logic [31:0]       table read data
fe_acq_valid         in     logic              front end sample
fe_acq_data          in     dld_fe_acq_t       sample and on_time flag
fe_acq_evt           in     dld_fe_evt_t       front end loss pulses (fifo_overflow,
                                               sample_gap)
fe_acq_gain          in     logic [11:0]       present AGC gain, unsigned 4.8 (5.2)
ctrl_acq_relock      in     logic              return to the search without lock,
                                               taken as a sample gap (5.5)
acq_fe_ctl           out    dld_acq_fe_ctl_t   NCO frequency, resampler step and AGC hold,
                                               other fields zero
acq_ring_valid       out    logic              one ring sample, no ready
acq_ring_data        out    dld_acq_ring_t     sample and frame tag
fring_acq_overrun    in     logic              frame ring overrun pulse
acq_ctrl_evt         out    dld_acq_evt_t      event pulses
acq_ctrl_status      out    dld_acq_status_t   lock indications
acq_ctrl_idle        out    logic              stopped and correlator empty
==================== ====== ================== ==============================================

3. Header table
===============

Region TBL_HDR word mode*64 + w holds header symbols 32w to 32w+31 of header
mode (0 PN420, 1 PN595, 2 PN945), bit b for symbol 32w+b. A bit of 0 is the
symbol +1+j and a bit of 1 is -1-j. Words 0 to 29 of each mode are used.
The table is a 192-word one-port RAM. Writes and reads are served only while
cfg_rx.rx_enable is low. A read returns the word on acq_ctrl_tbl_rdata exactly
two cycles after the request, mode 3 and addresses above 255 read as zero, and
acq_ctrl_tbl_rdata is zero in every other cycle.

4. Correlator
=============

4.1 Symbols
-----------

Only samples with on_time set are used, one per symbol (r[n]). They pass
through a 4-entry queue. A symbol that finds the queue full is dropped, the
event frame_lost pulses and the frame being written is marked lost.

4.2 Differential and reference
------------------------------

Each symbol gives d[n] = r[n] conj(r[n-1]), per rail
sat11(floor((x + 2048) / 4096)) of the exact sum of products, where sat11
limits to the range -1,024 to 1,023. r[-1] is zero after a reset, a stop or
a reference load.

The 11-bit word keeps the range of the 12-bit samples at half their
resolution, because clipping one rail turns the angle of C, from which the
coarse carrier is taken. NumPy runs of the correlator outside the make
targets took the largest coarse error of one header over three frames at
PN420 and PN945, on AWGN and the 0 dB echo at 302 symbols, at 3 and 25 dB,
with the input at 0.25, 1, 1.6 and 3.2 times the level that agc_target 512
gives (+150 kHz, +60 kHz at 3.2). At 1, 1.6 and 3.2 times that level the
11-bit word stayed within 1.1 kHz of a 12-bit word. At the quarter level it
gave up to 21.7 kHz against 13.9 (PN420, AWGN, 3 dB) and 13.6 against 1.9
(PN945, AWGN, 25 dB), beyond the medium stage's range at PN945. A 10-bit
word at the samples' own scale gave up to 205 kHz from 1.6 times that
level, and a 10-bit word at a quarter of their resolution up to 55 kHz at
the quarter level.

The PN core of each mode has offset c and length L as follows.

====== ======= ======= ==========================================
Mode   c       L       Peak offset c + L - 1 from header start
====== ======= ======= ==========================================
PN420  82      255     336
PN595  42      511     552
PN945  217     511     727
====== ======= ======= ==========================================

With b[i] the table bit of header symbol i, the reference sign of term k is
q[k] = b[c+k] xor b[c+k-1] for k = 1 to L-1, and the correlation is

::

   C[n] = sum over k = 1..L-1 of (q[k] ? -d : d)[n - L + 1 + k]

with exact sums, which fit 20 bits and leave on 22-bit outputs. The values d
of the last 512 symbols are kept in 8 lanes of 64 words of 22 bits, and
successive values go to successive lanes. A correlation reads 64 rows of 8
values, one row per cycle and every lane at the same row, so one symbol
takes 68 cycles. Values older than the last reference load still in the
lanes take part in the first L-1 correlations after it.

The lanes are held as shown in the table below. The row-wide RAM is written
one lane at a time under its write mask, and both kinds of RAM give the read
data one cycle after the read.

=========== ============================================ =====================================
Build       Row-wide RAM (dld_ram_1r1w_mask)             Flop RAMs (dld_ram_1r1w)
=========== ============================================ =====================================
large       lanes 0 to 3, 64 x 88                        lanes 4 to 7, 64 x 22 each
small       lanes 0 to 7, 64 x 176                       none
=========== ============================================ =====================================

The large build keeps four lanes in flops, because the specification's
limit of 1.5 Mbit of on-chip SRAM leaves room for no more.

The magnitude estimate is M = max(abs(Cr), abs(Ci)) + floor(min(abs(Cr),
abs(Ci)) / 2).

4.3 Threshold
-------------

The threshold follows the measured input energy, so that the search does not
depend on the signal level. Each differential value updates the energy
average E (20 bits, unsigned) as follows, with m[n] the same magnitude
estimate taken of d[n].

::

   E[n] = E[n-1] - floor(E[n-1] / 256) + m[n]
   T[n] = floor(E[n] * search_thresh / 2^16)     (PN420)
   T[n] = floor(E[n] * search_thresh / 2^15)     (PN595, PN945)

E is 256 times the mean of m, and the ideal peak of a clean header is L - 1
times that mean, so search_thresh is the threshold as a fraction of the ideal
peak in units of 2^-16. Result n (counted from 0 after a reference load or a
stop) is above threshold when n >= 511 and M >= T[n]. E and the count restart
from zero at a reference load or a stop. The product is formed one threshold
bit per row, so T is ready long before the result.

The reset value 0x4000 (one quarter) lies 6 dB below the ideal peak and 3 dB
below each path of a 0 dB two-path echo. The partial peaks of the cyclic
extensions (0.32 of the full peak at PN420, 0.42 at PN945) can cross it,
which the search of 5.1 allows for.

5. State machine
================

5.1 States
----------

The states are listed below. Results are numbered in symbol order from the
start (i), and F is the frame length of the mode (4200, 4375 or 4725).

=========== ===============================================================================
State       Behaviour
=========== ===============================================================================
LOAD        The 30 words of the mode are read and the reference is rebuilt once the
            correlator is empty. No symbol is taken meanwhile.
SEARCH      At the first result above threshold the largest of it and the next F-5
            results is the peak P. The span restarts (best result, span and
            dwell cleared) when the timing loop has moved the symbol instants
            by a quarter symbol since its first crossing (section 5.4,
            Pull-in). The span holds one full peak wherever the crossing
            falls, also when it is a partial peak of either extension, and it ends
            before the window one frame after P opens. The angle of P sets the coarse
            carrier, and CONFIRM follows. With
            hdr_auto set, F + 511 results without a crossing move the search to the
            next mode (PN420, PN595, PN945, PN420) through LOAD.
CONFIRM     The window holds results P+F-2 to P+F+2. A window with a result above
            threshold moves P to its largest result and counts a confirmation. After
            confirm_frames confirmations sync_found pulses and SYNC follows. A window
            without one returns to SEARCH with the NCO frequency cleared, or with
            hdr_auto set moves to the next mode through LOAD, because PN595 and
            PN945 share their core and only the frame period tells them apart.
SYNC        Windows as in CONFIRM. A window without a peak moves P by F, marks that
            frame lost, pulses frame_lost and counts a miss. loss_frames
            consecutive misses pulse sync_lost and return to SEARCH with the NCO
            frequency cleared. The miss that loses sync also pulses frame_lost,
            so loss_frames misses give exactly loss_frames pulses.
=========== ===============================================================================

The first window after SEARCH also places the frame timing on the earliest
path, as given in 5.2. Later windows keep to their five results.

A stop (rx_enable low) clears every state, the queue, the result count and
the NCO frequency. From the first cycle of a stop no ring sample is written
and no event pulses, so a sample or event registered in the last enabled
cycle is dropped.
The state machine starts in LOAD with PN420 when hdr_auto is set, and with
hdr_forced otherwise.

5.2 First path
--------------

A 0 dB echo gives two equal peaks, and the search keeps whichever is larger.
When that is the later one, the channel estimator's header window starts
after the direct path and sees only a ghost of it. The first CONFIRM window
therefore also looks back over the results P + F - (N - 1) to P + F - 3,
with N the header length (420, 595 or 945), the largest impulse response span
of the mode. The earliest of them that is above threshold and at least

::

   ceil(5 M g^2 / (8 g0^2))

is a candidate, with M the magnitude of the search peak P, g0 the AGC gain
(fe_acq_gain) in the cycle the search took P, and g the present gain. The
largest of the candidate and the next two results (the refine span) is kept
and checked against the PN core as given below. A kept result that passes is
the path. When the window also holds a result above threshold, the path
replaces the window's own peak as P, and header positions, the carrier
stages and the ring writer follow it. The window's own result still confirms
the frame period, so a look-back path never confirms on its own.

Every result scales with the square of the gain, so the floor is 5/8 of the
search peak taken to the gain of the look-back. After a start, a front end
restart or a core reset the AGC starts at unity and moves to its settled
gain over about a frame, up or down, and a header seen during the search and
the next one can then differ by several decibels. The floor is formed
serially in rounds of 75 cycles, so g is sampled at most 150 cycles before
the result, and a new search peak restarts the round. A floor of 2^22 or
more admits no candidate.

A kept result of magnitude K_p is dropped, during its check or after it, by
any later result of magnitude M_r up to the window's end with

::

   8 K_p < 5 M_r

and the scan goes on from that result, which is itself a candidate when it
meets the rule above. P then stays on the window's own peak unless a later
candidate passes. The drop covers a floor that lags the gain and a search
peak that noise has lowered against the next header's, where a partial peak
can pass the floor and the check.

The look-back runs during SEARCH as well, measured from the largest result
so far, because a direct path that passes before the search ends would
otherwise be lost. A larger result restarts it. The fraction 5/8 is a
constant. Against a peak received at the same gain it lies above the partial
peaks of the cyclic extensions (0.42 of the peak at PN945, up to about 0.5
after the magnitude estimate and noise), and below the direct path of a
0 dB echo whose echo holds the peak.
The search peak is the largest of a whole frame of results, so noise raises
it above a typical path peak. In the PN420 stream of the 0 dB echo at
40 us (make test-mer_echo_pn420) the direct path reached only 0.825 of an
echo search peak, so the earlier fraction of 27/32 kept the timing on the
echo.

The lag-1 differential of two overlapping headers also contains products of
the two copies of the PN core, which are themselves shifts of the sequence
and give correlation ghosts. For two equal paths 302 symbols apart at PN945
the largest ghost lies 35 symbols before the direct path and can exceed 27/32
of the peak at some phases between the paths. No fraction of the
differential peak separates such a ghost from the direct path, so every
candidate is checked coherently against the PN core before it is taken.

Check. For the kept result i the check takes the L symbols r[i - L + 1] to
r[i] from the delay line of section 6, turns each back by its PN symbol and
sums the products in blocks of 16 symbols aligned to the symbol count (symbol
n belongs to block floor(n / 16), so the first and last blocks can be short).

::

   t[n] = sgn(n) ((re + im) + j (im - re))      sgn(n) = +1 for a core bit of 0, -1 for 1
   K    = sum over blocks of mag(sum of t[n] in the block)
   W    = sum over n of mag(r[n])

mag is the magnitude estimate of section 4.2, and the core bit of r[n] is
bit c + n - (i - L + 1) of the header table. The candidate passes when
8 K >= 5 W. A path on its own gives K of about 1.3 W, each of two equal
paths about 1.0 W, and a ghost or a position off every path below 0.5 W.
The partial peaks one PN period from either path, and at PN420 those 47
symbols from each path of the 302-symbol echo, can pass the check with up
to about 0.8 W, so only the fraction above keeps them out.
The 16-symbol blocks keep the check working during the search, before the
coarse carrier step, where the rotation reaches 0.32 turns per block at
150 kHz.

The verdict is taken at the second result after the refine span, the fifth
result counted from the candidate. A candidate that passes is the path. One that fails is dropped, that result is not
scanned, and the scan goes on from the next result. A result at the verdict
that also drops the kept result by the rule above is scanned as a candidate.
The drop rule applies from the end of the refine span, inside which the
largest of the three results is kept. The check reads the
delay line a row of eight symbols at a time in cycles that the ring writer
and the medium stage leave free, and ends within 136 cycles, two result
periods of the correlator. Every candidate in the look-back span therefore
has its verdict before the window ends. With a phase of 0.5 rad between two
equal paths 302 symbols apart, the ghost at -35 symbols gives K of 0.44 W
and is rejected, and the frame timing lands on the direct path. The
differential peak grows with the power of its path, so the direct path of
an echo about 2 dB or more above it falls below 5/8 of the echo peak, and
the timing then stays on the echo.

When CONFIRM_FRAMES is 1, the first window also schedules the first ring
header. A header start moved back by more than about 290 symbols (PN945) has
then already left the delay line of section 6, so the first frame is not
written and writing starts one frame later.

5.3 Carrier
-----------

Three stages set nco_freq, the NCO frequency per front end sample in turns
times 2^24 (signed 24 bits, two samples per symbol). Each angle below is found
by one shared 16-step vectoring CORDIC in turns times 2^24. An input with
negative real part is negated first and starts at half a turn. At step i (0
to 15) the pair turns towards the real axis by atan(2^-i), rounded to turns
times 2^24, using arithmetic shifts.

The stages are listed below. A return to SEARCH or a stop clears nco_freq,
every accumulator and the fine integrator, and selects the coarse stage.

======== ================= ======================================== ===========
Stage    Runs              Estimate                                 Range
======== ================= ======================================== ===========
coarse   SEARCH            angle of C at the peak (lag 1)           +-3.78 MHz
medium   CONFIRM, SYNC     cyclic-extension pairs at lag L          +-14.8 kHz
                                                                    (PN420),
                                                                    +-7.4 kHz
alias    one header        core phase ramp over four segments       one alias
fine     SYNC              header phase from frame to frame         +-900 Hz
                                                                    (PN420),
                                                                    +-800 Hz
======== ================= ======================================== ===========

Coarse. With a the angle of the peak's C (rotation per symbol), detection
in SEARCH sets

::

   nco_freq = nco_freq + floor(a / 2)

The medium stage starts at the first window end in CONFIRM, where the header
positions become known, and the coarse stage takes no further step. The
medium and alias stages therefore finish while the headers are confirmed
when confirm_frames is at least medium_avg_frames + 2, and the frames
written to the ring after sync_found are received with their estimate.

Header positions. From the first window end in CONFIRM or SYNC the unit
expects header k + 1 to start at h = P + F - (c + L - 1), with P the peak of
window k (found or expected). Position p of a symbol is its symbol count
minus h. The expected header ends at p = N - 1 (N = 420, 595 or 945), and the
next expected start is then the one given by the latest window, or h + F if
none came.

Medium. Each symbol at p = L to N - 1 adds the exact product
r[n] conj(r[n - L]) to Q (40-bit re and im), which pairs every symbol of both
extensions with its copy in the core (N - L pairs: 165, 84 or 434).
Only headers that start after the medium stage began are used. After
max(1, medium_avg_frames) headers, Q is shifted right (floor) one bit per
cycle until both parts lie in [-2^20, 2^20), its angle a_m is found and

::

   nco_freq = nco_freq + floor(a_m / 2^9)      (PN420)
   nco_freq = nco_freq + floor(a_m / 2^10)     (PN595, PN945)

The shift stands in for the division by 2L, which it overshoots by 0.4% or
0.2%, well within the fine stage's range. The alias test follows.

Alias. The medium estimate is ambiguous by one alias, 1 / (L T), because a_m
wraps at half a turn. On the next header the core sum is taken in four
segments (core symbols 0 to 63, 64 to 127, 128 to 191 and 192 to L - 1 at
PN420, segments of 128 otherwise):

::

   H_s = sum over the segment of sgn(i) ((re + im) + j (im - re))

with sgn(i) = +1 for a header bit c + i of 0 and -1 for 1, which is
r conj(s) for the header symbol s = +-(1 + j). Candidate k (-1, 0, +1) turns segment s back by k quarter
turns, G_k = sum of H_s (-j)^(k s), and its magnitude estimate is taken as in
section 4.2. k = +1 wins when its magnitude is larger than that of k = 0 and at least
that of k = -1, k = -1 when larger than both others, and k = 0 otherwise. A
winner of +1 or -1 adds k * 32,897 (PN420) or k * 16,416 (2^24 / 2L rounded)
to nco_freq. The wrong candidates leave a whole turn of phase ramp over the
core and cancel, while a 0 dB echo more than a core length away only adds
noise to every candidate, so the test is robust to it. The fine stage
follows.

Fine. Each expected header gives theta_k, the angle of G_0 = H_0 + H_1 + H_2
+ H_3, from the alias header on. At the end of the window of that header,
when its peak lay exactly at the expected position and theta_(k-1) is valid,

::

   delta    = wrap24(theta_k - theta_(k-1))
   I        = sat(I + delta)                          (32 bits)
   nco_freq = nco_freq + floor(delta / 2^(9 + carrier_kp_shift))
                       + floor(I / 2^(9 + carrier_ki_shift))

two cycles later. theta_k is valid for the next header only when its own
window was centred.

The loop starts on the first pair of headers received wholly after the last
step of the medium or alias stage. The alias header's core ends before the
alias decision, so its theta is kept as the first reference when the alias
test leaves nco_freq unchanged, and the first update comes at the end of the
next header's window, one frame after the alias header. When the alias test
steps, the alias header's theta is dropped and the loop starts one header
later. With CONFIRM_FRAMES 3 and MEDIUM_AVG_FRAMES 1 (the reset values)
the medium step falls at the end of the second confirmed header and the
alias test on the third, whose window gives sync_found and which is the
first header written to the ring. The first fine update therefore comes at
the second header written, or at the third after an alias step, and only
the first written frame (the first two after an alias step) is received
with the residual of the medium stage. Before this rule the alias header's
theta was never taken, and the first update came at the third header
written in both cases.

At the reset values of the shifts (4 and 8) the proportional term
removes the whole error in one frame at PN420 (2F = 8,400 samples against
2^13), and the integral term adds one sixteenth of the accumulated error.
carrier_lock is high in SYNC, in the fine stage, while the last delta lies
strictly between -2^20 and 2^20 (1/16 turn per frame, 112 Hz at PN420).

A carrier phase step between two headers enters delta as one frame of
frequency error, and the proportional term would then turn the NCO by that
step in the next frame (a 60 degree step becomes 333 Hz at PN420) and spoil
that frame's body. An update whose delta lies outside the lock range while
carrier_lock is high is therefore skipped. It leaves I and nco_freq
unchanged, clears carrier_lock and still keeps theta_k as the reference.
The next update is taken whatever its delta, so a true frequency step
beyond the lock range is followed one frame later, and the pull-in from an
unlocked start is unchanged.

5.4 Timing
----------

The timing loop uses the Gardner detector on every symbol, because the header
peak taken at one sample per symbol carries no error finer than a symbol. For
each on-time sample r[n] that follows a mid sample m[n], which itself follows
r[n-1], the error is

::

   e = (r[n-1].re - r[n].re) m[n].re + (r[n-1].im - r[n].im) m[n].im

exact in 27 bits. With g = 2 when frame_sync is low as r[n] arrives and
g = 0 when it is high, the 40-bit integrator I adds 2^g e and saturates at
+-(2^38 - 1). Then

::

   timing_step = clamp(floor(I / 2^(timing_ki_shift + 2)) + floor(2^(4+g) e / 2^timing_kp_shift),
                       -(2^23 - 1), 2^23 - 1)

is updated five cycles after r[n]. The detector's gain grows with the square
of the symbol level, and on a multi-carrier signal with a roll-off of 0.05 it
is small against its self-noise. The shifts are therefore offset so that
their reset values (6 and 10) follow a tuner 100 ppm off at the reset AGC
target of 512 within a few frames. A loop that does not follow the tuner lets
the on-time samples drift by 0.42 symbol per frame at 100 ppm, and headers
then arrive one symbol early or late. The loop runs whenever rx_enable is high
and starts from zero after a reset or a stop.

Pull-in. The detector has a stable zero where the on-time samples fall on
the symbol instants and an unstable zero half a symbol away. At the gains
of frame sync a loop that starts near the unstable zero leaves it only
after about a frame at 0 ppm, overshoots and rings for several frames
more, and at 100 ppm it slips cycles for two to four frames before it
holds, so frame timing found meanwhile moves by a symbol. After a core
reset in mid-stream the loop starts at that phase at one input sample
phase in four, and a tuner reset moves the samples against a running loop
by any number of input samples. Until frame sync both terms therefore
take the error four times larger (g = 2), which doubles the loop's
natural frequency and its damping. A header sampled near half a symbol
off gives ghost peaks of the PN core at other lags, which the next window does not
confirm, and with hdr_auto set a failed confirmation sends the search
through the other two modes. While the search spans its results, the
moves of the loop are therefore summed from the update after the first
crossing, and once the sum reaches 2^23 in magnitude (a quarter symbol,
each step counting for two spacings) the span restarts. The move of an
update is its proportional term, plus, once the loop has held frame sync
since its integrator was last cleared, the change of the integrator's
term since the first summed update, both terms limited to +-(2^23 - 1)
as in the step. No move is taken under a burst hold, each is added to the
sum in the cycle after its update, and the sum is cleared whenever no span
runs and stops at the quarter symbol. The integrator
carries a clock offset, so a loop that holds at any clock offset does not
restart the search. Before the first frame sync the integrator may still
be taking up the clock offset, and its change then follows the signal, so
only the proportional term counts. An integrator that still holds the
frequency error of a pull-in can then restart the span, because the
proportional term works against it, and that restart costs a frame. After
frame sync the integrator holds the clock offset, so its change during a
span moves the symbol instants against the signal: a tuner reset that
moves the samples half a symbol against the loop leaves it at the
unstable zero, and the integrator carries much of the pull-in. A span
over a pull-in of a quarter symbol or more restarts once, which costs a
frame. The gains of frame sync keep the
step's jitter low while frames are received. The gains follow frame_sync
at each r[n], and the integrator keeps its value when they change, so its
frequency carries over.

NumPy runs of the front end and this loop outside the project played
PN420 16QAM from each of the four input sample phases at 0 and +-100 ppm,
on AWGN at 25 and 5 dB, the 0 dB echo at 40 us and the dense profile at
25 dB, with the higher gains held for two frames. They put the on-time
samples at the symbol instants within about half a frame in every case
but the start at the unstable zero, which left it within about 3,200
symbols at 25 dB and 5,300 at 5 dB. With the gains of frame sync alone
that start stayed near the unstable zero for one to one and a half
frames, and at 5 dB the 100 ppm starts were still slipping after five
frames.

timing_lock is set at each window end in SYNC when, over the symbols since
the previous window end,

::

   128 abs(sum of e) < sum of abs(e)

and is low outside SYNC. In the steady state the proportional term carries
whatever the integrator misses, so the sum of e measures the integrator's
error (at the reset shifts, -4 F times that error in units of timing_step),
and the sum of abs(e) measures the detector's own level. Both grow with the square of the
signal level, so the rule does not depend on the AGC target. A fixed bound
on the sum of e, as first specified (2^22), stood for a static error that
shrank with the square of the level. At the receiver test's AGC target of
1,200 it allowed the integrator only about 7 ppm of wander, and the test
ended without timing lock with the integrator 7% above the clock offset
(make test-rx).

AGC hold. The header lies 3 dB above the body, and an AGC that follows it
lowers the gain by several percent inside every frame, an amplitude
modulation of the body that no per-frame gain removes (about 33 dB below the
signal at agc_shift 14). acq_fe_ctl.agc_freeze is therefore set from the
symbol 42 positions ahead of each expected header start h (from the first
window end in CONFIRM or SYNC) and held for N + 16 symbols. The AGC sees a
sample 34 symbols before acquisition does, through the matched filter and
the half-band filter, so the hold covers every header sample at the AGC
with 8 symbols of margin at each end. A return to SEARCH or a stop clears
the hold.

Burst hold. A noise burst well above the signal makes the AGC lower its
gain within the burst, and while the level falls the Gardner detector sees
each sample larger than the next, which biases e. After a 20 dB burst over
one PN420 body the integrator is far enough off that frame timing slips by
one symbol within the next frames, because the weak signal after the burst
gives the loop little gain to pull it back. The unit therefore detects a
burst from the level of the on-time samples and holds the loops and the AGC
through it. For each on-time sample r[n] (the mid samples are not used)

::

   a[n] = mag(r[n])                                   (section 4.2)
   S[n] = S[n-1] - floor(S[n-1] / 64) + a[n]
   R[n] = R[n-1] - floor(R[n-1] / 1024) + a[n]        (kept while held or near a header)
   hold = frame_sync and 32 S[n] >= 3 R[n]            (decided away from headers)

so the hold is high while the mean level of the last 64 symbols is at least
1.5 times that of the last 1,024 body symbols. The header lies 3 dB above the
body and reaches that ratio, so from 16 symbols before each expected header
start h (section 5.3) to 32 symbols after its end R is kept and the hold
keeps its value. That span is known from the first window end in CONFIRM or
SYNC. The 32 symbols are counted from the header's last symbol (p = N - 1),
at which the next expected start already takes the place of h. On the
magnitude estimate a header symbol is about 1.56 times the mean of a body
symbol, so S needs about 7 symbols after the header to fall below the ratio,
and a hold taken there would skip the fine carrier update of every frame.
A 20 dB burst, clipped by the held AGC, stays well above the ratio
after the matched filter. The hold is registered three cycles after r[n],
so it applies to the timing error of r[n] itself. While it is high:

* the timing integrator and the frame error sum of timing_lock keep their
  values and timing_step is floor(I / 2^(timing_ki_shift + 2)) alone,
* acq_fe_ctl.agc_freeze is high, so the gain stays at its value before the
  burst and the burst is clipped, and the signal after it is received at
  the right level,
* the fine carrier loop takes no update at the end of the next window, and
  the header phase of that window is not kept.

A hold that lasts 8,192 symbols away from headers is taken as a change of
input level rather than a burst. R is then loaded with 16 S, which ends the
hold. S, R and the hold count are cleared at a stop, and the hold is low
outside SYNC.

5.5 Front end losses
--------------------

A pulse of either field of fe_acq_evt while rx_enable is high means that
samples were lost ahead of the symbols now arriving, so symbol positions
after it no longer line up with those before it. The unit reacts as follows.

* frame_lost pulses one cycle later.
* The ring writer marks lost every sample written from symbol count s to
  s + 63, with s the count of accepted symbols at the pulse, and so the frame
  that holds them. The 64 symbols cover the front end's own delay, so a loss
  near a header start can mark both frames. Only the first pulse is held
  until the writer has passed it, and a second pulse within that time marks
  nothing more.
* In SEARCH the search restarts (span, best result and dwell cleared).
* A sample_gap pulse in CONFIRM or SYNC returns to SEARCH one cycle later
  with the NCO frequency cleared, and in SYNC it also pulses sync_lost. A
  sync_found due in that cycle is not given.
* A ctrl_acq_relock pulse, which control gives after
  ACQ_SEARCH.RELOCK_FRAMES frames in frame sync without lock (interface
  specification, section Lock), has every effect of a sample_gap pulse,
  the frame_lost pulse and the lost marking included.
* A fifo_overflow pulse in CONFIRM needs nothing more, because a missed
  window already returns to SEARCH. In SYNC the next window alone decides:
  with a peak, sync holds, and without one sync_lost pulses at once, as after
  loss_frames misses.

A FIFO overflow loses one input sample, a quarter symbol, which the timing
loop absorbs, so the header is normally found again. A sample gap follows a
tuner reset, and the number of samples lost in it is not known to the core.
Acquisition therefore starts again even when the next header would still
fall in its window.

6. Ring writer
==============

Symbols are delayed by 1,023 symbols so that each header start is known
before it leaves the delay line. Header k of sync starts at P - (c + L - 1),
with P the peak of its window, or the expected peak when the window was
missed. Writing starts with the first header after sync_found and stops at
sync_lost.

A missed window in SYNC also marks lost the rest of the frame being written,
which is the frame before the missed header. Its last symbols are still in
the delay line at the window's end (at least 294 symbols at PN945). Header
removal adds the region of the following header to the body, so that frame
cannot be reconstructed without it. Its SI is then not decided, and a
signal that stops lowers lock only at the loss of frame sync.

Every written symbol carries the tag below.

=========== ==================================================================
Field       Value
=========== ==================================================================
hdr_start   1 on the first symbol of a header
hdr_mode    current mode
frame_num   0 for the first frame after sync_found, then one more per header
lost        1 for a frame whose header window was missed, for the frame
            before it, or for a frame in which a symbol was dropped
mode        cfg_rx.mode in the cycle of the write
two_iter    cfg_rx.two_iter in the cycle of the write
=========== ==================================================================

The mode and two_iter fields are not registered. The header's first symbol
is written in the cycle of frame_start, in which control already drives the
newly committed mode on cfg_rx, so the header carries the mode that its own
frame start commits. The frame ring reads them on that symbol only.

7. Events and status
====================

The events are one-cycle pulses, given below.

============= =============================================================
Event         Meaning
============= =============================================================
frame_start   a header's first symbol is written to the ring
ring_overrun  fring_acq_overrun, one cycle later
frame_lost    a ring overrun, a dropped symbol, a front end loss or a missed
              header in SYNC
sync_found    CONFIRM reaches confirm_frames
sync_lost     SYNC reaches loss_frames misses
============= =============================================================

Status: signal_lock is high in CONFIRM and SYNC, frame_sync in SYNC,
carrier_lock as in 5.3, timing_lock as in 5.4, hdr_mode is the current mode
and carrier_freq the NCO frequency.

8. Not built
============

The following parts of the unit are not built. Their configuration fields are
read by nothing, and the affected outputs are held at zero.

* the one-shot phase correction (acq_fe_ctl.nco_phase) and AGC freeze

9. Verification
===============

The unit testbench (make test-acq, test-acq_pn595, test-acq_pn945,
test-acq_events, test-acq_echo and test-acq_stop, six suites of one test module) drives symbol streams of the team's own
headers (maximal-length sequences of degree 8 and 9 with the cyclic
extensions of each mode) with 4QAM bodies, AWGN at 25 dB and carrier
offsets, and closes the carrier loop by derotating the stimulus with the
unit's NCO frequency. Every correlation result with its threshold, every
CORDIC angle, the medium estimate, the alias decision, each header phase
and each fine update, taken or skipped, are compared with the model (dld_model.acq), with the
header starts taken from the unit. The reference of the first fine update
must be the alias header's phase when the model's alias choice is 0, and
the next header's after an alias step (alias_with_echo). The tests are
listed below.

=============================== =====================================================
Test                            Case
=============================== =====================================================
table_readback                  header table words and the unused fourth mode
pn420_lock_plus_150khz          PN420 at +150 kHz, registers at reset values, all
                                three carrier stages to carrier lock
pn595_lock_plus_150khz          the same at PN595
pn945_lock_plus_150khz          the same at PN945
pn420_lock_minus_120khz         PN420 at -120 kHz, frame sync and coarse estimate
pn420_lock_input_levels         symbol levels of 120 and 1,400 with the reset
                                threshold
pn945_auto_search               PN945 found from a search that starts at PN420
sync_loss                       headers stop after lock, one frame_lost pulse
                                per missed window
alias_with_echo                 0 dB echo at 40 us and a carrier jump of +25 kHz at
                                the first window end, which the alias test must undo
pn420_carrier_at_sync           PN420 at 0 Hz with three confirmations and one
                                medium header, NCO within 100 Hz at sync_found
pn420_phase_step_after_lock     the same stream with a 60 degree phase step in a
                                body after carrier lock, one skipped fine update,
                                carrier lock low for one frame, NCO within 20 Hz
front_end_loss                  FIFO overflow event in sync, then a real gap of
                                1,000 symbols with its sample-gap event, which
                                loses sync at once
sample_gap_restarts_search      sample-gap event in sync with no symbol lost,
                                which still loses sync at once, and sync found
                                again
pn595_lock                      PN595 in the header table's format at +80 kHz
pn945_echo_first_path           PN945, two equal paths 302 symbols apart (phase half
                                a turn), search peak on the echo and frame timing on
                                the direct path from the first window
pn945_echo_first_path_in_search the same with the search starting between the two
                                paths, so that the direct path of the next frame
                                passes during the search
pn945_echo_ghost_rejected       the same channel at a phase of 0.5 rad, where a
                                ghost 35 symbols before the direct path passes
                                27/32 of the echo peak and the coherent check
                                must reject it
pn945_ghost_before_direct       the same with the search peak on the direct path
                                and the ghost ahead of the first window's peak
pn420_echo_first_path           PN420, an echo 302 symbols after the direct path
                                and 1 dB above it (phase half a turn), whose
                                differential peak the direct path reaches only
                                at about 0.8, search peak on the echo and frame
                                timing on the direct path
pn945_echo_gain_falls           the channel of pn945_echo_first_path with the
                                symbols scaled by g / 256 and fe_acq_gain at g,
                                which steps from 0x100 to 0x0A8 between the search
                                peak and the next header. Frame timing on the
                                direct path, which the model at unity gain puts on
                                the echo
pn945_echo_gain_rises           the same with g stepping to 0x180 and the symbol
                                level at 600
stop_in_ring_sample_cycle       rx_enable cleared at the clock edge that begins the
                                cycle of a ring sample, one cycle after it and one
                                before it, each after sync was found again. No
                                ring sample in any cycle with rx_enable low, none
                                with acq_ctrl_idle high, and the sample before a
                                late stop seen where it was predicted
=============================== =====================================================

A second testbench (make test-rx) runs the front end and this unit together
on tuner samples shaped by a root-raised-cosine filter at 4 samples per
symbol, with the tuner clock 100 ppm fast or slow and offsets of +-150 kHz,
for 9 frames each with medium_avg_frames = 1 and the timing loop shifts at
their reset values. The burst hold must not rise in either of them. Their
headers have the power of the 4QAM body, so no_hold_after_headers plays 9
frames at 0 Hz with the header 3 dB above a Gaussian body, as the
multi-carrier signal arrives, and the AGC of the top-level streams (target
512, shift 14). It requires that the hold never rises and that carrier lock
is reached. burst_keeps_frame_timing plays 10 frames at 0 Hz with the same
AGC and a noise burst 20 dB above the signal over one body, and requires
every ring header to lie exactly one frame after the one before, sync to
hold, the timing integrator to end within 10 ppm of zero, the burst hold to
rise only inside the burst and carrier lock at the end. make
test-rx_restart and test-rx_restart_ppm play one multi-carrier PN420
stream at 0 ppm and at 100 ppm fast and slow with its first 0 to 3 tuner
samples left out, so that the loop starts at each input sample phase,
one of them its detector's unstable zero (section 5.4, Pull-in). Each
must reach frame sync within 4 frames and keep it, and write ring headers
a frame apart that match the sent header within 0.1 symbol of its
instants. The top-level restart streams are listed in the verification
plan.

The peaks of the search and of the first window are compared with the
model of 5.1 and 5.2 (dld_model.acq.search_peaks) in the two-path tests and
in the PN595 and PN945 tests at +150 kHz, where the single path must keep
the first window one frame after the search peak. fe_acq_gain is held at
unity (0x100) except in the two gain tests, where the model takes each
result at the gain of its symbol. The rest of the state machine and
the ring writer are checked by their effects (events, status and ring tags)
and have no model. A checker bound into the first-path module asserts that
the coherent check has ended at every verdict, in every acquisition and
receiver test. A checker bound into the correlator asserts, at every
row read, that the terms it takes as valid are those of a valid rotation
loaded with the reference and turned with it.

10. Measured results
====================

The figures below were measured at 25 dB with confirm_frames = 2 and the
carrier loop shifts at their reset values (4 and 8). Frames to sync count
frames of the stimulus from its first sample up to sync_found, including the
partial frame it starts with. The NCO error is taken at the end of the run,
after the carrier stages that the run reached. They cover frame sync and
carrier only, whereas the requirement's target of 30 frames also includes
system information, which is decoded downstream.

The results are listed in the table below.

=============================================== ========= ======== =========== ==============
Case                                            Frames to Run      NCO error   Make target
                                                sync      (frames)
=============================================== ========= ======== =========== ==============
PN420, +150 kHz, all carrier stages             3.08      11.5     below 1 Hz  make test-acq
PN595, +150 kHz, all carrier stages             3.13      11.5     below 1 Hz  make test-acq_pn595
PN945, +150 kHz, all carrier stages             3.15      11.5     below 1 Hz  make test-acq_pn945
PN420, -40 kHz, 0 dB echo at 40 us, +25 kHz     3.08      11.5     9 Hz        make test-acq_events
jump at first window, all carrier stages
PN420, +60 kHz, symbol level 120, coarse only   3.08      3.3      174 Hz      make test-acq_events
PN420, +60 kHz, symbol level 1,400, coarse only 3.08      3.3      614 Hz      make test-acq_events
PN595, +80 kHz, coarse only                     3.13      3.9      74 Hz       make test-acq_pn595
PN945, +40 kHz, search from PN420               5.15      9        2 Hz        make test-acq_pn945
PN420, +150 kHz, tuner 100 ppm fast             3.09      9        2 Hz        make test-rx
PN420, -150 kHz, tuner 100 ppm slow             3.09      9        1 Hz        make test-rx
=============================================== ========= ======== =========== ==============

With two equal paths 302 symbols apart at PN945 and no carrier offset, frame
sync comes after 3.15 frames, or 2.15 when the direct path passes during the
search, and the frames are timed on the direct path (make test-acq_echo).
At a phase of 0.5 rad between the paths, where a ghost 35 symbols before the
direct path passes 27/32 of the echo peak, the coherent check rejected it,
frame sync came after 3.15 frames and the frames are timed on the direct
path (pn945_echo_ghost_rejected, make test-acq_echo with that test added to
the suite). At PN420 with the echo 1 dB above the direct path, the search
peak lay on the echo and the frame timing on the direct path
(pn420_echo_first_path, make test-acq_echo). With the earlier fraction of
27/32 in a copy of the RTL and the model, the first window of that test
stayed on the echo and the test failed.

In the two runs from tuner samples, the integral term I / 2^12 of the timing
loop ended at 3,599 (fast) and -3,118 (slow), against 3,355 and -3,355 for
the clock offset, within the test's 25% bound, with timing lock held (make
test-rx). On the fixed bound of 2^22 that the lock rule had before, the fast
run ended without timing lock.

In the echo case the coarse estimate came out at +15.6 kHz for a -40 kHz
offset, because the echo's header overlaps the core of the direct path. The
medium stage then landed one alias off, and the alias test moved it back
(k = -1). The medium and alias stages can undo a coarse error of up to 1.5
aliases, 44 kHz at PN420 and 22 kHz at PN595 and PN945.
