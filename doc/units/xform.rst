=====================================================
Transform engine and frame sequencer (dld_xform)
=====================================================

1. Design
=========

dld_xform holds the receiver's one transform engine, the frame sequencer that
runs the per-frame job list, and the client multiplexer for the engine's load
and read ports. The engine computes an in-place 3,780-point DFT, forward or
inverse, on a one-port buffer of 3,780 words of 16-bit I and Q with one block
exponent per job. It also streams the buffer through the equalizer for
in-place read-modify-write passes.

The transform is split as 3,780 = 60 x 63. Pass A transforms the 60 groups of
63 points at stride 60 with a 7 x 9 prime-factor transform and applies the
twiddles. Pass B transforms the 63 contiguous groups of 60 points with a
4 x 15 prime-factor transform, where the 15-point kernel is itself a 3 x 5
prime-factor transform. Each group is gathered into a first kernel, written
transposed into a two-bank workspace, read back into a second kernel and
written to the buffer in output order. The inverse runs the same passes in the
transposed order (pass B, conjugate twiddles, pass A), takes the forward
output order and returns natural order.

The unit contains the modules below.

================== =========================================================
Module             Function
================== =========================================================
dld_xform          unit top
dld_xf_fseq        frame sequencer and job lists
dld_xf_mux         load source and read grant selection
dld_xf_engine      job control, load, read port, read-modify-write, buffer
dld_xf_pass        one pass over all groups, workspace, output scaling
dld_xf_dft_odd     3-point kernel
dld_xf_dft4        4-point kernel
dld_xf_dft5        5-point Winograd kernel
dld_xf_dft7        7-point Winograd kernel
dld_xf_dft9_15     9-point (3 x 3, twiddled) and 15-point (3 x 5) kernels
dld_xf_cmul        constant product with rounding, two stages
dld_xf_const_pkg   kernel and twiddle constants, generated
================== =========================================================

dld_xf_const_pkg.sv is written by rtl/xform/gen_xf_const.py and is committed
with it. It holds only constant tables.

2. Ports
========

The ports are listed below. All are in the core clock domain. Payload types
are those of dld_pkg.

======================== ==== ================= ===========================================
Port                     Dir  Type              Meaning
======================== ==== ================= ===========================================
clk                      in   logic             core clock
rst_n                    in   logic             core reset, synchronized, active low
cfg_rx                   in   dld_cfg_rx_t      rx_enable
fring_fseq_frame_valid   in   logic             frame announcement valid
fseq_fring_frame_ready   out  logic             frame taken
fring_fseq_frame         in   dld_ring_frame_t  frame announcement
fseq_fring_release       out  logic             one-cycle pulse, frame finished
fseq_all_frame           out  dld_ring_frame_t  frame in work, held until the next one
fseq_chest_step_valid    out  logic             one-cycle step pulse to chest
fseq_chest_step          out  dld_ch_step_e     step code
chest_fseq_done          in   logic             one-cycle pulse, step complete
fseq_hdrrm_step_valid    out  logic             step pulse to hdrrm
fseq_hdrrm_step          out  dld_hr_step_e     step code
hdrrm_fseq_done          in   logic             step complete
fseq_eq_step_valid       out  logic             step pulse to eq and fdi
fseq_eq_step             out  dld_eq_step_e     step code
eq_fseq_done             in   logic             step complete
chest_xf_load_*          in   see 6.2           chest load stream, exponent
xf_chest_load_ready      out  logic             chest load word taken
hdrrm_xf_load_*          in   see 6.2           hdrrm load stream, exponent
xf_hdrrm_load_ready      out  logic             hdrrm load word taken
hdrrm_xf_rd_en, _addr    in   dld_body_addr_t   hdrrm reads
eq_xf_rd_en, _addr       in   dld_body_addr_t   eq reads
fdi_xf_rd_en, _addr      in   dld_body_addr_t   fdi reads
xf_all_rd_data           out  dld_cplx16_t      read data, XF_RD_LAT cycles after rd_en
xf_all_result_exp        out  dld_exp_t         block exponent of the last finished job
xf_eq_rmw_valid          out  logic             read-modify-write word to eq
eq_xf_rmw_ready          in   logic             eq takes the word
xf_eq_rmw_data           out  dld_xf_rmw_t      address, data, buffer exponent, last
eq_xf_rmw_valid          in   logic             returned word from eq
xf_eq_rmw_ready          out  logic             returned word taken
eq_xf_rmw_data           in   dld_xf_rmw_t      returned word and result exponent
xform_ctrl_idle          out  logic             sequencer and engine idle
======================== ==== ================= ===========================================

The parameter SMALL removes the single-carrier job lists (section 7.2).

3. Data formats
===============

3.1 Buffer words and block exponent
------------------------------------

A buffer word is dld_cplx16_t, two's complement I and Q of 16 bits. A job's
block exponent e (dld_exp_t, signed 6 bits) gives the value of a word w as
w x 2^e. A load exponent must lie in [-32, 16], so that the sum of a load
exponent and the two pass shifts of section 5.4 (at most 8 and 7) fits the
exponent field. The engine does not saturate the exponent.

3.2 Output order
----------------

The forward transform leaves bin k = k1 + 63 k2 (0 <= k1 < 63, 0 <= k2 < 60)
at physical location 60 k1 + k2. The inverse takes its input in that order and
returns sample n at location n. Readers address the buffer physically.

3.3 Transform definition
------------------------

The forward job computes X[k] = sum over n of x[n] exp(-j 2 pi n k / 3,780).
The inverse job computes x[n] = sum over k of X[k] exp(+j 2 pi n k / 3,780)
without a 1/3,780 factor, so a forward job followed by an inverse job returns
3,780 x[n]. Both hold up to the rounding of section 5, and the block scaling
of both passes is returned in the result exponent.

The levels of the words that the clients load and read follow the level
rule of the interface specification (section Signal levels).

4. Constants
============

All constants are 16-bit signed with 14 fraction bits (Q2.14), q(v) =
floor(2^14 v + 0.5).

=============== ====================================== ===================
Table           Entry                                  Index range
=============== ====================================== ===================
kernel_cos      C_N[m] = q(cos(2 pi m / N))            N in {3, 9}, m < N
kernel_sin      S_N[m] = q(sin(2 pi m / N))            N in {3, 9}, m < N
W5_A            q((cos u + cos 2u) / 2), u = 2 pi / 5  single value
W5_B            q((cos u - cos 2u) / 2)                single value
W5_SD           q(sin u - sin 2u)                      single value
W5_S2           q(sin 2u)                              single value
W5_SS           q(sin u + sin 2u)                      single value
W7_C0           q((c1 + c2 + c3) / 3)                  single value
W7_C1           q(c1 - c2)                             single value
W7_C2           q(c3 - c2)                             single value
W7_C3           q((c1 + c3 - 2 c2) / 3)                single value
W7_S0           q((s1 - s3 + s2) / 3)                  single value
W7_S1           q((s1 - s2) / 3)                       single value
W7_S2           q(-(s3 + s2) / 3)                      single value
W7_S3           q((s1 + s3) / 3)                       single value
twiddle_cos     T[i] = q(cos(2 pi i / 3,780))          0 <= i <= 945
=============== ====================================== ===================

The twiddle for exponent t (0 <= t <= 3,658) is W = c - j s with c and s
taken from the quarter-wave table as follows.

====================== ================ ================
Range of t             c                s
====================== ================ ================
t <= 945               T[t]             T[945 - t]
945 < t <= 1,890       -T[1,890 - t]    T[t - 945]
1,890 < t <= 2,835     -T[t - 1,890]    -T[2,835 - t]
2,835 < t              T[3,780 - t]     -T[t - 2,835]
====================== ================ ================

The inverse negates s.

5. Arithmetic of one pass
=========================

5.1 Notation
------------

rc(x, c) = (x c + 2^13) >> 14 is the constant product with rounding, where >>
is an arithmetic shift (floor). The hardware forms x c from two partial
products split at bit 8 of c over two stages, which gives the same value.
The 3- and 5-point kernels form x0 + rc(v, c) as (x0 + v) + rc(v, c - 2^14),
which is the same value. Sums and differences are exact. swap(a + j b)
= b + j a. A complex value times a real constant is rc applied to I and Q
alike.

5.2 Geometry
------------

The two passes are given below. P and Q are the first and second kernel
sizes, and G = P x Q is the group size.

====== ======= ==== ==== ======================= ====================== ================
Pass   Groups  P    Q    Input m of group g       Output k of group g    Output index map
====== ======= ==== ==== ======================= ====================== ================
A      60      7    9    location 60 m + g        location 60 k + g      (36 ka + 28 kb) mod 63
B      63      4    15   location 60 g + m        location 60 g + k      (45 ka + 16 kb) mod 60
====== ======= ==== ==== ======================= ====================== ================

Within a group the input index is m = (Q a + P b) mod G, with 0 <= a < P and
0 <= b < Q. The steps of a group are the following.

#. If the job is an inverse, every input word is swapped.
#. For each b, the P-point kernel of section 5.3 transforms the words at
   a = 0 .. P-1, giving Y[ka][b].
#. For each ka, the Q-point kernel transforms Y[ka][0 .. Q-1], giving
   Z[ka][kb].
#. If the job is an inverse, every Z is swapped.
#. Z[ka][kb] is the group's output k of the map in the table above.

Values between the kernels are kept at full precision. Their magnitudes stay
below 2^19 after the first kernel and below 2^23 after the second.

5.3 Kernels
-----------

The 3-point kernel uses the pair-symmetric form below with N = 3 and h = 1,
which has the two constant products of Winograd's 3-point algorithm. From
inputs x[0 .. N-1] it computes:

#. s_i = x[i] + x[N-i] and d_i = x[i] - x[N-i], for i = 1 .. h.
#. X[0] = x[0] + sum of s_i.
#. For k = 1 .. h, U_k = x[0] + sum over i of rc(s_i, C_N[i k mod N]) and
   V_k = sum over i of rc(d_i, S_N[i k mod N]).
#. X[k] = (Re U_k + Im V_k) + j (Im U_k - Re V_k) and
   X[N-k] = (Re U_k - Im V_k) + j (Im U_k + Re V_k).

The 4-point kernel is exact: with s02 = x0 + x2, d02 = x0 - x2, s13 = x1 + x3
and d13 = x1 - x3, X0 = s02 + s13, X2 = s02 - s13, X1 = d02 - j d13 and
X3 = d02 + j d13.

The 5-point kernel is Winograd's, with five constant products:

#. s1 = x1 + x4, s2 = x2 + x3, d1 = x1 - x4 and d2 = x2 - x3.
#. X0 = x0 + s1 + s2.
#. E = x0 + rc(s1 + s2, W5_A) and F = rc(s1 - s2, W5_B), so U1 = E + F and
   U2 = E - F.
#. G = rc(d1 + d2, W5_S2), V1 = rc(d1, W5_SD) + G and V2 = G - rc(d2, W5_SS).
#. X1, X4 from U1, V1 and X2, X3 from U2, V2, as in the last step of the
   pair-symmetric form.

The 7-point kernel is Winograd's, with two length-3 convolutions of four
constant products each. In the steps below a product without rc is exact,
and 2 v is a left shift.

#. s1 = x1 + x6, s2 = x2 + x5, s3 = x3 + x4, d1 = x1 - x6, d2 = x2 - x5 and
   d3 = x3 - x4.
#. X0 = x0 + s1 + s2 + s3.
#. Ca = rc(s1 + s2 + s3, W7_C0), Cb = rc(s1 - s3, W7_C1),
   Cc = rc(s2 - s3, W7_C2) and Cd = rc(s1 + s2 - 2 s3, W7_C3).
#. Sa = rc(d1 + d2 - d3, W7_S0), Sb = rc(d1 + d3, W7_S1),
   Sc = rc(d2 + d3, W7_S2) and Sd = rc(d1 - d2, W7_S3).
#. With E = x0 + Ca: U1 = E + (Cb - Cd), U2 = E + (Cc - Cd) and
   U3 = E + (2 Cd - Cb - Cc).
#. V1 = Sa + Sb - 2 Sc + Sd, V2 = Sa - 2 Sb + Sc + Sd and
   V3 = 2 Sd - Sa - Sb - Sc.
#. X[k] and X[7-k] for k = 1, 2, 3 from U_k and V_k, as in the last step of
   the pair-symmetric form.

In the constants c_m = cos(2 pi m / 7) and s_m = sin(2 pi m / 7).

The 9-point kernel takes input n at index 3 n1 + n2 (n1, n2 < 3).

#. For each n2 a 3-point kernel over n1 gives Y[n2][k1].
#. Each Y[n2][k1] with n2 k1 > 0 is turned by t = n2 k1 with c = C_9[t] and
   s = S_9[t]: re = (Re Y c + Im Y s + 2^13) >> 14 and
   im = (Im Y c - Re Y s + 2^13) >> 14. The others pass unchanged.
#. For each k1 a 3-point kernel over n2 gives output k1 + 3 k2.

The 15-point kernel takes input b at index (5 c + 3 d) mod 15 (c < 3, d < 5).
For each d a 3-point kernel over c gives T[kc][d]. For each kc a 5-point
kernel over d gives output (10 kc + 6 kd) mod 15.

5.4 Block scaling
-----------------

Every kernel output Z of a pass is scaled by r = (Z + 2^(s-1)) >> s for s > 0
and r = Z for s = 0, then multiplied by the twiddle (section 5.5). The pass
shift s is chosen so that no word can overflow 16 bits.

The first pass of every transform job (pass A of a forward job, pass B of an
inverse job) is preceded by a dry run. The dry run executes the pass without
writing and ORs f(Z) over the I and Q of every kernel output, where f(v) = v
for v >= 0 and f(v) = -v - 1 otherwise. With L the bit length of that OR,
s = max(0, L - 14). The twiddle preserves magnitude, so every written word
stays below 23,200 in magnitude.

The second pass uses the peak of its input. While the first pass writes the
buffer, the engine ORs f(w) over the I and Q of every written word, with f of
16-bit words. With L the bit length of that OR, s = max(0, L - 8). A 60 or
63-point group grows the largest magnitude by at most 63, so every output
word stays below 23,000 in magnitude.

The result exponent of a transform job is the input exponent plus both
shifts. The input exponent is the load exponent for a job with a load, and
the previous result exponent otherwise.

5.5 Twiddle
-----------

The first pass of a job multiplies its output k of group g by the twiddle of
exponent t = g k (section 4). The second pass uses t = 0, which is exactly 1.
With r = (rr, ri) and W = c - j s:

   re = (rr c + ri s + 2^13) >> 14,   im = (ri c - rr s + 2^13) >> 14,

and (re, im) is the word written back.

6. Jobs and ports
=================

6.1 Jobs
--------

The engine runs one job at a time, given by the sequencer as an operation
(dld_xf_op_e) and a load flag. A job with the load flag first takes exactly
3,780 words from the selected load port into locations 0 to 3,779. The
operations are listed below.

========== ==========================================================================
Operation  Work after the optional load
========== ==========================================================================
XF_OP_FWD  dry run A, pass A with twiddles, pass B
XF_OP_INV  dry run B, pass B with conjugate twiddles, pass A, both with swapped data
XF_OP_RMW  one read-modify-write pass (section 6.4), result exponent from eq
XF_OP_LOAD nothing, result exponent is the load exponent
========== ==========================================================================

xf_all_result_exp takes the job's exponent in the same cycle as the job's done
pulse to the sequencer and holds it until the next job finishes. A read of the buffer during a
job returns undefined data.

6.2 Load port
-------------

The load port of the selected client (chest or hdrrm) is a valid/ready stream
of dld_xf_load_t. Ready is high in every load cycle, so a word is taken in
each cycle in which valid is high. The 3,780th word ends the load. The client
sets last on that word, and the bound checker requires it. A word with last
set earlier also ends the load, and the locations after it keep their
contents. The exponent input
(chest_xf_load_exp or hdrrm_xf_load_exp) is sampled with every word, and the
value taken with the last word counts. A load is dropped when cfg_rx.rx_enable
falls before its last word (section 7.3).

6.3 Read port
-------------

A read request (rd_en high, physical address) of the granted client returns
the word on xf_all_rd_data exactly XF_RD_LAT (3) cycles later. One read per
cycle is served. Requests of clients without the grant are ignored.

6.4 Read-modify-write pass
--------------------------

The engine sends every location in address order 0 to 3,779 as dld_xf_rmw_t
{addr, data, exp, last} on xf_eq_rmw_*, with last on address 3,779 and exp
equal to the buffer's block exponent for the whole pass. That is the previous
result exponent, or the load exponent for a job with a load. eq returns one
dld_xf_rmw_t per word in the same order on eq_xf_rmw_*, with the same addr
and last, and the engine writes its data to the same location.
xf_eq_rmw_ready is high during the whole pass. A returned write takes the
buffer port before a read, and a 4-word FIFO holds outgoing words while eq
stalls. The pass ends with the 3,780th returned word. Its written words feed
the peak of section 5.4 for the next transform.

A pass changes the scale of the buffer (design review DR-05), so eq returns
the pass's result exponent in exp. The engine takes exp of the word with last
set as the job's result exponent, and exp of the other returned words is
ignored. The bound checker requires every returned addr to equal the location
written and last to be set on location 3,779 alone.

6.5 Timing
----------

The measured cycle counts are given below. Each figure is measured by
make test-xform on full-scale random data (forward_full_scale,
inverse_and_round_trip, rmw_with_backpressure).

============================================================== ==========
Measure                                                        Cycles
============================================================== ==========
forward, last load word to job done (result readable)          19,787
inverse without load, job start to job done                    19,569
forward whole job: load, transform, 3,780-word readout         27,350
read-modify-write pass, eq never stalling                      7,561
read-modify-write pass, eq ready 60%, returning 70% of cycles  8,104
============================================================== ==========

The target for a transform is at most 25,000 cycles from loaded input to
readable result.

7. Frame sequencer
==================

7.1 Step protocol
-----------------

The sequencer takes a frame announcement when it is idle and cfg_rx.rx_enable
is high, copies it to fseq_all_frame and selects the job list by the
mode.carrier and two_iter of the announcement's tag. For each entry it
pulses the client's step_valid with the step code, and in the same cycle
starts the entry's engine job. The entry is complete when the client has
pulsed done and the job has finished. A load step selects the client's load
port for its job. A read step grants the read port to the named reader from
the step pulse until the step completes.

The last entry of every list is EQ_STEP_OUTPUT, the readout of the equalized
frame to fdi. When it is issued the sequencer returns to idle and can take
the next frame, while the readout keeps the fdi read grant. The readout
completes with eq's done, after which the sequencer pulses
fseq_fring_release for its frame. Until then only entries without an engine
job, a read grant or an eq step are issued for the next frame. In every list
this is the leading CH_STEP_CORR, so the ring correlation of frame k+1 runs
beside the readout of frame k, and the first engine job of frame k+1 waits
for the readout to complete. Apart from this overlap, steps and frames run
one after the other.

The clients sample fseq_all_frame with their step pulse, so a frame taken
during the readout does not change the frame that eq and fdi deliver.

7.2 Job lists
-------------

The four lists are given below. A read step names the reader that holds the
grant. EQ_STEP_OUTPUT is seen by eq and fdi, done comes from eq, and fdi holds
the read grant.

Multi-carrier, one iteration:

=== ================= ============ ===========
#   Step              Engine job   Read grant
=== ================= ============ ===========
1   CH_STEP_CORR
2   CH_STEP_CFR_LOAD  load, FWD
3   EQ_STEP_H_READ                 eq
4   HR_STEP_BODY_LOAD load, FWD
5   EQ_STEP_OUTPUT                 fdi
=== ================= ============ ===========

Multi-carrier, two iterations. Iteration 1 slices with the H that eq holds
from the previous frame.

=== ================= ============ ===========
#   Step              Engine job   Read grant
=== ================= ============ ===========
1   CH_STEP_CORR
2   HR_STEP_BODY_LOAD load, FWD
3   EQ_STEP_SLICE     RMW
4   (none)            INV
5   HR_STEP_DEC_READ               hdrrm
6   HR_STEP_WIN_LOAD  load, FWD
7   EQ_STEP_MUL_H     RMW
8   (none)            INV
9   HR_STEP_ECHO_READ              hdrrm
10  CH_STEP_WIN_CORR
11  CH_STEP_CFR_LOAD  load, FWD
12  EQ_STEP_H_READ                 eq
13  HR_STEP_BODY_LOAD load, FWD
14  EQ_STEP_OUTPUT                 fdi
=== ================= ============ ===========

Single carrier, one iteration:

=== ================= ============ ===========
#   Step              Engine job   Read grant
=== ================= ============ ===========
1   CH_STEP_CORR
2   CH_STEP_CFR_LOAD  load, FWD
3   EQ_STEP_H_READ                 eq
4   HR_STEP_BODY_LOAD load, FWD
5   EQ_STEP_MUL_W     RMW
6   (none)            INV
7   EQ_STEP_OUTPUT                 fdi
=== ================= ============ ===========

Single carrier, two iterations. Iteration 1 uses the W that eq derives from
the H it holds from the previous frame.

=== ================= ============ ===========
#   Step              Engine job   Read grant
=== ================= ============ ===========
1   CH_STEP_CORR
2   HR_STEP_BODY_LOAD load, FWD
3   EQ_STEP_MUL_W     RMW
4   (none)            INV
5   EQ_STEP_SLICE     RMW
6   HR_STEP_DEC_READ               hdrrm
7   HR_STEP_WIN_LOAD  load, FWD
8   EQ_STEP_MUL_H     RMW
9   (none)            INV
10  HR_STEP_ECHO_READ              hdrrm
11  CH_STEP_WIN_CORR
12  CH_STEP_CFR_LOAD  load, FWD
13  EQ_STEP_H_READ                 eq
14  HR_STEP_BODY_LOAD load, FWD
15  EQ_STEP_MUL_W     RMW
16  (none)            INV
17  EQ_STEP_OUTPUT                 fdi
=== ================= ============ ===========

In the single-carrier two-iteration list the slice pass runs on the inverse
of the body multiplied by W, so header removal takes the equalized symbols
sliced in the time domain as its decisions (equalizer specification,
section 9.2).

In the small build (SMALL = 1) the single-carrier lists are absent and the
multi-carrier lists run whatever the tag's mode.carrier holds.

7.3 Enable cleared and reset
----------------------------

With cfg_rx.rx_enable low no frame is taken, and a frame in work starts no new
entry. The open entry ends as listed below, after which the sequencer pulses
fseq_fring_release and goes idle. An open readout of the previous frame runs
to eq's done and is released first, and the two release pulses are at least
one cycle apart.

=================================== ==============================================
Open entry                          End while the enable is low
=================================== ==============================================
chest or hdrrm step                 not waited for, because the client abandons
                                    it without done
load job                            the engine drops the load at once, keeps the
                                    result exponent and returns to idle without
                                    a done pulse
eq step, read-modify-write job      waits for eq's done and the end of the pass
inverse job, or a forward job past  runs to its end
its load
=================================== ==============================================

xform_ctrl_idle is high when the sequencer is idle with no readout open and
the engine has no job.
After a dropped load the buffer holds the words taken so far, so the next
transform must start with a load.

Reset returns the sequencer and the engine to idle with no grant, no load
source and the result exponent zero. Every ready output is low while reset is
asserted. A frame announcement is taken at the second clock edge after reset
is released at the earliest, because the frame ready output waits for one
registered cycle out of reset. Buffer contents are
not reset. The block peak restarts at zero, so the first transform after a
reset must start with a load.

7.4 Frame throughput and ring size
----------------------------------

Frames arrive back to back, one every 336,000, 350,000 or 378,000 cycles at
PN420, PN595 and PN945. Frame k becomes ready when the ring holds the CIR span
of header k+1 and is taken by the sequencer in the next cycle. Its frame time
runs from that cycle to the last data symbol of frame k taken by tdi. It
contains the ring correlation, the rest of the job list with the chest and
hdrrm work of its steps, and the readout, which tdi stretches when its DRAM
is slow.

The sequencer keeps up with the frames when each one is taken as soon as it
is ready. This holds when the readout of frame k is issued within one frame
time of frame k being ready, and the readout completes before the ring
correlation of frame k+1, which runs beside it. The frame time may therefore
exceed the frame period by the length of the next frame's correlation without
any frame waiting.

The ring holds frame k from the first sample of header k until its release.
When frame k is ready, the frame and the first 945 samples of header k+1 are
written, and acquisition writes one more sample every 80 cycles after that.
The 12,288 samples of the ring therefore hold a frame for the times from
ready to release given below, which is also the longest frame time that
loses no frame. Within these times at most three frame records are held
(frames k and k+1, and frame k+2 being written), of the four that the ring
keeps.

======  =============  =====================================
Header  Frame samples  Longest time from ready to release
======  =============  =====================================
PN420   4,200          571,440 cycles
PN595   4,375          557,440 cycles
PN945   4,725          529,440 cycles
======  =============  =====================================

8. Verification
===============

8.1 Tests
---------

The engine testbench (make test-xform, top dld_xf_engine) compares every
result word with a fixed-point model written from this specification
(dv/unit/xform/xf_model.py), measures SQNR against numpy.fft and asserts the
bound checkers' failure counts. The sequencer testbench (make test-fseq, top
dld_xform) acts as chest, hdrrm, eq and fdi in Python and models the buffer
with the same fixed-point model.

====================================== ================================================
Test                                   Checks
====================================== ================================================
xform.forward_full_scale               bit-exact, SQNR >= 50 dB, exponent, cycles
xform.forward_directed                 impulses, four taps, tones, load gaps, load
                                       exponent -3, SQNR >= 50 dB on each
xform.inverse_and_round_trip           inverse against numpy.fft.ifft, forward then
                                       inverse returns 3,780 x input (DR-02)
xform.inverse_directed                 inverse of one bin, two bins and a flat
                                       spectrum, bit-exact, SQNR >= 50 dB on each
xform.rmw_with_backpressure            order, addresses, last, outgoing exponent, data
                                       written in place, result exponent taken from
                                       the last returned word (DR-05), with eq
                                       stalling and without
xform.reset_mid_job                    reset during pass A, then a correct transform
xform.short_load                       last on word 100 ends the load, the rest of
                                       the buffer is kept
fseq.job_lists                         four lists run to their release, in order,
                                       load and RMW jobs start with their step,
                                       read data and exponent through the granted
                                       port with the other two clients reading
                                       other addresses, the exponent of each pass
                                       returned by the eq stub, cycles of every
                                       engine job reported
fseq.enable_cleared                    enable cleared during a chest step, a body
                                       load, a read-modify-write pass and an
                                       inverse job: no new step, release, idle, no
                                       frame taken while disabled
fseq_small.single_carrier_setting      small build (SMALL = 1): a single-carrier
                                       setting runs the multi-carrier lists
fseq.reset_mid_frame                   reset during a read-modify-write pass, ready
                                       outputs low in reset, frame offered through
                                       reset runs the one-iteration list correctly
fseq.readout_overlap                   a second frame offered throughout is taken
                                       when the readout is issued, its correlation
                                       is issued before the first release and its
                                       first engine job after it, releases in order,
                                       for three lists
====================================== ================================================

8.2 Results
-----------

The frame times of every job list at the top level, with frames back to
back and the deinterleaver holding the readout back, are measured by make
throughput and given in the verification plan (section Results, Frame
throughput).

The accuracy figures below are measured by make test-xform. The target is
50 dB on full-scale random input.

================================== ===================
Input                              SQNR (dB)
================================== ===================
forward, full-scale random          59.86
inverse, full-scale random          59.74
forward then inverse                56.16
impulse at 1,234                    53.64
four taps                           53.70
tones at bins 1, 63, 1,890, 3,779   93.75 to 95.72
inverse of one or two bins          53.63 to 55.92
================================== ===================

The engine part of the frame's serial path is measured by make test-fseq with
clients that answer within 40 cycles and load at 80% of cycles. The results
are given below. They leave out the clients' own work.

========================== ==========================
List                       Cycles, frame to release
========================== ==========================
multi-carrier, one          49,262
multi-carrier, two          153,180
single carrier, one         76,558
single carrier, two         188,276
========================== ==========================

The same test reports the cycles of every engine job from its start to its
done pulse. They are given below for the same clients, which start a load or
a pass up to 40 cycles after the step pulse and, as eq, take and return a
word in 70% of cycles.

============================================ ==================
Job                                          Cycles
============================================ ==================
forward with load (load at 80% of cycles)    24,476 to 24,575
read-modify-write pass                       7,729 to 7,801
inverse without load                         19,569
============================================ ==================

9. Limitations
==============

The points below are known and not addressed in this build.

* The 9-point kernel has 12 constant products and 4 internal twiddles, more
  than Winograd's 9-point algorithm. The 7-point kernel is fully parallel
  although it is used once every 7 cycles, so the engine holds more
  constant multipliers than a folded kernel would.
* The dry run adds about 3,900 cycles to every transform job.
* Sparse inputs lose precision in the second pass, whose shift assumes the
  worst-case growth. Small inputs are limited by integer quantization: an
  impulse of magnitude near 4 gives about 12 dB in the fixed-point model.
* Only the ring correlation of the next frame overlaps the readout (section
  7.1). The correlation itself cannot start before its frame is ready,
  although header k is in the ring a whole body earlier, so it stays in the
  frame time.
* The two-iteration lists slice or multiply by W with the H that eq holds from
  the previous frame. The first frame after a reset therefore uses an H that
  eq has not read since the reset.
* The engine ignores read requests during a job and the read requests of
  clients without the grant. Neither is flagged.
* The result exponent is not saturated (section 3.1).
* The testbenches have not been run in Verilator, so no line or branch
  coverage has been measured.
