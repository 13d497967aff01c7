=========
Synthesis
=========

.. sectnum::

Design
======

Both builds of dld_top (rtl/dld_large.f and rtl/dld_small.f) are synthesized
at full size against the ASAP7 platform of OpenROAD-flow-scripts. The cells are
the RVT standard cells at the slow corner (SS, NLDM), with the same cells
barred as in the platform's own flow settings. The thirteen unit tops are kept
as modules, so that every unit instance has its own area, and all logic below
them is flattened. Register outputs keep their polarity, so that the netlist
can later be checked for equivalence against the RTL.

Every RAM wrapper (dld_ram_sp, dld_ram_1r1w and dld_ram_1r1w_mask) of more
than 4,096 bits is built from the platform's SRAM macros, as section 4.3
describes, and the macros are left as black boxes. Wrappers of up to 4,096
bits are built as flops. The area figures are therefore standard cells alone,
flops of the small wrappers included, which is what the small-versus-large
target of the requirements measures. No synthesis-only change to the RTL is
needed.

Synthesis is run from the repository root by ``make synth``, with BUILD as the
output folder (build by default). The synthesis script, its make include and
the parser of its reports are in tools/, whose README gives the tool and its
version.

Outputs
=======

The files written under BUILD/synth are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - large/synth.log, small/synth.log
     - log and reports of one build
   * - large/dld_top.v, small/dld_top.v
     - netlist of one build, with the unit tops as modules
   * - large/run.json, small/run.json
     - run record, whose exit code must be 0
   * - large/rtl.json, small/rtl.json
     - elaborated RTL of one build, which gives the words and width of every
       RAM wrapper to the memory table
   * - summary.txt
     - the figures of section 4, for both builds
   * - summary.failed
     - the same figures, left instead of summary.txt when the large build
       holds more than 1.5 Mbit of macro bits or a unit is over its area
       budget (section 4.2)

A build whose synthesis exits nonzero or runs past 20 minutes stops the
target. The summary is written only when every report section and figure of
both builds has been parsed, and the unit areas add up to the design area.
Otherwise the target fails and no summary is left.

Constraints
===========

The constraints are in syn/dld_top.sdc and use only SDC commands that
OpenROAD also reads. Times are in picoseconds. The clocks and port delays are
given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 36

   * - Ports
     - Clock
     - Delay max / min
     - Notes
   * - clk
     - core_clk
     - period 1,653
     - 604.8 MHz
   * - adc_clk
     - adc_clk
     - period 33,069
     - 30.24 MHz
   * - APB, AXI inputs, ts_ready
     - core_clk
     - 330 / 50
     - input delay
   * - all outputs
     - core_clk
     - 330 / 50
     - output delay, 4 fF load
   * - adc_valid, adc_i, adc_q
     - adc_clk
     - 6,600 / 1,000
     - input delay
   * - rst_n, adc_rst_n
     - core_clk, adc_clk
     - 330 / 50
     - false path, see below

Every input is driven by a BUFx2 cell. Two timing exceptions are set. The
clocks are asynchronous to each other, because every crossing goes through
the input FIFO, whose pointers and event toggles pass the synchronizer
wrapper and whose words are stable for at least one core cycle before the read
side can select them. Paths from the reset ports are false, because both
resets assert asynchronously and are released through the reset synchronizer
wrapper. Hold is not timed by synthesis, so the minimum delays serve the
router's timing.

Measured figures
================

Area and cell counts
--------------------

The figures of both builds are given in the table below. Both builds take 32
LDPC check-node lanes. Slacks are timed on the netlist with ideal clocks and
wire loads estimated from the area, before any repair by the router.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Figure
     - Large
     - Small
     - Target
     - Measured by
   * - standard-cell area (um2)
     - 65,712
     - 61,337
     -
     - make synth
   * - small / large area
     -
     - 0.933
     - at most 0.75
     - make synth
   * - cells
     - 441,096
     - 412,315
     -
     - make synth
   * - flops
     - 94,772
     - 87,451
     -
     - make synth
   * - worst setup slack, core_clk (ps)
     - -360.6
     - -105.6
     - 0
     - make synth
   * - worst setup slack, adc_clk (ps)
     - 25,761.8
     - 25,762.5
     - 0
     - make synth
   * - total negative slack (ps)
     - -11,869
     - -4,811
     - 0
     - make synth
   * - failing endpoints
     - 310
     - 172
     - 0
     - make synth

The small build misses the area target by 12,053 um2, which is 18.3% of the
large build. The area of each unit instance is given in the table below.
Only dld_demap, dld_tdi, dld_ctrl and dld_fdi shrink by more than 1%, and all
the logic that the small build removes is 4,375 um2, or 6.7% of the large
build.

.. list-table::
   :header-rows: 1
   :widths: 24 16 16 16 14 14

   * - Instance
     - Large (um2)
     - Small (um2)
     - Small / large
     - Share of large
     - Measured by
   * - u_frontend
     - 4,718
     - 4,730
     - 1.003
     - 7.2%
     - make synth
   * - u_acq
     - 10,613
     - 10,624
     - 1.001
     - 16.2%
     - make synth
   * - u_fring
     - 356
     - 356
     - 1.001
     - 0.5%
     - make synth
   * - u_chest
     - 5,705
     - 5,720
     - 1.003
     - 8.7%
     - make synth
   * - u_hdrrm
     - 4,421
     - 4,435
     - 1.003
     - 6.7%
     - make synth
   * - u_xform
     - 10,599
     - 10,608
     - 1.001
     - 16.1%
     - make synth
   * - u_eq
     - 6,482
     - 6,508
     - 1.004
     - 9.9%
     - make synth
   * - u_fdi
     - 166
     - 164
     - 0.989
     - 0.3%
     - make synth
   * - u_tdi
     - 4,690
     - 4,312
     - 0.919
     - 7.1%
     - make synth
   * - u_demap
     - 4,605
     - 547
     - 0.119
     - 7.0%
     - make synth
   * - u_ldpc
     - 10,412
     - 10,396
     - 0.998
     - 15.8%
     - make synth
   * - u_outer
     - 2,305
     - 2,302
     - 0.999
     - 3.5%
     - make synth
   * - u_ctrl
     - 620
     - 611
     - 0.985
     - 0.9%
     - make synth

Area budget
-----------

Every unit instance has an area budget in each build, given in the table
below, and make synth fails when a unit is over its budget. The requirement
sets no absolute area, so a large budget is the large area measured at this
revision plus 2%, rounded up to 10 um2, to cap growth against run-to-run
variation. Every small budget is 75% of the large one, rounded down to 10
um2, so a small build within all its budgets meets the area target. The
script that checks the budgets reads them from this table, and it refuses a
table whose small total is more than 75% of its large total.

================  ===========  ===========
Unit              Large (um2)  Small (um2)
================  ===========  ===========
u_frontend              4,820        3,610
u_acq                  10,830        8,120
u_fring                   370          270
u_chest                 5,820        4,360
u_hdrrm                 4,510        3,380
u_xform                10,820        8,110
u_eq                    6,620        4,960
u_fdi                     170          120
u_tdi                   4,790        3,590
u_demap                 4,700        3,520
u_ldpc                 10,630        7,970
u_outer                 2,360        1,770
u_ctrl                    640          480
dld_top (glue)             30           20
total                  67,110       50,280
================  ===========  ===========

In the run of section 4.1 every large unit is within its budget, and every
small unit except u_demap is over its budget, so make synth fails on the
budget as well as on the on-chip SRAM.

The small build definition removes single-carrier operation, M other than
240, 32QAM and 4QAM-NR. The logic that serves only these is small next to the
gap, because the transform engine, the equalizer, the LDPC decoder, the
acquisition unit and the channel estimator are sized by modes that both
builds keep (PN945 headers, 64QAM at rate 0.8, the 3,780-point transform).
Meeting the target needs about 12,050 um2 more of the small build's logic to
be removed, or an equal amount of logic that only the large build needs.

Memories
--------

A RAM wrapper of more than 4,096 bits is tiled from one macro type of the
platform, in banks for its depth and slices for its width. One-port wrappers
take the fakeram7 macros (2048x39, 256x256, 64x256, 256x32, 256x34, 128x64,
64x21, 64x25, 64x28) with no write mask, and two-port wrappers take the
fakeregfile macros (128x64, 64x64, 32x46), whose write mask is tied high or,
in dld_ram_1r1w_mask, driven by the user. Among the macro types that need at
most 16 tiles the wrapper takes the one with the fewest macro bits, and a
memory that no type fits in 16 tiles takes the type with the fewest tiles.
Each bank selects its macros by the upper address bits, and the read data are
selected by the bank registered with the read.

The on-chip SRAM is counted as the bits of the macros instantiated, which
make synth reads from the macro instances of the netlist and matches to the
RAM wrappers of the elaborated RTL. The memories of the large build are given
in the table below, with tiles as banks x slices. The small build holds the
same memories.

====================================  =====  =============  ===================  =======  ==========
Memory                                Port   Words x bits   Macro                Tiles    Macro bits
====================================  =====  =============  ===================  =======  ==========
u_acq.u_hdr_table                     1RW    192 x 32       fakeram7_64x21       3 x 2    8,064
u_acq.u_sync.u_delay                  1R1W   1,024 x 24     fakeregfile_128x64   8 x 1    65,536
u_chest.u_acorr_ram                   1RW    945 x 12       fakeram7_64x21       15 x 1   20,160
u_chest.u_cancel.u_cand_ram           1R1W   128 x 58       fakeregfile_128x64   1 x 1    8,192
u_chest.u_corr_ram                    1RW    945 x 44       fakeram7_256x32      4 x 2    65,536
u_chest.u_track.u_list_ram            1RW    128 x 42       fakeram7_64x21       2 x 2    5,376
u_chest.u_track.u_track_ram           1RW    945 x 48       fakeram7_256x32      4 x 2    65,536
u_chest.u_win_ram                     1R1W   1,889 x 24     fakeregfile_128x64   15 x 1   122,880
u_eq.u_h_ram                          1RW    3,780 x 24     fakeram7_256x32      15 x 1   122,880
u_fdi.u_perm_ram                      1RW    3,780 x 12     fakeram7_256x32      15 x 1   122,880
u_fring.u_ring_ram                    1R1W   1,536 x 192    fakeregfile_128x64   12 x 3   294,912
u_hdrrm.u_echo_ram                    1R1W   119 x 288      fakeregfile_128x64   1 x 5    40,960
u_hdrrm.u_tap_ram                     1R1W   128 x 42       fakeregfile_32x46    4 x 1    5,888
u_ldpc.u_app                          1R1W   59 x 1,016     fakeregfile_64x64    1 x 16   65,536
u_ldpc.u_cmp_head                     1R1W   128 x 512      fakeregfile_128x64   1 x 8    65,536
u_ldpc.u_cmp_tail                     1R1W   12 x 512       fakeregfile_32x46    1 x 12   17,664
u_ldpc.u_input.u_chan                 1R1W   118 x 762      fakeregfile_128x64   1 x 12   98,304
u_ldpc.u_output.u_hd                  1R1W   48 x 127       fakeregfile_64x64    1 x 2    8,192
u_ldpc.u_qbuf_head                    1R1W   128 x 288      fakeregfile_128x64   1 x 5    40,960
u_ldpc.u_qbuf_tail                    1R1W   32 x 288       fakeregfile_32x46    1 x 7    10,304
u_ldpc.u_sgn                          1R1W   880 x 64       fakeregfile_128x64   7 x 1    57,344
u_ldpc.u_table.u_ram                  1RW    1,536 x 15     fakeram7_256x32      6 x 1    49,152
u_outer.u_tsout.u_ram                 1RW    1,128 x 32     fakeram7_256x32      5 x 1    40,960
u_tdi.g_wbuf[0].u_wbuf                1R1W   416 x 32       fakeregfile_32x46    13 x 1   19,136
u_tdi.g_wbuf[1].u_wbuf                1R1W   416 x 32       fakeregfile_32x46    13 x 1   19,136
u_tdi.g_wbuf[2].u_wbuf                1R1W   416 x 32       fakeregfile_32x46    13 x 1   19,136
u_tdi.g_wbuf[3].u_wbuf                1R1W   416 x 32       fakeregfile_32x46    13 x 1   19,136
u_tdi.u_rbuf                          1R1W   416 x 128      fakeregfile_64x64    7 x 2    57,344
u_xform.u_engine.u_buffer             1RW    3,780 x 32     fakeram7_256x32      15 x 1   122,880
u_xform.u_engine.u_pass.u_workspace   1R1W   128 x 40       fakeregfile_32x46    4 x 1    5,888
====================================  =====  =============  ===================  =======  ==========

The figures of both builds are summarized in the table below.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Figure
     - Large
     - Small
     - Target
     - Measured by
   * - memories on macros
     - 30
     - 30
     -
     - make synth
   * - macro instances
     - 305
     - 305
     -
     - make synth
   * - on-chip SRAM, macro bits
     - 1,665,408
     - 1,665,408
     - at most 1,500,000
     - make synth
   * - memories in flops
     - 14
     - 13
     -
     - make synth
   * - bits of memories in flops
     - 24,064
     - 19,968
     -
     - make synth

The large build exceeds the specification's 1.5 Mbit limit of on-chip SRAM
by 165,408 bits, so make synth fails and leaves its figures in
summary.failed. The limit is taken as 1,500,000 bits. Most of the excess
comes from memories of 24-bit and 12-bit words on 32-bit one-port macros and
from two-port memories that a write mask or a one-port schedule would pack
tighter.

Carry chains
------------

Synthesis sizes its logic against its own estimate of the layout, which
counts the buffering and sizing that the router will add, and builds a sum as
a ripple-carry chain wherever that estimate meets the clock. Timed before
layout, with wire loads from fan-out alone, such a chain takes about 55 to
60 ps per bit at the slow corner. A stage whose carry chain is much longer
than 24 bits can therefore fail in the tables of this section while the
estimate is met, and the slack of such a path moves by up to about 150 ps
between runs after small changes to the RTL.

The datapaths in the table below were cut so that each stage keeps its carry
chains near 24 bits or shorter. Each unit gives the same results as before,
bit for bit, and its unit testbench passes unchanged.

.. list-table::
   :header-rows: 1
   :widths: 14 22 44 20

   * - Unit
     - Datapath
     - Change
     - Cycles added
   * - u_hdrrm
     - echo lanes
     - header window index registered, lane accumulators split at bit 13
       with the carry added one tap later
     - 1 per echo synthesis
   * - u_xform
     - 9-point twiddles
     - products of 14-bit data halves and 8-bit constant halves, summed over
       four stages
     - 2 per 9-point kernel, 4 per forward job (make test-xform)
   * - u_chest
     - ghost cancellation
     - mean, threshold and coefficient products formed from operand halves
       over more states
     - 4 per threshold, 2 per pick
   * - u_eq
     - MMSE products
     - body times channel and scaled value times gain formed from operand
       halves, in the stages of the existing pipeline
     - none

Paths that miss timing
----------------------

The worst failing path of each unit in the large build is given in the table
below.

.. list-table::
   :header-rows: 1
   :widths: 12 10 10 53 15

   * - Unit
     - Endpoints
     - Slack (ps)
     - Worst path
     - Measured by
   * - u_ctrl
     - 66
     - -349.4
     - paddr[3] to u_ctrl/u_stats.g_cnt[2].count_q[31]
     - make synth
   * - u_chest
     - 58
     - -169.6
     - u_chest/u_cancel.mean_recip[0][5] to u_chest/u_cancel.mean_prod[0][1][22]
     - make synth
   * - u_frontend
     - 46
     - -129.0
     - u_frontend/u_nco.sin_value[1] to u_frontend/u_nco.prod_b[22]
     - make synth
   * - u_acq
     - 57
     - -113.2
     - u_acq/u_timing.state[0] to u_acq/u_timing.product[23]
     - make synth
   * - u_xform
     - 262
     - -103.1
     - u_xform/u_engine.u_pass.u_dft9.g_inner[1].u_dft3.diff_s1[0][25] to u_xform/u_engine.u_pass.u_dft9.g_inner[1].u_dft3.g_out[0].g_term[0].u_sin_re.high[25]
     - make synth
   * - u_tdi
     - 7
     - -65.6
     - u_tdi/u_rd.sel_burst[20] to u_tdi/u_rd.m_axi_araddr[30]
     - make synth
   * - u_demap
     - 20
     - -55.1
     - u_tdi/u_out.rd_ptr[0] to u_demap/g_nr.u_nr.collect[2][17]
     - make synth
   * - u_eq
     - 10
     - -54.0
     - u_eq/u_mmse.u_recip.seed_r5[1] to u_eq/u_mmse.u_recip.refined_r6[21]
     - make synth

The small build fails in 8 units, the worst three being u_ctrl
(-270.3 ps), u_acq (-160.9 ps) and u_frontend (-150.9 ps).

In this run no register of the echo lanes, of the 9-point twiddles or of the
MMSE products is a failing endpoint in either build. In u_eq the reciprocal's
Newton products (u_eq/u_mmse.u_recip) still fail, by up to 54.0 ps in the
large build and 113.4 ps in the small one, where the channel power squares
fail by up to 41.8 ps. The mean products of the ghost cancellation
(u_chest/u_cancel.mean_prod) still fail, by up to 169.6 ps in the large build
and 119.5 ps in the small one.

The worst slack of one unit differs between the builds, and between runs after
small RTL changes, by more than 100 ps, so these slacks rank the units and are
no sign-off figure.

Limits of these figures
=======================

The figures have the following limits, each of which stays open.

* The slacks are taken before buffering and sizing by the router. The
  synthesis tool's own estimate with layout repair gives +22.0 ps (large) and
  +4.0 ps (small) on the core clock, but no placed and routed run exists
  yet.
* Recovery and removal checks on the asynchronous resets are not meaningful
  here, because the reset nets drive 24,684 flops with asynchronous reset
  unbuffered until the router builds their trees.
* Synthesis reads no timing model of the macros, so paths into and out of
  their pins are not timed here.
* The macro models hold their read data until the next read of the same
  macro, and the wrappers rely on it rather than adding output flops. The
  platform's Liberty files give timing only, so this must hold for the
  macros used in layout.
* 305 macro instances are more than a floorplan of this block can place
  well. Fewer and larger macros need the memories of section 4.3 to be
  repacked in their units.
