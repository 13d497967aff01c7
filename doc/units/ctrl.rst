=========================
Control (dld_ctrl)
=========================

1. Design
=========

dld_ctrl is the APB4 slave of the block. It holds the register file that
drives the configuration bus of every unit, forwards table accesses to the
unit that owns each table, counts events and raises the interrupt. It contains
three blocks:

* the APB slave, which decodes each transfer and sequences table requests,
* the register file, with the mode shadow and the status words,
* the statistics block, with the interrupt causes, the counters and the lock
  output.

The register map and the table formats seen by software are given in the
registers and tables sections of the interface specification. This document
adds what is seen at the unit's own ports.

2. Ports
========

The ports are listed below. All are in the core clock domain.

======================  ====  ====================  ===========================================
Port                    Dir   Type                  Meaning
======================  ====  ====================  ===========================================
clk                     in    logic                 Core clock.
rst_n                   in    logic                 Core reset, active low, synchronized.
psel .. pslverr         \-    \-                    APB4 slave, as at dld_top.
ctrl_all_cfg            out   dld_cfg_t             Configuration of every unit.
ctrl_all_tbl_req        out   dld_tbl_req_t         One-cycle table request.
\*_ctrl_tbl_rdata       in    logic [31:0]          Table read data of the seven owners.
\*_ctrl_evt             in    dld_*_evt_t           One-cycle event pulses.
\*_ctrl_status          in    dld_*_status_t        Status words.
fe_ctrl_agc_gain        in    logic [11:0]          AGC gain.
all_ctrl_idle           in    dld_idle_t            Idle flag of every unit.
irq                     out   logic                 Interrupt.
lock                    out   logic                 Frame sync, SI lock and carrier lock.
ctrl_acq_relock         out   logic                 One-cycle pulse that returns acquisition
                                                    to the search.
======================  ====  ====================  ===========================================

The parameter SMALL selects the small build (section 6).

The mode fields of ctrl_all_cfg.rx (carrier, qam, rate, tdi_m and two_iter)
show the value being committed already in the cycle of
acq_ctrl_evt.frame_start, one cycle before MODE_ACTIVE reads it. Acquisition
tags the header written in that cycle from the bus. hdr_auto and
hdr_forced follow MODE_ACTIVE.

3. APB transfers
================

A transfer is decoded in its first access cycle (psel and penable high). The
outcomes and their timing are listed below, counted from that cycle (cycle 0).

=========================  =============================================  ===========
Transfer                   Action                                         pready in
=========================  =============================================  ===========
Register read or write     Read or write at the end of cycle 0.           cycle 1
Refused access             Nothing, pslverr high, prdata zero.            cycle 1
Table write                Request on ctrl_all_tbl_req in cycle 1.        cycle 1
Table read                 Request in cycle 1, rdata sampled in cycle 3.  cycle 4
=========================  =============================================  ===========

pready is high for one cycle, and prdata and pslverr are zero whenever pready
is low. The slave decodes no new transfer until pready has been given. pready
is low while rst_n is low, and a setup phase in the first cycle after the
reset is released is served normally. A reset in the middle of a transfer ends
it without pready and without a table request.

4. Table requests
=================

ctrl_all_tbl_req.valid is high for exactly one cycle per accepted table
access, with sel = paddr[15:12], addr = paddr[11:2] and, on a write, wdata =
pwdata (zero on a read). The owner of the region returns read data on its
\*_ctrl_tbl_rdata exactly two cycles after the request cycle and drives zero
at all other times. Control ORs the seven returns and samples the OR in that
cycle, so a return that is late, early or from two units at once gives wrong
read data. A request is issued only while CTRL.RX_ENABLE is clear and every
unit reports idle, as the interface specification states.

5. Statistics
=============

Interrupt causes, counters and LDPC_ITER_ACC follow the rules of the register
map. The same event pulse feeds a cause and a counter where both exist. The
counters take the event of the cycle in which it is pulsed, so two pulses in
consecutive cycles count two. lock is registered from
acq_ctrl_status.frame_sync AND eq_ctrl_status.si_lock AND
acq_ctrl_status.carrier_lock, and the LOCK_CHANGE cause is set in the cycle
in which that AND differs from lock.

The MER register is loaded from eq_ctrl_status.mer_db_q8 at
eq_ctrl_evt.mer_done while lock is high, and keeps its value otherwise.

A 4-bit count adds each acq_ctrl_evt.frame_start while frame_sync is high
and the lock AND is low, and restarts when frame_sync is low or the AND is
high. The frame start that brings it to ACQ_SEARCH.RELOCK_FRAMES (not 0)
restarts it and pulses ctrl_acq_relock in the next cycle, which CNT_RELOCK
counts and acquisition takes as a sample gap.

6. Small build
==============

With SMALL = 1 the fields listed in the register map read as zero,
ctrl_all_cfg.rx.mode.carrier is multi-carrier, ctrl_all_cfg.rx.mode.tdi_m is
240, ctrl_all_cfg.demap.phase_fail_count is zero and region 8 (TBL_NR) is
refused.

7. Verification
===============

The unit testbench (dv/unit/ctrl) runs the same tests on both builds: make
test-ctrl runs the large build and make test-ctrl_small the small one. APB
transfers come from cocotbext-apb, and transfers that must meet an event in a
given cycle are driven by hand. A Python model of the units' table ports stores
writes and answers reads exactly two cycles after the request. Expected values
come from the register map as written in the ctrl module of the reference model,
not from the RTL.
Bound assertions check the APB slave, the table bus, the interrupt and the
registered counter clear, which must name an existing counter, and
every test fails when one of them fires.

The tests are listed below.

=========================  =============================================================
Test                       Checks
=========================  =============================================================
reset_values               Every register and the configuration bus after reset.
read_write_and_strobes     Random writes with byte strobes, field masks, bus fields.
shadow_commit              Commit at frame start, and a write in the commit cycle.
slave_errors               Every PSLVERR case, zero read data, no request, error count.
table_write_read           Write and read back in all eleven regions.
interrupt_mask_clear       Each cause, mask, W1C, and a set in the W1C cycle.
counters                   Counts, clears, saturation, iterations, read while counting.
status_and_lock            Status words, measurements, lock and idle. No lock without
                           carrier lock, and the MER register loaded only in lock.
relock_without_lock        RELOCK_FRAMES of 3: one pulse and one count per three frame
                           starts in sync without lock, none in lock or out of sync,
                           none with the field at 0.
reset_mid_transfer         Reset during a table read, access right after reset.
register_header_matches    sw/dld_regs.h compiles with gcc and matches the register map.
random_traffic             400 random register, table and event operations with the
                           receiver started and stopped, against the model.
wide_counters_saturate     The 32-bit counters and LDPC_ITER_ACC stop at 0xFFFFFFFF,
                           from counts deposited near the top in their own registers.
=========================  =============================================================

The 32-bit counts cannot be preloaded through the registers, so
wide_counters_saturate deposits them in the counters' registers through the
simulator instead of counting 2^32 events.
