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
as modules with the ports of their RTL, and no logic or constant is moved
across a unit boundary, so that every unit instance has its own area and
every unit netlist can be laid out and proved against its own RTL. Each unit
is still built with the timing of the whole design. All logic below the unit
tops is flattened. Register outputs keep their polarity, so that the netlist
can be checked for equivalence against the RTL.

Every RAM wrapper (dld_ram_sp, dld_ram_1r1w and dld_ram_1r1w_mask) of more
than 4,096 bits is built from the platform's SRAM macros, as section 4.3
describes. The macros are black boxes timed by the platform's Liberty models
at the same corner, so paths to and from their pins are timed. Wrappers of up
to 4,096 bits are built as flops. The area figures are of standard cells
alone, flops of the small wrappers included, which is what the
small-versus-large target of the requirements measures, and the macros are
counted apart. No synthesis-only change to the RTL is needed.

A net that drives eight or more data pins of flops and macros is buffered by
synthesis rather than left to the router. A macro pin loads about ten times a
cell pin, so the address, write mask and table-write nets of the wide
memories would otherwise be timed unbuffered. In two runs of the large build
that differed otherwise only by the read guards of the deinterleaver, the
setting took the failing endpoints from 10,473 (worst -1,453 ps) to 784
(worst -406 ps).

Paths between registers are derated by 8% (about 130 ps at the core
clock) while the netlist is built. Synthesis sizes its logic against its own
estimate of the layout and gives up for area all the time that estimate
leaves, so without a margin the slack of its timing report, which is taken
before repair with wire loads from fan-out alone, fell on either side of zero
from run to run. The derate is a margin only. The clock and the reported
slacks are those of the constraints, and ports are not derated, so a path
from or to a port is met by the RTL alone.

Synthesis also aims at 95% of the period, because with its aim at the whole
period a worst slack of some tens of picoseconds still fell on either side of
zero from run to run, mostly in units that had not changed (section 4.6).
The reports time the whole period, so the aim costs area and never hides a
miss.

A single unit top is synthesized alone by ``make synth-unit SYNTH_UNIT=name``
(for example xform), with the constraints of syn/dld_unit.sdc, which give
every unit port its budget from the timing of dld_top (section 6.1). This is
the run that make pnr makes for each unit's layout (section 6.1), without
the stages that guide the unit's proof. Its timing report is a quick check
of a timing change and is no sign-off figure, because the wire loads follow
the unit's own area.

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
   * - unit_NAME/synth.log, unit_NAME/dld_NAME.v
     - log and netlist of a single-unit run (make synth-unit)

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
     - 30.24 MHz, crossings bounded to 1,653 ps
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

Every input is driven by a BUFx2 cell. Three timing exceptions are set.
Every path between core_clk and adc_clk, in both directions, has a maximum
delay of one core period (1,653 ps) without clock latency, and no hold check.
The only such paths are those of the front end's sample FIFO: the Gray write
and read pointers and the overflow toggle into their synchronizers, the joint
reset into the reset synchronizer of the tuner side, and the FIFO words read
through the 16:1 multiplexer into the AGC's registers. The read side selects
a word only after the write pointer has passed its synchronizer, so a word
that settles within one core period is stable when it is taken, and the
pointer bits reach their synchronizers within one core period of each other.
A clock group or false path would outrank the bound, so neither is set.
Synthesis and OpenROAD both spell the bound set_max_delay
-ignore_clock_latency (-datapath_only elsewhere). Paths from the reset ports
are false, because both resets assert asynchronously and are released
through the reset synchronizer wrapper. Hold is not timed by synthesis, so
the minimum delays serve the router's timing.

The synthesis reports list every path between the two clocks, the worst
first, and the summary of make synth fails on any constraint line that
synthesis could not run, which it otherwise only warns on. In the run of the
present RTL with these constraints, the crossings were 24 FIFO word bits
into the AGC (worst slack 1,309.9 ps), the five write pointer bits and the
overflow toggle into their synchronizers, the five read pointer bits into
theirs and the joint reset into the two flops of the tuner-side reset
synchronizer (worst slack 1,279.7 ps), and no other path.

Measured figures
================

Area and cell counts
--------------------

The figures of both builds are given in the table below. Both builds take 16
LDPC check-node lanes. Slacks are timed on the netlist with ideal clocks and
wire loads estimated from the area, before any repair by the router. The
area is that of the standard cells. The macros are counted in section 4.3.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Figure
     - Large
     - Small
     - Target
     - Measured by
   * - standard-cell area (um2)
     - 59,481
     - 47,895
     -
     - make synth
   * - small / large area
     - 
     - 0.805
     - at most 0.75
     - make synth
   * - cells
     - 405,411
     - 325,335
     -
     - make synth
   * - flops
     - 83,839
     - 63,396
     -
     - make synth
   * - worst setup slack, core_clk (ps)
     - 99.0
     - 84.9
     - 0
     - make synth
   * - worst setup slack, adc_clk (ps)
     - 1,270.2
     - 1,274.2
     - 0
     - make synth
   * - total negative slack (ps)
     - 0
     - 0
     - 0
     - make synth
   * - failing endpoints
     - 0
     - 0
     - 0
     - make synth
   * - slack by the layout estimate (ps)
     - 104.0
     - 140.0
     -
     - make synth

These figures, the per-unit table below and the macro counts of section 4.3
come from one run of make synth on the present design, with the unit
boundaries kept (section 1) and the aim of 95% of the period. Release 1.0
gave 73,708 and 68,896 um2, -2.1 and -164.9 ps, and 1 and 67 failing
endpoints.

The small build misses the area target by 3,284 um2, which is 5.5% of
the large build. The area, flops and macros of each unit
instance are given in the table below. The flops include those of the RAM
wrappers of up to 4,096 bits.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 10 10 12 12 8 8

   * - Instance
     - Large (um2)
     - Small (um2)
     - Small / large
     - Share of large
     - Flops large
     - Flops small
     - Macros large
     - Macros small
   * - u_frontend
     - 4,931
     - 4,918
     - 0.998
     - 8.3%
     - 7,127
     - 7,127
     - 0
     - 0
   * - u_acq
     - 8,562
     - 5,586
     - 0.652
     - 14.4%
     - 12,156
     - 6,436
     - 8
     - 7
   * - u_fring
     - 471
     - 469
     - 0.995
     - 0.8%
     - 415
     - 415
     - 36
     - 36
   * - u_chest
     - 6,186
     - 6,145
     - 0.993
     - 10.4%
     - 7,462
     - 7,462
     - 22
     - 22
   * - u_hdrrm
     - 3,843
     - 3,085
     - 0.803
     - 6.5%
     - 4,998
     - 3,483
     - 15
     - 16
   * - u_xform
     - 8,105
     - 8,064
     - 0.995
     - 13.6%
     - 10,724
     - 10,724
     - 16
     - 16
   * - u_eq
     - 7,367
     - 4,165
     - 0.565
     - 12.4%
     - 11,789
     - 5,962
     - 12
     - 13
   * - u_fdi
     - 265
     - 254
     - 0.957
     - 0.4%
     - 336
     - 323
     - 12
     - 12
   * - u_tdi
     - 4,952
     - 4,492
     - 0.907
     - 8.3%
     - 6,529
     - 5,994
     - 28
     - 28
   * - u_demap
     - 4,668
     - 581
     - 0.124
     - 7.8%
     - 7,712
     - 873
     - 0
     - 0
   * - u_ldpc
     - 7,562
     - 7,575
     - 1.002
     - 12.7%
     - 10,453
     - 10,453
     - 66
     - 66
   * - u_outer
     - 1,936
     - 1,932
     - 0.998
     - 3.3%
     - 3,308
     - 3,308
     - 5
     - 5
   * - u_ctrl
     - 632
     - 628
     - 0.994
     - 1.1%
     - 828
     - 834
     - 0
     - 0
   * - dld_top (glue)
     - 3
     - 1
     - 0.533
     - 0.0%
     - 2
     - 2
     - 0
     - 0
   * - total
     - 59,481
     - 47,895
     - 0.805
     - 100%
     - 83,839
     - 63,396
     - 220
     - 221

The small build removes by generate the equalizer's single-carrier path,
the single-carrier bypass of the frequency deinterleaver, the NR decoder,
32QAM metrics, codeword phase search and codeword split of the demapper, two
of its 16 gearbox slots, and the variable-M arithmetic of the deinterleaver.
The sequencer's single-carrier job list and the equalizer's single-carrier
frame steps are removed by constant folding, from a mode test that the
small build ties off. All of it is a small part of the gap, because the
transform engine, the equalizer, the LDPC decoder, the acquisition unit and
the channel estimator are sized by modes that both builds keep (PN945
headers, 64QAM at rate 0.8, the 3,780-point transform).

The flops of the three largest units are listed below. Those of u_xform and
u_ldpc are from the large netlist of an earlier run of make synth, before
the last changes to acquisition, the channel estimator and the equalizer,
and those of u_acq from a run after its correlator window was moved to
macros. Registers were not searched one by one for a timing path that needs
them. The savings that were studied are given with their cost.

* u_acq (12,156 flops in the large build, 6,436 in the small): the
  differential correlator's 512-sample window of 22-bit differences
  (acquisition specification, section 4.2) is a row-wide RAM with a lane
  write mask. In the small build it holds all eight lanes on three
  fakeregfile_64x64 macros (12,288 bits). In the large build it holds four
  lanes on four fakeregfile_32x46 (5,888 bits), and the other four lanes
  stay in flop RAMs of 64 x 22 (5,632 flops), because the on-chip SRAM
  limit leaves room for no more. The rotation of the correlator's valid
  terms (512 flops) was replaced by a turn count compared with the core
  length. With both changes make synth gave 8,631 um2 (large) and 5,561 um2
  (small), against 11,918 and 11,830 um2 with eight flop RAMs of 64 x 22
  and the rotation. A 20-bit word at the samples' own scale saved 1,129 um2
  when the window was all in flops, but four tests of make test-acq_echo
  failed with it, whose input lies 1.6 times above the level of agc_target
  512. 960 more flops hold the loaded header bits, 520 the sign line of the
  coherent path check and 512 the correlator's sign rotation. The sign
  rotation has no reset, and 5,822 of the unit's flops in either build
  have an asynchronous one, which takes 0.379 um2 a flop against 0.292 um2
  without it. Which of them carry only data qualified by a valid was not
  studied.
* u_xform (10,724 flops in the large netlist of make synth after the
  kernels were shared): the 9- and 15-point kernels hold about 6,050 in one
  module, whose 3-point column kernel, middle values and result array serve
  both passes, and whose four 9-point twiddles go through one rotator. The
  7-point kernel holds 2,151 and the gather registers of the pass 824. Both
  kernels' results are sent from the kernels' own registers, with the last
  word of each row taken a cycle early, so the pass keeps no spread copy.
  These changes took the unit from 17,015 flops and 11,271 um2 to 8,117 um2
  in the large build and from 11,141 to 8,067 um2 in the small one, with the
  same results and cycles (make test-xform, make test-fseq).
* u_ldpc (12,653 flops): the row state of two layer banks of 127 rows takes
  4,572, and the write assembly holds one 1,016-bit word of 127 APP values
  and the first chunk's 128 bits of it. The read phase registers only the
  rotated rows of one chunk. The channel input slots take 804 and the
  circulant records of the two layers in flight 1,040. The flop count is
  that of the earlier run, and the register changes of section 4.2 cut the
  unit to 10,453 flops.

Area budget
-----------

Every unit instance has an area budget in each build, given in the table
below, and make synth fails when a unit is over its budget. The requirement
sets no absolute area, so a large budget is the large standard-cell area
measured plus 2%, rounded up to 10 um2, to cap growth against run-to-run
variation. The budgets were set again from the run of section 4.1, after
the macros were timed and wide nets buffered by synthesis, and after the
front end, the engine and the decoder were pipelined further. Every small
budget is 75% of the large one, rounded down to 10 um2, so a small build
within all its budgets meets the area target. The script that checks the
budgets reads them from this table, and it refuses a table whose small total
is more than 75% of its large total.

================  ===========  ===========
Unit              Large (um2)  Small (um2)
================  ===========  ===========
u_frontend              5,200        3,900
u_acq                  10,920        8,190
u_fring                   470          350
u_chest                 6,100        4,570
u_hdrrm                 5,320        3,990
u_xform                10,930        8,190
u_eq                    7,800        5,850
u_fdi                     240          180
u_tdi                   4,960        3,720
u_demap                 4,700        3,520
u_ldpc                 10,120        7,590
u_outer                 2,320        1,740
u_ctrl                    630          470
dld_top (glue)             20           10
total                  69,730       52,270
================  ===========  ===========

In the run of section 4.1 the large u_fring, u_chest, u_fdi and u_ctrl are
over their budgets (471, 6,186, 265 and 632 um2), and so are the small
u_frontend, u_fring, u_chest, u_fdi, u_tdi, u_outer and u_ctrl, so make
synth fails on the budgets and leaves its figures in summary.failed. The
budgets were not changed.

Against the run before (74,805 um2 large and 69,694 um2 small), the units
were reduced by the changes listed below, each of which keeps the values
and cycles at the unit's ports. Their unit tests and the top-level tests
pass unchanged (verification plan), and the records of every unit boundary
of one top-level stream (make test-top_counters), each word with its cycle,
are the same as on the design before the changes.

* u_acq: the correlator window is a row-wide RAM with a lane write mask, on
  macros for four lanes in the large build and all eight in the small one,
  and the valid rotation is replaced by a turn count.
* u_xform: the 9- and 15-point kernels are one module with one 3-point
  column kernel and one rotator, and the kernels send their results from
  their own registers.
* u_chest: the header copy holds only each mode's symbols, the tracked
  valid bits lie beside the autocorrelation table, the cancellation and the
  tracker share one coefficient product, the SNR forms each tap power on two
  multipliers over two cycles, and data registers lose their reset.
* u_hdrrm: the header copy holds only each mode's symbols and is read as two
  8-symbol chunks, on a RAM macro in the small build, each echo lane writes
  its group total from its accumulator, and the sample and ring FIFOs hold
  the 7 words that their read credit allows.
* u_eq: the multiply-by-H pass takes the MMSE pipeline's products, the
  output buffer holds only the symbol, and the small build keeps the SI
  patterns and mode map in one RAM on a macro.
* u_ldpc: the read phase rotates the held APP word for each chunk, the
  write phase writes the APP memory through the back rotation from its
  assembly register, and the row state is updated per lane.
* u_outer: each bank of the BCH buffer holds the 24 words of a BCH word.
* u_frontend: the matched filter's delay line loses its reset, and a count
  of the samples taken since a reset or stop zeroes its older positions.
* u_fring, u_demap and u_ctrl: records, tags and counter clears lose
  registers or resets that no reader sees.

A small-build macro for the matched filter's delay line was not built,
because its eight reads per cycle would need eight register files of 128 x
64, whose area is larger than that of the flops they replace. The small
u_chest keeps its header copy in flops, because the noise stage reads it
in the cycle in which it forms the index.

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

The wrappers add no output register, so the design relies on one property of
the macros that their Liberty models do not state. It is a requirement on
every macro used in layout, and the simulation models under rtl/common/macros
behave so:

* The read data of a macro hold the word of its last read until the next
  read of the same macro. A write, a cycle without an enable, or a read of
  another bank of the same memory leaves them unchanged.
* A read of a register file at the address written in the same cycle
  returns the old word.

A macro that does not hold its read data needs a register behind each slice
in its wrapper, which adds one flop per data bit and one cycle of read
latency in every unit.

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
the large build keeps only 416 bits below the limit.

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
u_chest.u_corr_ram                      974 x 44      4              65,536      49,152
u_chest.u_track.u_track_ram             945 x 48      4              65,536      49,152
u_chest.u_acorr_ram                     945 x 13      4              20,160      16,384
u_fdi.u_perm_ram                        3,780 x 12    16             122,880     49,152
u_fdi.u_pos_ram                         3,780 x 12    16             122,880     49,152
u_eq.u_h_ram                            3,780 x 24    8              122,880     98,304
u_hdrrm.u_iter.u_dec_ram                2,832 x 24    8              98,304      73,728
u_ldpc.u_table.u_ram                    1,536 x 15    4              49,152      24,576
u_ldpc.g_q_packed.u_qbuf_head           256 x 144     2              49,152      40,960
u_ldpc.g_q_packed.u_qbuf_tail           64 x 144      2              12,288      10,304
======================================  ============  =============  ==========  ==========

The correlation, tracking, autocorrelation, permutation, inverse
permutation, H store, decision and shift-table memories were one-port RAMs on
fakeram7 macros before. The Q buffer takes two 144-bit words of 16 lanes to a
row, which keeps the shape it had at 32 lanes. The autocorrelation memory
packs its own rows with dld_ram_1r1w_mask, and each 13-bit word holds A[d]
and the valid bit of the tracked CIR at lag d. The unit testbenches of the
units concerned pass unchanged (make test-acq, make test-chest, make test-eq,
which also covers dld_fdi, make test-hdrrm and make test-ldpc).

The on-chip SRAM is counted as the bits of the macros instantiated, which
make synth reads from the macro instances of the netlist and matches to the
RAM wrappers of the elaborated RTL. The memories of the large build are given
in the table below, with tiles as banks x slices and the words and bits of
the wrapper, which for a packed memory are its rows. The small build holds
the same memories on the same macros, except three. The correlator window
of acquisition holds all eight lanes there (64 x 176 on three
fakeregfile_64x64, 1 x 3, 12,288 bits), the equalizer keeps the 64 SI
patterns and their mode map entries in one 256 x 32 one-port RAM
(u_eq.u_si.g_table_macro.u_table_ram) on one fakeram7_256x32, and header
removal keeps its captured header table in a one-port RAM of 192 x 25
(u_hdrrm.u_echo.u_hdr.g_macro.u_ram) on one fakeram7_256x32. The large
build keeps the SI tables and the header table in flops, because more
macros would take it over the SRAM limit.

======================================  =====  =============  ===================  =======  ==========
Memory                                  Port   Words x bits   Macro                Tiles    Macro bits
======================================  =====  =============  ===================  =======  ==========
u_acq.u_corr.g_wide.u_window            1R1W   64 x 88        fakeregfile_32x46    2 x 2         5,888
u_acq.u_hdr_table                       1RW    192 x 32       fakeram7_256x32      1 x 1         8,192
u_acq.u_sync.u_delay                    1R1W   128 x 192      fakeregfile_128x64   1 x 3        24,576
u_chest.u_acorr_ram                     1R1W   237 x 52       fakeregfile_128x64   2 x 1        16,384
u_chest.u_cancel.u_cand_ram             1R1W   128 x 58       fakeregfile_128x64   1 x 1         8,192
u_chest.u_corr_ram.u_ram                1R1W   244 x 176      fakeregfile_128x64   2 x 3        49,152
u_chest.u_track.u_list_ram              1RW    128 x 42       fakeram7_128x64      1 x 1         8,192
u_chest.u_track.u_track_ram.u_ram       1R1W   237 x 192      fakeregfile_128x64   2 x 3        49,152
u_chest.u_win.u_ram.u_ram               1R1W   237 x 192      fakeregfile_128x64   2 x 3        49,152
u_eq.u_hstore.u_h_ram.u_ram             1R1W   473 x 192      fakeregfile_128x64   4 x 3        98,304
u_fdi.u_perm_ram.u_ram                  1R1W   237 x 192      fakeregfile_128x64   2 x 3        49,152
u_fdi.u_pos_ram.u_ram                   1R1W   237 x 192      fakeregfile_128x64   2 x 3        49,152
u_fring.g_bank[0].u_ring_ram            1R1W   128 x 192      fakeregfile_128x64   1 x 3        24,576
u_fring.g_bank[1].u_ring_ram            1R1W   128 x 192      fakeregfile_128x64   1 x 3        24,576
u_fring.g_bank[2].u_ring_ram            1R1W   128 x 192      fakeregfile_128x64   1 x 3        24,576
u_fring.g_bank[3].u_ring_ram            1R1W   128 x 192      fakeregfile_128x64   1 x 3        24,576
u_fring.g_bank[4].u_ring_ram            1R1W   128 x 192      fakeregfile_128x64   1 x 3        24,576
u_fring.g_bank[5].u_ring_ram            1R1W   128 x 192      fakeregfile_128x64   1 x 3        24,576
u_fring.g_bank[6].u_ring_ram            1R1W   128 x 192      fakeregfile_128x64   1 x 3        24,576
u_fring.g_bank[7].u_ring_ram            1R1W   128 x 192      fakeregfile_128x64   1 x 3        24,576
u_fring.g_bank[8].u_ring_ram            1R1W   128 x 192      fakeregfile_128x64   1 x 3        24,576
u_fring.g_bank[9].u_ring_ram            1R1W   128 x 192      fakeregfile_128x64   1 x 3        24,576
u_fring.g_bank[10].u_ring_ram           1R1W   128 x 192      fakeregfile_128x64   1 x 3        24,576
u_fring.g_bank[11].u_ring_ram           1R1W   128 x 192      fakeregfile_128x64   1 x 3        24,576
u_hdrrm.u_echo_ram                      1R1W   119 x 288      fakeregfile_128x64   1 x 5        40,960
u_hdrrm.u_iter.u_dec_ram.u_ram          1R1W   354 x 192      fakeregfile_128x64   3 x 3        73,728
u_hdrrm.u_tap_ram                       1R1W   128 x 42       fakeregfile_128x64   1 x 1         8,192
u_ldpc.g_q_packed.u_qbuf_head.u_ram     1R1W   128 x 288      fakeregfile_128x64   1 x 5        40,960
u_ldpc.g_q_packed.u_qbuf_tail.u_ram     1R1W   32 x 288       fakeregfile_32x46    1 x 7        10,304
u_ldpc.u_app                            1R1W   59 x 1,016     fakeregfile_64x64    1 x 16       65,536
u_ldpc.u_cmp_head                       1R1W   256 x 256      fakeregfile_128x64   2 x 4        65,536
u_ldpc.u_cmp_tail                       1R1W   24 x 256       fakeregfile_32x46    1 x 6         8,832
u_ldpc.u_input.u_chan                   1R1W   118 x 762      fakeregfile_128x64   1 x 12       98,304
u_ldpc.u_output.u_hd                    1R1W   48 x 127       fakeregfile_64x64    1 x 2         8,192
u_ldpc.u_sgn                            1R1W   880 x 64       fakeregfile_128x64   7 x 1        57,344
u_ldpc.u_table.u_ram.u_ram              1R1W   384 x 60       fakeregfile_128x64   3 x 1        24,576
u_outer.u_tsout.u_ram                   1RW    1,128 x 32     fakeram7_256x32      5 x 1        40,960
u_tdi.u_buf.u_rbuf                      1R1W   416 x 128      fakeregfile_64x64    7 x 2        57,344
u_tdi.u_buf.u_wbuf                      1R1W   416 x 128      fakeregfile_64x64    7 x 2        57,344
u_xform.u_engine.u_buffer               1RW    3,780 x 32     fakeram7_256x32      15 x 1      122,880
u_xform.u_engine.u_pass.u_workspace     1R1W   128 x 40       fakeregfile_128x64   1 x 1         8,192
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
     - 41
     - 43
     -
     - make synth
   * - macro instances
     - 220
     - 221
     -
     - make synth
   * - on-chip SRAM, macro bits
     - 1,499,584
     - 1,522,368
     - at most 1,500,000 (large)
     - make synth
   * - macro area (um2)
     - 58,160
     - 59,156
     -
     - make synth
   * - macro area with a 2 um halo (um2)
     - 96,968
     - 98,453
     -
     - make synth
   * - memories in flops
     - 10
     - 1
     -
     - make synth
   * - bits of memories in flops
     - 17,664
     - 2,304
     -
     - make synth

The large build holds 1,499,584 macro bits, 416 below the
specification's limit of 1.5 Mbit, which is taken as 1,500,000 bits. It came
within the limit when the Q buffer of the decoder was packed two words to a
row (10,176 bits) and the deinterleaver's buffers were cut to the 416 rows
of the 52 branches (16,384 bits), and four lanes of the correlator window
then took 5,888 of the 6,304 bits left. The limit applies to the large
build alone, so the small build holds the whole window, the SI tables and
the header copy of header removal on macros, 1,522,368 bits in all. The macro area is the sum of the macro sizes in the platform's LEF
files, and the halo is the keep-out that placement leaves around each
macro. The macro instances of each unit are
given in the table below, for both builds, with the macro bits of the large
build.

================  =======  =======  ==========
Unit              Large    Small    Macro bits
================  =======  =======  ==========
u_acq             8        7            38,656
u_fring           36       36          294,912
u_chest           22       22          180,224
u_hdrrm           15       16          122,880
u_xform           16       16          131,072
u_eq              12       13           98,304
u_fdi             12       12           98,304
u_tdi             28       28          114,688
u_ldpc            66       66          379,584
u_outer           5        5            40,960
total             220      221       1,499,584
================  =======  =======  ==========

The macro instances of each type are given in the table below.

====================  =======  =======
Macro                 Large    Small
====================  =======  =======
fakeregfile_128x64    135      135
fakeregfile_64x64     46       49
fakeram7_256x32       21       23
fakeregfile_32x46     17       13
fakeram7_128x64       1        1
====================  =======  =======

Macro count
-----------

The 220 macros of the large build are still more than a floorplan of this
block holds well. The two cuts that brought the large build within the bit
limit added 15 of them, and the correlator window added 4. Two-port
memories cannot take the one-port macros, and the largest register file
holds 8,192 bits, so a two-port memory of n bits takes at least n / 8,192
macros. The sizes in the LEF files also favour the register
files. fakeregfile_128x64 holds 29.2 bits per um2, the larger one-port macros
about 23.5 and fakeram7_64x256 only 10.5, so fewer, larger macros often cost
area. The memories with the most macros are given in the table below, with
what fewer macros would need. The large build keeps 416 bits below the
limit, which no change of shape in the table fits in.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Memory
     - Macros
     - Fewer macros would need
   * - u_fring (twelve ring banks)
     - 36
     - one-port macros with no write mask. Eighteen 64x256 add no bits but
       take 28,010 um2 against 10,112 um2 today, and each sample write
       becomes a read and a merged write back, which takes a second cycle
       from the readers and needs samples at least two cycles apart. Five
       256x256 (13,965 um2) would need ten samples a word, a 240-bit collect
       register with read forwarding, an address divided by ten and 32,768
       more bits
   * - u_ldpc (nine memories)
     - 66
     - a new shape of the decoder's memories, for example one-port halves of
       twice the width used in turns, which was not studied here
   * - u_tdi buffers
     - 28
     - 512 rows each, on eight 128x64 register files, which is 16,384 bits
       more than the limit leaves
   * - u_eq.u_h_ram, u_fdi.u_pos_ram, u_hdrrm.u_iter.u_dec_ram
     - 27
     - one-port macros, which have no write mask, so each row would be
       gathered before it is written. The inverse permutation is written in
       the order of the table, not of its rows. The other two were not
       studied
   * - u_xform.u_engine.u_buffer
     - 15
     - two 2048x39 macros, 36,864 more bits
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
between runs after small changes to the RTL. In single-unit runs of the
transform engine (make synth-unit), the worst slack moved between -62 and
-325 ps over four RTL changes that each shortened the path they addressed.

The datapaths in the table below were cut so that each stage keeps its carry
chains near 24 bits or shorter, or so that an input port or a macro pin
no longer lies at the end of a long chain. Each unit gives the same results
as before, bit for bit, and its unit testbench passes unchanged.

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
   * - u_xform
     - pass output
     - twiddle table and its negation in separate stages, twiddle products
       split at bits 5 and 11, scaling's rounding term registered from the
       shift, written word registered before the block peak
     - 1 per pass (make test-xform)
   * - u_frontend
     - resampler, NCO, matched filter
     - Farrow and NCO products taken every cycle from registers, NCO
       products split at bit 6 of the sine, Farrow adds from registers,
       matched-filter coefficients split at bits 5 and 11, coefficient
       writes registered before their decode
     - 1 per NCO sample (make test-frontend)
   * - u_ldpc
     - row update
     - magnitude of each Q value formed in the Q stage rather than in front
       of the row updaters
     - none (make test-ldpc)
   * - u_chest
     - ghost cancellation
     - mean and threshold products formed from operand halves over more
       states, coefficient from one product of the registered best residual,
       shared with the tracker
     - 4 per threshold, 2 per pick
   * - u_eq
     - MMSE products
     - body times channel and scaled value times gain formed from operand
       halves, in the stages of the existing pipeline
     - none
   * - u_chest
     - noise scale and header residual
     - energy registered after the projection, its scale summed from
       shifted terms over one more stage, and each tap and its header bit
       registered before the residual echo sum
     - 1 per noise estimate, 1 per residual sample
   * - u_hdrrm
     - load rotation
     - operands of the tail product registered ahead of the multiply, out
       of reach of the word counter's head compare and the source select
     - 1 per load
   * - u_outer
     - TS FIFO read address
     - address stepped in a register, in place of slot x 47 + word ahead of
       the write-address select into five macros
     - none (make test-outer)
   * - u_frontend
     - AGC, resampler, NCO phase
     - AGC and Farrow products split at bit 6 of the gain and factor, with
       the halves added inside the next rounding or Horner sum. NCO step
       selected without the receiver enable, which resets the accumulator
     - none (make test-frontend)
   * - u_xform
     - twiddle and constant products
     - partial products formed and held at their own widths, not as
       products of sign-extended words
     - none (make test-xform)
   * - u_ldpc
     - output, limit check
     - output beats queued two deep, so the outer decoder's ready reaches
       only the queue. Table writes reach the limit check from a register
     - none (make test-ldpc)
   * - u_demap
     - input, 32QAM sign metric, phase search
     - two-entry input queue, sign metric by swapped operands instead of a
       negation, count of results due formed ahead of the symbol decode
     - 1 per symbol of latency (make test-demap)
   * - u_acq
     - carrier loop integrator
     - phase difference held in a register written with both angles, and
       the integrator sum registered ahead of its limit
     - none (make test-acq)
   * - u_hdrrm
     - iteration-2 echo input
     - rounding sum registered with its shift amount ahead of the shift and
       limit
     - 1 per echo step (make test-hdrrm)
   * - u_ldpc
     - write phase, row update, circulant store
     - row state read in the issue cycle and registered with the S1 token,
       row update registered on entry with its enable and first flag decoded
       per bank and chunk, layer circulants stored a cycle after the take
     - none in the decoder's cycles, the row state is written a cycle later
       (make test-ldpc)
   * - u_chest
     - correlator
     - lanes in carry-save form with the low half's carry added a term
       later, header length and the next header index held in registers
     - none (make test-chest)
   * - u_chest
     - tracker
     - tracked tap read a state earlier and its loop step registered, tap
       coefficient from the cancellation's product of the residual
       registered a state earlier
     - none
   * - u_chest
     - noise projection, placement and scale
     - projection magnitude registered ahead of its multiplier, header mode
       register of its own for the placement, noise scale from shifted
       terms of the reciprocal
     - 1 per projection, 1 per noise scale
   * - u_hdrrm, u_chest
     - phasor
     - normalization shift, shifted sum and half turn each in a state of its
       own
     - 2 per phasor
   * - u_frontend
     - matched-filter operands
     - operands selected by a one-hot issue register instead of a decoded
       count
     - none (make test-frontend)
   * - u_eq
     - H product scaling
     - one right shift of the sum placed 16 bits up instead of a right or
       left shift chosen by a select
     - none (make test-eq)
   * - u_xform
     - 15-point row kernel
     - selected row registered ahead of the five-point pair sums
     - 1 per 15-point kernel (make test-xform)

Paths that miss timing
----------------------

No path misses timing in the last run of make synth, in either build. The
worst path of the large build runs from the equalizer's MMSE output into
its read-modify-write result (out_sym to result, +89.9 ps), and that of the
small build inside the transform engine's pass (twiddle register to a
partial product, +12.4 ps).

The paths named at the release (the LDPC decoder's write path, header
removal's iteration-2 echo input and acquisition's carrier loop integrator),
the decoder's path from its read phase's S4 to the row state, which failed
only after layout, and the paths that failed in the runs since were cut as
section Carry chains gives, with the same results bit for bit. The last of
them were the phasor's iteration, now a shift cycle and an add cycle,
acquisition's frame sum of the timing error's magnitude, which now takes
the ones' complement with the sign as its carry, and header removal's load
turn products, now formed from the turn's high and low bits in one stage
and summed in the next.

Before synthesis aimed at 95% of the period, the failing set changed from
run to run, mostly in units whose RTL had not changed, because synthesis
trades for area all the time that its layout estimate leaves (section 1).
In seven runs at the full period the large build failed at between 1 and 41
endpoints (worst -2.3 to -157.0 ps) and the small build at between 0 and
127 (worst +23.9 to -221.0 ps). Aiming at 97% of the period, the large
build met and the small one failed by 22.0 ps at two endpoints, and at 95%
the small build failed by 9.2 ps at the phasor's iteration. With the unit
boundaries kept (section 1) and the aim at 95%, four runs on four states
of the RTL gave -60.1 and +42.5 ps (large and small), then +55.7 and
-45.5 ps, then +23.6 and +21.4 ps, then +25.2 and +31.8 ps, and each failing
path was cut before the next run. The RTL after the next changes (acquisition, the front end's port list and
the deinterleaver) gave +34.0 and -1.5 ps, the small build failing at a
window bit of the channel estimator's noise stage with a fanout of 61 into
the reciprocal products, and with the resampler's held step the small
build failed by 125.5 ps in the LDPC decoder's input slots, whose RTL had
not changed. The upper noise products now read a trailing copy of the
reciprocal and the correlation magnitude sum takes one adder. With the
timing loop's higher pull-in gain the small build then failed by 26.4 ps
from the noise stage's header bit into the imaginary echo add, and that
rail now takes its own copy of the bit. That RTL gave +96.7 and +59.9 ps.
With the channel estimator's local threshold the large build failed by
53.8 ps at header removal's load turn products again, whose RTL had not
changed: the turn bit drove both high products through an inverter with a
fanout of 21. Each pair of high products now reads its own copy of the
turn's high bits. That RTL gave +18.2 and +60.1 ps. The channel
estimator's group sums, then formed by the cancellation, failed the large
build by 13.6 ps in the tracking phasor (the sign of vec_y choosing add or
subtract for four 18-bit adds) and by 23.0 ps into the cancellation's mean
register, which had taken the group mean's adders; the phasor's shift
cycle now inverts the terms that its add subtracts, and the group mean has
a register of its own. The timing loop's move rule then failed by 21.7 ps
from the timing error's sign into the frame magnitude sum, and the next run
by 9.3 ps from the resampler's factor into its products, neither RTL having
changed; each now reads a copy of its own. The present RTL gives +89.9 and
+12.4 ps. A slack of some tens of picoseconds therefore still moves between
runs.

Each unit top of the units in the table below was synthesized alone twice by
make synth-unit, with the final RTL. Both runs of every unit gave the same
netlist figures, to the last digit, also where the second ran on fewer
threads. The first row gives the same units before the changes of section
4.5 and without the margin of section 1, for comparison.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Run
     - u_outer
     - u_xform
     - u_ldpc
     - u_frontend
     - u_eq
     - u_demap
   * - before, worst slack (ps)
     - -191.7
     - -186.8
     - -180.5
     - -172.9
     - -51.5
     - -174.9
   * - before, failing endpoints
     - 10
     - 108
     - 216
     - 46
     - 96
     - 111
   * - first and second run, worst slack (ps)
     - 227.4
     - 28.2
     - 12.2
     - 20.6
     - 20.3
     - 64.7
   * - first and second run, failing endpoints
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - first and second run, area (um2)
     - 4,056
     - 16,276
     - 26,159
     - 5,142
     - 11,227
     - 4,629

Two runs of the same input give the same netlist. The worst slack of a unit
moves only when something else in the run changes, such as the RTL of any
unit or the build, because synthesis then meets its gates in another
order. Between the single-unit runs and make
synth, the Farrow path above moved from met to -85.8 ps. Before the margin,
one unit's worst slack was seen to move by up to 276 ps between two builds
with no change to that unit.

Limits of these figures
=======================

The figures have the following limits, each of which stays open.

* The slacks are taken before buffering and sizing by the router. The
  synthesis tool's own estimate with layout repair gives the slacks of
  section 4.1. The units laid out so far are given in the section Layout.
* Recovery and removal checks on the asynchronous resets are not meaningful
  here, because the reset nets drive the flops with asynchronous reset
  unbuffered until the router builds their trees.
* The macro timing is that of the platform's Liberty models, which give one
  clock-to-output time and one setup time for every pin and load.
* 220 macro instances are more than a floorplan of this block can place
  well. Section 4.4 gives what fewer macros would need.

Layout
======

Flow
----

The large build is far past 40,000 cells, so ``make pnr`` lays it out unit
by unit. Each unit top is synthesized alone from the RTL of the large build
with syn/dld_unit.sdc, whose port budgets come from the timing of the
netlist that ``make synth`` writes (see below), and the stock
OpenROAD-flow-scripts take the unit's netlist from floorplan to the final
report on ASAP7. The unit's synthesis also writes its inner stages, and
every routed unit is proved equal to the RTL of its unit with these stages
as hints (section 6.7). The figures of section 4 come from the whole
design's netlist, in which the unit tops keep the ports of their RTL
(section 1), and dld_top is timed from the routed units by make pnr-top. All units share one flow configuration
(pnr/config.mk) and one SDC (pnr/unit.sdc). make gives each run the unit's
name, from which the configuration picks the unit's module and its floorplan
values. The flow's own synthesis stage is skipped, and the GDS merge is not
run. The router and its make include are named in tools/README.rst.

Keeping the unit boundaries changed the large build of the same RTL
(release 1.0) from 498,474 cells, 130,047 um2 with the macros and a
worst slack of -2.1 ps at one endpoint to 499,173 cells, 130,218 um2 and
-137.4 ps at 103 endpoints (make synth), all of them on paths inside xform,
eq, chest, acq and hdrrm. These are slacks before layout, and the layouts of
all five units meet timing (section 6.3). The build with the previous
setting was run by hand with the previous synthesis script.

One call takes the whole design from RTL to the table of section 6.3:
``make pnr`` synthesizes the large build if its netlist is out of date,
times it for the port budgets, synthesizes each unit alone, lays out all
thirteen units, proves each one and writes the table. make -j
bounds the jobs that run at once, layouts and proofs together, and each
layout runs its stages on PNR_CORES threads (2 by default), so -j2 keeps the
run within four cores. PNR_UNITS names a subset of units for a trial, and
the table then lists the others as not run, which fails the target. The
figures of section 4 still come from ``make synth``, which also builds the
small build, and the two targets can be given in one call.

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
Register-file views         M4 obstruction over the whole macro
Core utilization            45%, and 30% to 35% for the units built mostly
                            of macros (fring, fdi, tdi, ldpc, hdrrm, chest)
Placement density           0.60
Hold repair margin          10 ps
==========================  ==============================================

The register files of the platform (fakeregfile) carry an M4 obstruction
that stops 0.1 um short of their pin edge, and their VDD and VSS stripes on
M4 reach to within 0.024 um of the pins beside them. The stripes are wide
metal, which keeps every other M4 shape 0.072 um away, so no via or wire on
those pins is clean (131 of the 210 pins of the 128 x 64 file). The
platform's RAMs (fakeram7) have the same stripes under an obstruction that
covers the whole macro, and the router reaches their pins from the edge
without a violation. Each layout run therefore reads copies of the three
register-file LEF views, written into BUILD/pnr/lef by pnr/macro_lef.py,
whose M4 obstruction covers the whole macro like that of the RAMs. Pins,
size and the other layers are unchanged, and the Liberty models are the
platform's own.

The constraints of a unit are those of dld_top applied to the unit's own
ports, as the table below gives. A unit's neighbours in dld_top sit on the
same clock tree, so the port delays are taken from virtual clocks that the
router gives the latency of the unit's tree at each step. Without this the
minimum delays were timed against the ideal edge at the clock port, and hold
repair padded the reset and data inputs of the frame ring by several hundred
picoseconds, which broke their setup and recovery checks.

The maximum delay of every core port but rst_n is that port's budget, its
share of the period in the timing of dld_top. ``make pnr-budgets``, which
make pnr and make synth-unit run first, times the large build's netlist at
the slow corner with syn/dld_top.sdc and ideal clocks, with the unit tops as
pins of the hierarchy (pnr/budgets.tcl). At each unit input it takes the
latest arrival A and the earliest required time R over the loads inside the
unit, and shares the spare time R - A equally among the unit segments of the
worst path through that input. At the boundary in front of segment k of n
the boundary time is A + (R - A) (k - 1) / n, the half split for a path
between two units. The input delay is the boundary time so found, and the
output delay of the driving unit is the period less the earliest boundary
time among its loads, so the shares of the units along a path add up to the
period. A unit that a path only passes through (the idle flags into the APB
read, frame_start through the mode multiplexer of ctrl and back into the
ring tag of acquisition, fdi_tdi_valid to tdi_fdi_ready) keeps its own
delay and an equal part of the spare time for its port wires and buffers,
which the netlist before layout does not have. A port that is also a port of dld_top keeps the delay
of dld_top.sdc. A port that dld_top does not time (a constant output, or an
input with no timed load) and rst_n, whose net has no buffers before
layout, take a fifth of the period. The budgets are written per unit into
BUILD/pnr/budgets, with a table of every port (budgets.txt), and a unit's
constraints fail when the file of their unit is missing or does not cover
every core port.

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
     - 30.24 MHz, crossings bounded to 1,653 ps without clock latency, no
       hold check across the clocks
   * - every other input
     - core_vclk
     - budget / 50
     - BUFx2 drive
   * - rst_n
     - core_vclk
     - 330 / 50
     - BUFx2 drive. The core reset comes from the synchronizer of dld_top,
       so its recovery and removal are timed
   * - all outputs
     - core_vclk
     - period less the budget / 50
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
of the table below cannot be read, when a unit was not run, or when a unit
has an unrouted net, a violation left by the router, a negative setup or
hold slack at either corner, or a proof against its RTL that did not end in
equivalence. A net with two pins or more and no wire counts as unrouted, and
the violations are those of the router's last report. The slacks are the
worst and total negative slacks of each corner on the extracted parasitics
of the routed layout. A proof that runs out of its budget (EQ_UNIT_TIMEOUT,
1,800 s by default) or ends without an answer is a failure. The table is
written to BUILD/pnr/summary.txt, or to summary.failed when a check fails,
and gives the run time and peak memory of each layout and proof. PNR_EQ=0
leaves the proofs out, and the table then fails every unit as not proved.

``make pnr-top``, run after make pnr, times dld_top from the routed units
(pnr/top.tcl). The glue of dld_top comes from the large build's netlist and
each unit from its routed netlist (6_final.v), with the unit's extracted
parasitics (6_final.spef) read on its instance. Both corners are timed with
dld_top.sdc and propagated clocks, setup and hold at each. The target writes
the worst and total negative slack of each check and corner, the worst
endpoints of the paths that cross a unit port and the worst endpoints of
each corner into BUILD/pnr/top, with the table in summary.txt, or in
summary.failed when it fails. It fails when a unit has no routed netlist or
no parasitics, when the timer stops with an error, when a figure or a
boundary report cannot be read, and on a negative setup or hold slack at
either corner.

The wires between units are not modelled, because dld_top has no
floorplan. Each unit port is joined to the ports of its neighbours by an
ideal net, and the wire inside a unit from an input port to its first cell
is not joined to the driver in the other unit, so the timer reports such
nets as loads not joined by resistors. No top-level clock tree is built. A
top-level tree would balance the units as sinks of their own insertion
delay, so each unit's clock pin gets a clock of its own whose source latency
brings the mean clock arrival at the unit's registers to that of the unit
with the largest mean, and the core clock of the glue and of the ports of
dld_top gets that largest mean. The latencies differ between the corners,
so each corner is timed in a run of its own, and the latencies of each run
are written to insertion_WC.txt and insertion_BC.txt.

Results
-------

The units of the present design, each synthesized alone from its RTL with
the port budgets and the bound on the crossings of section 6.1, are listed
in the table below. One call of ``make -j3 pnr`` with PNR_CORES=2,
SYNTH_THREADS=3, EQ_UNIT_THREADS=2 and EQ_UNIT_TIMEOUT=1800 synthesized,
laid out and proved all thirteen, beside make test on the same machine.
Every unit routed with no unrouted net and no violation left by the router,
and every unit met setup and hold at both corners, the worst setup slack
at the slow corner being 70.1 ps (fdi) and the worst hold slack at the
fast corner 13.3 ps (fring). The output ports' hold checks still take the
slow corner's clock latency at both corners (known issues, weaknesses).
Every unit was proved equal to the RTL of its unit, the longest proof
taking 102 s (xform). The proofs take the RTL's x as a don't-care in every
unit whose RTL holds one (all but ctrl). Each slack is the worst and total
negative slack of one corner in ps, area is the standard-cell area without
fillers and taps, and utilization counts the macros.

.. list-table::
   :header-rows: 1
   :widths: 8 8 7 6 6 9 8 9 8 6 5 7 13

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Util.
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Unrouted
     - DRC
     - Layout (s)
     - Proof against the RTL
   * - acq
     - 59,882
     - 8,822
     - 8
     - 0.468
     - 94.6 / 0
     - 41.2 / 0
     - 135.1 / 0
     - 21.6 / 0
     - 0
     - 0
     - 276
     - equivalent, 55 s
   * - xform
     - 57,016
     - 8,135
     - 16
     - 0.460
     - 157.8 / 0
     - 63.6 / 0
     - 327.9 / 0
     - 19.0 / 0
     - 0
     - 0
     - 235
     - equivalent, 102 s
   * - ldpc
     - 60,996
     - 8,181
     - 66
     - 0.309
     - 98.9 / 0
     - 36.6 / 0
     - 259.0 / 0
     - 15.1 / 0
     - 0
     - 0
     - 342
     - equivalent, 48 s
   * - frontend
     - 29,853
     - 5,029
     - 0
     - 0.471
     - 176.1 / 0
     - 57.5 / 0
     - 228.1 / 0
     - 27.3 / 0
     - 0
     - 0
     - 172
     - equivalent, 37 s
   * - demap
     - 33,310
     - 4,800
     - 0
     - 0.469
     - 279.5 / 0
     - 35.7 / 0
     - 367.4 / 0
     - 31.6 / 0
     - 0
     - 0
     - 160
     - equivalent, 36 s
   * - chest
     - 44,587
     - 6,308
     - 22
     - 0.359
     - 180.3 / 0
     - 54.7 / 0
     - 218.4 / 0
     - 15.5 / 0
     - 0
     - 0
     - 222
     - equivalent, 48 s
   * - outer
     - 13,832
     - 2,027
     - 5
     - 0.464
     - 271.9 / 0
     - 50.9 / 0
     - 367.2 / 0
     - 17.4 / 0
     - 0
     - 0
     - 109
     - equivalent, 10 s
   * - eq
     - 54,056
     - 7,680
     - 12
     - 0.467
     - 223.4 / 0
     - 26.8 / 0
     - 280.8 / 0
     - 24.0 / 0
     - 0
     - 0
     - 236
     - equivalent, 38 s
   * - tdi
     - 36,291
     - 5,193
     - 28
     - 0.361
     - 129.2 / 0
     - 58.1 / 0
     - 293.7 / 0
     - 15.4 / 0
     - 0
     - 0
     - 213
     - equivalent, 23 s
   * - hdrrm
     - 29,021
     - 4,020
     - 15
     - 0.362
     - 149.9 / 0
     - 38.5 / 0
     - 219.2 / 0
     - 14.5 / 0
     - 0
     - 0
     - 166
     - equivalent, 21 s
   * - ctrl
     - 5,042
     - 681
     - 0
     - 0.508
     - 122.1 / 0
     - 30.8 / 0
     - 231.3 / 0
     - 28.8 / 0
     - 0
     - 0
     - 66
     - equivalent, 4 s
   * - fring
     - 5,107
     - 673
     - 36
     - 0.307
     - 91.0 / 0
     - 33.3 / 0
     - 108.7 / 0
     - 13.3 / 0
     - 0
     - 0
     - 105
     - equivalent, 5 s
   * - fdi
     - 2,542
     - 329
     - 12
     - 0.307
     - 70.1 / 0
     - 39.5 / 0
     - 255.0 / 0
     - 28.2 / 0
     - 0
     - 0
     - 71
     - equivalent, 2 s

The timing of dld_top from these routed units (make pnr-top) is given in
the table below, in ps. Every path that crosses a unit port is met at both
corners, and the worst path across a boundary at the slow corner ends in
acquisition's timing loop with 310.0 ps of setup slack. The latencies added
to balance the unit trees (section 6.2) lie between 0 (ldpc, whose mean
insertion delay of 250.9 ps is the largest) and 168.2 ps (ctrl) at the slow
corner. The slack of the tuner FIFO's crossings was not read out in this
run. Each corner's run took under a minute.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Corner
     - Setup WNS
     - Setup TNS
     - Hold WNS
     - Hold TNS
   * - WC
     - 139.4
     - 0
     - 48.7
     - 0
   * - BC
     - 882.4
     - 0
     - 13.3
     - 0

Cause of the router violations
------------------------------

Before the change of section 6.1, acq, chest, eq, fdi, fring, hdrrm, ldpc
and tdi left 360 to 5,380 router violations. In fdi, with the platform's
views, 611 of the 654 violations after five router iterations were of the
fixed-spacing kind on M4, and every one lay at a register file's pin edge.
Their cause is the one that section 6.1 gives. Moving each macro by less
than half a pitch, so that its pin edge lay on an M5 track, made them worse
(1,412 after three iterations) and was dropped. With the widened views fdi
routed clean, and its whole run took 154 s, where its earlier run had
taken 1,010 s.

fring's worst setup path after clock tree synthesis had passed the one-hot
write slot of the ring RAM, whose eight bits each drove the write masks of
one sample slot in all 12 banks (291 loads). Each bank of 128 words is now a
RAM wrapper of its own with its own slot register, which turns only on
writes to that bank. The write address only counts up by one or restarts at
0, so a bank is always entered at slot 0, and a bound assertion of the
frame ring checker holds the copy of the bank being written equal to the
address's slot. Reads and writes are unchanged bit for bit (make
test-fring). fring then routed with 303.2 ps of setup slack at the slow
corner.

Fast-corner arcs of XOR2 and XNOR2
----------------------------------

The router's timer links the cells of the fast corner to those of the slow
one and warns at every step that it passes by an A-to-Y group of the XOR2
and XNOR2 cells (x1 and x2) of the fast library, because the slow cell has
no such group. The slow library gives each input of these cells two groups,
one positive unate and one negative unate, each conditional on the value
of the other input. The fast library has the same two and a third,
unconditional non-unate group for each input, and that is the group left
out. Both conditional groups are linked and timed at the fast corner.

Two checks were run by hand on this question. In a netlist of three flops
and three XOR and XNOR cells timed by the router's timer at both corners,
the hold paths through the A and B pins of every cell were reported at the
fast corner with the fast library's delays (9.2 ps from A to Y of XOR2x1,
against 24.4 ps at the slow corner). In the fast library, every entry of
the delay and transition tables of the unconditional group of XOR2x1,
XOR2x2, XNOR2x1 and XNOR2x2 equals the same entry of one of the two
conditional groups, for both inputs. The group that is passed by therefore
holds no delay shorter than those that are timed, and no hold path through
these cells is untimed or timed optimistically at the fast corner. The flow
was not changed, and no derate or barred cell was added.

Units not run
-------------

The small build was not laid out, and dld_top was not laid out as a whole.
The paths between units are timed by make pnr-top from the routed units,
without the wires between them and with the unit trees balanced in place
of a top-level clock tree (section 6.2). The GDS merge and any sign-off check beyond the router's own were not
run.

Equivalence
-----------

Every routed unit netlist (6_final.v) is proved equal to the RTL of its
unit, by ``make pnr`` or, for the proofs alone, by ``make pnr-eq``. The
reference is the unit top elaborated alone from the file list of the large
build, with the parameters that dld_top gives it (LANES of the LDPC decoder
from DLD_LDPC_LANES). The inner stages that the unit's own synthesis wrote
guide the search. They are hints only, and the checker believes nothing in
them. The SRAM macros are black boxes on both sides, read from their
Liberty models, and are compared at their pins. The RAM wrappers of up to 4,096 bits, which
synthesis builds as flops, stay in the proof. Registers need not pair one
to one. Both sides start from the unit's resets held low for four clock
cycles (EQ_RESET_CYCLES), and the proof then covers every input sequence.
The front end has two clocks, so its control rule is off and its glitches
and clock crossings are not checked. The other units keep the control rule
as a guard against glitches on clocks and resets.

Where the elaboration of a unit reports an x in its RTL (a read past the end
of an array, or an x in a default), the netlist may take any value in its
place (golden_x dont_care), because synthesis was free to choose one. The
table of section 6.3 names the units proved so. The frame ring, whose bank
select can index past its twelve banks, found no answer within 600 s when
the netlist had to agree with every value of the x, and was proved in 131 s
with it as a don't-care.

Without the stages as hints, the proofs of xform and chest gave no answer
within 3,600 s on the layouts of the whole design's netlist. There the
search found no partner for 3,438 registers of xform and 508 of chest,
whose form synthesis had changed (an enable added, low bits dropped,
registers merged or found constant), and the stages name these changes.

For the front end, whose two resets are asynchronous, the checker applies
both resets at once and counts no clock tick of EQ_RESET_CYCLES, as its
verdict line states.

The whole netlist of dld_top against its RTL (``make synth-eq``) is no
longer part of sign-off. Its last runs, before the unit boundaries were
kept, are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - Proof
     - Result
     - Run (s)
     - Measured by
   * - dld_top, synthesized against RTL, resets not named
     - no answer within the 2,400 s budget
     - 2,403
     - the job of make synth-eq, run by hand
   * - dld_top, synthesized against RTL, resets not named
     - no answer: no relation between the registers was found
     - 1,893
     - make synth-eq
   * - dld_top, synthesized against RTL, both resets named
     - no answer within the 3,000 s budget
     - 3,004
     - make synth-eq EQ_TIMEOUT=3000

These proofs compared 319 outputs and the macro pins over the registers of
both sides, with the two clocks and control_rule off. The last one held
rst_n and adc_rst_n low for four cycles at the start, compared 28,689 macro
pins and 319 outputs over 109,361 registers of the RTL and 102,187 of the
netlist, and ended without an answer when its wall budget ran out (exit 2).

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
   * - lock, irq, ts_valid, ts_start, ts_error, pready, pslverr,
       m_axi_awvalid, m_axi_wvalid, m_axi_wlast, m_axi_bready,
       m_axi_arvalid, m_axi_rready
     - 0 of 2,020
     - make gate-reset

The ID register reads 0x444c4430 with pslverr low, and make gate-reset
passes. ts_start and ts_error are gated with ts_valid, and m_axi_wlast with
m_axi_wvalid, because they are fields of FIFO words that have no reset. The
run took 54 s, and a later run on the netlist of 498,474 cells took 7 s of
simulation with the same result.

``make gate-rate`` runs the same testbench with the receiver enabled and
random tuner samples for 20,000 further core cycles, which keeps the front
end and the header search busy. It took 820 s for 22,024 cycles, about 25
core cycles per second on the shared machine. That run was made on the
netlist from before ts_start, ts_error and m_axi_wlast were gated, and they
stayed unknown throughout. It was not run again. The shortest top-level stream test
(decode_mc_16qam_pn420, 8 PN420 frames of 336,000 cycles) needs at least
2.7 million cycles, about 30 hours at that rate. The top-level stream on the
netlist therefore runs in two states, compiled, on a ports-only form of the
top-level harness (make gate-stream, verification plan, section Netlist
simulation).
