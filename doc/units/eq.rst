==================
Equalizer (dld_eq)
==================

1. Design
=========

dld_eq keeps the channel frequency response H[k] of the current frame for all
3,780 carriers and equalizes the body carriers that the frequency
deinterleaver (dld_fdi) presents in deinterleaved order. Each carrier is
equalized with a per-carrier MMSE weight W[k] = H*[k] / (\|H[k]\|^2 + N0)
computed on the fly, with a pipelined reciprocal in place of a divider. The
block exponents of H and of the body are folded into the result, so the
equalized symbol has one fixed format whatever the engine's scaling. The first
36 equalized symbols of a frame are the system information (SI). They are
correlated against 64 loaded patterns, and the best pattern selects the data
mode of the frame through the loaded SI mode map. The data symbols carry
their equalized value, a 4-bit channel-state value (CSI) and the frame mode to
dld_fdi. A slicer measures the MER of every frame.

The unit answers the frame sequencer's steps. Besides reading H and
delivering the frame, it runs three read-modify-write passes over the engine
buffer for the second iteration and the single-carrier path: slicing,
multiplying by H and multiplying by W (section 9).

A single-carrier frame is equalized in the frequency domain by the same
weight. The multiply-by-W pass leaves W Y in the engine buffer, the inverse
job brings it back to the time domain, and the output step then scales the
time-domain words to the symbol format with one CSI value for the whole
frame (section 5.5). In iteration 1 of a two-iteration frame a slice pass
over the time-domain words gives header removal its decisions (section 9.2).

2. Ports
========

The ports are those of the instance in dld_top and are listed below. Every
stream follows the project's valid/ready rules.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - cfg_rx
     - in
     - dld_cfg_rx_t
     - rx_enable and auto_mode are used. The manual mode comes in the
       frame tag of fseq_eq_frame
   * - cfg_eq
     - in
     - dld_cfg_eq_t
     - si_thresh and si_m_confirm
   * - tbl_req, eq_ctrl_tbl_rdata
     - in, out
     - dld_tbl_req_t, 32 bits
     - table region TBL_SI (section 8)
   * - fseq_eq_step_valid, fseq_eq_step
     - in
     - 1, dld_eq_step_e
     - one-cycle step pulse
   * - fseq_eq_frame
     - in
     - dld_ring_frame_t
     - frame_num and lost are used, sampled with the step pulse (frame_num
       alone in a pass)
   * - eq_fseq_done
     - out
     - 1
     - one-cycle pulse when the step is complete
   * - eq_xf_rd_en, eq_xf_rd_addr
     - out
     - 1, 12 bits
     - engine reads during EQ_STEP_H_READ
   * - xf_eq_rd_data
     - in
     - dld_cplx16_t
     - engine data XF_RD_LAT (3) cycles after a read
   * - xf_eq_result_exp
     - in
     - dld_exp_t
     - block exponent of the engine's last finished job
   * - xf_eq_rmw_*, eq_xf_rmw_*
     - in, out
     - dld_xf_rmw_t, dld_xf_rmw_t
     - read-modify-write streams, words with the buffer exponent in and the
       result exponent out (section 9)
   * - eq_fdi_pos_rd_en, eq_fdi_pos_rd_carrier
     - out
     - 1, 12 bits
     - inverse permutation read during a slice pass
   * - fdi_eq_pos
     - in
     - 12 bits
     - position j of that carrier, one cycle after the read
   * - chest_eq_noise_var
     - in
     - 16 bits
     - noise term N0 (section 3), sampled with the pulse of an output step or
       a pass
   * - fdi_eq_valid, fdi_eq_carrier, fdi_eq_last
     - in
     - 1, 12 bits, 1
     - natural carrier index, aligned with xf_eq_rd_data
   * - eq_fdi_valid, fdi_eq_ready
     - out, in
     - 1, 1
     - equalized symbol stream
   * - eq_fdi_sym, eq_fdi_mode, eq_fdi_disc
     - out
     - dld_sym_t, dld_data_mode_t, 1
     - symbol, frame mode, discontinuity
   * - eq_ctrl_evt, eq_ctrl_status, eq_ctrl_idle
     - out
     - dld_eq_evt_t, dld_eq_status_t, 1
     - events, status and idle (section 10)

3. Number formats
=================

The levels at the unit's boundaries follow the level rule of the interface
specification (section Signal levels). A block-floating value from the
engine stands for mantissa x 2^exp, where the mantissa is the 16-bit two's
complement word and exp is the job's block exponent. The formats used by the
unit are given below.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - H store word
     - 24 bits, [23:12] Hre and [11:0] Him, signed 12-bit mantissas
   * - H exponent eH
     - signed, the exponent of the CFR job plus the store shift of section 4
   * - body exponent eY
     - signed, xf_eq_result_exp sampled with the EQ_STEP_OUTPUT pulse
   * - chest_eq_noise_var
     - unsigned, N0 of the level rule in ring LSB^2
   * - equalized symbol
     - dld_sym_t, re and im signed 14 bits with 1.0 = 4,096, range [-2, 2)
   * - CSI
     - unsigned 4 bits, about one step per 3 dB of \|H\|^2 / N0

The body spectrum is Y = sqrt(3,780) (H X + V), so the unit computes

   X = Y H* / (sqrt(3,780) (\|H\|^2 + N0)),

and a transmitted symbol that reached the receiver without noise leaves as
its constellation point times 4,096.

4. EQ_STEP_H_READ
=================

On the step pulse the unit samples xf_eq_result_exp as the CFR exponent and
reads the engine buffer twice, one read per cycle, at physical addresses 0 to
3,779 in order. Physical address 60 k1 + k2 holds carrier k = k1 + 63 k2.

The first sweep finds the peak. It ORs f(v) over the I and Q of every word,
where f(v) = v for v >= 0 and f(v) = -v - 1 otherwise. With L the bit length
of that OR, the store shift is s = max(0, L - 11), and eH is the CFR exponent
plus s. The shift is needed because the engine's second pass leaves the CFR
of a sparse impulse response near 2^8, far below full scale, and a fixed
rounding to 12 bits would keep only a few bits of it.

The second sweep starts after five idle cycles. Each word is rounded to 12
bits and written to the H store at its carrier index:

   Hm = min((H16 + 2^(s-1)) >> s, 2047) for s > 0, and Hm = H16 for s = 0,

for the real and imaginary part alike, where >> is an arithmetic shift
(floor). eq_fseq_done pulses two cycles after the last word is written,
about 7,570 cycles after the step pulse. The H store is RAM and is not
cleared by reset, but eH is, so H_READ must run after a reset before the
next EQ_STEP_OUTPUT.

5. EQ_STEP_OUTPUT
=================

5.1 Frame constants
-------------------

On the step pulse the unit samples eY, noise_var, fseq_eq_frame (frame_num,
lost and the mode tag) and cfg_rx.auto_mode. Two cycles later it holds the noise
mantissa

   Nm = min(noise_var x 2^(-2 eH), 2^24 - 1),

where a negative power is a right shift with the fraction dropped and a
shift left of 24 or more gives 2^24 - 1 for a nonzero noise_var. The
constants are ready for any carrier presented after the pulse. dld_fdi
presents the first carrier eight cycles after it.

5.2 Per-carrier arithmetic
--------------------------

For every carrier presented on fdi_eq_valid, with Y the body word on
xf_eq_rd_data and (Hre, Him) read from the H store at fdi_eq_carrier, the
steps below are exact integer operations in this order.

#. P = \|H\|^2 = Hre^2 + Him^2 and D = P + Nm (25 bits, never saturates).
#. Cre = Yre Hre + Yim Him and Cim = Yim Hre - Yre Him (29 bits, exact).
#. p = floor(log2 D), the position of the leading one (0 when D = 0).
#. CSI = 0 when P = 0. Otherwise, with lp = floor(log2 P) and
   ln = floor(log2 Nm), CSI = 15 when Nm = 0 or lp - ln > 15, 0 when
   lp - ln < 0, else lp - ln.
#. Reciprocal. M = D x 2^(24 - p) (25 bits, leading one at bit 24),
   m = M >> 13 (12 bits), i = bits [23:18] of M, r0 = SEED[i] with
   SEED[i] = floor((floor(2^19 / (129 + 2 i)) + 1) / 2). Then
   e = ((2^23 - m r0) mod 2^24) >> 11 taken to 12 bits, and
   R = ((r0 e + 1,024) mod 2^24) >> 11 taken to 12 bits. R is 2^11 / (D / 2^p)
   to about 11 bits.
#. Transform gain. G = (R x 1,066) >> 10. The factor 1,066 / 1,024 is
   2^6 / sqrt(3,780) to 0.01%.
#. Exponent fold. s = eY - eH + 9 - p, clamped to [-31, 18]. Each of Cre and
   Cim is shifted left by s (or right by -s with floor) and saturated to
   signed 18 bits, giving Sre and Sim.
#. Output. re = sat14((Sre G + 2^13) >> 14) and im likewise, where sat14
   saturates to [-8,192, 8,191]. When D = 0 the symbol is 0.

The result equals round(4,096 Y H* / (sqrt(3,780) (\|H\|^2 + N0))) to within
the reciprocal's error (relative error below 2^-7, checked by float_reference). A carrier of
a frame with lost set leaves as re = im = 0 and CSI = 0.

5.3 Pipeline and output buffer
------------------------------

The carrier pipeline takes one carrier per cycle, never stalls and has a
latency of 16 cycles from fdi_eq_valid to the output buffer. The output
buffer holds 32 symbols. dld_fdi must keep no more than 32 carriers between
its permutation read and their transfer on eq_fdi, which the buffer relies on
because it cannot refuse a carrier. Data symbols (index 36 and up) are held in
the buffer until the SI decision of the frame is known. SI symbols leave
without waiting. eq_fseq_done pulses the cycle after the last symbol is
transferred, together with eq_ctrl_evt.frame_done.

5.4 Mode and discontinuity
--------------------------

eq_fdi_mode carries the frame mode of section 6. It is set by the SI
decision, or at the step pulse of a lost frame, before the first data symbol
leaves. It is valid with every data symbol of the frame. SI symbols carry the
mode of the frame before, except in a lost frame. eq_fdi_disc
is set on the first data symbol of a frame when it is the first frame since
reset or since rx_enable was low, or when frame_num is not the previous frame
number plus one (modulo 2^16). The time deinterleaver takes its depth M from
the tdi_m field of this mode, so with auto_mode high M follows the SI mode
map once confirmed (section 6.1), and a new M restarts it.

5.5 Single-carrier output
-------------------------

An output step whose frame is tagged with mode.carrier at 1 is a
single-carrier step. The sequencer runs it after the multiply-by-W pass and
the inverse job (transform engine specification, section 7.2), so the
engine buffer holds sqrt(3,780) times the equalized symbols in time order at
the inverse job's exponent eT. dld_fdi then reads location j for symbol j
(frequency deinterleaver specification, section 4). The step differs from a
multi-carrier one only in its frame constants and its CSI, as listed below.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Single-carrier step
   * - H of every carrier
     - Hre = 1, Him = 0 in place of the H store word
   * - Nm
     - 0
   * - Exponent fold
     - s = eT + 9 - p, that is eH taken as 0
   * - CSI of every symbol
     - the frame CSI of the last multiply-by-W pass (section 9.4)

With these values the arithmetic of section 5.2 gives D = 1, p = 0, R = 2,048
and G = 2,132, so each component leaves as

   re = sat14((sat18(w x 2^(eT + 9)) x 2,132 + 2^13) >> 14),

which is round(4,096 w 2^eT / sqrt(3,780)) to within one LSB below
saturation. SI, the frame mode, the MER and the lost-frame erasures follow
sections 5.4, 6 and 7 unchanged, so the SI symbols are the first 36 symbols
of the body in time (interface specification, section Single-carrier
frames). The carrier mode is sampled from the tag with the step pulse only. In the small
build (SMALL = 1) every output step is a multi-carrier step.

6. SI decoding
==============

SI symbol s (0 to 35) is the equalized symbol of body index s. Pattern p holds
72 bits, and bit 2s and bit 2s+1 give the signs of the I and Q of symbol s
(0 positive). The metric of pattern p is

   C_p = sum over s of (+/-) re_s + (+/-) im_s,

with the minus sign where the pattern bit is 1. Only patterns whose mode map
entry has its valid bit set take part. The best pattern is the one with the
largest C_p, the lowest p on a tie. The frame's SI is found when a valid
pattern exists, C_best >= 4 x si_thresh and 2 C_best >= A, where

   A = sum over s of abs(re_s) + abs(im_s).

The second condition is scale-free. Clean SI symbols give C_best close to A,
while noise alone gives about a third of A for the best of 64 patterns, so a
noise burst far above the signal, which passes any fixed threshold, does not
change the frame mode (and with it M).

The correlator starts when SI symbol 35 leaves the carrier pipeline, handles
one pattern every four cycles and decides about 260 cycles after the start. The
frame mode is then chosen as follows.

.. list-table::
   :header-rows: 1

   * - auto_mode
     - SI found
     - Frame mode
     - Event
   * - 1
     - yes
     - qam and rate of the best pattern's map entry, tdi_m as in section
       6.1, carrier from the frame's tag
     - si_ok
   * - 1
     - no
     - qam, rate and tdi_m of the last decided frame, or of the frame's tag
       when no frame has been decided since reset, carrier from the frame's
       tag
     - si_fail
   * - 0
     - yes or no
     - the frame's tag
     - si_ok or si_fail

A lost frame skips SI decoding and raises neither event. With auto_mode high
it takes the qam, rate and tdi_m of the last decided frame. With auto_mode
low, or while no frame has been decided since reset, it takes those of its
own tag. Its carrier comes from its tag. A lost frame leaves
status.active_mode unchanged.

6.1 Confirmation of M
---------------------

A new M restarts the time deinterleaver and discards everything it holds,
so one wrongly decided SI must not change it. The constellation and rate
follow the SI of each frame, while a new M is taken only once it has been
confirmed. With cfg_eq.si_m_confirm = C, a frame whose SI is found gives its
frame mode the tdi_m of its map entry when any of the following holds:

- no SI has been found since reset or since rx_enable was low, so the first
  M is taken at once,
- the entry's tdi_m equals that of the active mode,
- the entry's tdi_m has been found in R frames in a row, this one included,
  with R >= C. C = 0 and C = 1 both take a new M at once.

Otherwise the frame keeps the active mode's tdi_m. The run R counts decided
frames whose SI gives the same new tdi_m. It saturates at 3 and restarts
from 1 at a frame whose SI gives another new value. It is cleared by a
frame whose SI gives the active tdi_m, a frame whose SI is not found, a lost
frame, a decision with auto_mode low, reset and rx_enable low. At the reset
value C = 2 a real change of M is taken in the second frame that carries
it, and the frame before is deinterleaved with the old M and lost.

7. MER
======

Each data symbol of a frame that is not lost, in 4, 16 or 64QAM of the active
mode, is sliced on each axis to the nearest level magnitude. The level
magnitudes are 2,896 (4QAM), 1,295 and 3,885 (16QAM, decision at 2,590) and
632, 1,896, 3,160 and 4,424 (64QAM, decisions at 1,264, 2,528 and 3,792), with
a magnitude equal to a decision value taken as the outer level. The squared
errors of both axes are summed over the frame into E (40 bits).
Within 14 cycles after the frame's last symbol, mer_db_q8 is updated to

   mer_db_q8 = clamp(((9,183 - L) x 12,330) >> 12, 0, 65,535),

where L = 256 q + F[f], q = floor(log2 E), f the five bits below the leading
one of E, and F[f] = round(256 log2(1 + f/32)). E = 0 gives L = 0. The reference 9,183 is
256 log2(3,744 x 2^24), so the figure assumes a frame of 3,744 data symbols of
unit power. Frames in other constellations leave mer_db_q8 unchanged.
evt.mer_done pulses two cycles after each update, so that control can keep
the MER of the frames that end in lock only.

8. Table region
===============

The unit owns region TBL_SI. Words are decoded as shown below. Writes to
other words are ignored and reads of them return 0. Read data appears on
eq_ctrl_tbl_rdata exactly two cycles after the request and is 0 otherwise.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 4p, 4p+1, 4p+2 (p = 0..63)
     - pattern p bits [31:0], [63:32] and [71:64] (bits [7:0] of the word)
   * - 4p+3
     - none, reads 0
   * - 256 + p
     - mode map entry p: [2:0] qam, [5:4] rate, [25:16] tdi_m, [31] valid

A table access while the receiver runs is not arbitrated against the SI
correlator and gives undefined SI results for that frame. Control never does
this.

9. Read-modify-write steps
==========================

9.1 Pass protocol
-----------------

EQ_STEP_SLICE, EQ_STEP_MUL_H and EQ_STEP_MUL_W are passes over the engine
buffer. On the step pulse the unit samples xf_eq_result_exp as the buffer
exponent e, noise_var and fseq_eq_frame.frame_num, and derives Nm and the
exponent fold of section 5.1 from them as for an output step. It then takes
the words of xf_eq_rmw_* and returns one dld_xf_rmw_t per word on
eq_xf_rmw_*, in the same order, with addr counting from 0, last on address
3,779 and exp holding the pass's result exponent on every word.
eq_fseq_done pulses the cycle after the word with last set is taken.

Every pass reads the word at physical address a as carrier
k = floor(a / 60) + 63 (a mod 60), with H[k] from the H store and eH from
the last H_READ. The single-carrier slice pass is the exception and reads
address a as body symbol a (section 9.2). The words share the carrier pipeline of section 5.3, which
cannot stall. A word is therefore taken only while fewer than 16 words are
in the pipeline or in the 16-word return buffer, so the buffer never
overflows and either stream may stall at any time. Without stalls the unit
takes about 16 words in every 19 cycles, more than the engine's one word per
two cycles.

The passes and their result exponents are listed below. The result exponent
of a multiply by H saturates to the range of dld_exp_t (section 9.3).

.. list-table::
   :header-rows: 1

   * - Step
     - Returned word
     - Result exponent
   * - EQ_STEP_SLICE, multi-carrier
     - equalized and sliced carrier (section 9.2)
     - -12
   * - EQ_STEP_SLICE, single carrier
     - sliced time-domain symbol (section 9.2)
     - -8
   * - EQ_STEP_MUL_H
     - word times Hm (section 9.3)
     - e + eH + 12, saturated to [-32, 31]
   * - EQ_STEP_MUL_W
     - equalized carrier, 16 bits (section 9.4)
     - -12

9.2 EQ_STEP_SLICE
-----------------

Each word is equalized as in section 5.2 and sliced to the nearest point of
its constellation. In 4, 16 and 64QAM each axis is sliced to the nearest
level magnitude of section 7 with the sign of the equalized value. 4QAM-NR
symbols are 4QAM points and are sliced as 4QAM. An undefined constellation
code returns 0. The result is the decided carrier at 4,096 per unit, so an
inverse job then returns sqrt(3,780) times the decided body.

32QAM is the cross of the demapper specification (section 3), with the axis
unit taken as 916. Each axis magnitude gives the level 916 below 1,832,
2,748 below 3,664 and 4,580 otherwise. Where both axes give 4,580, which is
a removed corner, the axis with the smaller magnitude takes 2,748 instead
(Q when the magnitudes are equal), which is the nearest point of the cross.
The signs are those of the equalized value. The small build has no 32QAM
slicer.

The constellation of a carrier depends on its position j in the frame, which
the unit reads from the inverse permutation held by dld_fdi (frequency
deinterleaver specification, section 3). A carrier with j below 36 is an SI
carrier and is sliced in 4QAM. A data carrier is sliced in the constellation
of the frame it was mapped in (design review DR-09), because the time
interleaver spreads the symbols of one frame over up to
ceil(51 M / 72) later frames. For data symbol d = j - 36 the branch is
b = d mod 52 and the visit q = floor(d / 52), and the symbol was mapped in
frame g = f - ceil((b M - q) / 72), where f is the sampled frame number,
M is tdi_m of the active mode and a negative ceiling counts as 0. The
subtraction is modulo 2^16.

The constellation of frame g comes from a history of the last four
constellation changes. Every SI decision of an output step (section 6) whose
frame mode has another constellation than the newest entry, or that finds
the history empty, pushes (frame_num, qam) as the newest entry, and the
oldest of four entries is dropped. The entry that applies is the newest one
whose frame number is at or before g in 16-bit serial order, that is
(g - entry) mod 2^16 below 2^15. Where none is, the oldest entry applies.
The frame in the buffer has no SI decision yet, so its own symbols (g = f,
such as every symbol on branch 0) take the newest entry. The history is cleared by reset and
while rx_enable is low outside a pass.

With auto_mode low, or with an empty history, every data carrier is sliced in
the mode.qam tagged on the frame in the buffer. The bound of four changes is a limit of this build: a
carrier mapped before the oldest kept change is sliced in the constellation
of that change.

A slice pass whose pulse finds cfg_rx.mode.carrier at 1 is a single-carrier
slice. The sequencer runs it on the inverse of the body multiplied by W
(transform engine specification, section 7.2), so address a holds
sqrt(3,780) times body symbol a at the buffer exponent e. Each word passes
the arithmetic of section 5.2 with the constants of section 5.5 (H = 1,
Nm = 0, eH = 0, exponent fold e + 9), which gives the 14-bit symbol of the
output step. No H store word or inverse permutation is read. Symbol a is an
SI symbol for a below 36 and is sliced in 4QAM. Data symbol d = a - 36 takes
its constellation from the history exactly as a data carrier does. Each
axis is sliced as above, and the level L found is returned as the
time-domain level round(L x 4,096 / 1,066) with the sign of the symbol, at
result exponent -8. The time-domain levels are listed below.

.. list-table::
   :header-rows: 1

   * - Constellation
     - Level magnitudes
     - Time-domain level magnitudes
   * - 4QAM
     - 2,896
     - 11,128
   * - 16QAM
     - 1,295, 3,885
     - 4,976, 14,928
   * - 64QAM
     - 632, 1,896, 3,160, 4,424
     - 2,428, 7,285, 12,142, 16,999
   * - 32QAM
     - 916, 2,748, 4,580
     - 3,520, 10,559, 17,598

4QAM-NR takes the 4QAM levels. The gain G = 2,132 of section 5.5 is
1,066 x 2^-13, so a returned word at exponent -8 has the scale of the word it
replaces to within the rounding of the level. The small build has no
single-carrier slice.

9.3 EQ_STEP_MUL_H
-----------------

Each word w is multiplied by Hm of its carrier, exactly, then rounded and
saturated to 16 bits per component. With the exact exponent x = e + eH + 12,
the result exponent r = min(max(x, -32), 31) and the shift t = 12 + r - x,

   re = sat16(round(wre Hre - wim Him, t)),
   im = sat16(round(wre Him + wim Hre, t)),

where round(v, t) = (v + 2^(t-1)) >> t for t > 0 and v x 2^(-t) otherwise.
Inside the range t = 12. The value of a returned word is the product of the
values of w and H, to within the rounding, except where the result exponent
saturates at 31 and the words saturate at 16 bits. The exponent never wraps.

9.4 EQ_STEP_MUL_W
-----------------

Each word is equalized as in section 5.2, with the output saturated to 16
bits in place of 14, because the spectrum of a single-carrier body is close
to Gaussian and often exceeds 2 in magnitude. The buffer then holds Y W at
the level rule's scale, and an inverse job returns sqrt(3,780) times the
equalized single-carrier symbols.

The pass also measures the frame CSI of the single-carrier output. For each
carrier, with D, p and R of section 5.2 and Nm of the pass, the noise share
N0 / (\|H\|^2 + N0) is formed in units of 2^-18 as

   a = (n x R) >> (p + 4 - q),

where q = floor(log2 Nm) and n is Nm taken to 12 bits with its leading one at
bit 11 (a left shift, or a right shift with the fraction dropped). a is 0
when Nm is 0. p is never below q, because Nm is part of D. The shares of all
3,780 words are summed into A (32 bits), and within two cycles of the pass's
done pulse the frame CSI becomes

   CSI = clamp(floor(log2 S) - floor(log2 A), 0, 15), S = 3,780 x 2^18 - A,

with CSI = 15 for A = 0 and CSI = 0 for S <= 0. S / A is the unbiased SNR of
frequency-domain MMSE, so the CSI has the same scale of about one step per
3 dB as that of a multi-carrier symbol. The frame CSI is reset to 0 and kept
until the next multiply-by-W pass ends. The small build has no frame CSI.

9.5 Limits
----------

The points below are known and not addressed in this build.

* A multiply by H whose exact exponent exceeds 31 returns words that
  saturate at 16 bits (section 9.3). The engine does not saturate exponents
  (transform engine specification, section 3.1).
* The inverse permutation is right only for a table that is a permutation.
* The history holds four constellation changes (section 9.2). A change of M
  is not recorded, and the delay of every carrier is worked out with the M
  of the active mode. At a new M the transmitter and the time deinterleaver
  both restart, so the carriers whose mapped frame this misplaces are fill
  symbols of no codeword, and only the decisions of iteration 1 for the
  first frames after the change are affected.
* The symbols mapped in the frame in the buffer itself take the previous
  frame's constellation, so in the first frame after a change they are
  sliced in the old one. At M = 240 these are the 72 symbols of branch 0.

10. Events, status, reset and enable
====================================

The events are one-cycle pulses and the status fields are levels, as listed
below.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - evt.si_ok, evt.si_fail
     - SI decision of a frame (section 6)
   * - evt.frame_done
     - last symbol of an EQ_STEP_OUTPUT transferred
   * - evt.mer_done
     - mer_db_q8 updated (section 7)
   * - status.si_lock
     - the last SI decision found a pattern
   * - status.active_mode
     - mode of the last decided frame
   * - status.mer_db_q8
     - MER of the last measured frame, unsigned 8.8 dB

All control state is reset by rst_n. The H store, the SI tables and the
output buffer's storage are not cleared, but the buffer's pointers are.
While rst_n is low no step is accepted and no symbol is offered. The unit
does not stop a step when rx_enable goes low. It relies on the sequencer to
issue no new step, finishes the step in progress and reports eq_ctrl_idle
when no step, SI decision, MER conversion or buffered symbol is left. An
output step in progress delivers the rest of its frame, which the
deinterleaver drops while rx_enable is low.

11. Verification
================

The unit is tested together with dld_fdi by make test-eq against a bit-exact
Python model written from this specification. The tests are listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - table_readback
     - SI patterns, mode map and permutation read back, holes read 0, and
       writes in the first cycle after a reset
   * - frames_auto_mode
     - symbols, CSI, frame tags, SI mode and MER register bit-exact with
       tdi backpressure, and a second frame at a body exponent larger by two
       (DR-05)
   * - float_reference
     - equalized symbols within a relative error of 2^-7 of a floating-point
       MMSE
   * - small_cfr_words
     - CFR words near 2^9 are stored unshifted, bit-exact symbols, and MER
       within 0.5 dB of that of a full-scale CFR
   * - si_fail_and_manual
     - si_fail keeps the previous mode, manual mode ignores SI
   * - lost_frame
     - erasures with CSI 0 and the previous mode
   * - reset_mid_frame
     - reset during an output step, H_READ in the first cycle after it
   * - long_tdi_stall
     - no engine read during a 20,000-cycle tdi stall, every symbol delivered
   * - si_invalid_entry_and_gap
     - a pattern with an invalid map entry is never chosen, a frame number
       gap sets disc
   * - edge_carriers
     - zero divisor, CSI limits and output saturation with zero noise
   * - si_tie_lowest_index
     - two valid patterns with equal bits, the lower index wins
   * - enable_cleared_mid_frame
     - rx_enable cleared during an output step, the step completes, idle is
       reported and the next frame carries disc
   * - slice_pass_modes
     - slice pass bit-exact with the model in 4, 16, 32, 64QAM and 4QAM-NR
       of the manual mode, SI carriers in 4QAM, both streams stalling and
       not
   * - slice_pass_auto_mode
     - in automatic mode the slice takes the decided constellation, not the
       register's
   * - slice_pass_mode_change
     - DR-09: after one, two and three constellation changes and a change of
       M, each data carrier is sliced in the constellation of the frame it
       was mapped in, with a full history of four entries
   * - mul_h_pass
     - multiply by H bit-exact at three input exponents and at the
       saturation corner, result exponent e + eH + 12
   * - mul_w_pass
     - multiply by W bit-exact, with components beyond the 14-bit range
   * - reset_mid_pass
     - reset during a slice pass with both engine streams idle in reset,
       H_READ in the first cycle after it, then bit-exact passes with the
       history cleared

The single-carrier tests run on the same testbench as make test-eq_sc. The
inverse job between the multiply-by-W pass and the output step is taken from
the engine model. The tests are listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - sc_frames_auto_mode
     - 16QAM and 64QAM frames at 25 dB on a three-path channel: multiply by W
       bit-exact, engine reads in time order, symbols and frame CSI
       bit-exact, SI from the first 36 symbols, frame mode with carrier 1,
       MER register, CSI within 1.5 steps of log2 of the post-MMSE SNR and
       MER within 1 dB of it, with tdi backpressure
   * - sc_csi_from_last_pass
     - a pass at 12 dB and then one without noise give CSI 15 on the
       output, a pass at 12 dB gives the model's CSI within 1.5 steps of the
       post-MMSE SNR, and a lost single-carrier frame leaves erasures with
       CSI 0 and no SI event
   * - mc_frame_after_sc
     - a multi-carrier frame after a single-carrier one reads through the
       permutation and is bit-exact with the multi-carrier model
   * - sc_slice_pass
     - single-carrier slice bit-exact in 4, 16, 32, 64QAM and 4QAM-NR of
       the manual mode with both streams stalling, exponent -8, no position
       read, SI symbols decided right, no 4QAM, 4QAM-NR or 16QAM and under
       1% 32QAM and 64QAM symbol errors at 25 dB, and decisions within 5% of
       the scale of the words
   * - sc_slice_mode_change
     - DR-09 in single-carrier mode: after one, two and three constellation
       changes each data symbol of the slice takes the constellation of the
       frame it was mapped in

The tests of the 32QAM and 4QAM-NR slice, the exponent limit of the
multiply by H, the confirmation of M and the mode of lost frames run on the same testbench as make
test-eq_rules and are listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - slice_pass_cross_and_nr
     - 32QAM and 4QAM-NR data at 25 dB sliced bit-exact and to the points
       sent (under 1% errors in 32QAM, none in 4QAM-NR), and the corners of
       the cross
   * - mul_h_exponent_limits
     - exact exponents above 31 and below -32 saturate the result exponent,
       bit-exact, with the words scaled to keep their value
   * - si_m_confirm
     - one frame's SI with another M keeps M while the constellation and
       rate follow it, a failed SI, a lost frame or the old M breaks the
       run, two frames in a row take the new M, the first M is taken at
       once, and with the field at 0 each new M is taken at once
   * - lost_frame_modes
     - lost frames before the first decision since reset leave in the mode
       of their tag, a lost frame after a decision in the decided mode, and
       one with auto_mode low in its tag

Assertions in the bound checker cover the output buffer and the return
buffer (no overflow), the stream rules toward fdi and the engine, the step
rules, the separation of passes and output steps and the table return. The
output buffer holds the symbols alone and takes their SI, first-data and
last flags from their place in the step, so the checker also asserts that
no symbol of an output step follows its last.
A failed assertion fails the test.
