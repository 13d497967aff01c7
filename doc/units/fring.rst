==========================
Frame ring (dld_fring)
==========================

1. Design
=========

The frame ring holds the symbol-rate samples written by acquisition until the
frame sequencer has processed the frame they belong to. It contains a RAM of
12,288 samples of 24 bits (I in bits [23:12], Q in bits [11:0], both two's
complement, packed as section 7 describes), a queue of four frame records,
and an arbiter that shares the RAM between the writer and the two read ports
(chest and hdrrm).

Frame k occupies the ring from the first symbol of header k up to, but not
including, the first symbol of header k+1. It is announced to the frame
sequencer once the first 945 samples (one CIR span) of header k+1 are written,
and its space is freed when the sequencer releases it.

2. Ports
========

The ports are listed below. All are in the core clock domain.

=========================== ====== ================== ==========================================
Port                        Dir    Type               Meaning
=========================== ====== ================== ==========================================
clk                         in     logic              core clock
rst_n                       in     logic              core reset, active low, synchronized
cfg_rx                      in     dld_cfg_rx_t       only rx_enable is used
acq_ring_valid              in     logic              one sample from acquisition, no ready
acq_ring_data               in     dld_acq_ring_t     sample and frame tag
fring_acq_overrun           out    logic              one-cycle pulse, a frame was lost
fring_fseq_frame_valid      out    logic              announcement valid
fseq_fring_frame_ready      in     logic              announcement taken
fring_fseq_frame            out    dld_ring_frame_t   announced frame
fseq_fring_release          in     logic              one-cycle pulse, oldest announced frame freed
chest_fring_rd_valid        in     logic              chest read request
fring_chest_rd_ready        out    logic              chest request accepted
chest_fring_rd_addr         in     dld_ring_addr_t    ring address of the read
fring_chest_rd_data_valid   out    logic              read data valid
fring_chest_rd_data         out    dld_cplx12_t       read data
hdrrm_fring_rd_*            \-     \-                 the same four signals for hdrrm
=========================== ====== ================== ==========================================

3. Writes
=========

The writer may present one sample per cycle (acquisition presents one per
80 cycles). A sample is taken whenever acq_ring_valid and cfg_rx.rx_enable
are both high. Written samples go to consecutive addresses starting at 0
after reset or a stop, wrapping from 12,287 to 0. A sample that is not
written (see section 5) does not advance the write address.

A sample whose tag has hdr_start set opens a new frame record with its base
at the current write address and with hdr_mode, frame_num, lost, mode and
two_iter taken from that tag. Every later sample of the frame ORs its
tag.lost into the record. The other tag fields are read only on the
hdr_start sample.

4. Reads
========

Each read port is a valid/ready address stream. A request is accepted in a
cycle where valid and ready are both high, and the RAM word is returned on
the port's rd_data with rd_data_valid high exactly one cycle later. Data
therefore return in request order. rd_data carries the RAM output in every
cycle and is meaningful only with rd_data_valid.

Addresses 12,288 to 16,383 are wrapped by clearing bits [13:12], so a client
may add an offset below 4,096 to a base without its own wrap. A read returns
the word as written by the last write accepted before the read request.

Requests meet on the RAM as follows:

* A cycle with acq_ring_valid high is a write cycle. Both ready outputs are
  low, whether or not the sample is written.
* In any other cycle, a lone request is accepted.
* When both ports request, the port that was not accepted last is accepted
  (chest first after reset).

The ready outputs depend on acq_ring_valid and on the other port's valid,
never on their own port's valid.

5. Frame records, announcement and overrun
==========================================

5.1 Announcement
----------------

Up to four records are held, from the oldest unreleased one to the frame
being written. Records are announced in order, and the announcement is a
valid/ready stream whose payload is held while it waits. The payload is
undefined while the announcement valid is low. The payload fields are given
below.

=========== ====================================================================
Field       Value
=========== ====================================================================
hdr_base    ring address of the first symbol of header k
next_base   ring address of the first symbol of header k+1 (see 5.2 for lost frames)
hdr_mode    tag.hdr_mode of header k
frame_num   tag.frame_num of header k
lost        1 when the frame must not be processed
mode        tag.mode of header k (carrier, qam, rate, tdi_m)
two_iter    tag.two_iter of header k
=========== ====================================================================

Frame k becomes ready for announcement, with lost as accumulated, when the
945th sample of frame k+1 is written. The announcement valid rises in the
cycle after that write at the earliest.

fseq_fring_release frees the oldest frame that has been announced and not
released. The sequencer may take frame k+1 before it releases frame k, so two
announced frames can be held at once. The 12,288 samples hold a frame for
529,440 cycles from its announcement at PN945, and longer at the shorter
headers (transform engine specification, section 7.4). A release with no such frame is ignored. A release in the cycle
in which an announcement is taken applies only to frames announced earlier.

5.2 Lost frames
---------------

Lost frames are always announced, with lost set, so that the sequencer sees
every frame number that opened a record. The cases are listed below.

=================================================== ============================================= =============
Case                                                Frame marked lost and made ready               next_base
=================================================== ============================================= =============
tag.lost set on any sample of frame k               k, announced at the normal time               header k+1
hdr_start whose frame_num is not k+1                k, at that header                             write address
frame k+1 closed or stopped before 945 samples      k, at that event                              header k+1
overrun inside frame k+1 (5.3)                      k, if still waiting (k+1 is marked lost only)  header k+1
hdr_start refused (5.3)                             the frame in progress, at that header          write address
=================================================== ============================================= =============

"Write address" is the write address at the moment the record is closed,
which is the base the refused or discontinuous frame would have had.

5.3 Overrun
-----------

The ring is full when at least one record is held and the write address
equals the base of the oldest unreleased record. A sample that arrives when
the ring is full is not written, and:

* a body sample stops the frame in progress. The frame is marked lost, and
  its remaining samples are discarded until the next hdr_start.
* an hdr_start sample is refused, as it is when four records are already
  held. No record is opened, the frame in progress (if any) is closed as
  lost, and every sample up to the next hdr_start is discarded.

fring_acq_overrun pulses for one cycle, one cycle after the sample that
stopped a frame or was refused. Discarded samples after that give no further
pulse. A refused frame opens no record and is never announced, so the
sequencer sees a gap in frame numbers after the lost announcement of its
predecessor.

6. Stop and reset
=================

While cfg_rx.rx_enable is low the ring takes no samples, the record queue is
emptied, the announcement valid is low and the write address returns to 0.
Reads are still served. The same state follows rst_n. RAM contents and
frame records are not cleared by either.

7. Sample memory
================

The 12,288 samples are packed eight to a 192-bit word, and ring address a
lies in word a[13:3], slot a[2:0], which takes bits [24s+23:24s] of the word
for slot s. The word memory is a one-read one-write RAM of 1,536 words with a
bit write mask, built from twelve banks of three fakeregfile_128x64 macros.
The ring therefore fills its macros exactly, as shown in the table below.

=========================  ==============  ======  ==========
Memory                     Words x bits    Macros  Macro bits
=========================  ==============  ======  ==========
Sample words (u_ring_ram)  1,536 x 192     36      294,912
=========================  ==============  ======  ==========

A sample is written alone, with the mask set on its own slot, so no other
sample of the word is read or rewritten. A read returns the whole word one
cycle after the request and the registered slot picks the sample out of it.
The arbitration and timing of sections 3 and 4 are unchanged, and the read
port of the macro is used only in cycles that are not write cycles.

8. Verification
===============

The unit testbench (make test-fring) drives the writer, both read ports and
the sequencer side from cocotb and checks every announcement, overrun pulse
and read word against a Python model written from this specification. The
bound checker asserts the read latency, write priority, single grant,
announcement hold and record pointer bounds.
