=========================
Front end (dld_frontend)
=========================

1. Design
=========

The front end carries tuner samples into the core clock and conditions them
for acquisition. Samples cross through a 16-deep asynchronous FIFO, are
scaled by the AGC, low-pass filtered by a fixed half-band filter, resampled
from 4 to 2 samples per symbol by a cubic Farrow interpolator, derotated by an NCO and filtered by a symmetric root-raised-
cosine matched filter with loaded coefficients. The output stream carries 2
samples per symbol and has no ready.

Each stage holds one sample at a time and passes it on with a valid/ready
handshake, so the stages work in parallel. The matched filter takes 17
cycles per output, and the resampler makes one output per s input samples,
s = 2 + timing_step / 2^24 (1.5 to 2.5). While the FIFO holds samples the
matched filter therefore paces the reads at one per 17 / s core cycles on
average, as long as the stages ahead of it keep up.

At slow output steps the stages ahead of the resampler set the rate
instead. The AGC takes 7 cycles per sample, so two reads are never closer
than 7 cycles. The half-band filter takes 4 cycles, and an input sample
that yields a resampler output holds the resampler for 11 cycles instead
of 1. During that time the half-band filter and the AGC can each complete
one more sample and must then wait with it, so every resampler output
costs the stages ahead 6 s + 4 cycles. The FIFO is therefore read on
average once every

   max(17 / s, 6 + 4 / s) core cycles.

The second term governs above s = 13 / 6 (about 2.17), and at s = 2.5 the
FIFO is read once every 7.6 cycles. A faster read costs nothing, because
a read waits for the FIFO to hold a sample.

The read rates at three steps are listed below.

=====================  ==================  =========================================
Resampler step s       Cycles per read     Tuner rate that fills the FIFO
=====================  ==================  =========================================
1.5 (fastest output)   11.33               above 1.76 times nominal
2.0 (nominal)          8.50                above 2.35 times nominal
2.5 (slowest output)   7.60                above 2.63 times nominal
=====================  ==================  =========================================

The nominal tuner rate is one sample per 20 core cycles, so the front end
meets the sustained rate of one sample per 16 cycles at every step, and a
tuner 100 ppm fast never fills the FIFO. A tuner that stays faster than the
read rate fills the FIFO within about 16 / (1 - t / r) samples, with r and t
the cycles per read and per tuner sample, and every sample after that which
finds the FIFO full is lost.

2. Ports
========

The ports are listed below. Only adc_* and adc_clk are in the tuner domain.

================== ====== ================== ================================================
Port               Dir    Type               Meaning
================== ====== ================== ================================================
clk                in     logic              core clock
rst_n              in     logic              core reset, synchronized, active low
adc_clk            in     logic              tuner sample clock
adc_rst_n          in     logic              tuner reset, raw, active low
adc_valid          in     logic              one sample in this adc_clk cycle
adc_i, adc_q       in     logic [11:0]       two's complement I and Q
cfg_rx             in     dld_cfg_rx_t       only rx_enable is used
cfg_fe             in     dld_cfg_fe_t       agc_target, agc_shift, rrc_taps
tbl_req            in     dld_tbl_req_t      table bus, region TBL_RRC
fe_ctrl_tbl_rdata  out    logic [31:0]       table read data
acq_fe_ctl         in     dld_acq_fe_ctl_t   loop steering from acquisition
fe_acq_valid       out    logic              one output sample
fe_acq_data        out    dld_fe_acq_t       sample and on_time flag
fe_ctrl_evt        out    dld_fe_evt_t       fifo_overflow and sample_gap pulses
fe_acq_evt         out    dld_fe_evt_t       the same pulses, to acquisition
fe_acq_gain        out    logic [11:0]       the AGC gain, to acquisition
fe_ctrl_agc_gain   out    logic [11:0]       current AGC gain, unsigned 4.8
fe_ctrl_idle       out    logic              stopped and empty
================== ====== ================== ================================================

3. Clock crossing
=================

3.1 FIFO
--------

The FIFO holds 16 samples in flops. Its pointers are 5-bit Gray counters
synchronized through two-flop dld_sync stages. A sample presented with
adc_valid while the FIFO is full is dropped and toggles an overflow flag,
which is synchronized into the core clock and gives one fe_ctrl_evt.
fifo_overflow pulse per dropped sample. Acquisition declares the frame in
progress lost on that pulse.

3.2 Resets
----------

Both FIFO sides are reset by the AND of rst_n and adc_rst_n, asserted at once
and released through a dld_rst_sync in each clock domain. Both pointers
therefore restart from zero together whichever reset is asserted. The
datapath behind the FIFO (AGC, half-band, resampler, NCO and matched filter) uses the
core-side copy of this joint reset. The coefficient table and the
sample_gap logic use rst_n alone.

The outcome of each reset alone is given below.

=================== ===============================================================================
Reset               Outcome
=================== ===============================================================================
adc_rst_n alone     FIFO emptied, datapath state back to reset values, one sample_gap pulse
                    about three core cycles after adc_rst_n is asserted, coefficients kept
rst_n alone         every sample arriving while the core side is in reset is discarded at the
                    write side without an overflow event, no sample_gap pulse
=================== ===============================================================================

A sample presented in the first adc_clk cycle after the write side leaves
reset is written. The FIFO never accepts a sample while its write side is in
reset.

4. Datapath
===========

All arithmetic is two's complement. floor(x / 2^k) is an arithmetic right
shift, and sat12 clamps to [-2048, 2047]. The control inputs of acq_fe_ctl
and cfg_fe are sampled in the cycle a stage uses them, as given below.

4.1 AGC
-------

The AGC holds a 20-bit unsigned accumulator G, reset to 65,536. Its gain is
g = floor(G / 256), an unsigned 4.8 value (256 is unity), and is shown on
fe_ctrl_agc_gain. For each input sample (I, Q) the steps are:

1. y = sat12(floor((x * g + 128) / 256)) for x = I, then Q.
2. m = max(abs(yI), abs(yQ)) + floor(min(abs(yI), abs(yQ)) / 2).
3. e = agc_target - m, then step = floor(e * 256 / 2^agc_shift).
4. Unless acq_fe_ctl.agc_freeze is high, G = clamp(G + step, 0, 2^20 - 1).

The sample (yI, yQ) goes on to the half-band filter. The gain update of
step 4 applies from the next sample on. Acquisition holds the gain over each
expected header (acquisition specification, section 5.4).

4.2 Half-band filter
--------------------

The resampler halves the sample rate without filtering, so noise between one
and two symbol rates would fold into the signal band and lower the SNR by
3 dB. A fixed 11-tap half-band filter at the input rate removes it first. It
keeps the last 11 AGC outputs, x[0] the newest, reset to zero and cleared on
a stop, and computes per rail

::

   s = 2 (x[0] + x[10]) - 9 (x[2] + x[8]) + 39 (x[4] + x[6]) + 64 x[5]
   y = sat12(floor((s + 64) / 128))

for every input. The taps are shifts and adds, and the filter has no
multiplier. Its gain is 1 at DC, within 0.1 dB of it up to 0.525 symbol
rates, and at least 41 dB below it from 1.475 symbol rates to the input
Nyquist frequency. Its delay is 5 input samples (1.25 symbols), so an input
that starts one sample after a symbol instant gives on-time outputs on
symbol instants when timing_step is zero.

4.3 Resampler
-------------

The resampler keeps the last four half-band outputs, x[n] the newest, and a signed
27-bit offset R in units of 2^-24 input samples, reset to 2^24. For each
input sample:

1. The sample is shifted in and R = R - 2^24.
2. If R < 2^24, one output is made with mu = floor(R / 2^12) (12 bits), and
   R = R + 2^25 + S. For an on-time output S is acq_fe_ctl.timing_step read
   in this step, and it is held; a mid output takes the S held at the
   on-time output before it.

So every step counts for the two spacings after an on-time output, whatever
the input sample phase. Acquisition updates timing_step once per symbol, a
few cycles before a mid output; a step read at every output would count for
one spacing or for three whenever the input phase moves by one sample.

An output lies between b = x[n-2] and c = x[n-1], with a = x[n-3] and
d = x[n], and is computed per rail as follows:

::

   t1 = -2a - 3b + 6c - d
   t2 =  3a - 6b + 3c
   t3 =  -a + 3b - 3c + d
   p3 = floor(t3 * mu / 4096)
   p2 = floor((t2 + p3) * mu / 4096)
   p1 = floor((t1 + p2) * mu / 4096)
   y  = sat12(b + floor(p1 * 2731 / 16384))

The on_time flag of the first output after reset or a stop is 1 and
alternates from then on. The step is 2 + timing_step / 2^24 input samples,
so an output is made for between 0 and 1 of every input.

4.4 Derotator
-------------

The NCO holds a 24-bit phase P (2^24 is one turn), reset to 0. In every cycle
P gains acq_fe_ctl.nco_phase if nco_phase_valid is high, and nco_freq if a
sample enters the derotator in that cycle. The sample uses the phase held
before that cycle's update.

The table T[i] = round(2047 sin(2 pi (i + 0.5) / 1024)), i = 0..255, gives
sine and cosine from the top 10 bits of P: quadrant q = P[23:22] and index
i = P[21:14]. The values are selected as shown below.

===== ============== ==============
q     sin            cos
===== ============== ==============
0     T[i]           T[255 - i]
1     T[255 - i]     -T[i]
2     -T[i]          -T[255 - i]
3     -T[255 - i]    T[i]
===== ============== ==============

The output is the input rotated by minus the phase:

::

   yI = sat12(floor((xI * cos + xQ * sin + 1024) / 2048))
   yQ = sat12(floor((xQ * cos - xI * sin + 1024) / 2048))

The on_time flag passes through.

4.5 Matched filter
------------------

The filter keeps the last 129 derotated samples, x[k] the newest, and
coefficients c[0] to c[64] from table region TBL_RRC. With H = min(64,
floor(rrc_taps / 2)), the output for input k is, per rail:

::

   acc = c[0] x[k-64] + sum over n = 1..H of c[n] (x[k-64-n] + x[k-64+n])
   y   = sat12(floor((acc + 2^14) / 2^15))

The accumulator is exact (36 bits). The filter delay is 64 samples whatever
the tap count, so the first 64 outputs after a reset or a stop include the
zeros that fill the delay line. The delay line itself is neither reset nor
cleared. The filter counts the samples taken since the last reset or stop,
up to 129, and takes every older position as zero. The output on_time flag is that of input k,
which equals that of sample k-64 because the flag alternates.

4.6 Coefficient table
---------------------

Region TBL_RRC word n (0 to 64) holds c[n] in bits [15:0] (1.15 format).
A write sets the coefficient at once. A read returns {16'b0, c[n]} on
fe_ctrl_tbl_rdata exactly two cycles after the request, and words 65 and
above read as zero and ignore writes. fe_ctrl_tbl_rdata is zero in every
other cycle. Coefficients reset to zero with rst_n and are kept through a
tuner reset and a stop. Control writes the table only while the receiver is
stopped, since a write while running changes the filter mid-sample.

5. Stop
=======

While cfg_rx.rx_enable is low the FIFO is drained at one sample per cycle and
its samples are dropped, every datapath stage returns to its reset values in
the next cycle, and no output is made. A matched filter output registered
in the last enabled cycle is therefore not offered. fe_ctrl_idle is high
when rx_enable is low and no stage holds a sample, the matched filter's
output register included, which is one cycle after the stop.

6. Verification
===============

The unit testbench (make test-frontend) checks the whole datapath sample by
sample against a Python model written from section 4, the FIFO order and
overflow under a tuner clock 25% faster than the sustained rate and at
100 ppm fast and slow, each reset alone in mid-traffic with a sample in the
first cycle after it, a stop in mid-traffic, the phase correction, AGC freeze
and the table readback latency. stop_in_output_cycle clears rx_enable at the
clock edge that begins the cycle of an on-time and of an off-time output,
one cycle after it and one before it, and requires no output in any cycle
with rx_enable low and none while fe_ctrl_idle is high.
stop_in_output_cycle_slow_tuner repeats it with the tuner at half its
nominal rate, where no other stage holds a sample when an output leaves, so
idle is due in the first stopped cycle. step_held_for_mid_output changes
timing_step once per symbol, from 12 cycles before a mid output's input to
9 cycles after it, over steps that make the mid output come one or three
inputs after its on-time output, and compares every output with the model
fed the step of section 4.3. The sustained rate of one input every 16
cycles is measured by its test sustained_rate_16_cycles over 2,500 samples,
and the read rates of section 1 by fifo_read_rate, with the FIFO kept full
by a tuner at 4 cycles per sample for 10,000 cycles at each step.
The plan's run of 30 frames with the tuner 100 ppm fast was not made, because
it takes about ten million core cycles.
