==============================================
Header removal and reconstruction (dld_hdrrm)
==============================================

1. Design
=========

dld_hdrrm turns body k of the frame ring into a block that looks cyclically
convolved with the channel, and streams it into the transform engine. The
echo of header k runs into the head of body k, and the tail of body k runs
into the region of header k+1. Because headers k and k+1 are the same
sequence, the sum of both header contributions over the first L samples is
the cyclic convolution of the header with the CIR,

    e[n] = sum over taps of h_tap x[(n - pos_tap) mod L],  n = 0 .. L-1

where x[m] is header symbol m (+1+j for bit 0, -1-j for bit 1). The unit
therefore adds the header k+1 region to the body head and subtracts e once:

    z[n] = y_b[n] + y_h[n] - e[n]   for n < L
    z[n] = y_b[n]                   for L <= n < 3,780

with y_b[n] the sample at (hdr_base + L + n) mod 12,288 and y_h[n] the sample
at (next_base + n) mod 12,288. The echo e is synthesized on 8 add/subtract
lanes from the sparse tap list of dld_chest and held in the echo RAM while
the body streams.

The header k+1 region is received one frame after header k, whose taps give
e. A carrier phase step or a residual carrier offset between the two would
leave e uncancelled there and turn the restored tail against the head, so
the unit first measures the phase of that region against e and turns y_h
back by it (section 4.2).

With two iterations the unit also keeps the time-domain decisions of
iteration 1 and builds the cleaned header window from which dld_chest
re-estimates the channel (section 5). The body is then loaded again with the
refined taps by the same body load step.

2. Ports
========

The ports are listed in the table below. Payload types are those of the
shared package.

=========================  ===  ================  ==============================================
Port                       Dir  Type              Meaning
=========================  ===  ================  ==============================================
clk                        in   logic             Core clock.
rst_n                      in   logic             Core reset, active low, already synchronized.
cfg_rx                     in   dld_cfg_rx_t      Only rx_enable is used.
tbl_req                    in   dld_tbl_req_t     Table bus; TBL_HDR writes are captured.
fseq_hdrrm_step_valid      in   logic             One-cycle step request.
fseq_hdrrm_step            in   dld_hr_step_e     Step code.
fseq_hdrrm_frame           in   dld_ring_frame_t  Frame k: hdr_base, next_base, hdr_mode.
hdrrm_fseq_done            out  logic             One-cycle pulse when a step is complete.
hdrrm_fring_rd_valid       out  logic             Ring read request.
fring_hdrrm_rd_ready       in   logic             Ring read request taken.
hdrrm_fring_rd_addr        out  dld_ring_addr_t   Ring address, modulo 12,288.
fring_hdrrm_rd_data_valid  in   logic             Read data, in request order.
fring_hdrrm_rd_data        in   dld_cplx12_t      Received sample.
chest_hdrrm_tap_valid      in   logic             Tap valid.
hdrrm_chest_tap_ready      out  logic             Tap taken.
chest_hdrrm_tap            in   dld_tap_t         Tap lag, value and last flag.
chest_hdrrm_phase          in   dld_cplx12_t      Common phase of chest, 1,024 per unit.
hdrrm_chest_win_valid      out  logic             Cleaned window word valid.
chest_hdrrm_win_ready      in   logic             Window word taken.
hdrrm_chest_win_data       out  dld_cplx16_t      Cleaned window word, ring LSB.
hdrrm_xf_load_valid        out  logic             Engine load word valid.
xf_hdrrm_load_ready        in   logic             Engine load word taken.
hdrrm_xf_load_data         out  dld_xf_load_t     Body or window word, last on word 3,779.
hdrrm_xf_load_exp          out  dld_exp_t         -2 for the body, -3 for the window.
hdrrm_xf_rd_en             out  logic             Engine read request.
hdrrm_xf_rd_addr           out  dld_body_addr_t   Engine buffer address.
xf_hdrrm_rd_data           in   dld_cplx16_t      Read data, 3 cycles after the request.
xf_hdrrm_result_exp        in   dld_exp_t         Exponent of the engine's last job.
hdrrm_ctrl_idle            out  logic             No step running and no ring read open.
=========================  ===  ================  ==============================================

3. Tap list
===========

The unit holds one tap list of up to 128 taps in its tap RAM. Taps are taken
while rx_enable is set, no complete list is held and echo synthesis is not
running. The tap with last set completes the list, after which
hdrrm_chest_tap_ready stays low until a body load step has synthesized its
echo from that list. A list may arrive before or after the step request, and
the step waits for it. A list longer than 128 taps is a protocol error.

4. Body load step
=================

4.1 Echo synthesis
------------------

The tap values are 8 h of the level rule (interface specification, section
Signal levels), as dld_chest sends them. For each tap the lanes add or subtract the pair

    p_re = re - im,  p_im = re + im

which is the tap times 1+j, with the sign of x[(n - pos) mod L]. Lanes cover
n = 8 g .. 8 g + 7 for group g = 0 .. ceil(L/8)-1 and run over the taps in
list order, one tap per cycle. The sums are exact and are clamped to plus or
minus (2^17 - 1) per component before they are written to the echo RAM. Lanes
at n >= L are computed and never read. Synthesis takes about
ceil(L/8) x (number of taps) + 6 cycles, which is about 15,240 cycles for 128 taps
at PN945.

4.2 Phase of header k+1
-----------------------

After synthesis the unit reads y_h[n] for n = 0 .. L-1 and forms

    C = sum over n of y_h[n] conj(e[n] >> 6)

with the shift arithmetic per component, exact in 36 bits per component.
The phase q of header k+1 is the unit phasor of C by the steps of the
channel estimator specification (section 3.9), dead zone included. The body
of k+1 also reaches y_h[n] for n below the last tap lag, and it enters C as
noise. The pass reads L ring words and takes about L + 20 cycles when the
ring takes a request every cycle.

4.3 Body stream
---------------

The unit then reads, for n = 0 .. 3,779, y_b[n] and, while n < L, y_h[n].
It keeps at most 7 reads open or buffered, so ring data never waits. Word n
is formed in 1/8 LSB as

    t   = (y_h[n] conj(q) + 64) >> 7
    z   = 8 y_b[n] + t - e[n]   for n < L
    z   = 8 y_b[n]              otherwise
    w   = clamp(floor((z + 1) / 2), 32767)

per component, where the product is taken per component as (re re + im im,
im re - re im) and the shift is arithmetic. The word w is in 1/4 ring LSB,
and hdrrm_xf_load_exp is -2, which keeps the body at the ring level of the
level rule. With q = (1,024, 0) the tail term is exactly 8 y_h[n]. Last is
set on word 3,779. The step completes, with hdrrm_fseq_done, when the last
word is taken. The load port honours backpressure at every word.

4.4 Turn of the loads
---------------------

The first body load of a two-iteration frame is equalized with the H of the
previous frame, so it is turned back by the common phase p that dld_chest
measured in the provisional step of the same frame (channel estimator
specification, section 3.9), and the decision window of the frame is turned
forward by p so that its data echo matches the received window. A body load
is the first of its frame when two_iter is set in its frame tag and no
HR_STEP_DEC_READ step has been accepted since the last body load. The unit
samples chest_hdrrm_phase when it accepts that step and keeps the value for
the window load. Each word w of a turned load leaves as

    (clamp((w_re p_re + w_im p_im + 512) >> 10, 32767),
     clamp((w_im p_re - w_re p_im + 512) >> 10, 32767))

for the body (w conj(p)), and as

    (clamp((w_re p_re - w_im p_im + 512) >> 10, 32767),
     clamp((w_re p_im + w_im p_re + 512) >> 10, 32767))

for the window (w p). Other loads leave unturned. Every load word passes a
six-stage pipeline, whose first stage registers the operands and in which
each product stage holds one multiply per product, and the step completes
when its last word has left it.

5. Iteration 2
==============

The three steps below run between the two body loads of a two-iteration
frame (transform engine specification, section 7.2). S = L - 1 is the CIR
span less one (419, 594 or 944). A decision word is a 12-bit component pair
of exponent -3, so it stands for sqrt(3,780) times the decided sample at unit
level.

5.1 Decision read
-----------------

HR_STEP_DEC_READ reads the engine buffer after the inverse of the sliced
body, which holds the decisions in time order. In a single-carrier frame the
buffer holds the equalized symbols sliced in the time domain (equalizer
specification, section 9.2), and the unit stores them by the same rule. The
step does not depend on the carrier mode. The unit reads addresses 0 to
S-1 (the head of body k) and then 3,780-S to 3,779 (its tail), one per cycle.
Each word w of the job's exponent e is stored as

    d = clamp(round(w x 2^(e+3)), 2047)

per component, where a right shift rounds half up (add 2^(s-1), then shift
arithmetically). The head replaces the previous head. The tail goes to the
tail bank not written by the previous decision read, and that bank is tagged
with frame_num and the header mode. The step completes when the last word is
written, about 2S + 8 cycles after the request.

5.2 Window load
---------------

HR_STEP_WIN_LOAD streams 3,780 words to the engine load port with
hdrrm_xf_load_exp at -3. Word i is listed in the table below.

==================  ======================================================
Words               Contents
==================  ======================================================
0 to S-1            Tail of body k-1, when the other tail bank holds frame
                    frame_num - 1 in the same header mode, and zero
                    otherwise.
S to 2S             Zero (header k).
2S+1 to 3S          Head of body k.
3S+1 to 3,779       Zero.
==================  ======================================================

The linear convolution of this window with a CIR of L taps has 4L - 3 words,
which fits 3,780 at PN945, so the engine's cyclic product holds it without
wrap. The load port honours backpressure at every word.

5.3 Data echo and cleaned window
--------------------------------

After the window load, eq multiplies the spectrum by H and the engine inverts
it. HR_STEP_ECHO_READ reads engine addresses S + m for m = 0 .. 2S (window
offset m of header k) and the ring samples r[m] at (hdr_base + m) mod 12,288.
The data echo in ring LSB and the cleaned window word are

    echo = clamp(round(w x 18,481 x 2^(e-32)), 30719)
    c[m] = r[m] - echo

per component, where 18,481 is round(2^32 / 3,780^1.5). The factor removes
the 3,780 of the engine pair and the sqrt(3,780) of the decision scale. A
shift of 31 or more gives zero. The echo limit of 30,719 keeps c[m] within 16
bits without a second clamp. The 2S + 1 words c[0] to c[2S] leave in order
on hdrrm_chest_win, and the step completes when the last is taken. dld_chest
takes them while it is idle, so the window needs no buffer in either unit.

6. Steps, reset and enable
==========================

A step request is accepted only when the unit is idle and rx_enable is set.
Other requests are ignored. Reset returns the unit to idle, drops the tap
list and the tags of both tail banks, and sets the kept common phase to
(1,024, 0). A cleared rx_enable makes the next body load the first of its
frame.

When rx_enable falls during a step the step is abandoned without a done
pulse. Ring reads already taken are awaited and dropped, and the sample
buffer and pending engine reads are dropped. A load or window word on offer
stays on offer until it is taken, as the stream rule requires, and
hdrrm_ctrl_idle rises once it is taken and no ring read is open. Taps offered
by dld_chest while rx_enable is low are taken and dropped, so that dld_chest
can finish its own abandoned list. The tap list and the tags of both tail
banks are dropped while rx_enable is low.

7. Memories
===========

The memories of the unit are listed in the table below. All sit behind the
RAM wrappers except the captured header of the large build, which keeps the
420, 595 and 945 symbols of the three modes in 1,960 bits of flops. The
small build keeps the first seven symbols of each of the 63 words that a
header reaches in 441 bits of flops, and the other 25 symbols of every
captured word in a one-port RAM. Table writes and echo synthesis never meet, because tables are
written only while the receiver is stopped.

==============  =====  =====  ===============================================
Memory          Words  Bits   Contents
==============  =====  =====  ===============================================
Tap list        128    42     Lag and 16-bit I and Q (1R1W).
Echo            119    288    e[n] for eight n per word, 18-bit I and Q (1R1W).
Decisions       2,832  24     Head and two tail banks of 944 words (one port).
Header (small)  192    25     TBL_HDR words less their first seven symbols
                              (one port).
==============  =====  =====  ===============================================

8. Limitations
==============

The limitations known at this stage are listed below.

- The first two-iteration frame after a reset or a cleared enable has no
  tail of the previous body, so the data echo of that body's tail stays in
  the cleaned window. The channel estimator does not take the noise from
  the cleaned pairs of that frame or the next (channel estimator
  specification, section 3.3.2).
- The decision memory holds 24-bit words, which tile the RAM macros with
  waste. Its shape has not been reviewed against the SRAM budget.
- Headers k and k+1 are taken to be the same loaded sequence in the same
  mode. A header mode change between them is not handled.
