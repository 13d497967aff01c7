The registers occupy region 0 (paddr[15:12] = 0). Every register is 32 bits
wide and word aligned, and paddr[1:0] are ignored. The C header sw/dld_regs.h
gives the same offsets, masks and shifts.

Access
------

A register transfer completes with one wait state: pready is asserted in the
second cycle of the access phase. The register is read, or the write takes
effect, at the end of the first access cycle. A read therefore returns every
event up to the cycle before that one.

Writes honour pstrb. A byte lane whose strobe is low is left unchanged. Bits
that a register does not define read as zero and ignore writes. A write to a
read-only register is ignored without error. pprot is accepted and not checked.

An access to an offset that no register holds (0x070 to 0x07C and 0x0D0 to
0xFFC) is refused with PSLVERR. A refused write changes nothing and a refused
read returns zero. Every refused access, to a register or to a table, adds one
to CNT_APB_ERR.

The access types used in the tables are listed below.

=======  ==================================================================
Type     Meaning
=======  ==================================================================
RO       Read only.
RW       Read and write.
W1C      Read, and a one written to a bit clears it.
WC       Read, and any write clears the whole register.
WO       Write only, reads as zero. Writing one starts the action.
=======  ==================================================================

Register map
------------

The registers are listed below with their byte offsets and reset values
(large build).

=======  ===============  ======  ============  ========================================
Offset   Name             Access  Reset         Content
=======  ===============  ======  ============  ========================================
0x000    ID               RO      0x444C4430    Block identifier
0x004    BUILD            RO      0x01000000    Version and build
0x008    CTRL             RW      0x00000002    Enable, automatic mode, counter clear
0x00C    MODE             RW      0x00F00122    Mode shadow
0x010    MODE_ACTIVE      RO      0x00F00122    Committed mode
0x014    STATUS           RO      0x03FF0003    Idle, lock and unit status
0x018    IRQ_STATUS       W1C     0x00000000    Interrupt causes
0x01C    IRQ_ENABLE       RW      0x00000000    Interrupt mask
0x020    RX_MODE          RO      0x00000000    Mode in use by the receiver
0x024    FE_AGC           RW      0x0000E200    AGC target and loop shift
0x028    FE_RRC           RW      0x00000081    Matched filter length
0x02C    ACQ_SEARCH       RW      0xC1434000    Header search and frame sync
0x030    ACQ_CARRIER      RW      0x00000084    Carrier loop gains
0x034    ACQ_TIMING       RW      0x000000A6    Timing loop gains
0x038    CHEST            RW      0x00000338    Channel estimator
0x03C    EQ               RW      0x00020100    SI threshold and M confirmation
0x040    TDI_BASE         RW      0x00000000    Deinterleaver DRAM base
0x044    TDI_ERR          RW      0x00330400    AXI timeout and retries
0x048    DEMAP            RW      0x00000004    Codeword phase search
0x04C    LDPC             RW      0x0068110F    LDPC decoder
0x050    OUTER            RW      0x00000331    BCH and TS sync
0x054    SNR              RO      0x00000000    SNR and tap count
0x058    NOISE            RO      0x00000000    Noise variance
0x05C    MER              RO      0x00000000    MER
0x060    AGC_GAIN         RO      0x00000100    AGC gain
0x064    CARRIER_FREQ     RO      0x00000000    Carrier frequency estimate
0x068    LDPC_ITER        RO      0x00000000    Iterations of the last codeword
0x06C    LDPC_ITER_ACC    WC      0x00000000    Accumulated iterations
0x080    CNT_*            WC      0x00000000    Event counters (section on counters)
=======  ===============  ======  ============  ========================================

The STATUS reset value assumes that every unit reports idle.

Identification and control
--------------------------

ID
~~

ID reads 0x444C4430 in both builds.

BUILD
~~~~~

The fields of BUILD are listed below.

=======  ========  ======  ======  ===================================================
Bits     Field     Access  Reset   Description
=======  ========  ======  ======  ===================================================
31:16    VERSION   RO      0x0100  Register map version 1.0.
0        SMALL     RO      \-      1 in the small build, 0 in the large build.
=======  ========  ======  ======  ===================================================

CTRL
~~~~

The fields of CTRL are listed below.

=======  ==========  ======  =====  =================================================
Bits     Field       Access  Reset  Description
=======  ==========  ======  =====  =================================================
0        RX_ENABLE   RW      0      Receiver runs. Clearing it stops new work, and
                                    STATUS.IDLE reports when every unit has finished
                                    or dropped its work, within the bound of the
                                    interface specification (section Operation).
1        AUTO_MODE   RW      1      Constellation, rate and M are taken from
                                    the system information through the SI mode
                                    map. When clear, MODE_ACTIVE gives them.
8        CNT_CLEAR   WO      0      Writing one (with pstrb[1] set) clears every
                                    counter and LDPC_ITER_ACC.
=======  ==========  ======  =====  =================================================

RX_ENABLE and AUTO_MODE are not shadowed and reach the units at the end of the
write cycle.

Modes
-----

MODE and MODE_ACTIVE
~~~~~~~~~~~~~~~~~~~~

MODE is the shadow that software writes. MODE_ACTIVE holds the committed copy
that drives the units, with the same layout. The fields are listed below.

=======  ===========  ======  =====  ================================================
Bits     Field        Access  Reset  Description
=======  ===========  ======  =====  ================================================
0        CARRIER      RW      0      0 multi-carrier, 1 single-carrier.
1        HDR_AUTO     RW      1      Header mode searched by acquisition.
3:2      HDR_FORCED   RW      0      Header mode when HDR_AUTO is clear: 0 PN420,
                                     1 PN595, 2 PN945.
6:4      QAM          RW      2      Manual constellation: 0 4QAM-NR, 1 4QAM,
                                     2 16QAM, 3 32QAM, 4 64QAM.
9:8      RATE         RW      1      Manual code rate: 0 0.4, 1 0.6, 2 0.8.
12       TWO_ITER     RW      0      Two reconstruction iterations when set, one
                                     when clear.
25:16    TDI_M        RW      240    Manual interleaver depth M, 1 to 720, used
                                     while CTRL.AUTO_MODE is clear and before
                                     the first SI decision.
=======  ===========  ======  =====  ================================================

MODE_ACTIVE takes the value of MODE at the end of every cycle in which
CTRL.RX_ENABLE is clear, and in the cycle of each frame start from acquisition
while the receiver runs. A frame start is the cycle in which the first symbol
of a frame header is written to the frame ring. The CARRIER, QAM, RATE, TDI_M
and TWO_ITER committed there apply to that header's frame in every unit, from
its first processing step to its last, and never to an earlier frame. A write
to MODE in the cycle of a frame start is not part of that commit: MODE_ACTIVE
takes the value MODE held before the write, and the written value is committed
at the next frame start. While the receiver is stopped, MODE_ACTIVE follows a
write one cycle after it.

TWO_ITER resets clear, so the receiver runs one reconstruction iteration
after reset.

A change of any mode field in mid-stream takes effect as given in the
section on mode changes under Operation. A new CARRIER restarts the
time deinterleaver. Acquisition reads HDR_FORCED only when the receiver is
enabled, so a new HDR_FORCED takes effect once the receiver has been stopped
and enabled again.

In the small build CARRIER and TDI_M read as zero and ignore writes. The
configuration bus then carries multi-carrier and M = 240. The small build has
no 4QAM-NR and no 32QAM, so a write to MODE that sets QAM to 0 or 3 with
pstrb[0] high is refused with PSLVERR. A refused write leaves every field of
MODE unchanged, is not committed to MODE_ACTIVE and adds one to CNT_APB_ERR,
as any refused access does. A write with pstrb[0] low never touches QAM and is
not refused.

RX_MODE
~~~~~~~

RX_MODE reports the mode in use. Constellation, rate, M and carrier mode come
from the equalizer's active mode, which is that of the last frame whose SI
was decided, and the header mode from acquisition. The
fields are listed below.

=======  ===========  ======  =====  ================================================
Bits     Field        Access  Reset  Description
=======  ===========  ======  =====  ================================================
0        CARRIER      RO      0      Carrier mode in use.
3:2      HDR_MODE     RO      0      Header mode found or forced.
6:4      QAM          RO      0      Constellation in use.
9:8      RATE         RO      0      Code rate in use.
25:16    TDI_M        RO      0      M in use.
=======  ===========  ======  =====  ================================================

In the small build CARRIER and TDI_M read as zero.

Status and interrupt
--------------------

STATUS
~~~~~~

The fields of STATUS are listed below. All are read live from the units.

=======  =============  ======  ===================================================
Bits     Field          Access  Description
=======  =============  ======  ===================================================
0        IDLE           RO      Every unit reports idle.
1        TBL_OPEN       RO      RX_ENABLE is clear and IDLE is set. Tables can be
                                accessed.
2        LOCK           RO      Value of the lock output.
3        SIGNAL_LOCK    RO      Acquisition sees a signal.
4        FRAME_SYNC     RO      Frame sync is held.
5        CARRIER_LOCK   RO      Carrier loop locked.
6        TIMING_LOCK    RO      Timing loop locked.
7        SI_LOCK        RO      System information decoded.
8        TDI_FILLED     RO      Every deinterleaver branch holds its full depth.
9        TDI_HUNG       RO      The deinterleaver abandoned a drain because the
                                DRAM held a response past 16 timeouts. Only
                                rst_n clears it.
12:10    LDPC_TBL_BAD   RO      One bit per code rate (bit 10 rate 0.4, 11 rate
                                0.6, 12 rate 0.8), set while that rate's shift
                                table breaks the decoder's limits. Codewords of
                                a flagged rate leave undecoded and failed.
                                Loading a table that keeps to the limits
                                clears the bit.
25:16    UNIT_IDLE      RO      Idle flag of each unit: bit 16 outer, 17 ldpc,
                                18 demap, 19 tdi, 20 eq, 21 xform, 22 hdrrm,
                                23 chest, 24 acq, 25 frontend.
=======  =============  ======  ===================================================

The lock output is high while FRAME_SYNC, SI_LOCK and CARRIER_LOCK are all
held. It is registered, so it follows the three status bits by one cycle. When it falls is
given in the interface specification (section Lock).

IRQ_STATUS and IRQ_ENABLE
~~~~~~~~~~~~~~~~~~~~~~~~~

Each interrupt cause has one sticky bit in IRQ_STATUS and one enable bit at the
same position in IRQ_ENABLE. A cause sets its bit at the end of the cycle of
its event. A one written to an IRQ_STATUS bit clears it, and a cause that fires
in the same cycle as the write leaves its bit set. The irq output is the OR of
IRQ_STATUS and IRQ_ENABLE, registered, so it follows either register by one
cycle. Both registers reset to zero. The causes are listed below.

=====  ================  ==================================================
Bit    Cause             Event
=====  ================  ==================================================
0      FIFO_OVF          Input FIFO overflow (front end).
1      SAMPLE_GAP        Sample gap after a tuner reset (front end).
2      RING_OVR          Frame ring overrun (acquisition).
3      FRAME_LOST        Frame declared lost (acquisition).
4      SYNC_LOST         Frame sync lost (acquisition).
5      SYNC_FOUND        Frame sync found (acquisition).
6      TAP_OVF           Tap list overflow (channel estimator).
7      SI_FAIL           System information not decodable (equalizer).
8      AXI_WR_ERR        AXI write response error (deinterleaver).
9      AXI_RD_ERR        AXI read response error (deinterleaver).
10     AXI_TIMEOUT       AXI response timeout (deinterleaver).
11     TDI_RESTART       Deinterleaver restart.
12     MODEQ_OVF         Mode-change queue overflow (deinterleaver).
13     CW_DROP           Partial codeword dropped (demapper).
14     PHASE_SWITCH      Codeword phase switched (demapper).
15     CW_FAIL           LDPC codeword not converged.
16     RT_ABORT          LDPC decoding stopped at the real-time limit.
17     BCH_FAIL          BCH word uncorrectable (outer decoder).
18     PKT_ERR           Packet delivered with ts_error (outer decoder).
19     PKT_DISCARD       Open packet discarded (outer decoder).
20     TS_DROP           Packet dropped at the full TS FIFO or at a loss of TS sync (outer decoder).
21     TS_SYNC_LOST      TS sync lost (outer decoder).
22     LOCK_CHANGE       The lock output changes, either way.
23     TDI_HUNG          Deinterleaver drain abandoned (STATUS.TDI_HUNG).
24     LDPC_TBL          LDPC shift table outside the limits after loading
                         (STATUS.LDPC_TBL_BAD).
=====  ================  ==================================================

Unit configuration
------------------

The configuration registers below drive their units at once and are not
shadowed. Their meaning is given in each unit's specification.

FE_AGC and FE_RRC
~~~~~~~~~~~~~~~~~

The fields are listed below.

========  =======  ===========  ======  =====  ========================================
Register  Bits     Field        Access  Reset  Description
========  =======  ===========  ======  =====  ========================================
FE_AGC    11:0     AGC_TARGET   RW      0x200  AGC target level.
FE_AGC    15:12    AGC_SHIFT    RW      14     AGC loop gain shift.
FE_RRC    7:0      RRC_TAPS     RW      129    Matched filter length, odd, 1 to 129.
========  =======  ===========  ======  =====  ========================================

ACQ_SEARCH, ACQ_CARRIER and ACQ_TIMING
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fields are listed below.

===========  =======  ==================  ======  ======  =============================
Register     Bits     Field               Access  Reset   Description
===========  =======  ==================  ======  ======  =============================
ACQ_SEARCH   15:0     SEARCH_THRESH       RW      0x4000  Search threshold.
ACQ_SEARCH   19:16    CONFIRM_FRAMES      RW      3       Peaks that confirm sync.
ACQ_SEARCH   23:20    LOSS_FRAMES         RW      4       Missing headers that lose sync.
ACQ_SEARCH   27:24    MEDIUM_AVG_FRAMES   RW      1       Medium carrier averaging.
ACQ_SEARCH   31:28    RELOCK_FRAMES       RW      12      Frames in sync without lock
                                                            before a new search. 0 (off),
                                                            or 6 to 15.
ACQ_CARRIER  3:0      KP_SHIFT            RW      4       Carrier loop proportional shift.
ACQ_CARRIER  7:4      KI_SHIFT            RW      8       Carrier loop integral shift.
ACQ_TIMING   3:0      KP_SHIFT            RW      6       Timing loop proportional shift.
ACQ_TIMING   7:4      KI_SHIFT            RW      10      Timing loop integral shift.
===========  =======  ==================  ======  ======  =============================

SEARCH_THRESH is the header search threshold as a fraction of the ideal
correlation peak, in units of 2^-16. The peak and the threshold both scale
with the measured input energy, so the reset value serves every input level
within the AGC's range. The medium and alias carrier stages finish before
frame sync is declared only when CONFIRM_FRAMES is at least
MEDIUM_AVG_FRAMES + 2, as the reset values give. Otherwise the first frames
after sync carry the coarse carrier error.

RELOCK_FRAMES frames written in frame sync without lock, counted from frame
sync or from the last fall of lock, send acquisition back to the search and
add one to CNT_RELOCK. A value of 0 turns the rule off. Lock waits for the SI
decision and the fine carrier loop, which can take up to four frames written
after frame sync, so a value below 6 can send a receiver with a clean signal
back to the search before it locks, at every search. The rule is given in the interface
specification (section Lock).

CHEST and EQ
~~~~~~~~~~~~

The fields are listed below.

========  =======  ==============  ======  ======  ===================================
Register  Bits     Field           Access  Reset   Description
========  =======  ==============  ======  ======  ===================================
CHEST     7:0      THRESH_FACTOR   RW      56      Tap threshold over the noise floor.
CHEST     11:8     IIR_SHIFT       RW      3       Tap tracking IIR shift.
CHEST     12       TRACK_ENABLE    RW      0       Tap tracking across frames.
EQ        15:0     SI_THRESH       RW      0x0100  Minimum SI correlation.
EQ        17:16    SI_M_CONFIRM    RW      2       Frames in a row to confirm a new M.
========  =======  ==============  ======  ======  ===================================

SI_M_CONFIRM is the number of frames in a row whose SI must give a new M
before the receiver takes it, which guards the deinterleaver against one
wrongly decided SI. The constellation and rate follow the SI of each frame.
The values 0 and 1 take a new M in the first frame whose SI gives it, and
the first M found after a reset or an enable is always taken at once. With
the reset value a real change of M costs the frame before the one in which
it is taken. The field has no effect in the small build, whose M is 240
(equalizer specification, section 6.1).

TDI_BASE and TDI_ERR
~~~~~~~~~~~~~~~~~~~~

The fields are listed below.

========  =======  ===========  ======  ======  =====================================
Register  Bits     Field        Access  Reset   Description
========  =======  ===========  ======  ======  =====================================
TDI_BASE  31:12    DRAM_BASE    RW      0       Address bits 31:12 of the buffer.
TDI_ERR   15:0     TIMEOUT      RW      0x0400  Age of an outstanding burst at
                                                which it times out, in units of
                                                16 cycles. 0 turns it off.
TDI_ERR   19:16    WR_RETRIES   RW      3       Write retries before a restart.
TDI_ERR   23:20    RD_RETRIES   RW      3       Read retries before erasures.
========  =======  ===========  ======  ======  =====================================

DEMAP, LDPC and OUTER
~~~~~~~~~~~~~~~~~~~~~

The fields are listed below.

========  =======  =================  ======  =====  ==================================
Register  Bits     Field              Access  Reset  Description
========  =======  =================  ======  =====  ==================================
DEMAP     3:0      PHASE_FAIL_COUNT   RW      4      Failed codewords before the
                                                     codeword phase is switched.
LDPC      5:0      MAX_ITERS          RW      15     Iteration limit, up to 63.
LDPC      9:8      OFFSET             RW      1      Min-sum offset.
LDPC      12       RT_ABORT           RW      1      Stop at the real-time limit.
LDPC      23:16    RT_BUDGET          RW      104    Cycles a codeword may take before
                                                     the real-time limit applies, in
                                                     units of 1,024.
OUTER     1:0      BCH_T              RW      1      1 selects t = 1 (k = 752), any
                                                     other value t = 2 (k = 742).
OUTER     6:4      SYNC_FLYWHEEL      RW      3      Missed sync bytes that lose TS
                                                     sync (0 counts as 1).
OUTER     10:8     TS_CONFIRM         RW      3      Consecutive sync bytes on the
                                                     packet grid that confirm a TS
                                                     lock (0 and 1 count as 2).
========  =======  =================  ======  =====  ==================================

DEMAP reads as zero and ignores writes in the small build, which has no
codeword phase search.

Measurements
------------

The measurement registers are read live from the units and are read only. The
fields are listed below.

==============  =======  ===========  ==================================================
Register        Bits     Field        Description
==============  =======  ===========  ==================================================
SNR             15:0     SNR_DB       SNR from the channel estimator, dB, unsigned 8.8.
SNR             23:16    TAPS         Taps in the current channel estimate.
NOISE           15:0     NOISE_VAR    Noise variance from the channel estimator.
MER             15:0     MER_DB       MER of the last frame that left the equalizer
                                      in lock, dB, unsigned 8.8. Zero until one has.
AGC_GAIN        11:0     GAIN         AGC gain, unsigned 4.8 (0x100 is unity).
CARRIER_FREQ    31:0     FREQ         Carrier frequency from acquisition, 24-bit two's
                                      complement extended to 32 bits.
LDPC_ITER       5:0      ITERS        Iterations of the last decoded codeword.
LDPC_ITER_ACC   31:0     ITERS_ACC    Sum of ITERS over decoded codewords (WC).
==============  =======  ===========  ==================================================

LDPC_ITER_ACC adds the iteration count of every decoded codeword and stops at
0xFFFFFFFF. It is cleared by any write and by CTRL.CNT_CLEAR. A clear in the
cycle of a decoded codeword leaves that codeword's count.

Counters
--------

The counters follow LDPC_ITER_ACC. Each one adds one in every cycle of its
event and stops at its maximum (all ones). Any write to a counter clears it,
whatever the data and strobes, and CTRL.CNT_CLEAR clears all of them. A read
returns the count before the event of its access cycle. CNT_APB_ERR counts a
refused access in its pready cycle.

A clear is registered and acts at the end of the cycle in which pready is
asserted, one cycle after the access cycle. Events up to the cycle before the
access cycle are discarded, and events of the access cycle and of the pready
cycle are counted from zero. A clear in the cycle of an event therefore leaves
the count at one, so no event is lost. No register read can fall between the
access and the clear, because the next access cycle comes two cycles after
pready at the earliest, so every read after a clear returns the cleared count.
LDPC_ITER_ACC is cleared in the same way and keeps the iterations of a
codeword decoded in the access or pready cycle.

The counters are listed below.

=======  ==================  =====  ================================================
Offset   Name                Width  Event
=======  ==================  =====  ================================================
0x080    CNT_CW              32     LDPC codeword decoded.
0x084    CNT_CW_FAIL         32     LDPC codeword not converged.
0x088    CNT_PKT             32     TS packet delivered.
0x08C    CNT_PKT_ERR         32     TS packet delivered with ts_error.
0x090    CNT_FIFO_OVF        16     Input FIFO overflow.
0x094    CNT_RING_OVR        16     Frame ring overrun.
0x098    CNT_FRAME_LOST      16     Frame declared lost.
0x09C    CNT_SYNC_LOST       16     Frame sync lost.
0x0A0    CNT_SI_FAIL         16     System information not decodable.
0x0A4    CNT_AXI_WR_ERR      16     AXI write response error.
0x0A8    CNT_AXI_RD_ERR      16     AXI read response error.
0x0AC    CNT_AXI_TIMEOUT     16     AXI response timeout.
0x0B0    CNT_TDI_RESTART     16     Deinterleaver restart.
0x0B4    CNT_CW_DROP         16     Partial codeword dropped.
0x0B8    CNT_RT_ABORT        16     LDPC decoding stopped at the real-time limit.
0x0BC    CNT_BCH_FAIL        16     BCH word uncorrectable.
0x0C0    CNT_PKT_DISCARD     16     Open packet discarded.
0x0C4    CNT_TS_DROP         16     Packet dropped at the full TS FIFO or at a loss of TS sync.
0x0C8    CNT_APB_ERR         16     APB access refused with PSLVERR.
0x0CC    CNT_RELOCK          16     Return to acquisition after RELOCK_FRAMES frames
                                    in frame sync without lock.
=======  ==================  =====  ================================================

Small build
-----------

The small build differs only in the fields below, which read as zero and ignore
writes: MODE.CARRIER, MODE.TDI_M, MODE_ACTIVE.CARRIER, MODE_ACTIVE.TDI_M,
RX_MODE.CARRIER, RX_MODE.TDI_M and DEMAP.PHASE_FAIL_COUNT. BUILD.SMALL reads one.
The MODE reset value is then 0x00000122. A write to MODE with QAM set to 0 or
3 is refused (section on MODE and MODE_ACTIVE).
