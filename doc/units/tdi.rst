===============================================
Time deinterleaver (dld_tdi)
===============================================

1 Design
========

dld_tdi is the convolutional time deinterleaver of the receiver. It has 52
branches. Branch i is a FIFO of exactly (51 - i) x M symbol words, so every
symbol leaves 2,652 x M symbols after it entered, in the order it was mapped
by the transmitter. M is the interleaver depth, from 1 to 720 in the large
build and fixed at 240 in the small build.

Each branch is a spilling FIFO. Words are written into an on-chip write buffer
of two bursts, full bursts go to a ring in DRAM through the AXI4 master, and
they are prefetched into an on-chip read buffer of two bursts before they are
due. A burst is 4 beats of 128 bits, that is 16 symbol words. A branch whose
depth is 63 words or less is held in its own write and read buffers and never
touches DRAM.

The unit ports are listed in the table below. Payload types are those of the
shared package.

===================  ===  ==================  ===========================================
Port                 Dir  Type                Description
===================  ===  ==================  ===========================================
clk                  in   logic               Core clock.
rst_n                in   logic               Core reset, active low, already synchronized.
cfg_rx               in   dld_cfg_rx_t        Only rx_enable is used.
cfg_tdi              in   dld_cfg_tdi_t       DRAM base, timeout and retry counts.
fdi_tdi_valid/ready  i/o  logic               Input symbol handshake.
fdi_tdi_data         in   dld_eq_tdi_t        Symbol, frame_start, mode and disc.
                                              frame_num is not used.
tdi_demap_valid      out  logic               Output symbol valid.
demap_tdi_ready      in   logic               Output symbol accepted.
tdi_demap_data       out  dld_tdi_demap_t     Symbol, frame_start, mode and disc.
m_axi_*              i/o  AXI4                DRAM master, 128-bit data, 32-bit address.
tdi_ctrl_evt         out  dld_tdi_evt_t       One-cycle event pulses (section 8).
tdi_ctrl_status      out  dld_tdi_status_t    Hung, idle and filled (section 8).
tdi_ctrl_idle        out  logic               Same as tdi_ctrl_status.idle.
===================  ===  ==================  ===========================================

The parameters are listed in the table below. BRANCH_COUNT, FRAME_LEN,
BURST_BEATS, M_MAX and LOCAL_MAX exist for the reduced formal model and keep
their defaults in both builds.

=============  =======  ==================================================
Parameter      Default  Meaning
=============  =======  ==================================================
SMALL          0        Small build: M fixed at 240.
LOCAL_MAX      63       Largest depth of a local branch (section 3.1),
                        at most 4 bursts less one word. 31 when SMALL is
                        set.
AXI_ID_W       4        Width of the AXI ID ports.
BRANCH_COUNT   52       Number of branches (B).
FRAME_LEN      3,744    Data symbols per frame, a multiple of B.
BURST_BEATS    4        Beats per burst, 2 or 4.
M_MAX          720      Largest M, which sets the ring sizes. 240 when
                        SMALL is set.
=============  =======  ==================================================

2 Branch order and delay
========================

2.1 Fill
--------

A fill starts at the first input symbol with frame_start that is accepted after
reset, a restart or an enable. Visits are counted from that symbol: visit n
(n = 0, 1, 2 ...) is the n-th accepted symbol of the fill, its branch is
i = n mod 52 and its round is r = floor(n / 52). Every frame therefore starts
at branch 0.

The depth M of the fill is the tdi_m field of the mode of the fill's first
symbol, which the equalizer takes from the frame's SI or from the mode
register (equalizer specification, section 6). A value of 0 is taken as 1 and
a value above 720 as 720. The small build uses 240 whatever the field holds.
cfg_rx.mode.tdi_m is not used.

The field is clamped through a flop, because the clamp in front of the input
handshake missed timing. Every frame start is therefore held for one cycle
before it can be accepted or checked. tdi_fdi_ready is low in the first cycle
in which a symbol with frame_start is on offer, and the symbol is looked at
from the second. A frame costs one extra cycle. At every later input frame
start the clamped field is compared with the fill's M, and a value that
differs restarts the deinterleaver (section 7.4).

2.2 Visits
----------

At every visit, branch i does the following, in this order:

1. If r >= i x M, the input word is written into the branch.
2. If r >= 51 x M, the oldest word held by the branch leaves and is removed.

Branch i therefore holds exactly (51 - i) x M words once round 51 x M is
reached, and branch 51 passes its words straight through. Words that arrive
at branch i before round i x M are dropped. These are the symbols whose
transmit-side partners were sent before the fill started, so every symbol
mapped from the fill's first symbol on leaves exactly once and in order.

2.3 Output
----------

No symbol leaves during the first 2,652 x M visits. From visit 2,652 x M on,
every visit gives exactly one output. The output of visit n, at branch i, is
the input symbol of visit n - 52 x (51 - i) x M. The first output is the first
symbol of the fill, and a fill of N visits has given max(0, N - 2,652 x M)
outputs. When the input comes from the matching interleaver, whose branch i
delays by i x M visits, the outputs are the transmitted symbols in order,
2,652 x M visits after they were sent.

The output tags are set as follows:

* frame_start is set on output j of the fill when j mod 3,744 = 0.
* mode is the mode of the input frame that held the symbol (section 6).
* disc is set on the first output of every fill and clear on all others.

Erased words (section 7.2) leave with all 32 bits of the symbol zero, so their
CSI is 0.

3 Buffers
=========

3.1 Local branches
------------------

A branch is local when its depth D = (51 - i) x M is at most LOCAL_MAX, 63
words. Every branch is local at M = 1, branches 20 to 51 at M = 2, branches 30
to 51 at M = 3, and from M = 64 only branch 51. A local branch uses its 32
write buffer words and its 32 read buffer words as one 64-word circular
buffer. Word k of the branch is written at position k mod 64, positions 0 to
31 lying in the write buffer and 32 to 63 in the read buffer, and the word
that leaves is read from its position directly. The limit is one word short of
the circle because a visit writes its word before the oldest one leaves.
Branch 51 (D = 0) passes the input word through without a buffer access.

Where LOCAL_MAX is below 32, as in the small build, whose only local branch is
branch 51, the circle has 32 words and stays in the write buffer.

A visit that writes the read buffer takes its write port from the read data.
RREADY is low in that cycle unless the unit is draining, when read beats are
discarded without a write.

3.2 DRAM branches
-----------------

Every other branch sends every burst through DRAM. The rules are:

* Words are written into the write buffer in order. Write slot k mod 2 holds
  burst k of the branch.
* A write slot becomes full with its 16th word and is then queued for a write
  burst.
* A write slot can be refilled only after its write response has returned
  OKAY. Until then the visit that would write the next burst into it waits,
  and the input is backpressured.
* A read burst is issued for a ring slot only after the write of that slot and
  of every older slot of the branch has returned OKAY.
* A read burst is issued only while one of the branch's two read slots is
  free, and it fills the read slot that follows the one filled last.
* A word leaves from the read buffer. If its read burst has not yet returned,
  the visit waits and the input is backpressured.
* A read slot is free again once its 16th word has left.
* A ring slot is rewritten only after it has been read. The ring of section 4
  holds at least two bursts more than the branch depth, so a write never waits
  for a ring slot.

A word of burst k leaves at the earliest two visits of the branch after the
burst was filled, so a DRAM branch with a small depth waits for the DRAM round
trip at every burst. This lowers throughput at small M with a long DRAM
latency, but it never loses or reorders a word.

3.3 Storage
-----------

The buffers are listed in the table below. Row r of a buffer is
branch x 8 + slot x 4 + beat, and word w of a beat lies in bits
[32w + 31:32w]. Each buffer has the 416 rows of the 52 branches, on
fourteen 64 x 64 register files (57,344 bits). A depth of 512 rows would
take eight 128 x 64 files and less macro area, but 8,192 more bits each,
which the on-chip SRAM limit does not leave.

============  =============================  ======================================
Buffer        Organization                   Ports
============  =============================  ======================================
Write buffer  416 x 128, 1R1W, with a write  Write: input visit, one word. Read:
              mask                           local visit or write-burst fetch.
Read buffer   416 x 128, 1R1W, with a write  Write: read data beat, or a local
              mask                           visit's word. Read: visit.
============  =============================  ======================================

4 DRAM address map
==================

Branch i owns a ring of R_i bursts. The ring size is fixed by the largest M of
the build, so a change of M never moves a ring:

* large build: R_i = 45 x (51 - i) + 2;
* small build: R_i = 15 x (51 - i) + 2.

The ring of branch i starts O_i = R_0 + R_1 + ... + R_(i-1) bursts from the
base. Burst slot s of branch i (0 <= s < R_i) is at byte address

   cfg_tdi.dram_base x 4,096 + (O_i + s) x 64

and slots are used in order 0, 1, ... R_i - 1, 0, ... . The footprint is
59,774 bursts (3,825,536 bytes) in the large build and 19,994 bursts
(1,279,616 bytes) in the small build, for every M. The base must leave this
much space below 4 GB.

5 AXI transactions
==================

Every burst is INCR with AxLEN 3 and AxSIZE 4 (four beats of 16 bytes), aligned
to 64 bytes. Writes have all strobes set. AWID and ARID are 0. AxLOCK is 0,
AxCACHE 0011, AxPROT 000 and AxQOS 0000.

Up to 16 write bursts are outstanding, counted from the cycle in which the
address valid is raised to the write response, and up to 16 read bursts,
counted in the same way to the last read beat.
A burst that failed and waits for its retry keeps its place in the count.
Write data follows the order of the write addresses and may lag them.

The order of issue is as follows:

* Write: a pending retry first, then the lowest-numbered branch with a full
  write slot, its older slot first.
* Read: a pending retry first, then the lowest-numbered branch with a burst
  whose write has returned OKAY and a free read slot.

Each direction selects one burst at a time. A failed burst's retry has
precedence over every burst not yet selected from the cycle after its error
response (the BRESP handshake, or the read handshake with RLAST) on. A burst
selected in the cycle of the response or earlier is issued first, and the
retry is selected in the cycle after that burst's address is loaded. The
retry's address is raised four cycles after the response at the earliest.

BRESP or RRESP with bit 1 set (SLVERR or DECERR) is an error. EXOKAY counts as
OKAY. BID and RID are not checked.

6 Mode tags
===========

The mode of an input frame is the mode field of its first symbol. A change of
carrier restarts the deinterleaver (section 7.4), and so does a new M
(section 2.1, large build only). Any other change of mode is put
into a queue
of pending changes with the number of the input frame that carries it. The
queue holds 8 changes. Output frame f (counted from 0 at the fill's first
symbol) carries the mode of the last change whose frame number is at most f,
or the fill's first mode before any change.

7 Errors and restarts
=====================

7.1 Write error
---------------

A write burst whose response is an error is sent again with the same address
and data, up to cfg_tdi.wr_retries times. Every error response pulses
axi_wr_err. An error on the last allowed attempt restarts the deinterleaver.

7.2 Read error
--------------

A read burst in which any beat has an error response is read again, up to
cfg_tdi.rd_retries times. Every failed burst pulses axi_rd_err. If the last
allowed attempt fails too, the 16 words of that burst leave as erased words
and the branch goes on.

7.3 Timeout
-----------

The timeout measures the age of each outstanding burst. A free-running tick
advances every 16 cycles. Each burst is stamped with the tick count in the
cycle in which its address valid is raised, and the stamp is removed with its
write response or its last read beat. The age is exact however long a burst
stays open, so a burst issued while the timeout was 0 is measured from its
own issue once a timeout is set. A new cfg_tdi.timeout applies at once to the
bursts in flight. Responses return in issue order, so the
oldest burst of each direction is the one to check. When the oldest write or
read burst has been outstanding for cfg_tdi.timeout ticks, the deinterleaver
restarts one cycle later and axi_timeout is pulsed, between 16 x (timeout - 1)
+ 2 and 16 x timeout + 1 cycles after the burst was issued. A burst that is retried gets a new stamp when it is
sent again. A timeout of 0 turns the check off.

A DRAM that answers every burst late therefore times out even when its
responses follow each other closely.

7.4 Input checks
----------------

The symbol of visit n must have frame_start set exactly when n mod 3,744 = 0.
The following each restart the deinterleaver: a symbol that breaks this rule,
a symbol with disc set (other than the first of a fill), a frame start
whose mode has a new M, a frame start whose mode has a new
carrier, and a frame start whose mode change finds the queue of section 6
full. The offending symbol is not accepted. If it is a frame start it begins the next
fill once the restart completes. A full queue also pulses modeq_overflow.

7.5 Restart sequence
--------------------

A restart pulses the restart event and then runs as follows:

1. No new address is issued and no retry is made. An address whose valid is
   already high stays high until its handshake.
2. The write data of every address already issued is sent in full.
3. BREADY and RREADY are held high, and every outstanding response is taken
   and discarded. Response errors are ignored.
4. The input is not accepted (it is taken and dropped while rx_enable is
   low, section 7.6). Visits already accepted complete, and words already in
   the output queue leave normally.
5. Once no burst is outstanding and no write data is pending, all branch state
   and the mode queue are cleared and the unit waits for the frame start of
   the next fill.

The drain of steps 1 to 5 is limited to 16 x cfg_tdi.timeout ticks, counted
from its first cycle, or to 2^20 ticks when the timeout is 0. A drain that
reaches the limit is abandoned: axi_hung is pulsed and the unit enters the hung
state. A hung unit accepts no input, issues no address, keeps BREADY and
RREADY high and never reports idle, so STATUS.IDLE and STATUS.TBL_OPEN stay
clear. It leaves the hung state only through rst_n, because the bursts that the
DRAM holds cannot be closed from the master side. Software that sees
TDI_HUNG must reset the core together with the interconnect's DRAM port
(section 7.7) and then reload the tables and configuration.

7.6 Enable cleared
------------------

When cfg_rx.rx_enable is cleared, the unit runs steps 1 to 5 without the
restart event and then reports idle. The drain limit of section 7.5 applies
here too. While rx_enable is low tdi_fdi_ready is high, except in the hung
state and in the first cycle after reset, and every symbol offered is dropped,
so the equalizer can finish a readout. While idle no AXI transaction is open
and the output queue still delivers what it holds.
When rx_enable is set again, a new fill starts at the next frame start.

7.7 Reset
---------

rst_n clears every control register, and the unit leaves reset idle. While
rst_n is low, tdi_fdi_ready, tdi_demap_valid and every AXI valid and ready
output are low. The AXI interconnect port must be reset with rst_n because
responses of transactions open at reset are not recognized. The contents of
the buffers are not reset and are never read before they are written.

8 Events and status
===================

The events are listed in the table below. Each is a one-cycle pulse, one cycle
after its cause.

===============  ==============================================================
Event            Meaning
===============  ==============================================================
axi_wr_err       A write response was an error (including retried ones).
axi_rd_err       A read burst had an error response (including retried ones).
axi_timeout      A response timeout (section 7.3).
axi_hung         A drain reached its limit and was abandoned (section 7.5).
restart          A restart begins (section 7.5). Not pulsed for enable cleared.
modeq_overflow   A mode change found the mode queue full.
===============  ==============================================================

The status bits are listed in the table below.

=======  ======================================================================
Status   Meaning
=======  ======================================================================
idle     Set after reset and after the sequence of section 7.6 has ended.
hung     Set from an abandoned drain until reset (section 7.5).
filled   Set from visit 2,652 x M of a fill until the fill ends.
=======  ======================================================================

9 Timing
========

A visit is accepted in one cycle when its branch can take it. The output word
enters the output queue 3 cycles after its visit was accepted, and the queue
holds 4 words. The input is accepted only while the output queue, counting the
words in the visit pipeline, has room. A write burst is fetched from the write
buffer in the cycles in which no local visit reads it.

An OKAY write response releases its DRAM slot in the branch state one cycle
after the response handshake. A write or read address is loaded no earlier
than the second cycle after its burst was selected, because its ring offset is
registered first. A new cfg_tdi.timeout is applied to the outstanding bursts
from the cycle after it changes.

9.1 Rate
--------

The requirement gives 80 cycles per symbol, so a PN420 frame lasts 336,000
cycles and carries 3,744 data symbols. The unit must take every frame within
that frame time. The equalizer delivers a frame in its final readout of about
3,780 cycles, one carrier per cycle, and that readout holds the transform
engine, which is on the frame's serial path. Every cycle by which the unit
stretches the readout therefore lengthens the serial path, and the stretch is
reported beside the frame time.

The rates measured with a fixed DRAM latency of 1,000 cycles on both address
channels are listed in the table below. Back to back gives the cycles per
symbol over two frames after the fill with the input always offered. Frame
burst gives the cycles to take one frame offered one symbol per cycle after
an idle gap of 60,000 cycles, the worst of two frames.

====  ==================  ===========  =================  ==================
M     Back to back        Frame burst  Readout stretch    Measured by
      (cycles/symbol)     (cycles)     (cycles)
====  ==================  ===========  =================  ==================
1     1.00                3,746        0                  make test-tdi
2     2.31                9,659        5,879              make test-tdi
3     3.17                12,113       8,333              make test-tdi
====  ==================  ===========  =================  ==================

Every frame is taken well within the frame time. At M = 1 every branch is
local and the unit keeps pace with the readout. At M = 2 and 3 the DRAM
branches (depth 64 words or more) move their words through the 16 outstanding
bursts of each direction, which carry at most 256 words per DRAM round trip,
so the readout is stretched at this latency.

10 Where requests meet
======================

Requests that meet on one resource have the outcomes listed in the table
below.

========================================  ====================================
Case                                      Outcome
========================================  ====================================
Local visit read and write-burst fetch    The visit reads, the fetch waits a
on the write buffer read port             cycle.
Write response and visit on one branch    Both take effect. They touch
                                          different write slots.
Read data and visit on one branch         Both take effect. They touch
                                          different read slots.
Local visit write and read data beat on   The visit writes. RREADY is low in
the read buffer write port                that cycle, so the beat waits. While
                                          draining the beat is taken and
                                          discarded.
Write response OKAY for the newer slot    The newer slot is held until the
while the older one waits for a retry     older one returns OKAY, then both
                                          are released together.
Restart and an input symbol in one cycle  The symbol is not accepted.
Restart or stop decided in the cycle of   The address is not loaded. The
an address load                           cycle of the decision is that of the
                                          response handshake, timeout or input
                                          symbol that restarts the unit, or the
                                          first cycle with rx_enable low.
Response error during a restart           Ignored, no event.
========================================  ====================================

11 Verification
===============

11.1 Unit testbench
-------------------

The unit testbench (suite tdi, run by make test-tdi) drives the unit through a
harness that delays the AXI address channels by a fixed latency in front of
cocotbext-axi's AxiRam, can force SLVERR on chosen responses and can hold the
address channels or a write response. The harness drives cfg_rx.mode.tdi_m
from its cfg_m input, apart from the M of the symbols, so that a test can
show that the unit ignores the register copy. It holds every frame start from cocotb back
for its first cycle. The input stream is the output of a reference convolutional
interleaver fed with numbered symbols, so the output must be the numbered
symbols in order with their tags. A reference deinterleaver written from
section 2 checks the same outputs where the test keeps them all. The bound
checker's assertions (output and AXI handshakes, burst shape, outstanding
limits, queue overflow, ring room, quiet reset, drain and idle) are counted,
and every test fails on any failed assertion.

The tests are listed in the table below.

================================  ================================================
Test                              Case
================================  ================================================
order_m1                          M = 1, input gaps, output backpressure, random
                                  DRAM stalls.
order_m2                          M = 2, random DRAM stalls.
order_m3_latency_1000             M = 3, fixed 1,000-cycle DRAM latency.
order_m52_latency_250             M = 52, fixed 250-cycle latency, an output stall
                                  of 5,000 cycles.
order_m240_generated              M = 240, 250-cycle latency and random stalls. The
                                  harness makes the stream and checks the order.
mode_tags_m2                      Constellation and rate change every frame.
modeq_overflow_m20                More pending mode changes than the queue holds.
write_slverr_retried              One write SLVERR with retries left.
write_slverr_restart              One write SLVERR with no retry left.
read_slverr_retried               One read SLVERR with a retry left.
read_slverr_erased                One read SLVERR with no retry left: one burst of
                                  16 erased words, every other word in order.
timeout_restart                   Address channels held until the timeout, then
                                  released. Every response is drained and the
                                  refill is in order.
timeout_oldest_age                Write responses one every 200 cycles with a
                                  256-cycle timeout. The oldest burst times out
                                  though no gap between responses reaches the
                                  limit, and the drain ends without hung.
dram_never_answers                Address channels held for good. One timeout, one
                                  restart, then hung after 16 timeouts of drain,
                                  held until reset and cleared by it. A new enable
                                  after the reset gives a new fill in order.
timeout_write_old_reads_return    Write responses stopped while read bursts return.
                                  The oldest write times out within the bounds of
                                  section 7.3, then one restart and a refill.
timeout_set_with_old_bursts       Bursts held open for 2^17 + 10 ticks with the
                                  timeout at 0, then a timeout of 100 is set and
                                  fires within 4 cycles. A timeout lowered below the
                                  age of bursts in flight fires, and a timeout set
                                  to 0 during the drain gives no hung.
rate_m1_latency_1000              M = 1, 1,000-cycle latency. Rate measured back to
                                  back and for single frames offered one symbol per
                                  cycle (section 9.1).
rate_m2_latency_1000              As rate_m1_latency_1000 at M = 2.
rate_m3_latency_1000              As rate_m1_latency_1000 at M = 3.
m_from_frame_mode                 Frames tagged M = 3 with the register at 5 come
                                  out in M = 3 order. A register change alone
                                  restarts nothing, and a frame tagged M = 2 with
                                  a new constellation restarts the deinterleaver
                                  and opens the new fill in M = 2 order.
m_change_restart                  A frame start with a new M in its mode.
write_error_last_at_aw_load       The last of three failed attempts of a write
                                  burst is taken in a cycle in which a write
                                  address would be loaded. No address is raised
                                  in the drain, and the refill is in order.
write_error_last_at_ar_load       As write_error_last_at_aw_load, beside a read
                                  address load.
timeout_at_aw_load                A timeout fires in a cycle in which a write
                                  address would be loaded.
timeout_at_ar_load                As timeout_at_aw_load, beside a read address
                                  load.
stop_at_aw_load                   rx_enable is cleared in a cycle in which a
                                  write address would be loaded. No address is
                                  raised in the drain, then a new fill.
stop_at_ar_load                   As stop_at_aw_load, beside a read address load.
enable_cleared_drains             Enable cleared under traffic. Idle is reported
                                  with no burst open while every symbol offered
                                  is taken and dropped, then a new fill.
reset_mid_traffic                 Reset under traffic with the DRAM model reset too,
                                  and a frame start on the input in the first cycle
                                  after reset.
================================  ================================================

11.2 Formal
-----------

formal/tdi/tdi.sby checks the ordering of section 2 with SymbiYosys at
reduced sizes, with bursts of 2 beats (8 words) and frames of 8 symbols. The
input is the output of the matching interleaver with one marked source symbol
at a position the solver chooses, and M is chosen by the solver within the
task's range. The assertions are the following:

* output j carries the mark exactly when j is the marked position;
* output j leaves only after input j + (B - 1) x B x M was taken;
* frame_start and disc are set as in section 2.3;
* no DRAM beat is written again before it was read back;
* no restart happens;
* in the tasks with a prompt DRAM and no stalls, the input never waits 24
  cycles or more.

The DRAM model takes one write and one read at a time and never answers with
an error. Errors, restarts, enable and reset after the first are not part of
the formal model. These proofs are bounded. make formal runs every task.

The tasks are listed in the table below. Depths are in cycles from the start
of reset, which lasts 3 cycles.

==============  ========  ======  ==========================================  =====
Task            Branches  M       Stalls                                      Depth
==============  ========  ======  ==========================================  =====
bmc_b2          2         1 to 9  None, and the DRAM answers at once.         110
bmc_b4          4         1 to 3  DRAM delays chosen by the solver.           70
bmc_b4_stalls   4         1 to 3  Input gaps, output stalls and DRAM delays   30
                                  chosen by the solver.
cover_b2        2         9       As bmc_b2. Output 2 at M = 9.               48
cover_b4        4         3       As bmc_b4. Output 4 at M = 3.               64
==============  ========  ======  ==========================================  =====

The formal model sets LOCAL_MAX to one burst (8 words), so branch 0 spills to
DRAM at M = 9 in bmc_b2 and at M = 3 in bmc_b4. Its local circle stays in the
write buffer, so the reads and writes of the local half in the read buffer
are checked only by simulation, and their positions by the proof below. The
cover tasks show that an output read back from DRAM is reached within the
depth of the matching bmc task. bmc_b4_stalls is too short to reach an output
at M = 3, so with stalls the DRAM path is checked only by simulation.

formal/tdi/tdi_visit.sby proves the arithmetic of sections 2.2, 3.1 and 3.2
by k-induction at the full size, for every M from 1 to 720: the branch of
each visit, whether it writes and reads, the words each branch holds, and
the buffer positions that each visit writes and reads. The model holds
dld_tdi_visit and dld_tdi_branches, with visits at any time and the AXI-side
events free. Its rules are the assertions of dld_tdi_visit_checker, which is
bound into the unit in every simulation. The verification plan (section
Formal proofs) lists the rules and states how this proof and the bounded
ones together give the order for every M.
