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
     - 68,777
     - 64,075
     -
     - make synth
   * - small / large area
     -
     - 0.932
     - at most 0.75
     - make synth
   * - cells
     - 463,176
     - 431,938
     -
     - make synth
   * - flops
     - 98,421
     - 90,766
     -
     - make synth
   * - worst setup slack, core_clk (ps)
     - -105.2
     - -164.3
     - 0
     - make synth
   * - worst setup slack, adc_clk (ps)
     - 25,758.9
     - 25,843.5
     - 0
     - make synth
   * - total negative slack (ps)
     - -6,258
     - -13,258
     - 0
     - make synth
   * - failing endpoints
     - 239
     - 377
     - 0
     - make synth

The small build misses the area target by 12,492 um2, which is 18.2% of the
large build. The tables from here on were measured in the run before the
single-carrier path, the mode tag, the half-band filter and the real-time
budget were added, and were not measured again. The area of each unit
instance is given in the table below.
Only dld_demap, dld_tdi, dld_ctrl and dld_fdi shrink by more than 1%, and all
the logic that the small build removes is 4,596 um2, or 6.8% of the large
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
     - 4,724
     - 4,715
     - 0.998
     - 7.0%
     - make synth
   * - u_acq
     - 10,664
     - 10,645
     - 0.998
     - 15.7%
     - make synth
   * - u_fring
     - 355
     - 359
     - 1.013
     - 0.5%
     - make synth
   * - u_chest
     - 5,929
     - 5,908
     - 0.996
     - 8.7%
     - make synth
   * - u_hdrrm
     - 5,180
     - 5,212
     - 1.006
     - 7.6%
     - make synth
   * - u_xform
     - 10,641
     - 10,609
     - 0.997
     - 15.7%
     - make synth
   * - u_eq
     - 7,417
     - 7,407
     - 0.999
     - 10.9%
     - make synth
   * - u_fdi
     - 216
     - 217
     - 1.008
     - 0.3%
     - make synth
   * - u_tdi
     - 4,723
     - 4,277
     - 0.906
     - 7.0%
     - make synth
   * - u_demap
     - 4,616
     - 545
     - 0.118
     - 6.8%
     - make synth
   * - u_ldpc
     - 10,420
     - 10,411
     - 0.999
     - 15.4%
     - make synth
   * - u_outer
     - 2,310
     - 2,309
     - 1.000
     - 3.4%
     - make synth
   * - u_ctrl
     - 623
     - 607
     - 0.975
     - 0.9%
     - make synth

Area budget
-----------

Every unit instance has an area budget in each build, given in the table
below, and make synth fails when a unit is over its budget. The requirement
sets no absolute area, so a large budget is the large area measured plus 2%,
rounded up to 10 um2, to cap growth against run-to-run variation. The
budgets were set again from the run of section 4.1, after iteration 2 and
the equalizer's passes had grown header removal, the equalizer and the
channel estimator. Every small budget is 75% of the large one, rounded down to 10
um2, so a small build within all its budgets meets the area target. The
script that checks the budgets reads them from this table, and it refuses a
table whose small total is more than 75% of its large total.

================  ===========  ===========
Unit              Large (um2)  Small (um2)
================  ===========  ===========
u_frontend              4,820        3,610
u_acq                  10,880        8,160
u_fring                   370          270
u_chest                 6,050        4,530
u_hdrrm                 5,290        3,960
u_xform                10,860        8,140
u_eq                    7,570        5,670
u_fdi                     230          170
u_tdi                   4,820        3,610
u_demap                 4,710        3,530
u_ldpc                 10,630        7,970
u_outer                 2,360        1,770
u_ctrl                    640          480
dld_top (glue)             20           10
total                  69,250       51,880
================  ===========  ===========

In the run of section 4.1 every large unit is within its budget, and every
small unit except u_demap and the top's glue is over its budget, so make
synth fails on the budget as well as on the on-chip SRAM.

The small build definition removes single-carrier operation, M other than
240, 32QAM and 4QAM-NR. The logic that serves only these is small next to the
gap, because the transform engine, the equalizer, the LDPC decoder, the
acquisition unit and the channel estimator are sized by modes that both
builds keep (PN945 headers, 64QAM at rate 0.8, the 3,780-point transform).
Meeting the target needs about 12,360 um2 more of the small build's logic to
be removed, or an equal amount of logic that only the large build needs.

Memories
--------

A RAM wrapper of more than 4,096 bits is tiled from one macro type of the
platform, in banks for its depth and slices for its width. One-port wrappers
(dld_ram_sp) take the fakeram7 macros (2048x39, 256x256, 64x256, 256x32,
256x34, 128x64, 64x21, 64x25, 64x28) with no write mask, and two-port
wrappers (dld_ram_1r1w, dld_ram_1r1w_mask) take the fakeregfile macros
(128x64, 64x64, 32x46), whose write mask is tied high or, in
dld_ram_1r1w_mask, driven by the user. Each bank selects its macros by the
upper address bits, and the read data are selected by the bank registered
with the read.

One function of the package dld_mem_pkg chooses the type for both wrappers.
Every macro is charged 1,024 bits on top of its own, and among the types that
tile the memory in at most MAX_TILES macros the one with the lowest charge is
taken. MAX_TILES is a parameter of every wrapper, 16 unless the instance sets
it. A memory that no type fits in MAX_TILES macros takes the type with the
fewest tiles. The charge lets a shape of fewer, larger macros win wherever it
costs less than 1,024 bits per macro saved, which puts the header table of
acquisition, the tap list of the channel tracker, the echo tap RAM and the
engine's workspace on one macro each. The transform engine's buffer stays on
fifteen 256x32 macros, because two 2048x39 would hold 36,864 more bits and
the large build is already over the limit.

Narrow words are packed several to a row of a two-port register file by
dld_ram_1r1w_pack. A word is written alone under the macro's bit write mask,
and a read takes the whole row and selects its word by the slot registered
with the read, so the latency and the same-address behaviour of dld_ram_1r1w
are kept. A one-port memory that became a packed two-port one issues no read
in a write cycle, so its unit sees the timing of the one-port RAM. The
packed memories are listed in the table below, with their macro bits before
and after packing.

======================================  ============  =============  ==========  ==========
Memory                                  Content       Words per row  Before      After
======================================  ============  =============  ==========  ==========
u_acq.u_sync.u_delay                    1,024 x 24    8              65,536      24,576
u_chest.u_win_ram                       1,889 x 24    8              122,880     49,152
u_chest.u_corr_ram                      945 x 44      4              65,536      49,152
u_chest.u_track.u_track_ram             945 x 48      4              65,536      49,152
u_chest.u_acorr_ram                     945 x 12      4              20,160      16,384
u_fdi.u_perm_ram                        3,780 x 12    16             122,880     49,152
u_fdi.u_pos_ram                         3,780 x 12    16             122,880     49,152
u_eq.u_h_ram                            3,780 x 24    8              122,880     98,304
u_hdrrm.u_iter.u_dec_ram                2,832 x 24    8              98,304      73,728
u_ldpc.u_table.u_ram                    1,536 x 15    4              49,152      24,576
======================================  ============  =============  ==========  ==========

The correlation, tracking, autocorrelation, permutation, inverse
permutation, H store, decision and shift-table memories were one-port RAMs on
fakeram7 macros before. The unit testbenches of the units concerned pass
unchanged (make test-acq, make test-chest, make test-eq, which also covers
dld_fdi, make test-hdrrm and make test-ldpc).

The on-chip SRAM is counted as the bits of the macros instantiated, which
make synth reads from the macro instances of the netlist and matches to the
RAM wrappers of the elaborated RTL. The memories of the large build are given
in the table below, with tiles as banks x slices and the words and bits of
the wrapper, which for a packed memory are its rows. The small build holds
the same memories on the same macros.

======================================  =====  =============  ===================  =======  ==========
Memory                                  Port   Words x bits   Macro                Tiles    Macro bits
======================================  =====  =============  ===================  =======  ==========
u_acq.u_hdr_table                       1RW    192 x 32       fakeram7_256x32      1 x 1    8,192
u_acq.u_sync.u_delay.u_ram              1R1W   128 x 192      fakeregfile_128x64   1 x 3    24,576
u_chest.u_acorr_ram.u_ram               1R1W   237 x 48       fakeregfile_128x64   2 x 1    16,384
u_chest.u_cancel.u_cand_ram             1R1W   128 x 58       fakeregfile_128x64   1 x 1    8,192
u_chest.u_corr_ram.u_ram                1R1W   237 x 176      fakeregfile_128x64   2 x 3    49,152
u_chest.u_track.u_list_ram              1RW    128 x 42       fakeram7_128x64      1 x 1    8,192
u_chest.u_track.u_track_ram.u_ram       1R1W   237 x 192      fakeregfile_128x64   2 x 3    49,152
u_chest.u_win_ram.u_ram                 1R1W   237 x 192      fakeregfile_128x64   2 x 3    49,152
u_eq.u_h_ram.u_ram                      1R1W   473 x 192      fakeregfile_128x64   4 x 3    98,304
u_fdi.u_perm_ram.u_ram                  1R1W   237 x 192      fakeregfile_128x64   2 x 3    49,152
u_fdi.u_pos_ram.u_ram                   1R1W   237 x 192      fakeregfile_128x64   2 x 3    49,152
u_fring.u_ring_ram                      1R1W   1,536 x 192    fakeregfile_128x64   12 x 3   294,912
u_hdrrm.u_echo_ram                      1R1W   119 x 288      fakeregfile_128x64   1 x 5    40,960
u_hdrrm.u_iter.u_dec_ram.u_ram          1R1W   354 x 192      fakeregfile_128x64   3 x 3    73,728
u_hdrrm.u_tap_ram                       1R1W   128 x 42       fakeregfile_128x64   1 x 1    8,192
u_ldpc.u_app                            1R1W   59 x 1,016     fakeregfile_64x64    1 x 16   65,536
u_ldpc.u_cmp_head                       1R1W   128 x 512      fakeregfile_128x64   1 x 8    65,536
u_ldpc.u_cmp_tail                       1R1W   12 x 512       fakeregfile_32x46    1 x 12   17,664
u_ldpc.u_input.u_chan                   1R1W   118 x 762      fakeregfile_128x64   1 x 12   98,304
u_ldpc.u_output.u_hd                    1R1W   48 x 127       fakeregfile_64x64    1 x 2    8,192
u_ldpc.u_qbuf_head                      1R1W   128 x 288      fakeregfile_128x64   1 x 5    40,960
u_ldpc.u_qbuf_tail                      1R1W   32 x 288       fakeregfile_32x46    1 x 7    10,304
u_ldpc.u_sgn                            1R1W   880 x 64       fakeregfile_128x64   7 x 1    57,344
u_ldpc.u_table.u_ram.u_ram              1R1W   384 x 60       fakeregfile_128x64   3 x 1    24,576
u_outer.u_tsout.u_ram                   1RW    1,128 x 32     fakeram7_256x32      5 x 1    40,960
u_tdi.u_buf.u_rbuf                      1R1W   512 x 128      fakeregfile_128x64   4 x 2    65,536
u_tdi.u_buf.u_wbuf                      1R1W   512 x 128      fakeregfile_128x64   4 x 2    65,536
u_xform.u_engine.u_buffer               1RW    3,780 x 32     fakeram7_256x32      15 x 1   122,880
u_xform.u_engine.u_pass.u_workspace     1R1W   128 x 40       fakeregfile_128x64   1 x 1    8,192
======================================  =====  =============  ===================  =======  ==========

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
     - 29
     - 29
     -
     - make synth
   * - macro instances
     - 210
     - 210
     -
     - make synth
   * - on-chip SRAM, macro bits
     - 1,518,912
     - 1,518,912
     - at most 1,500,000
     - make synth
   * - macro area (um2)
     - 56,304
     - 56,304
     -
     - make synth
   * - macro area with a 2 um halo (um2)
     - 93,748
     - 93,748
     -
     - make synth
   * - memories in flops
     - 14
     - 13
     -
     - make synth
   * - bits of memories in flops
     - 25,088
     - 20,992
     -
     - make synth

The large build holds 1,518,912 macro bits, 18,912 above the
specification's limit of 1.5 Mbit, which is taken as 1,500,000 bits, so make
synth fails and leaves its figures in summary.failed. The decision memory of
iteration 2 and the inverse permutation of the slice pass came after the
repacking and brought the build over the limit. The
macro area is the sum of the macro sizes in the platform's LEF files, and the
halo is the keep-out that placement leaves around each macro. The macro
instances of each type are given in the table below, for both builds.

====================  =======  =======
Macro                 Large    Small
====================  =======  =======
fakeregfile_128x64    151      151
fakeram7_256x32       21       21
fakeregfile_32x46     19       19
fakeregfile_64x64     18       18
fakeram7_128x64       1        1
====================  =======  =======

Macro count
-----------

The 210 macros are still more than a floorplan of this block holds well.
Two-port memories cannot take the one-port macros, and the largest register
file holds 8,192 bits, so a two-port memory of n bits takes at least
n / 8,192 macros. The sizes in the LEF files also favour the register files.
fakeregfile_128x64 holds 29.2 bits per um2, the larger one-port macros about
23.5 and fakeram7_64x256 only 10.5, so fewer, larger macros often cost area.
The engine's buffer, for example, takes 1,507 um2 more macro area on two
2048x39 macros than on fifteen 256x32, and 227 um2 less once the halo is
counted. The memories with the most macros are given in the table below,
with what fewer macros would need.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Memory
     - Macros
     - Fewer macros would need
   * - u_fring.u_ring_ram
     - 36
     - one-port macros with no write mask. Eighteen 64x256 add no bits but
       take 28,010 um2 against 10,112 um2 today, and each sample write
       becomes a read and a merged write back, which takes a second cycle
       from the readers and needs samples at least two cycles apart. Five
       256x256 (13,965 um2) would need ten samples a word, a 240-bit collect
       register with read forwarding, an address divided by ten and 32,768
       more bits
   * - u_ldpc (nine memories)
     - 72
     - a new shape of the decoder's memories, for example one-port halves of
       twice the width used in turns, which was not studied here
   * - u_eq.u_h_ram, u_fdi.u_pos_ram, u_hdrrm.u_iter.u_dec_ram
     - 27
     - one-port macros, which have no write mask, so each row would be
       gathered before it is written. The inverse permutation is written in
       the order of the table, not of its rows. The other two were not
       studied
   * - u_tdi buffers
     - 16
     - already on the largest register file, eight each
   * - u_outer.u_tsout.u_ram
     - 5
     - one 2048x39 for 38,912 more bits, over the limit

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
   * - u_hdrrm
     - 36
     - -170.6
     - u_hdrrm/u_iter.echo_amount[3] to u_hdrrm/u_iter.echo_in[29]
     - make synth
   * - u_eq
     - 20
     - -129.0
     - u_eq/u_rmw.mul_h_re_r3[2] to u_eq/u_rmw.part_r4[3][0][19]
     - make synth
   * - u_xform
     - 70
     - -109.6
     - u_xform/u_engine.u_pass.tw_sin_o3[15] to u_xform/u_engine.u_pass.part_hi_o4[1][21]
     - make synth
   * - u_acq
     - 37
     - -85.6
     - u_acq/u_corr.mul_a_y[1] to u_acq/u_corr.prod_a[22]
     - make synth
   * - u_frontend
     - 16
     - -84.6
     - u_frontend/u_farrow.state[3] to u_frontend/u_farrow.prod_re[27]
     - make synth
   * - u_chest
     - 5
     - -60.3
     - u_chest/noise_win[8] to u_chest/u_noise.prod_hi[26]
     - make synth

The small build fails in 7 units, the worst three being u_acq
(-217.4 ps), u_ldpc (-169.8 ps) and u_xform (-129.5 ps).

The worst slack of one unit differs between the builds, and between runs after
small RTL changes, by more than 100 ps, so these slacks rank the units and are
no sign-off figure.

Limits of these figures
=======================

The figures have the following limits, each of which stays open.

* The slacks are taken before buffering and sizing by the router. The
  synthesis tool's own estimate with layout repair gives +51.0 ps (large) and
  +49.0 ps (small) on the core clock. The units laid out so far are given in
  section 6.
* Recovery and removal checks on the asynchronous resets are not meaningful
  here, because the reset nets drive 52,576 flops with asynchronous reset
  in the large build, unbuffered until the router builds their trees.
* Synthesis reads no timing model of the macros, so paths into and out of
  their pins are not timed here.
* The macro models hold their read data until the next read of the same
  macro, and the wrappers rely on it rather than adding output flops. The
  platform's Liberty files give timing only, so this must hold for the
  macros used in layout.
* 210 macro instances are more than a floorplan of this block can place
  well. Section 4.3 gives what fewer macros would need.

Layout
======

Flow
----

The large build is far past 40,000 cells, so ``make pnr`` lays it out unit
by unit. Each unit module is cut from the netlist of the large build that
``make synth`` writes, with the unit tops kept as modules, and the stock
OpenROAD-flow-scripts take it from floorplan to the final report on ASAP7.
All units share one flow configuration (pnr/config.mk) and one SDC
(pnr/unit.sdc). make gives each run the unit's name, from which the
configuration picks the unit's module and its floorplan values. The flow's
own synthesis stage is skipped, and the GDS merge is not run. The router and
its make include are named in tools/README.rst.

The settings common to every unit are given in the table below.

==========================  ==============================================
Setting                     Value
==========================  ==============================================
Platform                    asap7, RVT cells
Corners                     WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V,
                            25 C), NLDM libraries
Macros                      fakeram7 and fakeregfile LEF and Liberty files
                            of the platform, one Liberty file for both
                            corners
Macro halo                  2 um on each side (MACRO_PLACE_HALO)
Core utilization            45%, and 30% to 35% for the units built mostly
                            of macros (fring, fdi, tdi, ldpc, hdrrm, chest)
Placement density           0.60
Hold repair margin          10 ps
==========================  ==============================================

The constraints of a unit are those of dld_top applied to the unit's own
ports, as the table below gives. A unit's neighbours in dld_top sit on the
same clock tree, so the port delays are taken from virtual clocks that the
router gives the latency of the unit's tree at each step. Without this the
minimum delays were timed against the ideal edge at the clock port, and hold
repair padded the reset and data inputs of the frame ring by several hundred
picoseconds, which broke their setup and recovery checks.

.. list-table::
   :header-rows: 1
   :widths: 30 18 18 34

   * - Ports
     - Clock
     - Delay max / min (ps)
     - Notes
   * - clk
     - core_clk
     - period 1,653
     - 604.8 MHz
   * - adc_clk (front end only)
     - adc_clk
     - period 33,069
     - 30.24 MHz, asynchronous to core_clk
   * - every other input, rst_n included
     - core_vclk
     - 330 / 50
     - BUFx2 drive. The core reset comes from the synchronizer of dld_top,
       so its recovery and removal are timed
   * - all outputs
     - core_vclk
     - 330 / 50
     - 4 fF load
   * - adc_valid, adc_i, adc_q
     - adc_vclk
     - 6,600 / 1,000
     - BUFx2 drive
   * - adc_rst_n
     - adc_vclk
     - 6,600 / 1,000
     - false path, released by the front end's synchronizer

Checks
------

``make pnr`` fails when the flow of a unit fails or times out, when a figure
of the table below cannot be read, or when a unit has an unrouted net, a
violation left by the router, or a negative setup or hold slack at either
corner. A net with two pins or more and no wire counts as unrouted, and the
violations are those of the router's last report. The slacks are the worst
and total negative slacks of each corner on the extracted parasitics of the
routed layout. The table is written to BUILD/pnr/summary.txt, or to
summary.failed when a check fails. The units are chosen by PNR_UNITS, by
default ctrl, fring, outer, fdi, demap and tdi.

Results
-------

The units were run on a shared machine under heavy load, so the run times
are wall-clock times that say more of the load than of the flow. The units
that passed every check are given in the table below. Area is the
standard-cell area without fillers and taps, utilization counts the macros,
and each slack is the worst and total negative slack of one corner in ps.
Both corners time the core clock, and the front end's figures also hold its
tuner clock.

.. list-table::
   :header-rows: 1
   :widths: 10 9 9 7 8 11 11 11 11 7 6 7

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Util.
     - Setup WC WNS / TNS
     - Hold WC WNS / TNS
     - Setup BC WNS / TNS
     - Hold BC WNS / TNS
     - Unrouted
     - DRC
     - Run (s)
   * - ctrl
     - 4,966
     - 684
     - 0
     - 0.503
     - 303.6 / 0
     - 28.7 / 0
     - 809.1 / 0
     - 29.8 / 0
     - 0
     - 0
     - 534
   * - outer
     - 16,360
     - 2,414
     - 5
     - 0.464
     - 560.6 / 0
     - 53.3 / 0
     - 742.3 / 0
     - 29.1 / 0
     - 0
     - 0
     - 964
   * - demap
     - 33,256
     - 4,777
     - 0
     - 0.467
     - 194.0 / 0
     - 40.4 / 0
     - 693.2 / 0
     - 29.3 / 0
     - 0
     - 0
     - 1,251
   * - frontend
     - 31,827
     - 5,253
     - 0
     - 0.471
     - 216.6 / 0
     - 61.6 / 0
     - 743.7 / 0
     - 28.1 / 0
     - 0
     - 0
     - 1,334
   * - xform
     - 73,975
     - 11,090
     - 16
     - 0.463
     - 192.5 / 0
     - 47.3 / 0
     - 728.8 / 0
     - 17.5 / 0
     - 0
     - 0
     - 839

All figures were measured by make pnr. The units that did not pass are
given in the table below, with the best figures their runs left.

.. list-table::
   :header-rows: 1
   :widths: 10 62 14 14

   * - Unit
     - Result
     - Setup WNS after global route (ps)
     - Run (s)
   * - fdi
     - The router left 1,538 violations, and extraction refused the layout
       for its shorts, so the final report was not written.
     - 526.8
     - 1,010
   * - fring
     - The router left 5,380 violations, and extraction refused the layout.
       After clock tree synthesis the worst setup path passed a write-slot
       select net of 291 loads.
     - -719.6
     - 1,569
   * - tdi
     - The router left 1,768 violations and unrouted nets, and the flow
       stopped.
     - 184.3
     - 1,973
   * - hdrrm
     - The router left 1,239 violations, and extraction refused the layout.
     - 181.5
     - 2,043
   * - eq
     - The router left 401 violations, and extraction refused the layout.
     - 246.1
     - 2,067
   * - chest
     - The router left 3,322 violations, and extraction refused the layout.
     - 203.0
     - 2,169
   * - acq
     - The router left 360 violations, and extraction refused the layout.
     - 171.7
     - 899
   * - ldpc
     - The router left 3,995 violations and unrouted nets, and the flow
       stopped.
     - 131.1
     - 1,206

Every violation count above is the router's own. Every unit that fails
holds three or more fakeregfile macros, while outer, with five fakeram7
macros, and xform, with fifteen fakeram7 macros and one register file,
route clean. In fdi, the one unit examined, the violations gather at the
pin edges of the register files, whose pins sit three M4 tracks apart, and
the router reports that violations at obstructions and pins cannot be
moved. A trial run of fdi outside make pnr with a 5 um halo left 1,421
violations, so the halo alone does not cure them. What the register files need (orientation,
spacing of their pin edges, or a change of their pin layer) was not found.

Units not run
-------------

Every unit of the large build was run, acq, xform and ldpc with a time-out
of 35 minutes (PNR_TIMEOUT=2100), which none of them reached. The small
build was not laid out,
and dld_top was not laid out as a whole, so the paths between units are
timed only against the port delays of section 6.1. The GDS merge and any
sign-off check beyond the router's own were not run.

Equivalence
-----------

Synthesis adds ports to the unit modules of the netlist (for example a
shared tie-high net and inverted copies of a unit's own outputs fed back to
it) and prunes unused bits, so a unit netlist is not a stand-alone copy of
its RTL and cannot be proved against it alone. The proof is therefore made
in two steps. ``make pnr-eq`` proves each routed unit (6_final.v) equal to
its module in the synthesized netlist, register by register, with the macros
compared at their pins. ``make synth-eq`` proves the synthesized netlist of
dld_top equal to the RTL of dld_top, with the macros as boxes. Only the two
steps together prove a routed unit equal to its RTL.

The results are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - Proof
     - Result
     - Run (s)
     - Measured by
   * - ctrl, routed against synthesized
     - equivalent, register by register
     - 12
     - make pnr-eq
   * - outer, routed against synthesized
     - equivalent, register by register, 5 macros at their pins
     - 31
     - make pnr-eq
   * - demap, routed against synthesized
     - equivalent, register by register
     - 29
     - make pnr-eq
   * - frontend, routed against synthesized
     - equivalent, register by register, both clocks
     - 34
     - make pnr-eq
   * - xform, routed against synthesized
     - equivalent, register by register, 16 macros at their pins
     - 12
     - make pnr-eq
   * - dld_top, synthesized against RTL
     - no answer within the 2,400 s budget
     - 2,403
     - the job of make synth-eq, run by hand
   * - dld_top, synthesized against RTL
     - no answer: no relation between the registers was found
     - 1,893
     - make synth-eq

The proof of dld_top compares 319 outputs and 27,629 macro pins over
105,580 registers of the RTL and 98,421 of the netlist, with the two clocks
and control_rule off, so glitches and clock crossings are not checked. The
run in the table was made with the job that make synth-eq writes, with the
routed ctrl in place of its module, and used 377 s of processor time in its
2,400 s on the shared machine before the budget ran out. The run of make
synth-eq used 1,568 s of processor time and ended without an answer. eqcheck
asks there for the resets (rst_n and adc_rst_n low) to be named in the job,
because without them the netlist may start in a state that the RTL lacks.
The job does not yet name them. The units that did not route have no routed
netlist to prove.

Netlist simulation
------------------

The netlist of the large build (BUILD/synth/large/dld_top.v) runs in the
simulator from X, with the platform's cell models without their specify
blocks and the team's models of the macros. The testbench
(dv/gate/dld_gate_reset_tb.sv) holds both resets for 64 core cycles,
releases the tuner reset and, four tuner cycles later, the core reset, and from four core cycles later
checks the 13 control outputs of dld_top at every falling clock edge for
2,000 cycles and through a read of the ID register. ``make gate-reset`` fails
when any of them is unknown in any checked cycle.

The result of the last run is given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 44 20 36

   * - Outputs
     - Cycles unknown
     - Measured by
   * - lock, irq, ts_valid, pready, pslverr, m_axi_awvalid, m_axi_wvalid,
       m_axi_bready, m_axi_arvalid, m_axi_rready
     - 0 of 2,020
     - make gate-reset
   * - ts_start, ts_error
     - 2,020 of 2,020
     - make gate-reset
   * - m_axi_wlast
     - 2,020 of 2,020
     - make gate-reset

The ID register reads 0x444c4430 with pslverr low. ts_start and ts_error
are fields of the word at the head of the outer decoder's output FIFO, and
m_axi_wlast is a bit of the word at the head of the deinterleaver's write
data FIFO. The FIFO words have no reset, so the three outputs stay unknown
until the first word is written, while ts_valid and m_axi_wvalid are low.
make gate-reset therefore fails. The run took 30 s.

``make gate-rate`` runs the same testbench with the receiver enabled and
random tuner samples for 20,000 further core cycles, which keeps the front
end and the header search busy. It took 820 s for 22,024 cycles, about 25
core cycles per second on the shared machine, and the three outputs above
stayed unknown throughout. The shortest top-level stream test
(decode_mc_16qam_pn420, 8 PN420 frames of 336,000 cycles) needs at least
2.7 million cycles, about 30 hours at that rate, and more with the decoder
busy. The top-level harness also binds its stream recorders to internal
signals of dld_top that the netlist does not keep. No top-level test was
run on the netlist.
