==============================
Outer decoder (dld_outer)
==============================

1. Design
=========

dld_outer takes the information bits of each LDPC codeword, corrects each
shortened BCH word of 762 bits, descrambles the BCH information bits, finds
the transport packets by their 0x47 sync byte and delivers whole 188-byte
packets on the TS port. It is a pipeline of four stages, each working on one
bit per cycle:

1. Syndromes. The input beats are taken apart bit by bit. Each bit is written
   into a three-bank BCH buffer (one bank of 24 words of 32 bits per BCH word,
   72 words in flops) and added into the two syndromes.
2. Locator. The error locator of the finished word is formed in 21 cycles with
   a bit-serial GF(2^10) multiplier.
3. Chien search. A count pass tests one position per cycle against the
   locator and counts the roots. An output pass then reads the word back from
   its bank and inverts the bit at each root, unless the count showed that
   the word fails. The two passes work on consecutive words at once.
4. Packetizer. The information bits are checked against the generator,
   descrambled, aligned on the TS sync byte and written into a 24-packet FIFO,
   from which the TS port reads.

Each BCH word and each LDPC codeword carries a status into the packetizer, and
a packet's error flag is the OR of the status of every word and codeword that
contributed a bit to it.

2. Ports
========

The ports are listed below. All are in the core clock domain.

======================  ====  ================  ===============================================
Port                    Dir   Type              Meaning
======================  ====  ================  ===============================================
clk                     in    logic             Core clock.
rst_n                   in    logic             Core reset, active low, synchronized.
cfg_rx                  in    dld_cfg_rx_t      Only rx_enable is used.
cfg_outer               in    dld_cfg_outer_t   bch_t, sync_flywheel and ts_confirm.
tbl_req                 in    dld_tbl_req_t     Table bus, region TBL_OUTER.
outer_ctrl_tbl_rdata    out   logic [31:0]      Table read data.
ldpc_outer_valid        in    logic             Input beat valid.
outer_ldpc_ready        out   logic             Input beat taken.
ldpc_outer_data         in    dld_ldpc_outer_t  Information bits and codeword status.
ts_data                 out   logic [7:0]       Packet byte.
ts_valid                out   logic             Byte valid.
ts_start                out   logic             First byte of a packet.
ts_error                out   logic             Packet error flag.
ts_ready                in    logic             Consumer takes the byte.
outer_ctrl_evt          out   dld_outer_evt_t   One-cycle event pulses.
outer_ctrl_idle         out   logic             No codeword in decoding, no open packet.
======================  ====  ================  ===============================================

3. Input stream
===============

A beat is taken in a cycle where ldpc_outer_valid and outer_ldpc_ready are
both high. Bits bits[0] to bits[nbits-1] of the beat are used in that order.
nbits must be 1 to 32.

The bits form a continuous sequence that is cut into BCH words of 762 bits.
Every codeword starts a new BCH word: bits[0] of a beat with cw_start set is
position 0 of a word. An LDPC codeword normally holds a whole number of BCH
words (3,048, 4,572 or 6,096 bits give 4, 6 or 8). When a codeword ends
inside a word, that word stays open and takes the next bits, and if a
cw_start arrives while it is still open, the open word is dropped: its bits
never reach the later stages, no event is given for it, and its bank is freed.
The codeword that starts there is then treated as if its first beat had disc
set (section 8), so the packet that the dropped bits belonged to is discarded
and the sync search restarts.

A BCH word is the first word of a codeword when its first bit is bits[0] of a
beat with cw_start set, and then takes disc from that beat. It is the last word
of a codeword when its last bit is the last bit of a beat with cw_last set, and
then takes converged from that beat. rate and iters are not used. The value of cfg_outer.bch_t is
taken at the first bit of each BCH word.

A taken beat waits in a second register behind the beat that is being taken
apart, and outer_ldpc_ready is high while that register is empty, so ready
depends on registers only. While cfg_rx.rx_enable is low, a beat inside a
codeword (after a taken cw_start beat and up to the taken cw_last beat) is
taken as usual, so a stop never cuts a codeword. Outside a codeword ready is
then high whatever the second register holds, and every beat offered is
dropped. It is low while rst_n is low and in the first
cycle after the reset is released.

A BCH word waits at its first bit until the bank it will use is free, and at
its last bit until the locator stage can take it.

4. BCH decoding
===============

4.1 Word and field
------------------

Position j (j = 0 to 761) of a BCH word is its j-th bit in arrival order, and
stands for the coefficient of x^(761-j). Positions 0 to k-1 are information
bits and positions k to 761 parity, with k = 752 for t = 1 (bch_t = 1) and
k = 742 for t = 2 (any other value of bch_t).

Field arithmetic is in GF(2^10) modulo GF_POLY (TBL_OUTER word 1), with alpha
the root x. Multiplication by alpha shifts left and adds GF_POLY when bit 10 is
set. Multiplication by alpha^-1 adds GF_POLY when bit 0 is set and then shifts
right. GF_POLY must be primitive.

4.2 Syndromes
-------------

With r_j the received bit at position j, the syndromes are

* S1 = sum over j of r_j alpha^(-j),
* S3 = sum over j of r_j alpha^(-3j).

A codeword has S1 = S3 = 0 (S1 = 0 alone for t = 1). An error at position j
adds alpha^(-j) to S1.

4.3 Locator
-----------

The locator is Lambda(x) = sigma0 + sigma1 x + sigma2 x^2 with

* sigma0 = S1,
* sigma1 = S1^2,
* sigma2 = S3 + S1^3 for t = 2, and 0 for t = 1.

This is the closed form of the two-error locator scaled by S1, so no inverse
is needed. Its degree is 0 when S1 = 0, 1 when sigma2 = 0, and 2 otherwise. A
word with t = 2, S1 = 0 and S3 not zero fails at once (early failure).

4.4 Chien search
----------------

When the degree is not zero and there is no early failure, position j is a
root when sigma0 + sigma1 alpha^j + sigma2 alpha^(2j) = 0. Every position from
0 to 761 is tested in order. Roots of the locator outside the 762 positions
(in the shortened part of the code) are not found.

The search is made twice. The count pass counts the roots of the whole word
and so decides the failure of section 4.6 before any bit leaves. The output
pass repeats the search while the word is read from its bank and inverts
every root position, information or parity, when the word did not fail. A
failed word leaves exactly as it was received.

4.5 Generator check
-------------------

The corrected word is divided by BCH_GEN (TBL_OUTER word 0). With D = 10t, a
20-bit remainder R starts at zero, and for each position j in order the 21-bit
value V = 2R + c_j is formed (c_j the corrected bit), BCH_GEN is added to V
when bit D of V is set, and R takes V[19:0]. R must be zero after position
761. With consistent tables this holds for every corrected word, so the check
catches only a generator that does not match the field polynomial.

The division is linear, so the remainder of the corrected word is that of the
received word plus that of the error pattern. The syndrome stage divides the
received word as it arrives, and the count pass divides the pattern of roots
it finds, so the check is decided before the output pass starts.

4.6 Word status
---------------

A word fails when there is an early failure, when the number of roots found
differs from the degree, or when the generator check leaves a remainder. A
failed word, whatever the cause, is delivered uncorrected (section 4.4). The
information bits of a failed word are delivered and its status marks every
packet that holds one of them.

The events of a word are given at its position 761. bch_fail is pulsed for a
failed word, and bch_corrected for a word that did not fail and had at least
one root. With t errors or fewer in the 762 positions the word is corrected
exactly. With more errors the word either fails or is corrected to another
codeword, as with any bounded-distance decoder.

5. Descrambler
==============

The descrambler is a 24-bit Fibonacci shift register s with taps SCR_POLY
(TBL_OUTER word 2). At the first information bit of the first BCH word of every
LDPC codeword, s is loaded with SCR_SEED (TBL_OUTER word 3). For each
information bit in order:

1. z = parity(s AND SCR_POLY),
2. the output bit is the corrected bit XOR z,
3. s = ((s << 1) OR z) mod 2^24.

Parity bits do not advance the register. For example the polynomial
x^15 + x^14 + 1 is SCR_POLY = 0x006000.

6. Transport stream sync
========================

6.1 Bytes
---------

Descrambled bits are read most significant bit first: the first bit of a byte
is its bit 7. The bits of consecutive BCH words and codewords form one
continuous stream, so bytes and packets cross word and codeword boundaries.
Byte alignment is found by the sync search on any bit.

6.2 Sync states
---------------

The packetizer has three states. It starts in HUNT after reset, a
discontinuity or a stop.

* HUNT: after each bit, the last eight bits are compared with 0x47, once eight
  bits have arrived since the state was entered from reset, a discontinuity or
  a stop. On a match a packet starts with that byte as byte 0, the lock is
  not confirmed and the confirmation count is set to one.
* PACKET: the next 187 bytes complete the packet. A packet of a confirmed
  lock is then committed. A packet of a lock not yet confirmed is held.
* SYNC BYTE: the byte after a packet is compared with 0x47.

In the outcome of the SYNC BYTE comparison, given below, C is
cfg_outer.ts_confirm with 0 and 1 taken as 2, and F is
cfg_outer.sync_flywheel with 0 taken as 1.

=============  =======  ====================================================
Lock           Byte     Outcome
=============  =======  ====================================================
not confirmed  0x47     The confirmation count is incremented. When it
                        reaches C, every held packet is committed in order,
                        the lock is confirmed and the miss count is cleared.
                        A new packet starts with this byte.
not confirmed  other    Every held packet is freed without an event, and the
                        state returns to HUNT with this byte in the
                        comparison window.
confirmed      0x47     The miss count is cleared and a new packet starts.
confirmed      other    When the miss count plus one reaches F, ts_sync_lost
                        is pulsed, the held packets are freed and counted as
                        dropped (section 6.3), the miss count is cleared and
                        the state returns to HUNT with this byte in the
                        comparison window. Otherwise the miss count is
                        incremented and a new packet starts with this byte
                        as byte 0, which is stored as 0x47. The byte is
                        then bridged, at once when it comes from a failed
                        word, or else provisionally.
=============  =======  ====================================================

A lock therefore rests on C sync bytes in a row at a distance of 188 bytes,
and at most C - 1 packets are held for it. The first packet of a lock is
released (section 6.4) with the codeword in which the C-th sync byte was
seen, and no packet leaves from a start that is not confirmed. A 0x47
pattern in decoded payload that repeats at the packet distance C times locks
falsely, and the lock then falls at the first grid position without it.

A sync byte comes from a failed word when any of its bits belongs to a BCH
word that failed (section 4.6), or to an LDPC codeword that ended without
converging before the byte was complete. A BCH word that decoded within a
codeword that converged holds the bits that were sent, so a wrong sync byte
there means that the packet grid is wrong. The convergence of a codeword is
known only at its end (section 3), so a wrong sync byte that does not come
from a failed word is settled at the end of the LDPC codeword that holds its
last bit. Until then every packet that completes is held, as during a
confirmation. At that end:

* if the codeword did not converge, the held packets are committed in order
  and sync goes on,
* if it converged, ts_sync_lost is pulsed, the held packets and the open
  one are freed and counted as dropped (section 6.3), and the state returns
  to HUNT with the comparison window cleared.

A codeword whose last word is dropped (section 3) has no end here, and the
discontinuity that follows it discards the held packets.

Every packet leaves the TS port with 0x47 as byte 0, also when the flywheel
bridged a sync byte that was received wrong. The bits of the replaced byte
still count for the packet's error flag (section 6.4), and they come from a
failed word or codeword, so the packet is flagged.

The hunt follows one start at a time. A false start is rejected only at the
next grid position, 188 bytes later, and the search goes on from there, so
it can pass over true sync bytes in that time.

6.3 Packet slots
----------------

The FIFO holds 24 packet slots. A slot is allocated from the start of its
packet until its last word has been read out of the FIFO RAM towards the port,
and a held packet keeps its slot until it is committed or freed. A packet
that starts while all 24 slots are allocated (slots freed in that cycle do
not count) is dropped whole: none of its bytes is stored, and ts_drop is
pulsed at the point where it would be committed. For a held packet that point
is the confirmation of its lock or the end of the codeword that settles a
bridged sync byte. Every ts_drop pulse is given from the cycle after its
point, one per packet, and pulses due together or still pending follow in
consecutive cycles. A partial
packet is never stored or delivered.

A loss of sync at a wrong sync byte (section 6.2) frees every packet
started since the first bridged sync byte of decoded words that is not yet
committed, the open one included. At the flywheel's limit no packet is open,
and without such a bridged byte none is held, so nothing is freed. Each
packet freed, stored or not, is counted as dropped, because each stands for
a packet sent on the new grid before the hunt could find it. The count is
given with the search count of section 6.5, at the confirmation of the next
lock, and not at all when the search ends otherwise. A lock that is
not confirmed frees its held packets without an event, and a discontinuity
or a stop discards them with the one pkt_discard pulse of section 8.

The freed packets lie on the old grid, from the wrong sync byte to the point
of the loss. Where s bytes were inserted ahead of that byte, their number
equals that of the packets of the new grid that start between the byte and
the point of the loss, except that it is one more when the last freed packet
holds s bytes or fewer. Where bytes were lost, it can be one less.

6.4 Error flag
--------------

Every bit carries the status of its BCH word (failed or not) and of its LDPC
codeword (converged or not). A packet's ts_error is the OR of that status over
the bits of all its 188 bytes, the sync byte included. It is therefore set
exactly when a BCH word that carries any of its bytes failed or an LDPC
codeword that carries any of its bytes did not converge.

Because a word's status is known only at its end, and a codeword's
convergence only with its last beat, a committed packet is released to the TS
port one cycle after the packetizer has seen position 761 of the last BCH word
of the LDPC codeword during which the packet was committed.

6.5 Packets passed over in the search
-------------------------------------

After every loss of sync at a wrong sync byte (section 6.2) the packetizer
counts the packets that the hunt passes over before the next lock, and gives
one ts_drop pulse for each, because those packets were sent and never reach
the port.

The count is measured from a mark on the old grid, the last bit of the byte
at the grid position that follows the last packet committed or freed at the
loss. At the flywheel's limit that is the last bit of the wrong sync byte
itself. At the end of a codeword that converged it is the last bit of the
sync byte position after the open packet, which the stream reaches only
after the loss. Where the loss falls in the sync byte after a packet, it is
the last bit of that byte.

Let d be the number of information bits from the mark to the last bit of the
sync byte of the first packet of the next confirmed lock, with d = 0 when
that sync byte ends at the mark. The count is the number of points 1504k - 752
bits after the mark (k = 1, 2, ...) that the stream reaches up to and including
that last bit, which is d / 1504 rounded to the nearest integer with halves
rounded up. Bits between the loss and the mark are not counted, so a lock
whose sync byte ends ahead of the mark adds nothing.

The count is given only when the search ends in a confirmed lock, because
only then does the stream show packets on a grid again. The points reached
during starts that were rejected count, and those reached after the start
that is confirmed do not. At the confirmation the count and the packets
freed at the loss (section 6.3) are added to the pulses of section 6.3 and
given in the same way. The search ends without a count, and the packets
freed are then not counted either, at a discontinuity, at a stop (section 8)
and at reset. The codewords decoded from noise after a loss of signal are
therefore counted only when a lock follows them without a discontinuity.
The sum of the two counts saturates at 255.

On a stream whose packet grid does not move, the sync byte of the new lock
ends n whole packets after the mark, so d = 1504n and the count n equals the
packets sent between the last packet committed or freed and the first packet
of the new lock, exactly. A grid that slips by s bytes (s taken modulo 188,
bytes inserted counting positive) between the last packet committed or freed
and the new lock gives d = 1504n + 8s, and the count is n for s < 94 and
n + 1 otherwise. The count therefore equals the packets lost when fewer than
94 bytes were inserted or at most 94 lost, and is one more than the packets
lost when 94 or more were inserted, or one less when more than 94 were lost.
At a loss at the end of a codeword the packets freed (section 6.3) can differ
by one as well, so the two counts together can differ from the packets lost
by up to two. A false lock on a 0x47 pattern in the payload (section 6.2)
moves the grid in the same way, once when it is found and once when it is
lost.

7. TS output
============

Released packets leave in order, one byte per cycle in which ts_valid and
ts_ready are both high. ts_start is high with byte 0 of each packet, and
ts_error is constant over the 188 bytes. ts_valid does not depend on ts_ready,
and the byte and flags are held while ts_valid is high and ts_ready is low.
ts_start and ts_error are low while ts_valid is low, because the queue words
have no reset. pkt_out is pulsed when byte 187 of a packet is taken, together with pkt_error
if the packet is flagged.

The FIFO RAM is one port of 1,128 words of 32 bits (24 slots of 47 words),
byte n of a slot in word n / 4, bits [8(n mod 4)+7 : 8(n mod 4)]. The
packetizer writes one word per four bytes and has priority. The port side
reads ahead into a two-word queue in cycles without a write, which is enough
for one byte per cycle because at most one write occurs in 32 cycles.

8. Discontinuity, stop and reset
================================

A codeword with disc set restarts sync at its first bit. An open packet (in
PACKET, or held packets waiting in SYNC BYTE) is discarded with one
pkt_discard pulse, whatever the number of held packets, every held packet is
freed, the comparison window, confirmation count and miss count are cleared
and the state becomes HUNT. Bits from before the discontinuity never join a packet
with bits from after it. Packets already committed are not affected.

When cfg_rx.rx_enable is cleared, every beat offered outside a codeword is
dropped (section 3). The words already taken are decoded and packetized. One cycle after the input,
locator and Chien stages are found empty, with no bit entering the packetizer,
an open packet is discarded with pkt_discard and the state becomes HUNT if it
was not HUNT already. outer_ctrl_idle is high while
those stages are empty, the state is HUNT and no FIFO write is pending.
Packets in the FIFO keep leaving on the TS port.

rst_n clears every control register and the FIFO. ts_valid is low while
rst_n is low. The BCH buffer and FIFO RAM contents are not reset and are never
read before they are written.

9. Table
========

TBL_OUTER words 0 to 3 are registers, written on a table write request and
returned on outer_ctrl_tbl_rdata exactly two cycles after a read request.
Words 4 to 1023 ignore writes and read as zero. outer_ctrl_tbl_rdata is zero
in every other cycle. The word formats are given in the table section of the
interface specification. The registers reset to zero and take effect at once,
so they must be written only while the receiver is stopped.

10. Events
==========

The events are listed below. Each is a one-cycle pulse.

==============  =============================================================
Event           Meaning
==============  =============================================================
bch_fail        A BCH word failed (section 4.6).
bch_corrected   A BCH word was corrected at one or more positions.
pkt_out         A packet left the TS port.
pkt_error       The packet of pkt_out carried ts_error.
pkt_discard     An open packet was discarded at a discontinuity or a stop.
ts_drop         A packet was dropped because every slot was allocated, or
                was freed at a loss of sync at a wrong sync byte or passed
                over in the search after it (sections 6.3 and 6.5), given at
                the next lock.
ts_sync_lost    TS sync was lost (section 6.2).
==============  =============================================================

11. Timing
==========

The stages take one position per cycle. A BCH word spends 762 cycles in the
syndrome stage, 21 in the locator stage, 762 in the count pass and 762 in the
output pass, and the packetizer sees each bit one cycle after the output
pass. A word waits at the end of the count pass until the output pass is
free. A bank is freed only when the output pass has finished its word. With
three banks a bank comes free every 769 cycles in steady state, so with input
always available the syndrome stage waits a few cycles at the start of every
word.

The architecture budget for the outer decoder is 20,000 cycles for the 24 BCH
words of a PN420 frame at 64QAM rate 0.8. The test slow_consumer_two_frames
(make test-outer) measured 18,391 cycles from the first to the last input beat
of three rate-0.8 codewords at t = 2, and 769 cycles per BCH word over the
next three, and it fails above 20,000.

12. Verification
================

The unit testbench (dv/unit/outer, make test-outer) drives the input stream
from cocotb and checks the TS port against a Python reference written from this
specification. The reference has a BCH encoder and a bounded-distance decoder
that work on remainders modulo the generator, independent of the locator and
Chien search. The locator and Chien search are also coded in the reference to
give the bits of failed words, and the two decoders are checked to agree on
every word. Bound assertions check both streams and the FIFO bounds, and every
test fails when one of them fires.

The tests are listed below.

====================================  ================================================================
Test                                  Checks
====================================  ================================================================
bch_t2_errors                         t = 2, 0 to 3 errors per word, packets, flags and BCH events.
bch_t1_errors                         t = 1 with another descrambler polynomial and seed.
table_readback                        TBL_OUTER words, and zero on unused words and idle cycles.
backpressure_rate06                   Rate 0.6 (packets across codewords) under random ts_ready.
slow_consumer_two_frames              Six rate-0.8 codewords back to back, a byte every 120 cycles: no
                                      drop and every packet. Input time of three codewords.
disc_discards_open_packet             A dropped codeword at t = 2 and rate 0.6: one discard, no
                                      spliced packet.
short_codeword_realigned              A codeword of two words and 300 bits: the open word is dropped
                                      at the next cw_start, one discard, the following codewords
                                      decode without error and no packet is spliced.
failed_word_uncorrected               Three errors for which the search finds one root of two: the
                                      word fails once and its packets carry the received bits.
failed_codeword_flagged               A non-converged codeword flags exactly the packets it carries.
reset_mid_traffic                     Reset during a codeword, no ready or ts_valid in reset, then a
                                      clean stream.
stop_discards_and_idles               Enable cleared after a codeword: ready high, discard, idle,
                                      FIFO drains.
full_fifo_drops_whole_packets         Consumer stalled: 24 packets kept, the rest dropped whole.
long_stall_drops_whole_packets        Consumer stalled over twelve codewords, then taking bytes while
                                      the stream goes on: the first 24 packets and every packet after
                                      the stall leave complete, in order and flagged as the model
                                      gives, and the rest are dropped whole and counted.
held_packets_dropped_at_confirmation  Consumer stalled with every slot taken and a discontinuity:
                                      the packets held for the new lock are dropped whole at its
                                      confirmation, each counted once, and the stream resumes.
flywheel_loses_and_regains_sync       Flywheel of two: one sync byte received wrong in a failed word
                                      bridged, two in a row lose sync, sync found again.
clean_wrong_sync_byte_drops_lock      A wrong sync byte in decoded words of a codeword that converged
                                      loses sync at the codeword end, and only sent packets leave
                                      after the new lock.
unconverged_sync_byte_bridged         The same byte in a codeword that did not converge is bridged:
                                      sync holds and every packet is the next one sent.
payload_sync_false_lock               The stream starts one byte into a packet with a 0x47 pattern
                                      in the payload of two packets in a row: no unflagged packet
                                      that was not sent.
false_start_rejected_within_confirm   TS_CONFIRM of five and the pattern in four packets in a row:
                                      the start is rejected at the fifth position, only sent
                                      packets leave, in order.
flywheel_restores_sync_byte           A sync byte hit by errors in a failed word is bridged: the
                                      packet leaves with 0x47 and flagged, the next one unflagged.
flywheel_search_counts_lost_packets   Flywheel of two, sync lost at two sync bytes received wrong in
                                      failed words, and a false start on a pattern hidden in two
                                      packets after the loss: ts_drop equals the packets missing,
                                      with points kept for the false start.
cw_end_search_counts_lost_packets     A loss at the end of a converged codeword, with the sync byte at
                                      the mark sent wrong too: the packets freed and passed over
                                      together equal the packets missing.
grid_slip_short_counted               Flywheel of one and 40 bytes inserted: ts_drop equals the
                                      packets missing.
grid_slip_long_counted                Flywheel of one and 130 bytes inserted: ts_drop is one more
                                      than the packets missing.
search_ends_at_discontinuity          Sync lost in codeword 1, codeword 2 lost and codeword 3 with
                                      disc: the search ends there and counts nothing.
search_ends_at_stop                   The same with a stop in place of codeword 2.
freed_not_counted_at_discontinuity    Sync lost at the end of converged codeword 1 with packets
                                      freed, codeword 2 lost and codeword 3 with disc: no ts_drop.
search_count_saturates                Sync lost at 300 packets of zero bytes and found again after
                                      them: ts_drop 255.
random_mix                            Ten codewords of random rate, errors, convergence and drops
                                      (disc), under random ts_ready.
generator_check_fails_words           bch_t = 3 decodes as t = 2, and a generator that does not match
                                      the field fails every word and flags its packets.
generator_fail_uncorrected            Words with one or two errors that fail only the generator
                                      check leave with their received bits, not counted corrected.
stop_inside_codeword                  Enable cleared while a codeword enters: taken whole, the first
                                      beat of the next is dropped, idle, and the next sent again
                                      after the restart decodes.
====================================  ================================================================

Wherever the consumer never lets the FIFO fill, the tests of TS sync, the
search and random_mix also compare the ts_drop count with the reference's.

Not covered by these tests: bch_t = 0.
