=========================
Soft demapper (dld_demap)
=========================

1. Design
=========

dld_demap turns each equalized symbol from the time deinterleaver into 2, 4, 5
or 6 log-likelihood ratios (LLRs), weighted by the symbol's channel-state value
(CSI), and packs them eight to a beat in codeword order toward the LDPC
decoder. A codeword holds 7,488 LLRs (936 beats). The unit tracks codeword
alignment and restarts it where the constellation or the rate changes, where
a frame starts inside a codeword or where tdi marks a discontinuity. A
partial codeword left at such a point is dropped and counted, and the next
codeword carries disc.

4, 16 and 64QAM are built in both builds. 32QAM, 4QAM-NR soft decoding over
the loaded codebook (TBL_NR) and the codeword phase search are built in the
large build only.

2. Ports
========

The ports are those of the instance in dld_top. The table below lists them.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - tdi_demap_valid, demap_tdi_ready, tdi_demap_data
     - in, out, in
     - 1, 1, dld_tdi_demap_t
     - symbols with CSI, frame_start, mode and disc
   * - demap_ldpc_valid, ldpc_demap_ready, demap_ldpc_data
     - out, in, out
     - 1, 1, dld_demap_ldpc_t
     - LLR beats, llr[0] first
   * - ldpc_demap_cw_done, ldpc_demap_cw_fail
     - in
     - 1, 1
     - decoder results for the phase search (section 9)
   * - tbl_req, demap_ctrl_tbl_rdata
     - in, out
     - dld_tbl_req_t, 32 bits
     - table region TBL_NR (section 8)
   * - cfg_rx, cfg_demap
     - in
     - dld_cfg_rx_t, dld_cfg_demap_t
     - cfg_rx.rx_enable (section 7), cfg_demap.phase_fail_count (section 9)
   * - demap_ctrl_evt, demap_ctrl_idle
     - out
     - dld_demap_evt_t, 1
     - cw_dropped and phase_switch pulses, idle level

3. Constellations and bit labelling
===================================

Every constellation has unit average power. A symbol's bits are b0 b1 ... in
codeword order. The square constellations are Gray labelled on each axis, and
the first half of the bits is carried on I and the second half on Q with the
same axis labelling. In the
symbol format (1.0 = 4,096) the axis levels and their labels are given below,
the first label bit being the sign (0 positive).

.. list-table::
   :header-rows: 1

   * - Constellation
     - Axis unit a
     - Levels and labels, from the most positive
   * - 4QAM (2 bits)
     - 1/sqrt(2)
     - +a 0, -a 1
   * - 16QAM (4 bits)
     - 1/sqrt(10)
     - +3a 00, +a 01, -a 11, -3a 10
   * - 64QAM (6 bits)
     - 1/sqrt(42)
     - +7a 000, +5a 001, +3a 011, +a 010, -a 110, -3a 111, -5a 101, -7a 100

32QAM is the 6 x 6 cross (odd levels -5 to 5 on each axis, corners
removed) with axis unit a = 1/sqrt(20), 915.9 in the symbol format. Bit b0 is
the sign of I and b1 the sign of Q (0 positive). Bits b2 b3 b4 label the
magnitudes (abs(I), abs(Q)) in axis units, the same in every quadrant, as
given in the table below. Neighbours across an axis differ in one sign bit.

.. list-table::
   :header-rows: 1

   * - b2 b3 b4
     - 000
     - 001
     - 010
     - 011
     - 100
     - 101
     - 110
     - 111
   * - (abs(I), abs(Q))
     - (1, 1)
     - (3, 1)
     - (5, 1)
     - (5, 3)
     - (1, 3)
     - (3, 3)
     - (1, 5)
     - (3, 5)

In 4QAM-NR each group of eight information bits i0 to i7 selects codeword
c = i0 + 2 i1 + ... + 128 i7 of the loaded codebook. Bit 2s of the codeword is
sent on the I of symbol s of the group and bit 2s+1 on its Q (s = 0 to 7),
with the 4QAM labelling above.

4. LLRs
=======

An LLR is positive when bit 0 is the more likely value. For each axis value x
(re or im of dld_sym_t, signed 14 bits) the unit forms the metrics below.
They are the max-log LLRs in their piecewise-linear form around the nearest
decision boundary, up to the scale set in the next step.

.. list-table::
   :header-rows: 1

   * - Constellation
     - Metrics per axis, in bit order
   * - 4QAM
     - x
   * - 16QAM
     - x, \|x\| - 2,590
   * - 64QAM
     - x, u = \|x\| - 2,528, \|u\| - 1,264

The 32QAM metrics are max-log differences over the eight magnitude points
(i, q) of section 3, each scored with u = abs(re) and v = abs(im) as

   A(i, q) = u i + v q - 458 (i^2 + q^2)
   B(i, q) = -u i + v q - 458 (i^2 + q^2)
   C(i, q) = u i - v q - 458 (i^2 + q^2)

which is the correlation with the point less half its energy, in units of the
symbol format and the axis unit. For b0 the metric is max A - max B, negated
when re is negative, and for b1 it is max A - max C, negated when im is
negative. For each of b2, b3 and b4 it is the largest A over the points whose
label bit is 0 less the largest A over those whose bit is 1. Each 32QAM
metric is clamped to plus or minus 32,767 before the weighting, which never
changes an LLR.

Each metric m (signed 16 bits) is weighted by the CSI c (0 to 15) and scaled:

   LLR = clamp((m c + 2^(S-1)) >> S, -31, 31),

with >> an arithmetic shift and S = 10 for 4QAM, 9 for 16QAM, 10 for 32QAM
and 8 for 64QAM.
The value -32 is never produced. The LLRs of a symbol are ordered I metrics
then Q metrics, as b0 b1 ... A symbol with CSI 0 gives LLRs of 0.

4.1 4QAM-NR
-----------

The eight symbols of a group give 16 soft values v(2s) = re_s c_s and
v(2s+1) = im_s c_s, where c_s is the symbol's CSI. For every codeword c the
metric is M_c = sum over i of (+/-) v(i), with the minus sign where bit i of
codeword c is 1. For each information bit b, with B0 the largest M_c over the
codewords whose index has bit b clear and B1 the largest over those with it
set,

   LLR_b = clamp((B0 - B1 + 2^12) >> 13, -31, 31).

A group gives exactly one beat, LLR_0 first.

5. Codeword framing
===================

Alignment is decided per symbol as it is accepted, with the symbol's qam and
rate from its mode. A codeword is in progress when it has received some but
not all of its 7,488 LLRs, counting one LLR per information bit, so an NR
symbol counts one. Realignment happens at a symbol when a codeword is in
progress and any of the following holds:

- the symbol has disc set,
- the symbol has frame_start set, except at the midpoint of an NR or 32QAM
  codeword (3,744 LLRs received), where a frame normally starts,
- its qam or rate differs from the codeword's,
- its qam is not built (32QAM or 4QAM-NR in the small build, or an undefined
  code).

At a realignment demap_ctrl_evt.cw_dropped pulses once, the LLRs of the open
codeword still inside the unit, including an unfinished NR group, are
discarded and, when the symbol's
constellation is built, the symbol starts a new codeword. A symbol of a
constellation that is not built is consumed and produces no LLR.

A 32QAM codeword of 7,488 LLRs ends inside a symbol when the codeword has
received 7,484 to 7,487 LLRs before it. The symbol's first LLRs complete the
codeword and the rest start the next one, with the same rate and without
disc. Five codewords fill exactly two frames, so a 32QAM stream whose first
codeword starts at a frame start realigns with the frames every second frame.

The first beat of every codeword has cw_start set. Every beat carries the
codeword's rate. disc is set on the first beat of the first codeword after
reset, of a codeword that starts at a realignment or at a symbol with disc
set, and of the first codeword after a disc symbol of a constellation that is
not built. Beats of a dropped codeword that were complete before the
realignment may still be delivered. The decoder discards a codeword whose
next cw_start arrives before its 936th beat.

6. Timing and throughput
========================

The LLR pipeline has six stages in the small build and ten in the large
build, where the 32QAM metrics take seven stages and the square metrics are
delayed to match, and it stalls as a whole. A gearbox of 16 LLR
slots packs the LLRs into beats (14 in the small build, whose symbols carry
at most six LLRs). A symbol is taken from tdi when the
pipeline's last stage is empty or the gearbox holds at most 8 LLRs, so
demap_tdi_ready does not depend on ldpc_demap_ready in the same cycle.
Symbols from tdi first enter a two-entry queue, whose free space alone sets
demap_tdi_ready, and are taken from its head under the rule above. A
beat leaves the gearbox into a two-beat output register whenever that
register is not full, so ldpc_demap_ready only moves the held beats and never
reaches the gearbox in the same cycle. One beat can leave per cycle. The
throughput was not measured.

An NR group is decoded once its eighth symbol has arrived, one codebook word
per cycle, and its beat is ready about 262 cycles later. The next group is
collected meanwhile. To keep the LLRs in symbol order, an NR symbol is taken
only when the LLR pipeline is empty, and a symbol of another constellation
only when no NR group is being decoded or waiting to leave.

7. Reset and enable
===================

All control state is reset, and demap_tdi_ready is low while rst_n is low
and in the first cycle after it. While cfg_rx.rx_enable is low,
demap_tdi_ready is high and every symbol offered is dropped. In every cycle
with the enable low the input queue, the LLR pipeline and the gearbox are
emptied, and the NR decoder drops its partial group and any group that it
is decoding or holding for output. The codeword count is cleared with a
discontinuity pending, and the phase search clears its failure run, its
pending switch and its count of results due, because the decoder drops its
codewords without a result. No beat is emitted while the enable is low, but
a beat already offered stays on offer until the decoder takes it.

demap_ctrl_idle is high when no symbol is in the input queue, the LLR
pipeline or the NR decoder, the gearbox is empty and no beat is offered. It
rises in the second cycle with the enable low once the offered beats have
been taken. A stop of a single cycle leaves nothing of the earlier symbols,
so the first symbol after it starts a new codeword with disc.

8. NR codebook
==============

In the large build the unit owns region TBL_NR. Entry c (0 to 255) is word c,
and bits [15:0] hold NR codeword c. Writes to words 256 and up are ignored and
their reads return 0. Read data appears on demap_ctrl_tbl_rdata two cycles
after the request, with bits [31:16] zero, and is 0 otherwise. In the small
build (SMALL set) the codebook and the NR decoder are removed and
demap_ctrl_tbl_rdata is held at 0. The region does not exist there, so
control refuses every access to it with PSLVERR and the unit never sees one.

9. Codeword phase search
========================

NR and 32QAM codewords span frames, and which frame of a pair starts a
codeword is found by a search. A new codeword starts at the first symbol
after a realignment or at the end of the previous codeword. The unit counts codewords that
the decoder reports failed in a row (ldpc_demap_cw_done with
ldpc_demap_cw_fail) and clears the count on a codeword that did not fail.
When the count reaches cfg_demap.phase_fail_count (0 disables the search), a
switch is pending and the count restarts. At the next NR or 32QAM symbol with
frame_start set at the midpoint of a codeword the unit realigns there, so
the half codeword is dropped, cw_dropped and phase_switch pulse together and
the new codeword starts with that frame and carries disc. A pending switch is
cancelled by a symbol of a constellation whose codewords do not span frames.

Results of codewords that began before a switch tell nothing of the new
phase, so they are not counted. The decoder reports every codeword whose last
symbol the unit has taken, in order, and a dropped part of a codeword is never
reported. The unit therefore keeps the number of results still due: one more
when the last symbol of a codeword is taken and one less per result. The
rules below apply.

* A result that arrives while a switch is pending clears the count and is
  otherwise ignored.
* At the symbol that realigns for a switch the count restarts from zero, and
  the results still due at the end of that cycle are ignored as they arrive.
* A result and a switch in the same cycle count as a result before the
  switch.

The count of results due is 3 bits wide. At most three results can be due:
one for the codeword being decoded, one for a codeword complete in the
decoder's second channel buffer and one for a codeword held in this unit
behind the decoder's ready. The small build has no
search. Its counters and pending flag are not built there, and cfg_demap and
the decoder results are unused.

10. Verification
================

make test-demap runs the tests below against a Python model written from this
specification.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - llr_codewords
     - LLRs of six codewords in 16, 64 and 4QAM with random CSI, random
       input gaps and LDPC backpressure, bit-exact, with cw_start, rate and
       disc
   * - mode_change_mid_codeword
     - constellation and rate changes, a tdi disc and symbols of an undefined
       constellation code inside codewords. Drops counted, complete codewords
       bit-exact, disc flags
   * - reset_under_traffic
     - reset in mid-codeword, ready low in reset, symbols from the first
       cycle after reset
   * - frame_start_realign
     - a frame start inside a codeword of unchanged mode drops it and flags
       the next codeword
   * - nr_table
     - NR codebook readback, and zero in the small build
   * - nr_codewords
     - an NR codeword across two frames bit-exact and without hard decision
       errors at a clean SNR, a partial NR codeword cut by a change to 16QAM,
       and in the small build NR symbols consumed without output
   * - nr_phase_switch
     - two failed codewords with phase_fail_count 2 move the next codeword to
       the following frame, with the drop, phase_switch and disc, and no
       switch in the small build
   * - qam32_codewords
     - seven 32QAM codewords over three frames bit-exact, straddling symbols
       and frames without a drop, and no output in the small build
   * - qam32_phase_switch
     - two failed codewords move the next 32QAM codeword to the next frame
       that starts at a codeword midpoint, with one drop, phase_switch and
       disc
   * - phase_search_skips_older_codewords
     - failed results while a switch is pending and results of codewords
       begun before the switch are not counted, so with phase_fail_count 2 the
       second 32QAM switch falls three frames after the first, as the model
       places it
   * - stop_empties_gearbox
     - enable cleared with four LLRs in the gearbox: symbols offered while
       stopped are taken and dropped, no beat leaves, the unit goes idle, and
       after the restart a new stream of four codewords is bit-exact with
       disc on its first codeword
   * - stop_clears_nr_group
     - enable cleared with an NR group in decoding and a partial group
       collected: idle within 20 cycles. A stop of one cycle with 16QAM
       symbols in the queue and the LLR pipeline drops them. Afterwards an
       NR codeword and two 16QAM codewords are bit-exact, with disc on the
       first

make test-demap_small runs the same tests with SMALL set.

The bound checker asserts the hold rule toward ldpc, ready low in reset, the
stop rule of section 7 (ready high and an empty gearbox), the gearbox bound, that no LLR is -32 on lane 0, and no beat while idle. In the
large build it also asserts the unit's share of the bound of section 9: the
results due never exceed by more than one the codewords whose last beat has
left and whose result has not yet come. The decoder's two channel buffers
bound the latter to two. The unit testbench reports results of its own
choosing, so the decoder's half of the bound is not checked by it.
