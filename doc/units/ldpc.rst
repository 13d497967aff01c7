====================================
QC-LDPC decoder (dld_ldpc)
====================================

1. Design
=========

dld_ldpc decodes the QC-LDPC codewords of the receiver with a layered offset
min-sum algorithm. The code has a circulant size of 127 and 59 block columns,
that is 7,493 positions, of which 7,488 are transmitted. The parity check
matrix is described by a loaded shift table, one list per rate, and has 35, 23
or 11 layers of 127 check rows for rates 0.4, 0.6 and 0.8.

The decoder keeps one word of 127 APP values (8 bits each) per block column.
A layer is processed in two phases. The read phase reads the APP word of each
circulant of the layer in table order, rotates it by the circulant shift and
passes it through P check-node lanes in chunks of P consecutive check rows.
It forms the variable-to-check messages Q, keeps them in the Q buffer, which
holds one layer, and updates the minimum, second minimum, minimum index, sign product and parity of
every row. The write phase then forms the new check messages, adds them to Q,
rotates each word back and writes it whole. The read phase of the next layer
runs while the write phase of the current one writes, and a read of a block
column whose write is still due stalls until that write is made.

Check messages are stored compressed: min1, min2 and index per row and layer,
and one sign per edge. The channel buffer holds two codewords, so the
demapper fills one while the other is copied into the APP store and decoded.
Decoded information bits leave on a 32-bit stream.

The parameter of the unit is listed in the table below.

=========  =======  ==========================================================
Parameter  Default  Meaning
=========  =======  ==========================================================
LANES      32       Check-node lanes P, from 8 to 32, such that the number of
                    chunks ceil(127 / P) is even. A circulant takes that many
                    cycles in each phase.
=========  =======  ==========================================================

Both builds set LANES to 32 through DLD_LDPC_LANES in their file lists, and
the unit testbench runs at that value (section 7.1).

2. Ports
========

The ports are listed in the table below. Payload types are those of the
shared package.

===================  ===  ==================  ================================================
Port                 Dir  Type                Meaning
===================  ===  ==================  ================================================
clk                  in   logic               Core clock.
rst_n                in   logic               Core reset, active low, already synchronized.
cfg_rx               in   dld_cfg_rx_t        Only rx_enable is used (section 9).
cfg_ldpc             in   dld_cfg_ldpc_t      Iteration limit, offset, real-time abort and
                                              budget, sampled when a codeword is taken
                                              (section 6).
tbl_req              in   dld_tbl_req_t       Table bus, regions TBL_LDPC0 and TBL_LDPC1.
ldpc_ctrl_tbl_rdata  out  logic [31:0]        Table read data, zero when not returning.
demap_ldpc_valid     in   logic               Input beat valid.
ldpc_demap_ready     out  logic               Input beat accepted.
demap_ldpc_data      in   dld_demap_ldpc_t    Eight LLRs, cw_start, rate and disc.
ldpc_demap_cw_done   out  logic               One-cycle pulse per decoded codeword.
ldpc_demap_cw_fail   out  logic               With cw_done when the word did not converge.
ldpc_outer_valid     out  logic               Output beat valid.
outer_ldpc_ready     in   logic               Output beat accepted.
ldpc_outer_data      out  dld_ldpc_outer_t    Information bits and codeword status.
ldpc_ctrl_evt        out  dld_ldpc_evt_t      Event pulses (section 6.4).
ldpc_ctrl_status     out  dld_ldpc_status_t   Rates whose table broke a limit (section 4.1).
ldpc_ctrl_idle       out  logic               Idle (section 9).
===================  ===  ==================  ================================================

Of cfg_rx only rx_enable is used. While it is low the unit drops its work
and every beat offered (section 9).

3. Codeword format
==================

3.1 Positions
-------------

Position n of the code (0 to 7,492) is entry n mod 127 of block column
floor(n / 127). The information bits are the first K positions, where K is
given in the table below together with the other sizes of each rate.

=====  ======  ===================  ========  ===================  ===================
Rate   Layers  Information columns  K (bits)  Punctured positions  Output beats (last)
=====  ======  ===================  ========  ===================  ===================
0.4    35      0 to 23              3,048     3,048 to 3,052       96 (8 bits)
0.6    23      0 to 35              4,572     4,572 to 4,576       143 (28 bits)
0.8    11      0 to 47              6,096     6,096 to 6,100       191 (16 bits)
=====  ======  ===================  ========  ===================  ===================

The five punctured positions are the first five parity positions, entries 0
to 4 of block column K / 127. They are not transmitted and start with an LLR
of 0.

3.2 Input
---------

A codeword arrives as 936 beats of eight 6-bit signed LLRs. LLR i of the
codeword is llr[i mod 8] of beat floor(i / 8). LLR i goes to position i for
i < K and to position i + 5 otherwise. A positive LLR favours bit 0. The rate
and disc fields are taken from the beat with cw_start. The reserved rate code
3 is decoded and reported as rate 0.8.

The following input cases are defined:

- A beat with cw_start always starts a new codeword. A partial codeword
  already in the buffer is dropped without an event.
- A beat without cw_start while no codeword is open is accepted and dropped.
- The beat that completes the 7,493 positions completes the codeword. It is
  then held until the decoder takes it.

Each accepted beat is registered and placed into the buffer in the next
cycle. ldpc_demap_ready is low during reset, while the buffer half being
filled still holds a complete codeword that the decoder has not taken, and in
the cycle in which the last beat of a codeword is placed.

3.3 Output
----------

The information bits are sent in position order, 32 per beat, bits[0] first.
Every beat but the last carries 32 valid bits, and the last carries the rest
(nbits as in the table of section 3.1), with the unused bits zero. Beats pass
through a two-beat queue, so outer_ldpc_ready reaches only the queue. A bit is 1
when the final APP value of its position is negative. The fields of each beat
are listed in the table below.

=========  ==================================================================
Field      Value
=========  ==================================================================
bits       Information bits, bits[0] first.
nbits      32, or the remainder on the last beat.
cw_start   1 on the first beat of a codeword.
cw_last    1 on the last beat of a codeword.
rate       Rate of the codeword, on every beat.
converged  On the last beat, 1 when the codeword converged. 0 elsewhere.
iters      On the last beat, the number of iterations run (1 to 63, or 0 for
           a refused codeword, section 4.1). 0 elsewhere.
disc       On the first beat, disc of the input codeword. 0 elsewhere.
=========  ==================================================================

4. Shift table
==============

The table holds a list of circulants for each rate, in layer order. Entry i
of rate r (0 = 0.4, 1 = 0.6, 2 = 0.8) is linear word r x 512 + i. Region
TBL_LDPC0 holds linear words 0 to 1,023 at word address 0 to 1,023, and
region TBL_LDPC1 holds linear words 1,024 to 2,047. The entry format is given
in the table below.

=======  ===========  ========================================================
Bits     Field        Meaning
=======  ===========  ========================================================
[6:0]    shift        Circulant shift s. A value of 127 acts as 0.
[13:8]   col          Block column, 0 to 58.
[16]     last_layer   Last circulant of its layer.
[17]     last_rate    Last circulant of the rate. It also ends its layer.
=======  ===========  ========================================================

Check row j of a circulant with shift s connects to entry (j + s) mod 127 of
its block column. Other bits of a written word are dropped, and a read
returns them as 0. Read data appears on ldpc_ctrl_tbl_rdata exactly 2 cycles
after the read request and is zero in every other cycle. Linear words 1,536
to 2,047 have no storage: writes to them are dropped and reads return 0.

Entry 511 of a rate ends the rate even when last_rate is clear, so a table
without the flag still ends every iteration. A table must keep to the limits
below.

- At most 40 circulants per layer and 440 per rate.
- At most 35 layers.
- Block columns 0 to 58, each at most once per layer.

A table access from the bus takes the table RAM in its cycle, and a decoder
fetch in the same cycle waits one cycle. Control writes tables only while the
receiver is stopped.

4.1 Limit check
---------------

A write to any entry of a rate marks that rate for a check. The unit then
reads the rate's list back from entry 0 up to the entry that ends the rate,
one entry every two cycles, in cycles in which neither the bus nor a decoder
fetch uses the table RAM. Marked rates are checked in rate order. A write to a
rate during its own check starts that check again, so one result follows the
last write of a rate. A write reaches the check in the cycle after it. A rate breaks the limits when it has a layer of more than 40
circulants, more than 440 circulants, more than 35 layers, a block column
above 58 or a block column that appears twice in one layer. The columns met
in the layer under check are held as one flag per column and cleared at each
layer end, so a column may appear once in every layer.

At the end of each check ldpc_ctrl_status.tbl_bad[r] is set when rate r broke
a limit and cleared when it did not, and a rate that broke a limit pulses
ldpc_ctrl_evt.tbl_error. After reset no rate is flagged and none is marked,
so a table that is never written is not checked.

A codeword is not taken while any rate is marked or being checked. A codeword
whose rate is flagged is refused: it is loaded and released from the channel
buffer as usual, but no iteration is run. It is reported with cw_done and
cw_fail, iters = 0 and converged = 0, and its information bits are the hard
decisions of its channel LLRs (1 for a negative LLR). Codewords of the other
rates are decoded normally.

5. Decoding arithmetic
======================

5.1 Initial values
------------------

When a codeword is taken, every APP value is set to its LLR, sign-extended to
8 bits, and the punctured positions to 0. Iteration 1 uses old check messages
of 0.

5.2 One layer
-------------

A layer has circulants c = 0 to n - 1 in table order, with block column j(c)
and shift s(c). sat(x) limits x to the range -127 to +127, and hd(x) is 1
when x < 0. For every check row r from 0 to 126 the steps below are made.

1. Read: a(c) = APP[j(c)][(r + s(c)) mod 127], using the APP values left by
   the previous layer.
2. Old message: R(c) = 0 in iteration 1. Otherwise m = min2 if idx = c, else
   min1, from the values stored for this row and layer in the previous
   iteration, m' = max(m - offset, 0), and R(c) = -m' when the stored sign of
   the edge is 1, else +m'.
3. Q(c) = sat(a(c) - R(c)).
4. Magnitude: u(c) = min(abs(Q(c)), 31).
5. Row minima, in order of c. For c = 0: min1 = u(0), min2 = 31, idx = 0.
   For c > 0: if u(c) < min1, then min2 = min1, min1 = u(c) and idx = c;
   else if u(c) < min2, then min2 = u(c). Ties keep the earlier index.
6. Sign product: S = XOR of hd(Q(c)) over all c. Edge sign:
   t(c) = hd(Q(c)) XOR S.
7. New message: m = min2 if idx = c, else min1, m' = max(m - offset, 0), and
   R'(c) = -m' when t(c) = 1, else +m'.
8. Write: APP[j(c)][(r + s(c)) mod 127] = sat(Q(c) + R'(c)).
9. Store min1, min2, idx and t(c) for the next iteration of this layer.

The offset is cfg_ldpc.offset (0 to 3). Every write of a layer follows every
read of the same layer, and the next layer reads the written values.

5.3 Iteration flags
-------------------

An iteration is one pass over all layers of the rate. Its fail flag is set
when any of the following holds for any layer and row:

- parity: the XOR of hd(a(c)) over the row is 1, with a(c) the values read in
  step 1;
- change: hd of a value written in step 8 differs from hd(a(c)) of the value
  read for the same position in step 1;
- zero: a value written in step 8 is 0.

6. Termination and events
=========================

6.1 Stop rule
-------------

At the end of iteration k (k = 1, 2 ...) the codeword converged when the fail
flag of iteration k is clear. Decoding stops when any of the following holds,
and the word is then reported with iters = k:

1. it converged;
2. k has reached the iteration limit, cfg_ldpc.max_iters, where 0 is read as 1;
3. cfg_ldpc.rt_abort was set when the codeword was taken, k is below the
   limit, the next codeword is complete in the channel buffer in the cycle
   of the decision (its last beat accepted at least two cycles earlier), and
   more than cfg_ldpc.rt_budget x 1,024 cycles have passed since the cycle
   in which the codeword was taken (sections 6.2 and 6.3).

A word that stops without converging is reported failed. Because of the
change and zero flags, an iteration in which every layer checked clean when
read but a later layer then flipped a decision does not count as converged,
and a word that holds a zero APP value (an erased word, for example) is never
reported converged.

For a noise-free word with LLRs of +20 and -20 (the noise_free test), the
hard decisions are right after iteration 1. Such a word is reported converged
at iteration 1 only when its five punctured bits are all 0, because iteration
1 reads the punctured zeros as bit 0, and otherwise at iteration 2.

6.2 Configuration
-----------------

cfg_ldpc is sampled when the decoder takes a codeword from the channel buffer,
and the sampled values hold for that codeword. A codeword is taken in the
last cycle in which the controller is idle, the cycle before its load starts.

6.3 Real-time budget
--------------------

rt_budget is the share of the frame time that one codeword may take before
rule 3 can stop it. The equalizer delivers a frame's data symbols in one
burst, so the next codeword is complete in the channel buffer long before the
current one has had its share. The APP store and the two channel buffer
halves then hold three codewords, and the input is held for the next one.
The hold reaches the demapper, the deinterleaver and the final readout of
the equalizer, which takes longer, as the interfaces allow. Rule 3 ends a
codeword only when its share is spent and the next codeword waits.

The budget is checked at iteration ends only, so a codeword can run up to
one iteration past it. The reset value of 104 (106,496 cycles) is the share
of a PN420 frame at 64QAM, 336,000 / 3 = 112,000 cycles, less one iteration
at the table limits at P = 16 and the load. A frame's three codewords then
stop within the frame time, so the decoder keeps pace with the input. The
burst of the next frame is held at most until the last codeword of the frame
before stops, which the slack of the transform engine's job list absorbs.
The share of each constellation in a PN420 frame is given in the table
below. Software can raise the budget for a mode with fewer codewords per
frame. A budget of 0 stops a failing codeword at the first decision after the
next codeword is complete.

=============  ===================  ==============  =================
Constellation  Codewords per frame  Share (cycles)  Largest rt_budget
=============  ===================  ==============  =================
4QAM-NR        0.5                  672,000         255
4QAM           1                    336,000         255
16QAM          2                    168,000         158
32QAM          2.5                  134,400         125
64QAM          3                    112,000         104
=============  ===================  ==============  =================

The largest rt_budget leaves the same 5,504 cycles for the last iteration
and the load, and is limited by the 8-bit field.

6.4 Events
----------

The events are given in the table below. All are one-cycle pulses in the
cycle after the decision, before the output beats of the same codeword.

========================  =======================================================
Signal                    Meaning
========================  =======================================================
ldpc_demap_cw_done        A codeword finished decoding.
ldpc_demap_cw_fail        With cw_done, the codeword did not converge.
ldpc_ctrl_evt.cw_done     Same as ldpc_demap_cw_done.
ldpc_ctrl_evt.cw_fail     Same as ldpc_demap_cw_fail.
ldpc_ctrl_evt.rt_abort    Decoding stopped by rule 3 of section 6.1.
ldpc_ctrl_evt.iters       Iterations run, with cw_done. 0 otherwise.
ldpc_ctrl_evt.tbl_error   A table check found a rate outside the limits
                          (section 4.1). Not tied to a codeword.
========================  =======================================================

7. Schedule and throughput
==========================

The decoder works on one codeword at a time in the steps below.

1. Load: the 59 channel words are copied into the APP store, one per cycle,
   and the channel buffer half is released.
2. Decode: the read and write phases run as in section 1 until the stop rule
   ends decoding at an iteration end.
3. Dump: once the output stage has sent the previous codeword, the hard
   decisions of the information columns are copied into the output buffer,
   one column per cycle. The next codeword can be loaded from then on.

A circulant takes ceil(127 / P) cycles in each phase. The read phase may run
one layer ahead of the write phase. It stalls at the first circulant of a
layer until the row state bank of the layer two back is free, at any
circulant whose block column still waits for a write, and at circulant i of
a layer until the write phase has begun circulant i of the layer before (or
finished it), whose Q buffer entries it overwrites. The write phase starts
a layer only after the writes of the previous layer have left its pipeline,
and at an iteration end it waits for the stop decision.

The throughput measured by make test-ldpc (test realtime_at_limits) on a
rate-0.8 table at the limits (11 layers of 40 circulants, P = 32) is given in
the table below. Both builds now take P = 16, whose figures are given in
section 7.1. The target is the specification's: three rate-0.8 codewords
of 15 iterations within the 336,000 cycles of a PN420 frame.

=======================================================  ============
Quantity                                                 Cycles
=======================================================  ============
One codeword of 15 iterations, decision to decision      30,279
The same per iteration, load and dump included           2,019
Three codewords, first input beat to third decision      91,725
=======================================================  ============

7.1 Lane count
--------------

Both builds have the same real-time target, so they take the same lane
count. The counts that were measured are given in the table below. The cycles
are those of the last row above, measured by make test-ldpc with
DLD_LDPC_LANES set to the given count in both file lists (test
realtime_at_limits only, for counts other than 32). The standard-cell area
and macro bits of the unit are those of the large build, measured by the
synthesis of make synth with the same setting (the large build only, for
counts other than 32).

=====  ======  ==========  ===========  ==========  =====================
P      Chunks  Cycles      Cell area    Macro bits  Outcome
=====  ======  ==========  ===========  ==========  =====================
32     4       91,725      10,412 um2   412,992     chosen
16     8       176,874     9,842 um2    413,824     meets the target
11     12      262,470     9,786 um2    462,848     not run at top level
8      16      348,066     not run      not run     misses the target
=====  ======  ==========  ===========  ==========  =====================

P = 16 is taken in both builds. P = 8 misses the figure above, and lane
counts of 9, 10 and 12 give an odd number of chunks, which the sign words do
not support. At P = 11 the narrow compressed-message, Q and sign words would
also take 49,024 more macro bits. The cell area and macro bits of the P = 16
row were measured before the Q buffer was packed (section 8). The unit takes
9,919 um2 of standard-cell area and 379,584 macro bits at P = 16 in the
large build of make synth with the packed Q buffer and the timed macros.

P = 16 also meets the target at the top level with the real-time budget of
section 6.3 at its reset value. The results are given in the table below.
Each suite was run by make test-NAME on the large build's image, first with
DLD_LDPC_LANES set to 16 by hand and then, for top_realtime, with the file
lists at 16. The packets are those of the counted frames.

=================== =========  ===============  ==========  ===============
Suite               Codewords  Iterations each  RT_ABORT    Packets correct
=================== =========  ===============  ==========  ===============
top_newuser         4          2 on average     0           12 of 12
top_realtime        12         4 to 6           0           48 of 48
top_realtime_limit  12         15               0           not counted
=================== =========  ===============  ==========  ===============

The first runs were made at 21.5 and 18.5 dB, before the front end gained
its half-band filter. At the present 18.5 dB, with the file lists at 16
lanes, top_realtime decodes its 12 codewords in 3 or 4 iterations each,
with no real-time abort and 48 of 48 64QAM packets correct (66 of 66 in
all, make test-top_realtime). top_realtime_limit runs its 12 codewords to
15 iterations each with no real-time abort (make test-top_realtime_limit).

In every suite each codeword ran the iterations of the model without a time
limit. The top-level codewords use the team's rate-0.8 table of 213
circulants, so the 440 circulants of the table limits are measured by the
unit test alone. The lane count alone does not bring the small build
within its area target (Synthesis document, section 4.1).

8. Memories
===========

Every memory is behind a shared RAM wrapper, and the row state is held in
flops. The shapes at P = 16 and the platform macros they take in make synth
are listed in the table below. A memory of more than 4,096 bits is tiled
from one macro type in banks of its depth and slices of its width.

======================  ===========  ============  ==========================  ==========
Memory                  Wrapper      Words x bits  Macros                      Macro bits
======================  ===========  ============  ==========================  ==========
Channel LLRs            two-port     118 x 762     12 fakeregfile_128x64       98,304
APP values              two-port     59 x 1,016    16 fakeregfile_64x64        65,536
Compressed, head        two-port     256 x 256     8 fakeregfile_128x64        65,536
Compressed, tail        two-port     24 x 256      6 fakeregfile_32x46         8,832
Edge signs              two-port     880 x 64      7 fakeregfile_128x64        57,344
Q buffer, head          packed       128 x 288     5 fakeregfile_128x64        40,960
Q buffer, tail          packed       32 x 288      7 fakeregfile_32x46         10,304
Shift tables            packed       384 x 60      3 fakeregfile_128x64        24,576
Hard decisions          two-port     48 x 127      2 fakeregfile_64x64         8,192
Total                                              66                          379,584
======================  ===========  ============  ==========================  ==========

The compressed messages (35 x C words for C chunks, 280 at P = 16) and the
Q buffer (40 x C words, 320) are split at the power of two below the depth of
the compressed messages (256 at P = 16). Addresses from the
split go to the tail, so the head fills whole register files and only the
short tail takes small ones. The read select is registered with the read, so
both keep their one-cycle read. Below P = 32 a Q word is narrower than
five register-file columns, so 32 / P words share one row of a packed
memory, each written alone under the write mask. At P = 16 the Q buffer
thus keeps the 288-bit rows of the 32-lane shape, 10,176 bits fewer than
144-bit rows.

An edge-sign word holds the signs of G consecutive chunks of one circulant,
with G = 4 when P is at most 16 and C is a multiple of 4, and G = 2
otherwise, so a word is 64 bits at P = 16 and P = 32. The read phase reads
the word of each chunk and takes its part. The write phase issues the chunks
of a circulant in consecutive cycles, so the first G - 1 chunks of a word are
held and written together with the last one. The signs of a circulant are
next read in the following iteration, well after that write.

The row state takes 2 banks of 127 rows of 18 bits, and the circulant records
of the two layers in flight take 2 x 40 x 13 bits. The row state has no
reset, because the first circulant of every layer writes all rows of its
bank before the write phase reads them. The P lanes update the rows of one
bank and chunk per cycle and write the new state back to those rows.

The APP word is read once per circulant and its read data hold until the
next APP read, which comes no earlier than the last chunk of the circulant.
The read phase therefore rotates the held word again for each chunk and
registers only that chunk's P rows. The write phase assembles the new word
chunk by chunk and writes it through the back rotation directly from the
assembly register, holding only the first chunk's rows for one cycle,
because the next circulant's first chunk may enter the assembly in that
cycle.

9. Reset and idle
=================

rst_n clears all control state: the open partial codeword, both channel
buffer halves, the decoding in progress and the output stream. Memory
contents are not cleared, and no stored value is used before it is written.
During reset ldpc_demap_ready and ldpc_outer_valid are low. ldpc_demap_ready stays
low in the first cycle after reset, so a beat offered in that cycle is taken
in the next one.

ldpc_ctrl_idle is high when no codeword is complete in the channel buffer,
being loaded, decoded or dumped, and the output stage has sent its last beat.
A partially received codeword does not clear idle. It stays in the buffer
until it is completed or dropped by the next cw_start.

While cfg_rx.rx_enable is low, ldpc_demap_ready is high after the first cycle
out of reset and every beat offered is dropped. The partial codeword and both
channel buffer halves are cleared. A codeword in loading, decoding or dumping
is abandoned in the cycle after the enable falls, with no cw_done, cw_fail or
iteration event, and the read and write phases are flushed. A codeword whose
output has started is sent whole, because the outer decoder takes every beat
while stopped. The unit is then idle as soon as that output ends.

10. Verification
================

The unit testbench is dv/unit/ldpc, run by make test-ldpc. Tables and
transmitted bits come from the team's code model and encoder. The iterations,
converged flag and decoded bits of every word are compared with the team's
fixed-point decoder model, and the decoded bits of every converged word with
the transmitted bits. A second copy of sections 5 and 6 beside the tests
records the flags of every iteration. It found the two crafted words below by
a seeded search, which it repeats when run as a script. The tests are listed
in the table below.

==========================  ====================================================
Test                        What it checks
==========================  ====================================================
table_readback              Entry format, 2-cycle read latency, zero return
                            otherwise, words without storage.
noise_free                  One noise-free word per rate has the encoder's bits
                            after iteration 1 and converges within 2.
noisy_all_rates             Three SNRs per rate, converged and bit-exact.
offsets                     Offsets 0, 2 and 3 against the model.
not_converged               A word far below threshold runs to the limit and
                            is reported failed.
erased                      All-zero LLRs are never reported converged. A
                            limit of 0 runs one iteration.
later_layer_flip            A word with an iteration whose layers all checked
                            clean when read, but in which a later layer flipped
                            a decision, is not reported converged there.
zero_app_not_converged      The same with a zero APP value instead of a flip.
realtime_at_limits          Section 7 figures and the 336,000-cycle target. The
                            three words match the model, and a noisy codeword
                            of the same table converges.
table_reads_during_decode   Table reads that meet decoder fetches return the
                            entries, and the decoding matches the model.
reserved_rate               Rate code 3 decodes as rate 0.8.
back_to_back_backpressure   Six mixed-rate words with input gaps, 60% output
                            stalls and disc, in order.
output_stall_holds_decoder  A nearly stopped output holds the next decoded
                            word until the one before has left, in order.
rt_abort                    A failing word stops with rt_abort once the next
                            word is complete, within two iteration times of
                            that word's last beat.
rt_budget_holds_word        With a budget of 8, a failing word runs on while
                            the next word waits, and stops at the first
                            decision past the budget. When the next word
                            arrives after the budget, the word stops at the
                            first decision after that. A budget of 0 stops at
                            the first decision after the next word is complete.
                            Every word matches the model stopped by rule 3 on
                            the decision, take and input cycles of the run.
rt_budget_reset_frame       At the reset budget and a limit of 63 on the 11 x 40
                            table, three failing words stop on the budget with
                            rt_abort, the same way as the model, and their
                            decisions fall within 336,000 cycles.
partial_dropped             Stray beats and a partial word are dropped.
reset_mid_decode            Reset during decoding and input, outputs quiet in
                            reset, a beat offered in the first cycle after it
                            and taken in the second.
table_limits_refused        Tables of 41 circulants in a layer, 444 in a rate
                            and 36 layers are flagged with one tbl_error each,
                            11 x 40 is not. A word of a flagged rate leaves
                            failed after no iteration with the channel's hard
                            decisions, another rate decodes, and a good reload
                            clears the flag.
table_repeated_column       A block column twice in one layer is flagged with
                            one tbl_error, also in the last entry of a rate.
                            The same column in consecutive layers is not.
stop_drops_codewords        Enable cleared with one word decoding and one
                            waiting: idle within 16 cycles, no word or event
                            leaves, a word offered while stopped is taken at
                            one beat per cycle and dropped, and after the
                            restart a new word matches the model.
==========================  ====================================================

Every test also fails when a bound checker counts an assertion failure,
because a failed concurrent assertion does not reach the cocotb results on
its own. The bound checkers hold the stream rules, the stop rule of section 9,
the event relations, the
quiet table return, the order of Q buffer writes and reads, and the
termination rule against a shadow copy of the hard decisions that follows
every APP write. The scheduler checker counts the reads and writes of every
block column and asserts that no read is granted while a write of an earlier
layer is due.

formal/ldpc proves the same hazard property on the scheduler alone with an
unbounded proof (abc pdr). Read and write requests are free, except that a
layer reads a column at most once and a write names a column that a finished
layer read. Its cover task reaches a stall
and the grant that ends it. make formal runs both tasks (prove and cover).

11. Known limitations
=====================

- The crafted words were first found by a search written beside the RTL. The
  search now runs on the reference model's decoder and finds the same words.
- The rate-0.8 table at the limits (440 circulants) has three 4-cycles, as
  made by the team's code model.
- The macro bits of section 8 (412,992) are above the 345 kbit that the plan
  gives the decoder.
- Tables outside the limits of section 4 are not detected and give undefined
  bits without an event. No test runs such a table, so the end of a rate at
  entry 511 without its flag is not exercised.
- The suite runs at P = 32 only. The unit has not been through the
  project's synthesis and timing flow.
- At the reset iteration limit of 15 a codeword stops on the limit long
  before its budget, so the top-level tests never reach the budget. It binds
  only with a limit above about 52 iterations at P = 32 (27 at P = 16) on a
  table at the limits, and only the unit tests stop a codeword on it. The
  hold of the equalizer's final readout while a codeword spends its whole
  budget has not been run at the top level.
