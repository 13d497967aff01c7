====================================
Channel estimator (dld_chest)
====================================

1. Design
=========

dld_chest estimates the channel impulse response (CIR) of each frame from its
header. On a CH_STEP_CORR step it copies the received header k and the first
L-1 samples after it from the frame ring into its window memory, and
correlates the copy with the known header on 32 add/subtract lanes. Header
symbols are +1+j or -1-j, so the correlation needs no multiplier. The header's cyclic
extensions make its aperiodic autocorrelation large at the PN period (165/420
at lag 255 for PN420, 434/945 at lag 511 for PN945), so every path also shows
ghosts there. The unit removes them by successive cancellation of the
strongest candidates against an autocorrelation table that it computes from
the loaded header. The surviving taps, at most 128, are tracked across frames
by a first-order IIR filter per lag and leave toward hdrrm as a tap stream.
The same step estimates the noise variance from the periodic part of the
header where no path disturbs it, and the SNR from the tap power. In a
two-iteration frame it also measures the common phase that the channel has
turned through since the previous frame, which hdrrm removes from iteration
1 (section 3.9).

On a CH_STEP_CFR_LOAD step the unit streams the current tap list into the
transform engine as a 3,780-word CIR for the CFR transform. On a
CH_STEP_WIN_CORR step it runs the same correlation over the cleaned window
that hdrrm streams in iteration 2, in which the data echo has been removed.
With two iterations the ring correlation gives provisional taps for
iteration 1, and the window correlation alone updates the tracked CIR.

The correlation span is the header length L (420, 595 or 945 lags). The header
constants used throughout are listed in the table below.

========  =====  ===========  =========  ============  ====  ====  ====
Mode      L      Pre (P)      Core (N)   Post          RM    RT    G
========  =====  ===========  =========  ============  ====  ====  ====
PN420     420    82           255        83            2497  1248  14
PN595     595    0            595        0             1762  881   19
PN945     945    217          511        217           1110  555   30
========  =====  ===========  =========  ============  ====  ====  ====

RM is round(2^20 / L), RT is round(2^19 / L) and
G = ceil(L / 32) is the number of lane groups.

2. Ports
========

The ports are listed in the table below. Payload types are those of the
shared package.

=========================  ===  ==================  ==============================================
Port                       Dir  Type                Meaning
=========================  ===  ==================  ==============================================
clk                        in   logic               Core clock.
rst_n                      in   logic               Core reset, active low, already synchronized.
cfg_rx                     in   dld_cfg_rx_t        rx_enable.
cfg_chest                  in   dld_cfg_chest_t     thresh_factor, iir_shift, track_enable.
tbl_req                    in   dld_tbl_req_t       Table bus; TBL_HDR writes are captured.
fseq_chest_step_valid      in   logic               One-cycle step request.
fseq_chest_step            in   dld_ch_step_e       Step code.
fseq_chest_frame           in   dld_ring_frame_t    Frame k: hdr_base, hdr_mode, frame_num, two_iter.
chest_fseq_done            out  logic               One-cycle pulse when a step is complete.
chest_fring_rd_valid       out  logic               Ring read request.
fring_chest_rd_ready       in   logic               Ring read request taken.
chest_fring_rd_addr        out  dld_ring_addr_t     Ring address, modulo 12,288.
fring_chest_rd_data_valid  in   logic               Read data, in request order.
fring_chest_rd_data        in   dld_cplx12_t        Received sample.
chest_hdrrm_tap_valid      out  logic               Tap valid.
hdrrm_chest_tap_ready      in   logic               Tap taken.
chest_hdrrm_tap            out  dld_tap_t           Tap lag, value and last flag.
chest_hdrrm_phase          out  dld_cplx12_t        Common phase, 1,024 per unit (section 3.9).
hdrrm_chest_win_valid      in   logic               Iteration-2 window word valid.
chest_hdrrm_win_ready      out  logic               Window word taken (section 4).
hdrrm_chest_win_data       in   dld_cplx16_t        Window word, in sample LSB.
chest_xf_load_valid        out  logic               Engine load word valid.
xf_chest_load_ready        in   logic               Engine load word taken.
chest_xf_load_data         out  dld_xf_load_t       CIR word, last on word 3,779.
chest_xf_load_exp          out  dld_exp_t           Constant -3.
chest_eq_noise_var         out  logic [15:0]        Noise variance (section 3.3).
chest_ctrl_evt             out  dld_chest_evt_t     tap_overflow pulse.
chest_ctrl_status          out  dld_chest_status_t  noise_var, snr_db_q8, taps.
chest_ctrl_idle            out  logic               No step running and no ring read open.
=========================  ===  ==================  ==============================================

3. Correlation step
===================

A CH_STEP_CORR step first copies ring offsets 0 to 2L-2 of frame k, in
order, into the window memory of section 4, which drops any window words it
held. The ring is read at most once per cycle and only during the copy, so
the correlation itself never waits on the ring port. The step then runs the
passes of this section on the copy, in order, except that the noise
pass of section 3.3 follows the tap stream of section 3.7, because its window
depends on the tap lags. In the formulas
b[n] is +1 when header bit n of the current mode is 0 and -1 when it is 1, and
r[m] is the ring sample at address (hdr_base + m) mod 12,288. Sums and
products of complex values are taken per component.

3.1 Autocorrelation table
-------------------------

The table holds, for d = 0 .. L-1,

    A[d] = sum over n = 0 .. L-1-d of b[n] b[n+d]

as a 12-bit signed integer. Each lane of the correlator holds a third
accumulator, which takes b[m] (nothing for m >= L) in the same pass as the
window sample r[m] and counts the terms whose two header bits differ. The
lag d has L - d terms, so A[d] is L - d less twice the count. The table is
therefore built alongside the correlation of section 3.2 and costs no cycle
of its own. The table is rebuilt in the first
correlation or window step after any TBL_HDR write and whenever the header
mode differs from the mode of the table. It then stays valid across steps and
survives a cleared enable. Reset invalidates it.

3.2 Correlation
---------------

The correlation for lag l = 0 .. L-1 is

    q[l] = sum over n = 0 .. L-1 of r[n + l] b[n]

and is exact in 22 bits per component. Lags are computed 32 at a time. Group
g (g = 0 .. G-1) takes offsets m = 32 g + t for t = 0 .. L+30 in that order
from the copy, and offsets past 2L-2 enter as zero. They reach only lags at
or past L, whose results are dropped. The ring must therefore hold offsets 0
to 2L-2 of the frame (1,888 at PN945) when the step starts. The sum of
magnitudes S = sum over l of mag(q[l]) is formed as the results are written,
where mag(x) = abs(Re x) + abs(Im x).

3.3 Noise variance
------------------

The header is periodic with period N over offsets 0 to L-N-1, so the
samples r[m] and r[m+N] carry the same echo of header k from every path
whose lag is at most m. Their difference is noise alone when no other echo
reaches either of them. At PN420 and PN945 the unit reads W pairs ending at
offset E. Pair i (i = 0 .. W-1) reads offset F + i and then offset F + N + i
of the copy, with F = E - W + 1. The first is subtracted from the second and
each component of the difference is clamped to plus or minus 2,047. With S2
the sum over all pairs of the squared components,

    noise_var = min(65535, floor(S2 RN / 2^16))

which is the complex noise variance of one received sample in LSB^2 (the sum
of the I and Q variances).

The window is placed from the lags of the taps sent by the step (lag 0 for
the null tap). The first of the three rules below that fits is used. When
none fits no sample is read, and noise_var keeps its value or, before the
first estimate, takes the start value of section 3.3.3.

1. Pairs clear of every data echo. A path at lag d brings the data of body
   k-1 into every offset below d, so every tap must lie at or before F. Here
   E is L-N-1 and D is the last tap lag.
2. The header residual of section 3.3.1, when the last tap lies at or
   before offset L-32.
3. In the cleaned window of section 4 only, pairs that reach no header echo,
   when the window is trusted (section 3.3.2).
   The data echoes are removed there, so a path at lag d disturbs only the
   pairs whose later sample reaches its header echo, that is
   F + i < d <= F + i + N. Here D is the last tap lag at or below L-N-1 (0
   when there is none), and E is L-N-1 or, when a tap lies past L-N-1, the
   lag of the first such tap less N + 1, whichever is smaller.

For the pairs, W is the first entry in the table below with F at or past D.

=======  ====  ====  =====
Header   W     F     RN
=======  ====  ====  =====
PN420    83    82    395
PN420    64    101   512
PN420    32    133   1,024
PN945    217   217   151
PN945    128   306   256
PN945    64    370   512
PN945    32    402   1,024
=======  ====  ====  =====

RN is round(2^16 / 2W), and F is given for E = L-N-1. With no tap past L-N-1
the first row of each mode pairs the post-extension with the pre-extension.
For example, taps at lags 0 and 944 at PN945 leave no pairs clear of the
data echo and no residual window, so the ring step keeps noise_var, and a
trusted cleaned window gives E = 432 and the 217 pairs from offset 216. The value is
driven on chest_eq_noise_var and in the status until a later step estimates it
again. At PN595 the header has no extension and no pairs are read.

3.3.1 Header residual
~~~~~~~~~~~~~~~~~~~~~

At offsets from the last tap lag D to L-1 the copy holds the echo of header
k from every path and noise, but no data. At PN420 this is the only part of
the header free of data when a path lies past the periodic part, because the
previous body then reaches every pair. The unit reads the W samples at
offsets L-W to L-1, with W the first entry in the table below for which L-W
is at or past D, and subtracts the header echo of the taps as sent,

    e[m] = sum over taps of s (re - im, re + im), s = b[m - lag]

in 1/8 LSB, which is exact in 25 bits per component. Each component of the
residual floor((8 r[m] - e[m] + 4) / 8) is clamped to plus or minus 2,047,
and with S2 the sum of the squared components over the W samples,

    noise_var = min(65535, floor(S2 RN / 2^16))

=======  ====  =====  =====
Header   W     L-W    RN
=======  ====  =====  =====
PN420    64    356    1,024
PN420    32    388    2,048
PN945    128   817    512
PN945    64    881    1,024
PN945    32    913    2,048
=======  ====  =====  =====

RN is round(2^16 / W). For each sample the unit reads every tap from the tap
list memory of section 8 and the header bit at m - lag, then the sample, so
the pass takes about W (K + 4) cycles for K taps.

The residual also holds the error of the taps, which in the ring step comes
mostly from the body data in the correlation window. The error of a tap adds
its header sequence to the residual, so with 1 to 8 taps that part is
projected out. For each tap j, with d[m] the clamped residual,

    c_j = sum over the W samples of d[m] s, s = b[m - lag_j]

per component, and S2 is replaced by max(0, S2 - (P >> log2(W))), where P is
the sum over the taps of c_re^2 + c_im^2. The sums are exact. The removal
also takes K of the 2W noise terms, so the estimate is low by about K / W.
With more than 8 taps the residual is used as it is. The squares take three
10-bit partial products each on one multiplier, about 6 K + 4 cycles at the
end of the pass. With a 0 dB echo at lag 302 at PN420 and 25 dB SNR, make
test-chest (zero_db_echo_40us_pn420) reads 823 against a noise variance of
1,012, where the residual alone read 2,425.

3.3.2 Trusted cleaned window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pairs of rule 3 see the data echo of body k-1, which hdrrm removes with
the iteration-1 decisions of frame k-1, so every decision error there counts
as noise. Those decisions are sound only when iteration 1 of frame k-1 was
equalized with the H and noise variance of a window step of frame k-2, and
hdrrm holds the tail of body k-1 only after that frame's own iteration 1.
A window step of frame k is therefore trusted only when the window steps of
frames k-1 and k-2 (modulo 2^16) have both run in the same header mode.
Otherwise rule 3 does not apply and noise_var keeps its value, as it does
when no window fits.

The unit keeps the frame number and header mode of its last window step and
a count of the window steps in consecutive frames that end with it, up to 2.
A window step of frame k finds the count when the kept frame number is k-1
in the same header mode, and zero otherwise. The step is trusted when it
finds 2. Every window step then stores frame k, its header mode and the
found count plus one, up to 2. Reset and a low rx_enable clear the count.

Without this rule the first frames after lock take the uncancelled echo of
the previous body, or decisions made without a valid H, as noise. On the
-6 dB echo at lag 944 at 25 dB the estimate then read about 50 times the
noise, and the MMSE weights of the following iteration 1 shrank the
constellation, whose decision errors inflated the next estimate in turn.

3.3.3 Start value
~~~~~~~~~~~~~~~~~

noise_var is zero after reset, and the unit keeps a flag that marks it as
not yet estimated. Reset and a low rx_enable clear the flag. A step that
finds no noise window while the flag is clear sets

    noise_var = min(65535, max(1, floor(P / 2^12)))

with P the tap power of section 3.8, the sum of re^2 + im^2 over the taps as
sent. The received body power is P / 64 in LSB^2 and the header power
P / 32, so the start value stands for an SNR of about 18 dB in the body,
which the SNR of section 3.8 reads as about 21 dB. Every estimate from a window of rules 1 to
3 sets the flag, and a later step without a window then keeps noise_var as
before. The start value therefore covers the first frames after reset or a
cleared enable whose taps leave no window, and every PN595 frame until a
PN420 or PN945 frame is estimated. Without it those frames were equalized
with no noise term, which raises the noise of every carrier in a deep fade
to the limit of the equalizer's reciprocal.

3.4 Threshold and candidates
----------------------------

The threshold is

    M = floor(S RM / 2^20)
    T = max(1, floor(M thresh_factor / 16))

with thresh_factor unsigned in 4.4 format. Its reset value is 56, a factor
of 3.5 (interface specification, section Registers).

The lags are also split into H = floor(L / 32) threshold groups (13 at
PN420, 18 at PN595, 29 at PN945). Group j holds lags 32 j to 32 j + 31, and
the last group also the lags from 32 H to L-1, so it holds 36, 51 or 49
lags. With S_j the sum of min(mag(q[l]), T) over group j, where a group
without a neighbour takes its own sum in the neighbour's place, the local
threshold of group j is

    M_j = floor(S_j-1 / 128) + floor(S_j / 64) + floor(S_j+1 / 128)
    T_j = floor(M_j thresh_factor / 16)

The window of a lag reaches L-1 samples into body k, so the body data in it
grows with the lag, and the mean magnitude M over every lag sets T below
the level of the late lags. T_j follows the level around each group, and
the scan takes the larger of the two, so no threshold is lowered by it.
Each magnitude counts at most T in S_j, so that the paths of a dense group
raise its threshold little over one another.

The candidate scan reads q[l] for l = 0 .. L-1 and appends every lag with
mag(q[l]) >= T and mag(q[l]) >= T_j of its group j to the candidate list, in
lag order, with its value widened to 24 bits. The list holds at most 128
entries. When a 129th candidate is found, tap_overflow is pulsed, T is
doubled (it stays as it is once bit 27 is set), the list is emptied and the
scan restarts from lag 0 with the same T_j. This repeats until the scan
completes. The sums S_j are formed with the first T by a pass over q[l]
before the first scan, and floor(S_j / 64) is written to the correlation
memory past the last lag. Each scan forms T_0 before its first lag and T_j
before the first lag of each later group, from the sums read back, and
holds while it does.

3.5 Ghost cancellation
----------------------

Each candidate i has a residual rho_i, initially its q value, and a picked
flag, initially clear. The unit makes sweeps over the list in index order
until a sweep picks nothing. In each sweep, for every candidate i:

1. If a candidate p was picked by the previous sweep and i is not p,
   rho_i = sat24(rho_i - ((c_p A[abs(lag_i - lag_p)] + 4) >> 3)), where >> is
   an arithmetic shift and sat24 clamps to plus or minus (2^23 - 1).
2. If candidate i is not picked and mag(rho_i) >= T and mag(rho_i) is greater
   than that of every earlier candidate so far in this sweep, it becomes the
   sweep's best. Ties go to the lower index.

At the end of the sweep the best candidate, if any, is picked, and its
coefficient c_p = norm(rho_p) is formed from its residual as updated in this
sweep. Here

    norm(x) = clamp(floor((x RT + 2^15) / 2^16), 65535)

per component, and clamp(x, k) limits x to plus or minus k. A picked
candidate keeps receiving the cancellation of later picks, so its final
residual includes the ghosts of every later pick. Candidates never picked are
dropped. A list of K candidates takes at most K + 1 sweeps of K + 9 cycles.

3.6 Tap values and tracking
---------------------------

Each picked candidate, in lag order, gives a new tap value from its final
residual. With a = norm(rho),

    new_re = clamp(floor((a_re + a_im) / 2), 32767)
    new_im = clamp(floor((a_im - a_re) / 2), 32767)

so the tap is 8 h, the path gain h of the level rule in 1/8 ring LSB per
unit (interface specification, section Signal levels). The tracked CIR holds one value, a frame number and a valid
bit per lag. The tap is continued when track_enable is set, the lag's valid
bit is set and its stored frame number equals frame_num - 1 (modulo 2^16). A
continued tap is

    out = old + ((new - old) >>> iir_shift)

per component, with the difference taken in 17 bits and the arithmetic shift
rounding toward minus infinity. Otherwise out = new. The value out is stored
with frame_num, the lag's valid bit is set, and out is sent as the tap. Lags
that are not picked in a frame keep their stored values, which are continued
only if picked again in the very next frame. All valid bits are cleared at
reset and while rx_enable is low.

A correlation step whose frame tag has two_iter set is provisional. Its
taps are formed and sent as above, but nothing is stored and no valid bit
changes. The window step of the same frame then finds the values that the
previous frame's window step stored, with frame number frame_num - 1, and
continues them. A tap that first appears in the window step starts from its
new value, and a tap that fades keeps its stored value until it is picked
again in the very next frame.

3.7 Tap stream
--------------

Taps leave in ascending lag order on chest_hdrrm_tap with last set on the
final one. When no candidate is picked the list is a single tap at lag 0 with
value zero and last set, and status.taps reads 0. Otherwise status.taps is the
number of taps.

3.8 SNR
-------

The SNR is formed once the last tap is taken, from the taps as sent and the
noise variance of section 3.3. With P the sum of re^2 + im^2 over the taps,

    snr_db_q8 = min(65535, max(0, floor((lg(P) - 1280 - lg(noise_var)) 771 / 256)))

where lg(x) = 256 m + f is log2 in 8.8 format with a linear mantissa, m is
the index of the leading one of x and f is the 8 bits below it. The constant
1280 removes the tap scale (tap^2 / 64) and adds the symbol power of 2, and
771 / 256 approximates 10 log10(2). The value is zero when P is zero and 65535
when noise_var is zero. The linear mantissa errs by up to 0.086 in each log2,
so the result can be off by up to 0.52 dB. The step completes, with
chest_fseq_done, once the SNR is written, about eight cycles after the last
tap is taken.

3.9 Common phase
----------------

Iteration 1 of a two-iteration frame equalizes with the H of the taps that
the previous frame stored, so a carrier phase step or a residual carrier
offset between the two frames turns the whole iteration, its decisions and
the data echo of the cleaned window. A provisional step therefore measures
that turn. Over every picked lag whose tracked value is valid with frame
number frame_num - 1, with n the new value of section 3.6 before the IIR and
o the stored value, each component first shifted right arithmetically by 4,

    C = sum of n conj(o)

which is exact in 34 bits per component. The common phase p is the unit
phasor of C, 1,024 per unit in 12-bit I and Q, formed by the steps below.
All shifts are arithmetic.

1. C = 0 gives p = (1,024, 0).
2. Both components of C are shifted right by the smallest s that leaves the
   larger magnitude below 2^14, giving (x, y). When x is negative, x and y
   are negated and the start vector (u, v) is (-9,947, 0), otherwise
   (9,947, 0).
3. Twelve steps i = 0 .. 11 are made. When y >= 0, x, y = x + (y >> i),
   y - (x >> i) and u, v = u - (v >> i), v + (u >> i). Otherwise the signs
   of the four shifted terms are reversed.
4. p = ((u + 8) >> 4, (v + 8) >> 4). A result with a positive real part
   and an imaginary part from -31 to 31 is replaced by (1,024, 0), so that
   estimation noise turns nothing.

9,947 is round(2^14 / K) with K the gain of the twelve steps, so abs(p) is
1,024 within 2. The phase is driven on chest_hdrrm_phase from the end of the
step until the next provisional step and is (1,024, 0) after reset. Other
steps leave it unchanged. The four products of each continued tap share one
12-bit multiplier, and the twelve steps add about 15 cycles to the step.
Header removal applies the phase (header removal specification, section
4.4), and its own phase of header k+1 is formed by the same steps.

4. Window correlation step
==========================

Window words are taken whenever rx_enable is set, the unit is idle or
waiting in a window step, and fewer than 1,889 words are held, so hdrrm can
deliver the window before the step is requested. Word m is the cleaned sample
at offset m of header k, in sample LSB, and each component is clamped to the
range -2,048 to 2,047 as it is stored. A CH_STEP_WIN_CORR step waits until
2L-1 words are held, then runs sections 3.1 to 3.8 with the window in place
of the ring copy, so r[m] is window word m for m < 2L-1 and zero beyond, and
releases the held words. No ring read is made. The noise pairs of section 3.3
are taken from the window too, placed by the rule of the cleaned window.

The tracked CIR is updated as in section 3.6. Without two iterations a window
step in the same frame as a correlation step finds the stored frame number
equal to frame_num, so each of its taps restarts from the new value.

5. CIR load step
================

A CH_STEP_CFR_LOAD step streams 3,780 words to the engine load port. Word n
holds the tap at lag n of the most recent tap list, or zero where the list
has no tap at n. Last is set on word 3,779, and chest_xf_load_exp is -3, so
word n stands for h in ring LSB, as the level rule gives. The load port honours
backpressure at every word. The step completes when the last word is taken.

6. Events and status
====================

The outputs toward control are listed in the table below.

==================  =========================================================
Field               Meaning
==================  =========================================================
evt.tap_overflow    One pulse for every doubling of the threshold (3.4).
status.noise_var    The same value as chest_eq_noise_var.
status.taps         Number of taps in the last list, 0 to 128.
status.snr_db_q8    SNR of the last correlation step in dB, unsigned 8.8.
==================  =========================================================

7. Steps, reset and enable
==========================

A step is accepted only when the unit is idle and rx_enable is set. A step
request at any other time is ignored, and the frame sequencer must not issue
one. Reset returns the unit
to idle at once and clears the autocorrelation table's valid flag, every
tracked valid bit, the count of window steps of section 3.3.2 and the flag
of section 3.3.3. Memory contents and the captured header are not reset.

When rx_enable falls during a step the step is abandoned without a done pulse.
Ring reads that were already taken are awaited and their data is dropped. A
tap or load word on offer stays on offer until it is taken, as the stream
rule requires, and no further word is offered. Window words held are dropped,
and window words offered while rx_enable is low are taken and dropped.
chest_ctrl_idle rises once no ring read is open and no word is on offer.

8. Memories
===========

The memories of the unit are listed in the table below. All sit behind the
RAM wrappers except the captured header, which is 1,960 bits of flops
holding the 420, 595 and 945 symbols of the three headers. The words and bits
past a header's length are not kept.

=================  =========  ============  ======================================
Memory             Words      Bits          Contents
=================  =========  ============  ======================================
Correlation        974        44            q[l], 22-bit I and Q, then the
                                            29 group sums of section 3.4.
Autocorrelation    945        13            A[d] and the valid bit of the
                                            tracked CIR at lag d.
Candidate list     128        58            Lag and 24-bit residuals (1R1W).
Tracked CIR        945        48            Tap value and frame number.
Tap list           128        42            Last tap list for the CIR load and
                                            the header residual.
Window             1,889      24            Cleaned window or ring copy, 12-bit
                                            I and Q (1R1W).
=================  =========  ============  ======================================

The autocorrelation memory holds four lags to a row. A flop per row marks
whether the row's valid bits were written since the last reset or cleared
enable, and the first tracked tap written to a row after that writes all
four valid bits, so only the 237 row flops are reset.

9. Cycle budget
===============

The budget of a correlation step is 72,000 cycles, one correlation of 945
lags by 945 terms and the cancellation of up to 128 taps. The
correlation takes G (L + 31) cycles from the copy (29,280 at PN945), never
waits on the ring and builds the table of section 3.1 in the same pass. The
copy before it reads 2L-1 ring words. The noise pass reads at most 434 words
from pairs, or W words and W K tap list words from the header residual,
the group sums take one pass of L + H cycles, each threshold takes one scan
of L cycles and about 10 cycles per threshold group (about 290 at PN945),
the cancellation makes at most
K + 1 sweeps of K + 9 cycles for K candidates, and tracking takes about 12
cycles per tap. The cancellation alone takes 17,673 cycles at K = 128. The
correlator has 32 lanes so that a PN945 step stays within the budget for
every candidate count the list accepts. By these pass lengths a step with
128 candidates and the longest header residual (W = 128, 16,896 cycles)
takes about 69,000 cycles with the ring port taking a request in 70% of
cycles, and each doubling of the threshold adds one scan of L cycles.

The step lengths logged by make test-chest_span, with the testbench's ring
port taking a request in 70% of cycles, are listed in the table below. The
steps at each header length have two paths (lags 0 and 57). The last step
has 60 paths and their 60 partners one core period later, with the header
echo alone in the ring.

=====================================  ================  ================
Step                                   Table rebuilt     Table kept
=====================================  ================  ================
PN420 ring step                        8,782             8,791
PN595 ring step                        15,078            15,080
PN945 ring step                        34,708            34,740
PN945 ring step, 120 candidates        51,119            51,049
PN945 window steps, echo at lag 944    34,012 to 34,411
=====================================  ================  ================

Other step lengths logged by make test-chest are given below.

======================================  ================
Step                                    Cycles
======================================  ================
PN420 window steps, window held before  7,576 to 8,885
CIR load, engine ready 40% of cycles    9,348
======================================  ================

10. Limitations
===============

The limitations known at this stage are listed below.

- The correlation window extends L-1 samples into body k, so lags past zero
  see body data as well as noise. The threshold follows that level, and weak
  late paths can go undetected at high SNR.
- A step whose last tap lies past L-32 (388 at PN420, 913 at PN945) and
  past the pair windows finds no noise window. The ring step then keeps the
  previous noise variance, or takes the start value of section 3.3.3 before
  the first estimate, which assumes a body SNR of about 18 dB whatever the
  channel gives. A false tap late in the span has the same effect. The
  shorter windows also make a noisier
  estimate (a relative standard deviation of about 1/sqrt(2W) for pairs and
  1/sqrt(W) for the residual, so 12% for 32 pairs and 18% for 32
  residual samples).
- The cleaned window of iteration 2 is only as clean as the decisions of
  iteration 1. Decision errors raise the noise estimate of the cleaned
  pairs, which are therefore the last rule of section 3.3 and are taken only
  in a trusted window (section 3.3.2). With a 0 dB echo at lag 302 at PN420
  those pairs reach the previous body, and the 64QAM decision errors at
  25 dB would raise the estimate far above the noise. Decision errors of a
  trusted window, after a noise burst for example, still enter the estimate.
- In the first two frames of two iterations after a header mode change or
  a frame without a window step, a channel that leaves only the cleaned
  pairs keeps the previous noise variance. After reset or a low rx_enable
  those frames take the start value of section 3.3.3.
- Iteration 1 and the data echo of the cleaned window use the H of the
  previous frame, turned by the common phase of section 3.9. A change of the
  channel other than a common turn, or a frame whose previous taps were not
  stored, still spoils the decisions and the cleaned window, and the window
  step then gives worse taps and a higher noise estimate than the ring step
  of the same frame. The turn within a body is not removed.
- The noise variance is not estimated at PN595.
- With two iterations the taps of iteration 1 are continued from the
  previous window step but are not stored, so a frame whose window step is
  not run leaves the tracked CIR one frame older and restarts every tap in
  the next frame.
- At PN595 the SNR uses the noise variance of the last PN420 or PN945 frame,
  or the start value of section 3.3.3, which reads as about 21 dB.
- The tracking IIR assumes taps that keep their phase from frame to frame.
  A residual carrier offset turns every tap by a fixed angle per frame, and
  the filtered tap then lags by several times that angle. Tracking must stay
  off until acquisition removes the offset to a small fraction of a turn per
  frame, which needs its fine carrier loop.
- The threshold follows the mean correlation magnitude, which the body data
  in the window dominates at high SNR, and the local threshold of section
  3.4 follows the level around each group of 32 lags. Each path in a
  group raises the group's local threshold by at most 7/128 of T at the
  reset factor, and its neighbours' by half that, so a group holding many
  paths at or above T masks those among them that its sidelobes bring
  below its local threshold. The cancellation
  of section 3.5 compares residuals with T alone. The reset factor of 3.5
  still misses the -15 dB path at lag 71 of the dense profile at 25 dB in
  about one frame in six. A factor of 4 misses that path in most frames.
