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
(for example xform), with the constraints of syn/dld_unit.sdc, which time
every unit port as a register of the neighbouring unit. Its report is a quick
check of a timing change and is no sign-off figure, because the wire loads
follow the unit's own area.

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
     - 74,390
     - 69,166
     -
     - make synth
   * - small / large area
     -
     - 0.930
     - at most 0.75
     - make synth
   * - cells
     - 501,995
     - 464,228
     -
     - make synth
   * - flops
     - 103,757
     - 96,200
     -
     - make synth
   * - worst setup slack, core_clk (ps)
     - 23.6
     - 21.4
     - 0
     - make synth
   * - worst setup slack, adc_clk (ps)
     - 25,744.3
     - 25,704.2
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

Paths that miss timing
----------------------

No path misses timing in the last run of make synth, in either build. The
worst path of the large build runs inside the phasor of header removal
(u_hdrrm/u_next_phasor), that of the small build from the read bank select
of header removal's echo RAM.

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
boundaries kept (section 1) and the aim at 95%, three runs on three states
of the RTL gave -60.1 and +42.5 ps (large and small), then +55.7 and
-45.5 ps, then +23.6 and +21.4 ps, and each failing path was cut before the
next run. A slack of some tens of picoseconds therefore still moves between runs.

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
* 216 macro instances are more than a floorplan of this block can place
  well. Section 4.4 gives what fewer macros would need.

Layout
======

Flow
----

The large build is far past 40,000 cells, so ``make pnr`` lays it out unit
by unit. Each unit module is cut from the netlist of the large build that
``make synth`` writes, in which the unit tops keep the ports of their RTL
(section 1), and the stock OpenROAD-flow-scripts take it from floorplan to
the final report on ASAP7. Every routed unit is then proved equal to the RTL
of its unit (section 6.7). All units share one flow configuration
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
``make -j2 pnr`` synthesizes the large build if its netlist is out of date,
lays out all thirteen units, proves each one and writes the table. make -j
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
leaves the proofs out of the table, which then fails on nothing but layout.

Results
-------

The figures below are of trial runs on the RTL of release 1.0, made
before the RTL of the release was frozen, so they show that the flow works
and how long it takes, and they are no sign-off figures. All thirteen units
were cut from one netlist of make synth, with the unit boundaries kept. The
front end, acq, xform, ldpc, chest, eq and hdrrm were laid out by one call
of ``make -j2 pnr``, and the other six by calls of the same layout targets
with a subset of PNR_UNITS. That call was stopped once its layouts were
done, so that more proofs could run at once, and the proofs were finished
by calls of their own targets. The proofs of acq, xform, chest and the
front end ran on after the make that started them was stopped, so their
status and run time were written by hand from their own log and file times.
Every layout took PNR_CORES=2, with two at a time, and every proof one or
two threads, on a shared machine whose load stood at 16 to 20 on eight
cores, so the run times say as much of the load as of the flow. Area is the standard-cell
area without fillers and taps, utilization counts the macros, and each
slack is the worst and total negative slack of one corner in ps. Both
corners time the core clock, and the front end's figures also hold its
tuner clock.

The layout figures are given in the table below. Every unit passed every
layout check.

.. list-table::
   :header-rows: 1
   :widths: 10 9 9 7 8 12 11 12 11 8 6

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
   * - ctrl
     - 5,107
     - 690
     - 0
     - 0.508
     - 598.1 / 0
     - 29.9 / 0
     - 823.3 / 0
     - 30.6 / 0
     - 0
     - 0
   * - fdi
     - 2,569
     - 330
     - 12
     - 0.306
     - 531.5 / 0
     - 37.8 / 0
     - 927.9 / 0
     - 28.7 / 0
     - 0
     - 0
   * - fring
     - 4,798
     - 658
     - 36
     - 0.305
     - 258.3 / 0
     - 23.3 / 0
     - 762.3 / 0
     - 11.8 / 0
     - 0
     - 0
   * - outer
     - 16,837
     - 2,459
     - 5
     - 0.465
     - 565.6 / 0
     - 53.9 / 0
     - 755.2 / 0
     - 16.3 / 0
     - 0
     - 0
   * - demap
     - 33,868
     - 4,834
     - 0
     - 0.466
     - 293.1 / 0
     - 35.2 / 0
     - 765.4 / 0
     - 28.6 / 0
     - 0
     - 0
   * - tdi
     - 37,483
     - 5,218
     - 28
     - 0.360
     - 291.7 / 0
     - 39.4 / 0
     - 702.0 / 0
     - 19.0 / 0
     - 0
     - 0
   * - frontend
     - 33,748
     - 5,402
     - 0
     - 0.470
     - 303.7 / 0
     - 61.4 / 0
     - 704.8 / 0
     - 26.1 / 0
     - 0
     - 0
   * - acq
     - 86,343
     - 12,734
     - 4
     - 0.470
     - 123.2 / 0
     - 44.9 / 0
     - 646.6 / 0
     - 24.1 / 0
     - 0
     - 0
   * - xform
     - 76,648
     - 11,409
     - 16
     - 0.462
     - 290.6 / 0
     - 35.0 / 0
     - 786.3 / 0
     - 16.0 / 0
     - 0
     - 0
   * - ldpc
     - 78,904
     - 10,851
     - 66
     - 0.311
     - 443.9 / 0
     - 50.9 / 0
     - 667.2 / 0
     - 11.5 / 0
     - 0
     - 0
   * - chest
     - 61,129
     - 8,432
     - 22
     - 0.361
     - 269.4 / 0
     - 60.7 / 0
     - 709.0 / 0
     - 15.8 / 0
     - 0
     - 0
   * - eq
     - 58,885
     - 8,403
     - 12
     - 0.468
     - 259.0 / 0
     - 42.6 / 0
     - 667.1 / 0
     - 23.0 / 0
     - 0
     - 0
   * - hdrrm
     - 50,656
     - 6,656
     - 15
     - 0.365
     - 282.3 / 0
     - 41.1 / 0
     - 778.5 / 0
     - 18.2 / 0
     - 0
     - 0

The run time and peak memory of each layout and proof are given in the
table below, with the result of each unit's proof against its RTL and the
treatment of the reference's x values (section 6.7). The peak memory is
that of the largest process of the run. The proofs of acq, xform and chest
ran out of their budget, so the trial fails make pnr on those three.

.. list-table::
   :header-rows: 1
   :widths: 12 12 12 26 14 12 12

   * - Unit
     - Layout (s)
     - Layout peak (GB)
     - Proof against the RTL
     - x of the RTL
     - Proof (s)
     - Proof peak (GB)
   * - ctrl
     - 59
     - 0.3
     - equivalent
     - free
     - 8
     - 0.1
   * - fdi
     - 59
     - 0.3
     - equivalent
     - don't care
     - 5
     - 0.1
   * - fring
     - 99
     - 0.6
     - equivalent
     - don't care
     - 131
     - 0.3
   * - outer
     - 98
     - 0.5
     - equivalent
     - don't care
     - 31
     - 0.2
   * - demap
     - 317
     - 0.7
     - equivalent
     - don't care
     - 122
     - 0.5
   * - tdi
     - 354
     - 0.9
     - running at the time of writing
     - don't care
     - -
     - -
   * - frontend
     - 301
     - 0.7
     - equivalent
     - don't care
     - 931
     - 0.5
   * - acq
     - 930
     - 1.4
     - no answer, budget ran out
     - don't care
     - 1,793
     - 2.4
   * - xform
     - 755
     - 1.3
     - no answer, budget ran out
     - don't care
     - 1,800
     - 1.0
   * - ldpc
     - 879
     - 1.8
     - equivalent
     - don't care
     - 104
     - 0.4
   * - chest
     - 584
     - 1.2
     - no answer, budget ran out
     - don't care
     - 1,794
     - 2.4
   * - eq
     - 456
     - 1.1
     - equivalent
     - don't care
     - 308
     - 0.4
   * - hdrrm
     - 400
     - 1.1
     - equivalent
     - don't care
     - 201
     - 0.4

The large build's synthesis took 75 s with four threads and 1.8 GB on the
lightly loaded machine (505 s with two threads under the load above), and
the reference of each unit for its proof took about a second. The layouts
add up to 5,291 s and the proofs, with the three that ran out of budget at
1,800 s each, to about 7,600 s, so a call of ``make -j2 pnr`` on all
thirteen units takes about two hours on this machine under such load. A
longer budget for the largest proofs adds to that.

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

The small build was not laid out, and dld_top was not laid out as a whole,
so the paths between units are timed only against the port delays of
section 6.1. The GDS merge and any sign-off check beyond the router's own
were not run.

Equivalence
-----------

Every routed unit netlist (6_final.v) is proved equal to the RTL of its
unit, by ``make pnr`` or, for the proofs alone, by ``make pnr-eq``. The
reference is the unit top elaborated alone from the file list of the large
build, with the parameters that dld_top gives it (LANES of the LDPC decoder
from DLD_LDPC_LANES). The SRAM macros are black boxes on both sides and are
compared at their pins. The RAM wrappers of up to 4,096 bits, which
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

In the trial runs the proofs of the largest units ran out of their 1,800 s
budget without an answer (exit 2), which fails the target, as section 6.3
gives. acq was left with one compare point undecided (_9567_[13] at the
first step after reset) and 308 registers of the reference without a
partner, most of them merged by synthesis. xform ended when its wall budget
ran out, with no point named. Each got less than one core of the loaded
machine. The flow has no fall-back that splits a unit at its submodules.
For these units a longer EQ_UNIT_TIMEOUT on a quieter machine, the stages
of synthesis as hints, and a split at their submodules, kept as modules in
synthesis, are left to try, and none of them was tried.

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
