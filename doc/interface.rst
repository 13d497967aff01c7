=====================================
dillard-demod interface specification
=====================================

.. sectnum::

Block
=====

dld_top is a dual-mode DTMB demodulator. Complex baseband samples from the
tuner enter in their own clock domain, pass an asynchronous FIFO into the core
clock and are synchronized, frame by frame channel-estimated, transformed,
equalized and deinterleaved. The data symbols then pass a convolutional time
deinterleaver held in DRAM behind an AXI4 master, a soft demapper, a layered
QC-LDPC decoder and the outer decoder, which delivers 188-byte transport
packets on an 8-bit port. Software configures the block and loads every
standard table over APB4. One interrupt and one lock output report status.

Every signal named here is seen at the ports of dld_top. Internal unit
boundaries are listed in section 9 for the testbench's stream monitors.

Clocks and resets
=================

The block has two clock domains. Only the write side of the input FIFO runs in
the tuner domain.

The clocks and resets are listed in the table below.

============  ==========  ======================================================
Port          Domain      Description
============  ==========  ======================================================
clk           core        Core clock, 604.8 MHz nominal (80 cycles per symbol).
                          Also clocks the APB4 slave and the AXI4 master.
rst_n         core        Active-low core reset, asserted asynchronously and
                          released through a synchronizer. It is also the AXI4
                          master's ARESETn.
adc_clk       tuner       Sample clock, near 30.24 MHz (four samples per symbol),
                          up to 100 ppm from the transmitter and from clk.
adc_rst_n     tuner       Active-low tuner reset, asserted asynchronously and
                          released through a synchronizer in the tuner domain.
============  ==========  ======================================================

Each reset is carried into the other domain. The input FIFO holds both of its
sides in reset until both have seen a reset, so both pointers restart
together.

The effect of each reset alone is given in the table below.

=====================  =========================================================
Reset                  Effect
=====================  =========================================================
rst_n alone            Every core unit returns to its reset state and every
                       register to its reset value. TBL_RRC and TBL_OUTER
                       reset to zero, and the RAM tables keep their contents.
                       The FIFO write side discards samples until the core
                       leaves reset. While rst_n is low, PREADY, every AXI
                       valid and ready output, ts_valid, irq and lock are low.
                       The integrator must reset the interconnect port of the
                       AXI master with rst_n.
adc_rst_n alone        The FIFO is emptied. The core side sees a sample gap
                       and raises the sample-gap event. Acquisition restarts
                       at once, because the number of samples lost is not
                       known. Frame sync is lost, which raises the sync-lost
                       and frame-lost events and lowers lock. Registers,
                       tables and the AXI master are not reset.
=====================  =========================================================

The first APB access in the cycle after rst_n is released completes normally
with the reset values. The FIFO write side leaves reset through a two-stage
synchronizer on adc_clk, so the samples of the first two rising edges of
adc_clk after adc_rst_n is released are discarded, and the first sample
written is that of the third edge. The same holds after a core reset,
counted from the release of the later of the two resets.

Ports
=====

Tuner samples
-------------

A sample is taken on every rising edge of adc_clk on which adc_valid is high.
There is no ready signal. The nominal rate is one sample in every adc_clk
cycle.

The sample ports are listed in the table below.

=========  =====  ======  =======================================================
Port       Width  Dir     Description
=========  =====  ======  =======================================================
adc_valid  1      in      Sample strobe, adc_clk domain.
adc_i      12     in      In-phase sample, two's complement.
adc_q      12     in      Quadrature sample, two's complement.
=========  =====  ======  =======================================================

The nominal rate is one sample per 20 core cycles. While the FIFO holds
samples the core reads it at one sample per 8.5 core cycles on average at
the nominal resampler step, and between one per 7.6 and one per 11.3
cycles as the timing loop steers the resampler (front end specification,
section 1). Two reads are never closer than 7 cycles. The core therefore
meets the required sustained rate of one sample per 16 cycles, and
a tuner that runs 100 ppm fast never fills the FIFO. A tuner faster than the
read rate fills the 16-deep FIFO. A sample that finds the FIFO full is lost,
and the loss raises the FIFO overflow event. The frame in progress is then
declared lost.

APB4 slave
----------

The APB4 slave follows the AMBA APB protocol version 2.0 with PSTRB and PPROT.
PREADY may be held low for wait states during table reads. PPROT is ignored.

The APB ports are listed in the table below.

=======  =====  ======  =========================================================
Port     Width  Dir     Description
=======  =====  ======  =========================================================
psel     1      in      Select.
penable  1      in      Enable, second cycle of a transfer.
pwrite   1      in      Write when high.
paddr    16     in      Byte address. Bits 1:0 are ignored.
pwdata   32     in      Write data.
pstrb    4      in      Write byte strobes.
pprot    3      in      Protection type, ignored.
pready   1      out     Transfer complete.
prdata   32     out     Read data, valid with pready.
pslverr  1      out     Transfer error, valid with pready.
=======  =====  ======  =========================================================

The address space is divided into sixteen regions of 4 KB by paddr[15:12].
Region 0 holds the registers (section 6). Regions 1 to 11 are windows onto the
table memories (section 7). Regions 12 to 15 are unmapped.

An access is refused with PSLVERR in the cases listed below. A refused write
changes nothing and a refused read returns zero.

* The address is unmapped, or it lies in a table region that the build does
  not have, or past the end of its table.
* The access is to a table region while the receiver runs, that is while the
  enable bit is set or the block has not yet reported idle.
* A table write has not all four byte strobes set.

AXI4 master
-----------

The AXI4 master serves only the time deinterleaver. Its data bus is 128 bits
wide and its address 32 bits. The ID width is the parameter AXI_ID_W (default
4). Every burst is INCR, four beats of 16 bytes, aligned to 64 bytes, with all
byte strobes set. Reads use one ID and writes another, so responses return in
order. Up to 16 reads and 16 writes are outstanding. AxLOCK, AxCACHE, AxPROT
and AxQOS are constant.

The AXI ports are listed in the table below. Every port has the prefix
m_axi\_.

====================================  ==========  ===============================
Ports                                 Dir         Description
====================================  ==========  ===============================
awid, awaddr, awlen, awsize, awburst  out         Write address.
awlock, awcache, awprot, awqos        out         Write attributes, constant.
awvalid / awready                     out / in    Write address handshake.
wdata, wstrb, wlast                   out         Write data.
wvalid / wready                       out / in    Write data handshake.
bid, bresp                            in          Write response.
bvalid / bready                       in / out    Write response handshake.
arid, araddr, arlen, arsize, arburst  out         Read address.
arlock, arcache, arprot, arqos        out         Read attributes, constant.
arvalid / arready                     out / in    Read address handshake.
rid, rdata, rresp, rlast              in          Read data.
rvalid / rready                       in / out    Read data handshake.
====================================  ==========  ===============================

WLAST is low while WVALID is low. The other payload outputs of a channel are
undefined while its valid is low.

The time deinterleaver's buffer starts at the base address register, which
must be 4 KB aligned. Each branch has a fixed ring sized for the largest M of
the build, so the buffer occupies 3,825,536 bytes in the large build and
1,279,616 bytes in the small build at every M. Its layout is given in the time
deinterleaver specification.

During a fill, branch i stores symbols only from round i x M on (time
deinterleaver specification, section 2.2), so at M = 240 only branch 0 writes
to the DRAM in the first 3.3 frames of a fill.

A write response of SLVERR or DECERR is retried up to the register-set count
and then restarts the deinterleaver. A read response error is retried and then
the burst's symbols leave as erasures. From the cycle after the error response
(the BRESP handshake, or the read handshake with RLAST) on, the retry has
precedence over every burst of its direction not yet selected. A burst
selected in the cycle of the response or earlier is issued first, so its
address can precede the retry's, which is raised four cycles after the
response at the earliest. A burst whose response has not returned within the
register-set timeout (TDI_ERR.TIMEOUT), counted from the issue of its address,
restarts the deinterleaver. On every restart the master completes open write
bursts, issues no new address and accepts and discards every outstanding
response before it refills.

This drain is limited to 16 timeouts, or to 2^20 ticks of 16 cycles while the
timeout is 0. A DRAM that still holds a response at that limit is taken as not
answering: the deinterleaver stops for good,
STATUS.TDI_HUNG is set and the TDI_HUNG interrupt cause is raised. The
receiver then delivers no more packets and never reports idle, and its AXI
master keeps BREADY and RREADY high. Software must then assert rst_n together
with the reset of the interconnect's DRAM port, as for any core reset, and
load the tables and configuration again before it sets the enable bit.

When the enable bit is cleared, the master issues no new address, completes
open bursts and collects every response, and the block then reports idle. The
same drain limit applies, and a DRAM that holds a response past it leaves the
block hung instead of idle. The idle bound is given in section Operation.

Transport stream
----------------

Packets leave one byte per cycle in which ts_valid and ts_ready are both high.
ts_valid does not depend on ts_ready, and the byte and its flags are held while
ts_valid is high and ts_ready is low. While ts_valid is low, ts_start and
ts_error are low and ts_data is undefined.

The TS ports are listed in the table below.

========  =====  ======  ========================================================
Port      Width  Dir     Description
========  =====  ======  ========================================================
ts_data   8      out     Packet byte. The first byte of every packet is 0x47.
ts_valid  1      out     Byte valid.
ts_start  1      out     First byte of a 188-byte packet.
ts_error  1      out     Packet error, set on every byte of a packet whose
                         data came in part from a failed codeword.
ts_ready  1      in      Consumer accepts the byte.
========  =====  ======  ========================================================

Every packet is complete and in order. ts_error is set exactly when a BCH
codeword that carries any byte of the packet was uncorrectable or the LDPC
codeword that carries it did not converge. The output FIFO holds 24 packets.

The packetizer finds the packet grid by its 0x47 sync bytes and confirms a
lock after OUTER.TS_CONFIRM sync bytes in a row on the grid (three at
reset). The packets of the confirmation window are held in the output FIFO
and leave once the lock is confirmed, so the first packet of a lock reaches
the port after the codeword that carries the confirming sync byte has been
decoded, and no packet leaves from a start that is rejected. Once locked, a
sync byte received wrong in a failed codeword is bridged by a flywheel of
OUTER.SYNC_FLYWHEEL missed bytes, so the packet still starts with 0x47 and
its ts_error follows the rule above. A wrong sync byte in BCH codewords that
decoded, within an LDPC codeword that converged, means that the grid is
wrong. Because convergence is known only at the end of the LDPC codeword,
the packets from such a byte on are held until then, and sync is lost there
if the codeword converged. Every loss of sync at a wrong sync byte raises
the TS_SYNC_LOST cause, and each packet held from such a byte on is then
dropped and counted in CNT_TS_DROP, because it stands for a packet sent on
the new grid before the search found it (outer decoder specification,
section 6.3). The search follows one start at a time and rejects a false
one only a packet later, so it can take several packets before the next
lock. Every packet passed over from the loss to the first packet of the next
lock is counted in CNT_TS_DROP too, as the distance in bits from the old
grid position after the last packet committed or freed to the new sync byte,
divided by 1,504 and rounded to the nearest packet (outer decoder
specification, section 6.5). The packets dropped at a loss of sync are
counted when the next lock is confirmed, and not at all when a
discontinuity or a stop comes first, so that noise decoded after a loss of
signal is counted only if a lock follows it without a discontinuity. While
the grid does not move the count equals the packets lost exactly. After a
slip of the grid it can differ from them by one, or by two at a loss at the
end of a codeword. A start that is not confirmed is dropped without an
event of its own, and its packets are counted within that distance.
When the consumer stalls so long that a whole packet cannot be stored, whole
packets are dropped and counted, never part of one. After a discontinuity
(a lost frame, a deinterleaver restart, or a codeword dropped at a mode change)
the open packet is discarded and counted, and the sync search restarts.

Status
------

The status ports are listed in the table below.

=====  =====  ======  ===========================================================
Port   Width  Dir     Description
=====  =====  ======  ===========================================================
irq    1      out     Level interrupt, high while any enabled cause is pending.
lock   1      out     High while frame sync is held, SI is decoded and the fine
                      carrier loop is locked.
=====  =====  ======  ===========================================================

Operation
=========

Software stops the receiver (enable bit clear), waits for idle, loads the
tables, writes the configuration and sets the enable bit. The receiver then
searches for frame headers, locks carrier and timing, decodes system
information and delivers packets once the time deinterleaver has filled.

STATUS.IDLE is set at most 40,000 core cycles after the APB write that clears
CTRL.RX_ENABLE, plus the time that the DRAM takes to answer the bursts open at
that write. The longest piece of work that is finished rather than dropped is
an engine transform already past its load, which the real-time target limits
to 25,000 cycles. A readout (3,780 words), a pass, the decoder's codeword in
output and the outer decoder's codeword in work each take less. Software must
not set the enable bit again before STATUS.IDLE is set.

The mode registers are shadowed. A write reaches the shadow copy, which takes
effect at the next frame boundary, or at once while the receiver is stopped.
Mode information travels with the data, so every unit applies a change at the
frame or codeword that it belongs to.

Lock
----

The lock output rises when acquisition holds frame sync, the last SI
decision found a pattern and the fine carrier loop is locked
(STATUS.CARRIER_LOCK). Frames received before lock are processed all the
same, and their packets are delivered correct or flagged, but the MER
register counts only frames that leave the equalizer in lock. Lock falls at
the loss of frame sync, at an SI decision that fails, and at a fine carrier
update that the loop skips (a phase step, acquisition specification, section
5.3) until the next update is taken. The loss of frame sync comes with the
window of the ACQ_SEARCH.LOSS_FRAMES-th consecutive missed header. A frame
marked lost makes no SI decision, and acquisition marks lost both the frame
of a missed header and the frame before it, whose reconstruction needs the
missed header. A signal that stops therefore lowers lock only at the loss of
frame sync, two symbols after the expected peak of the LOSS_FRAMES-th
missing header, and counts no SI failure. An SI failure of a frame that was
received whole lowers lock at once and counts in CNT_SI_FAIL. Lock rises
again once all three conditions hold.

The fine carrier loop measures the header phase once a frame, so it cannot
tell a residual offset from one that differs by a whole number of turns per
frame (1.8 kHz at PN420). A loop that settles one frame rate off keeps frame
sync and carrier lock while every SI fails. The receiver therefore counts the
frames written in frame sync without lock, from frame sync or from the last
fall of lock. When the count reaches ACQ_SEARCH.RELOCK_FRAMES, acquisition
returns to the search as after a sample gap (sync_lost and frame_lost
events, the frame being written marked lost, the NCO frequency cleared),
and CNT_RELOCK counts the event. A RELOCK_FRAMES of 0 turns the rule off.
At the reset value of 12, a receiver that locks falsely from the start
locks again after about 3 + 12 + 6 frames at PN420. A stretch of more than
RELOCK_FRAMES frames whose SI fails in frame sync, such as a long fade,
also starts a new search.

Mode changes
------------

The mode of a frame is its header mode, carrier mode, constellation, code
rate and interleaver depth M. The SI of frame f gives the mode of the data
symbols mapped in frame f. The source of each part and the point at which a
change takes effect are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Part
     - Source
     - A change takes effect
   * - Header mode
     - Search of all three modes (MODE.HDR_AUTO set) or MODE.HDR_FORCED
     - At the first frame found after a loss of frame sync.
   * - Carrier mode and reconstruction iterations
     - MODE.CARRIER and MODE.TWO_ITER
     - From the frame whose header commits it.
   * - Constellation and rate
     - SI mode map entry of the frame's SI pattern (CTRL.AUTO_MODE set), or
       MODE.QAM and MODE.RATE
     - With the first data symbol mapped in the frame.
   * - M
     - TDI_M of the same map entry (CTRL.AUTO_MODE set), or MODE.TDI_M
     - At the frame's first data symbol into the time deinterleaver.

MODE_ACTIVE is committed in the cycle in which the first symbol of header f
is written to the frame ring. Acquisition tags that header with the committed
CARRIER, TWO_ITER, QAM, RATE and TDI_M, and the tag goes with the frame's
announcement to the frame sequencer, the channel estimator, header removal,
the equalizer and the frequency deinterleaver. Each of them reads these
fields for frame f from the tag and never from MODE_ACTIVE, so frame f is
processed whole in the mode committed at header f, whatever is written while
it is processed. The ring writer delays the stream by 1,023 symbols, so
header f is written about a quarter of a PN420 frame after it was received.
To switch at frame g, software writes MODE after header g - 1 has been
written to the ring and before header g is, a window of one frame. A write
in the middle of received frame g - 1 is inside it in every header mode.

With CTRL.AUTO_MODE set, a frame whose SI is not found keeps the mode of the
frame before it, and the frames before the first SI decision since reset take
the QAM, RATE and TDI_M of their own tag. M is clamped to 1 to 720, and the small build uses 240 whatever
the map or the register holds. The SI mode map is a loaded table, so an entry
may give any M in that range (the test tables hold M = 1 and 2 beside 240 and
720).

A change of constellation or rate needs no restart. The time deinterleaver
tags each output frame with the mode of the frame it was mapped in, and the
demapper restarts codeword alignment at the first symbol of the new mode. A
codeword that is still open there straddles the change. It is dropped and
counted in CNT_CW_DROP, the next codeword carries a discontinuity and the
outer decoder discards the open packet (CNT_PKT_DISCARD). A transmitter that
ends its last codeword at the change loses no packet. With two reconstruction
iterations, iteration 1 slices every data symbol in the constellation of the
frame it was mapped in (equalizer specification, section 9.2).

A new M restarts the time deinterleaver, and so does a new carrier mode. A
new carrier mode is taken at the first data symbol of the frame that carries
it. A new M found by the SI is taken only in the EQ.SI_M_CONFIRM-th frame in
a row whose SI gives it, so that one wrongly decided SI never restarts the
deinterleaver, while the constellation and rate follow the SI of every
frame (equalizer specification, section 6.1). The restart runs as after an
AXI error. Open bursts complete and every response is collected, the
contents are discarded, CNT_TDI_RESTART counts one and the TDI_RESTART cause
is raised. The frame that takes the change begins the new fill, and the
first output, 2,652 x M symbols later, is the first data symbol mapped in
that frame, with a discontinuity. The symbols of earlier frames still held
are lost, so their codewords are dropped as partial ones or never start, and
no packet is delivered from them. The transmitter is expected to restart its
interleaver at the first frame of the new M, so at the reset value of
EQ.SI_M_CONFIRM the data mapped in that frame is lost as well. RX_MODE.TDI_M
shows the M in use.

The header mode is not carried in the SI. A change on air is followed through
a loss of frame sync. Acquisition misses the header at the expected position
for ACQ_SEARCH.LOSS_FRAMES frames, counts the loss in CNT_SYNC_LOST and
searches again. With MODE.HDR_AUTO set, the search steps through PN420,
PN595 and PN945 and locks on the new mode, and the frame numbers that then
resume are not consecutive, so the deinterleaver restarts. The frame before
the change is marked lost, because the header that follows it is missed,
and the frames announced while sync is being lost hold no data. The
codewords with symbols in these frames, which include codewords mapped up to
ceil(51 M / 72) frames before the change, fail or are dropped, and their
packets are flagged or not delivered.

With MODE.HDR_AUTO clear, the search keeps to MODE_ACTIVE.HDR_FORCED, which
it reads when the receiver is enabled. Software then follows a new header
mode by clearing CTRL.RX_ENABLE, waiting for STATUS.IDLE, writing
MODE.HDR_FORCED and setting CTRL.RX_ENABLE again.

Registers
=========

.. include:: registers.rst

Tables
======

.. include:: tables.rst

Unit boundaries
===============

Every unit boundary is a valid/ready stream whose payload is a packed struct
of dld_pkg. A transfer takes place when valid and ready are both high. Valid
does not depend on ready, and the payload is held while valid is high and
ready is low. The front end, acquisition and the frame ring writer see no
backpressure and have no ready.

The engine's read-modify-write port carries dld_xf_rmw_t both ways. Toward
eq, exp is the buffer's block exponent. Back to the engine, every word
carries the pass's result exponent in exp, with addr and last as received,
and the engine takes exp of the word with last set as the job's result
exponent (design review DR-05). A pass therefore changes the exponent that
the next job and every reader see.

Clearing cfg_rx.rx_enable does not change the handshake. A producer that
abandons its step keeps the word on offer until it is taken and offers no
further word. While rx_enable is low no consumer holds a producer back. eq,
fdi and the engine take the words of a step that they finish as usual, and
the engine drops an open load. chest, hdrrm, tdi, demap, ldpc and outer keep
ready high and drop every word offered, except that outer still takes and decodes the rest of a codeword whose first
beat it took before the stop.

Every unit that holds partial work abandons it once rx_enable is low, as
listed in the table below, and then reports idle.

=======================  ======================================================
Unit                     Work dropped or finished while rx_enable is low
=======================  ======================================================
chest, hdrrm             The open step is abandoned without done.
xform                    An open load is dropped. A transform, pass or readout
                         already past its load runs to its end, and no new step
                         is issued.
eq, fdi                  The open step runs to its end. A readout therefore
                         delivers the rest of its frame, which tdi drops.
tdi                      Open bursts complete and every response is collected
                         (section Ports). Symbols offered are dropped.
demap                    Symbols offered are dropped, the gearbox and the
                         codeword count are cleared and the phase search
                         restarts. Symbols already in the pipeline are dropped
                         at the gearbox.
ldpc                     Beats offered and both channel buffer halves are
                         dropped, and the codeword in loading, decoding or
                         dumping is abandoned without a cw_done event. A
                         codeword whose output has started is sent whole.
outer                    A codeword already started is decoded and its whole
                         packets are committed. The open packet is then
                         discarded.
=======================  ======================================================

A stop is followed by a new acquisition. When rx_enable is set again every
unit starts clean, the deinterleaver refills and the first codeword carries a
discontinuity.

The streams are listed in the table below.

=======================  =================  =======================================
Stream                   Payload            Rate
=======================  =================  =======================================
fe_acq                   dld_fe_acq_t       2 samples per symbol
fe_acq_evt               dld_fe_evt_t       one-cycle pulse per front end loss
acq_ring                 dld_acq_ring_t     1 sample per symbol
fring_fseq               dld_ring_frame_t   1 per frame
chest_hdrrm_tap          dld_tap_t          up to 128 per iteration
hdrrm_chest_win          dld_cplx16_t       2L - 1 per two-iteration frame
chest_xf_load            dld_xf_load_t      3,780 per job
hdrrm_xf_load            dld_xf_load_t      3,780 per job
xf_eq_rmw / eq_xf_rmw    dld_xf_rmw_t       3,780 per pass each way
fdi_tdi                  dld_eq_tdi_t       3,744 per frame
tdi_demap                dld_tdi_demap_t    3,744 per frame
demap_ldpc               dld_demap_ldpc_t   936 beats per codeword
ldpc_outer               dld_ldpc_outer_t   per codeword
=======================  =================  =======================================

Signal levels
=============

The frame processing from the frame ring to the time deinterleaver keeps one
level rule. The unit of level is one component of a header symbol, which is
also the scale of the data constellations: every constellation has unit
average power, a body sample of the transmitter has unit power and a header
symbol is +-1+-j. A path of gain h (a complex number) therefore carries a
header component as h ring LSB and a body sample of unit power at abs(h) LSB
RMS. A block-floating engine word w with block exponent e stands for
w x 2^e, and the engine's forward and inverse transforms carry no 1/3,780
factor (transform engine specification, section 3). N is 3,780.

The level and scale at each boundary are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Boundary
     - Format
     - Level and scale
   * - Ring samples (acq_ring, ring reads)
     - 12-bit I and Q
     - A unit-power body sample at abs(h) LSB RMS. The AGC sets abs(h), which
       is about 440 at agc_target 512 (make test-top). The AGC loop must be
       slow against a header (agc_shift 14 or more), or it pulls the header
       down to the body's level and every estimate below comes out 3 dB low.
   * - CIR tap (chest_hdrrm_tap)
     - 16-bit I and Q
     - 8 h, that is 1/8 ring LSB per unit.
   * - Common phase (chest_hdrrm_phase)
     - 12-bit I and Q
     - A unit phasor at 1,024, the turn of the channel since the taps of the
       previous frame (channel estimator specification, section 3.9).
   * - CIR load (chest_xf_load)
     - 16-bit words, exponent -3
     - Word n is the tap at lag n, so its value is h in ring LSB.
   * - Body load (hdrrm_xf_load)
     - 16-bit words, exponent -2
     - The reconstructed body z[n] in ring LSB, a unit-power body at abs(h)
       RMS.
   * - Decisions (engine read by hdrrm after the inverse of the sliced body)
     - 16-bit words, result exponent
     - sqrt(N) times the decided time-domain body at unit level, because the
       sliced carriers are at unit level (4,096 at exponent -12).
   * - Window load (hdrrm_xf_load, iteration 2)
     - 12-bit values in 16-bit words, exponent -3
     - sqrt(N) times the decided samples at unit level, with header k as
       zeros (header removal specification, section 5.2).
   * - Data echo (engine read by hdrrm after multiply by H and the inverse)
     - 16-bit words, result exponent
     - N^1.5 times the echo of the decided samples in ring LSB.
   * - Cleaned window (hdrrm_chest_win)
     - 16-bit I and Q
     - Ring sample less data echo, in ring LSB. chest clamps it to 12 bits.
   * - CFR (forward job on the CIR load)
     - 16-bit words, result exponent
     - H[k] = sum over lags of h exp(-j 2 pi n k / N), in ring LSB per unit.
       A sparse CIR leaves the words far below full scale, because the
       second pass assumes worst-case growth.
   * - H store
     - 12-bit I and Q, exponent eH
     - Hm x 2^eH = H[k]. eH is the CFR exponent plus the store shift, which
       brings the peak CFR word to 12 bits (equalizer specification,
       section 4).
   * - Body spectrum (forward job on the body load)
     - 16-bit words, exponent eY
     - Y[k] = sqrt(N) (H[k] X[k] + V[k]) in ring LSB, with X the unit-power
       symbol of carrier k and V noise of variance N0.
   * - Noise term (chest_eq_noise_var)
     - 16 bits unsigned
     - N0, the complex noise variance of one ring sample in LSB^2. The
       equalizer uses Nm = N0 x 2^(-2 eH), in units of Hm^2.
   * - Weight
     - internal
     - W[k] = H*[k] / (sqrt(N) (abs(H[k])^2 + N0)), so W[k] Y[k] is X[k]
       for a noiseless carrier. The term N0 regularizes the weight where
       abs(H)^2 approaches the noise.
   * - Sliced decisions (slice pass result)
     - 16-bit words, exponent -12
     - The decided carrier at 4,096 per unit, so the buffer holds the decided
       X[k] and an inverse job returns sqrt(N) times the decided body.
   * - Product with H (multiply-by-H pass result)
     - 16-bit words, exponent e + eH + 12
     - The product of the buffer word and H[k], with e the buffer's
       exponent and eH that of the H store.
   * - Product with W (multiply-by-W pass result)
     - 16-bit words, exponent -12
     - W[k] Y[k] at 4,096 per unit, saturated to 16 bits.
   * - Equalized symbol (eq_fdi, fdi_tdi)
     - 14-bit I and Q
     - 4,096 per unit, range [-2, 2). The 16QAM axis levels are 1,295 and
       3,885, the 4QAM level is 2,896 and the 64QAM levels are 632, 1,896,
       3,160 and 4,424.
   * - CSI (eq_fdi, fdi_tdi)
     - 4 bits unsigned
     - floor(log2(P)) - floor(log2(Nm)) with P = Hre^2 + Him^2 of the H
       store, limited to 0 to 15, about one step per 3 dB of abs(H)^2 / N0.
       15 where Nm is 0, and 0 where H is 0. A single-carrier frame carries
       one CSI for all its symbols (section Single-carrier frames).

Single-carrier frames
=====================

A single-carrier frame (MODE.CARRIER = 1) has the header and body lengths of
a multi-carrier frame, and its body holds the same 36 SI symbols in 4QAM and
3,744 data symbols (DTMB System Baseband Processing Algorithms and
Implementation, section 1.1, table 1-1). The body is sent as it is, one
symbol per symbol period, without the inverse transform of the multi-carrier
body (section 1.1.2 of the same document). The points below are not given by
the reference documents and are fixed here.

* The SI symbols are the first 36 symbols of the body in time, followed by
  the data symbols in the order in which they leave the time interleaver.
  This is the order in which the multi-carrier body is assembled before its
  frequency interleaver.
* The frequency interleaver is not applied. It belongs to the multi-carrier
  body ahead of the 3,780-point inverse transform (same document, chapter 2,
  the list of transmitter blocks), so a single-carrier frame has nothing to
  undo. The permutation table is loaded as usual and is not read for such
  a frame.
* SI is decoded by the correlation of the equalizer specification,
  section 6, on the first 36 equalized symbols, and its mode map applies as
  in a multi-carrier frame.

The body is equalized in the frequency domain through the transform pair:
the forward job on the reconstructed body, the multiply-by-W pass and the
inverse job (transform engine specification, section 7.2). The levels that
differ from those of section Signal levels are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Boundary
     - Format
     - Level and scale
   * - Equalized body (engine buffer after the inverse of W Y)
     - 16-bit words, result exponent
     - sqrt(N) times the equalized symbols in time order.
   * - Equalized symbol (eq_fdi, fdi_tdi)
     - 14-bit I and Q
     - 4,096 per unit as for a multi-carrier symbol, symbol j of the body
       being body sample j.
   * - CSI (eq_fdi, fdi_tdi)
     - 4 bits unsigned
     - One value per frame, floor(log2(S)) - floor(log2(A)) limited to 0 to
       15, where A is the sum over all carriers of N0 / (abs(H)^2 + N0) and
       S = N - A, both in units of 2^-18 (equalizer specification,
       section 9.4). S / A is the unbiased SNR of frequency-domain MMSE, so
       one step is again about 3 dB.
   * - Decisions of iteration 2 (engine read by hdrrm)
     - 16-bit words, exponent -8
     - sqrt(N) times the sliced symbols in time order.

In a two-iteration frame the decisions that header removal uses for the
data echo are the equalized symbols of iteration 1 sliced in the time
domain, by a slice pass over the inverse of the body multiplied by W. The
36 SI symbols are sliced in 4QAM. Each data symbol is sliced in the
constellation of the frame it was mapped in (design review DR-09), and a
symbol of a constellation without a slicer (32QAM, 4QAM-NR) gives a decision
of 0 (equalizer specification, section 9.2).

The carrier mode of a frame is taken from its tag by the frame sequencer,
which picks the job list, and by the equalizer and the frequency
deinterleaver at the output step, so a frame is never split between the two
job lists. A change while the receiver runs takes effect as given in section
Mode changes. The small build has no single-carrier path, and CARRIER reads
zero (section Registers).

Where requests meet
===================

Requests that can meet on one address or resource have the outcomes listed in
the table below.

==============================================  =================================
Case                                            Outcome
==============================================  =================================
Table access while the receiver runs            PSLVERR, write ignored, read 0.
Interrupt W1C and a hardware set of the same    The set wins and the bit stays
bit in one cycle                                set.
Counter read in the cycle it increments         The read returns the value before
                                                the increment.
Counter clear in the cycle of its event         The count is left at one.
Shadow write in the cycle of a frame-boundary   The commit takes the old shadow
commit                                          value. The new value takes effect
                                                at the following boundary.
SI mode and MODE.QAM, RATE or TDI_M for one     With CTRL.AUTO_MODE set the SI
frame                                           wins and the register is not used.
New M or carrier mode while AXI bursts are      Open bursts complete and every
open                                            response is collected before the
                                                new fill starts.
Enable cleared with AXI traffic open            Open bursts complete, every
                                                response is collected, then idle.
Enable cleared while a stream word is on offer  The consumer takes and drops it
                                                (section Unit boundaries).
Enable cleared or restart while the DRAM        The drain is abandoned after 16
holds a response past 16 timeouts               timeouts and the deinterleaver
                                                reports TDI_HUNG until reset.
Frame ring write and read in one cycle          The write is served first.
==============================================  =================================
