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

This is iteration 1. The iteration-2 steps (HR_STEP_DEC_READ,
HR_STEP_WIN_LOAD, HR_STEP_ECHO_READ) and the window toward dld_chest are not
built yet. Their ports are in place and held inactive.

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
hdrrm_chest_win_valid      out  logic             Held low (iteration 2).
chest_hdrrm_win_ready      in   logic             Not used yet.
hdrrm_chest_win_data       out  dld_cplx16_t      Held at zero.
hdrrm_xf_load_valid        out  logic             Engine load word valid.
xf_hdrrm_load_ready        in   logic             Engine load word taken.
hdrrm_xf_load_data         out  dld_xf_load_t     Body word, last on word 3,779.
hdrrm_xf_load_exp          out  dld_exp_t         Constant -2.
hdrrm_xf_rd_en             out  logic             Held low (iteration 2).
hdrrm_xf_rd_addr           out  dld_body_addr_t   Held at zero.
xf_hdrrm_rd_data           in   dld_cplx16_t      Not used yet.
xf_hdrrm_result_exp        in   dld_exp_t         Not used yet.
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

4.2 Body stream
---------------

After synthesis the unit reads, for n = 0 .. 3,779, y_b[n] and then, while
n < L, y_h[n]. It keeps at most 7 reads open or buffered, so ring data never
waits. Word n is formed in 1/8 LSB as

    z = 8 y_b[n] + 8 y_h[n] - e[n]   for n < L
    z = 8 y_b[n]                     otherwise

and sent as clamp(floor((z + 1) / 2), 32767) per component, so the word is in
1/4 ring LSB and hdrrm_xf_load_exp is -2, which keeps the body at the ring
level of the level rule. Last is set on word 3,779. The step
completes, with hdrrm_fseq_done, when the last word is taken. The load port
honours backpressure at every word.

5. Steps, reset and enable
==========================

A HR_STEP_BODY_LOAD request is accepted only when the unit is idle and
rx_enable is set. Other requests, including the unbuilt iteration-2 steps,
are ignored. Reset returns the unit to idle and drops the tap list.

When rx_enable falls during a step the step is abandoned without a done
pulse. Ring reads already taken are awaited and dropped, the sample buffer is
cleared, the load word on offer is withdrawn and the tap list is dropped.
hdrrm_ctrl_idle rises once no ring read is open.

6. Memories
===========

The memories of the unit are listed in the table below. All sit behind the
RAM wrappers except the captured header, which is 2,880 bits of flops.

==========  =====  =====  ===============================================
Memory      Words  Bits   Contents
==========  =====  =====  ===============================================
Tap list    128    42     Lag and 16-bit I and Q (1R1W).
Echo        119    288    e[n] for eight n per word, 18-bit I and Q (1R1W).
==========  =====  =====  ===============================================

7. Limitations
==============

The limitations known at this stage are listed below.

- The iteration-2 steps and the window toward dld_chest are not built.
- Headers k and k+1 are taken to be the same loaded sequence in the same
  mode. A header mode change between them is not handled.
