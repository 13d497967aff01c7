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

Every instance of the RAM wrappers (dld_ram_sp and dld_ram_1r1w) is left as a
black box. The area figures are therefore standard cells alone, which is what
the small-versus-large target of the requirements measures, and each wrapper
instance keeps its WORDS and WIDTH parameters in the netlist, from which the
memory count is taken. No synthesis-only change to the RTL is needed.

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
   * - summary.txt
     - the figures of section 4, for both builds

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

The figures of both builds are given in the table below. Slacks are timed on
the netlist with ideal clocks and wire loads estimated from the area, before
any repair by the router.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Figure
     - Large
     - Small
     - Target
     - Measured by
   * - standard-cell area (um2)
     - 52,872
     - 51,620
     -
     - make synth
   * - small / large area
     -
     - 0.976
     - at most 0.75
     - make synth
   * - cells
     - 357,441
     - 348,850
     -
     - make synth
   * - flops
     - 70,330
     - 68,581
     -
     - make synth
   * - worst setup slack, core_clk (ps)
     - -351.9
     - -271.7
     - 0
     - make synth
   * - worst setup slack, adc_clk (ps)
     - 25,769.9
     - 25,773.0
     - 0
     - make synth
   * - total negative slack (ps)
     - -42,678
     - -21,844
     - 0
     - make synth
   * - failing endpoints
     - 537
     - 566
     - 0
     - make synth

The small build misses the area target. Only dld_demap and dld_tdi shrink,
and the removed logic is 2.4% of the large build's area.

The area of each unit instance is given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Instance
     - Large (um2)
     - Small (um2)
     - Share of large
     - Measured by
   * - u_frontend
     - 4,720
     - 4,722
     - 8.9%
     - make synth
   * - u_acq
     - 2,662
     - 2,674
     - 5.0%
     - make synth
   * - u_fring
     - 182
     - 179
     - 0.3%
     - make synth
   * - u_chest
     - 5,411
     - 5,436
     - 10.2%
     - make synth
   * - u_hdrrm
     - 4,230
     - 4,262
     - 8.0%
     - make synth
   * - u_xform
     - 15,336
     - 15,288
     - 29.0%
     - make synth
   * - u_eq
     - 3,276
     - 3,272
     - 6.2%
     - make synth
   * - u_fdi
     - 147
     - 147
     - 0.3%
     - make synth
   * - u_tdi
     - 4,170
     - 3,785
     - 7.9%
     - make synth
   * - u_demap
     - 1,393
     - 511
     - 2.6%
     - make synth
   * - u_ldpc
     - 10,194
     - 10,204
     - 19.3%
     - make synth
   * - u_outer
     - 533
     - 531
     - 1.0%
     - make synth
   * - u_ctrl
     - 599
     - 590
     - 1.1%
     - make synth

Memories
--------

The RAM wrapper instances of each unit are counted in the table below. The
word and bit sizes of every instance are listed in summary.txt. Wrappers of
more than 4,096 bits are the ones that map to SRAM macros.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Unit
     - Instances
     - Bits
     - Over 4,096 bits
     - Their bits
     - Measured by
   * - u_acq
     - 10
     - 43,008
     - 2
     - 30,720
     - make synth
   * - u_chest
     - 6
     - 156,416
     - 6
     - 156,416
     - make synth
   * - u_demap (large)
     - 1
     - 4,096
     - 0
     - 0
     - make synth
   * - u_eq
     - 5
     - 96,352
     - 1
     - 90,720
     - make synth
   * - u_fdi
     - 1
     - 45,360
     - 1
     - 45,360
     - make synth
   * - u_fring
     - 1
     - 294,912
     - 1
     - 294,912
     - make synth
   * - u_hdrrm
     - 2
     - 39,648
     - 2
     - 39,648
     - make synth
   * - u_ldpc
     - 7
     - 353,076
     - 7
     - 353,076
     - make synth
   * - u_outer
     - 2
     - 38,144
     - 1
     - 36,096
     - make synth
   * - u_tdi
     - 5
     - 106,496
     - 5
     - 106,496
     - make synth
   * - u_xform
     - 2
     - 126,080
     - 2
     - 126,080
     - make synth
   * - large build
     - 42
     - 1,303,588
     - 28
     - 1,279,524
     - make synth
   * - small build
     - 41
     - 1,299,492
     - 28
     - 1,279,524
     - make synth

The large build holds 1,279,524 bits in wrappers over 4,096 bits and
1,303,588 bits in all wrappers, both within the specification's 1.5 Mbit limit
of on-chip SRAM.

Paths that miss timing
----------------------

The worst failing path of each unit in the large build is given in the table
below. The fix belongs in the RTL, and none has been made.

.. list-table::
   :header-rows: 1
   :widths: 12 10 10 53 15

   * - Unit
     - Endpoints
     - Slack (ps)
     - Worst path
     - Measured by
   * - u_hdrrm
     - 130
     - -351.9
     - u_hdrrm/u_echo.first_s3 to u_hdrrm/u_echo.acc_im[5][23]
     - make synth
   * - u_ctrl
     - 81
     - -236.4
     - paddr[3] to u_ctrl/u_stats.g_cnt[2].count_q[31]
     - make synth
   * - u_xform
     - 208
     - -145.6
     - u_xform/u_engine.u_pass.u_dft9.g_inner[1].u_dft3.out_data[72] to u_xform/u_engine.u_pass.u_dft9.g_turn[1].g_bin[2].g_rotate.re_sin_low[25]
     - make synth
   * - u_acq
     - 35
     - -90.9
     - u_acq/u_sync.u_cordic.step[1] to u_acq/u_sync.u_cordic.y[24]
     - make synth
   * - u_eq
     - 29
     - -81.9
     - u_eq/u_mmse.recip_gain[8] to u_eq/u_mmse.u_mul_out_re.high_partial[22]
     - make synth
   * - u_frontend
     - 36
     - -77.0
     - u_frontend/u_agc.state[2] to u_frontend/u_agc.product[23]
     - make synth
   * - u_tdi
     - 12
     - -35.3
     - u_tdi/u_wr.u_bq.rd_ptr[1] to u_tdi/u_branches.g_branch[45].ok_count[11]
     - make synth
   * - u_chest
     - 6
     - -26.4
     - u_chest/u_cancel.factor[6] to u_chest/u_cancel.thresh_part_hi[29]
     - make synth

The small build fails in the same units but u_demap, with -271.7 ps in u_ctrl, -222.1 ps in u_hdrrm, -160.2 ps in u_xform.
The worst slack of one unit differs between the builds, and between runs after
small RTL changes, by more than 100 ps, so these slacks rank the units and are
no sign-off figure.

Limits of these figures
=======================

The figures have the following limits, each of which stays open.

* The slacks are taken before buffering and sizing by the router. The
  synthesis tool's own estimate with layout repair gives -4.0 ps (large) and
  +13.0 ps (small) on the core clock, but no placed and routed run exists
  yet.
* Recovery and removal checks on the asynchronous resets are not meaningful
  here, because the reset nets drive 24,684 flops with asynchronous reset
  unbuffered until the router builds their trees.
* Wrappers of up to 4,096 bits (14 instances, 24,064 bits in the large build)
  become flops in layout. Their area is outside the standard-cell figures
  above.
* The largest two-port macro of the platform is fakeregfile_128x64. Fourteen
  dld_ram_1r1w instances of more than 4,096 bits (540,716 bits in all, among
  them every two-port LDPC memory and the tdi buffers) are deeper or wider than that,
  so they need banks of it or another memory scheme when macros are assigned.
* Several wrappers are wider than the widest one-port macro of 256 bits
  (u_ldpc.u_app 1,016 bits, u_ldpc.u_input.u_chan 762 bits, u_ldpc.u_cmp 512
  bits, u_hdrrm.u_echo_ram and u_ldpc.u_qbuf 288 bits).
