..
   ============================================================================
   interface.rst
   DPD actuator port, register and behaviour specification
   ============================================================================

############################################
Kohima DPD Actuator Interface Specification
############################################

.. sectnum::
   :depth: 3

********
Overview
********

The Kohima DPD actuator predistorts a composite transmit signal with a
generalized memory polynomial (GMP) in look-up-table form, so that the power
amplifier that follows it is linear. It also captures the transmitted signal
and the observed PA output side by side, aligns them in delay, gain and phase,
and can write the alignment back into its own observation settings. Software
estimates the coefficients from the captures and converts them into tables.

Each branch b has a data delay l_b, an envelope delay e_b and a complex gain
table F_b indexed by amplitude. The output sample is

   y(n) = sum over enabled branches b of x(n - l_b) F_b(abs(x(n - e_b))).

This document specifies everything that can be observed at the ports and
registers. A fixed-point model written from it predicts every output sample,
every capture word and every alignment result bit for bit.

Builds
======

There are two builds and no others. The large build is the default, and the
small build defines ``KCF_DPD_BUILD_SMALL``. The parameters are given in the
table below.

==========================  ===========  ===========
Parameter                   Large        Small
==========================  ===========  ===========
Samples per beat (L)        2            1
Sample rate                 983.04 Msps  491.52 Msps
Clock                       491.52 MHz   491.52 MHz
Branches (B)                12           8
Data and envelope delay     0 to 7       0 to 7
Table entries per branch    65           65
Capture length per stream   4096         4096
Latency (beats, N)          24           24
==========================  ===========  ===========

*****
Ports
*****

Port list
=========

All ports are synchronous to ``clk``. The ports are listed in the table below.

===================  =====  =========  =================================================
Port                 Dir    Width      Description
===================  =====  =========  =================================================
``clk``              in     1          Clock, 491.52 MHz
``rst_n``            in     1          Asynchronous reset, active low
``s_axis_tvalid``    in     1          Transmit input valid
``s_axis_tready``    out    1          Transmit input ready
``s_axis_tdata``     in     32 L       Transmit input samples, lane 0 in the low 32 bits
``s_axis_tuser``     in     1          Window marker, passed through
``m_axis_tvalid``    out    1          Predistorted output valid
``m_axis_tready``    in     1          Predistorted output ready
``m_axis_tdata``     out    32 L       Predistorted output samples
``m_axis_tuser``     out    1          Window marker of the same beat at the input
``s_orx_tvalid``     in     1          Observation stream valid
``s_orx_tready``     out    1          Observation stream ready, high out of reset
``s_orx_tdata``      in     32 L       Observed PA output samples
``trigger``          in     1          External capture trigger, one-cycle pulse
``psel``             in     1          APB select
``penable``          in     1          APB enable
``pwrite``           in     1          APB write
``paddr``            in     16         APB byte address
``pwdata``           in     32         APB write data
``pstrb``            in     4          APB write strobes
``pprot``            in     3          APB protection, ignored
``pready``           out    1          APB ready
``prdata``           out    32         APB read data
``pslverr``          out    1          APB error
``irq``              out    1          Interrupt, level, high while any unmasked
                                       interrupt status bit is set
===================  =====  =========  =================================================

The top module is ``kcf_dpd_top``, with one parameter ``CFG`` of type
``kcf_dpd_pkg::kcf_dpd_cfg_t`` that defaults to the configuration of the build.

Sample format
=============

Each lane of the three sample streams is 32 bits wide and carries one complex
sample, with I in bits 15 to 0 and Q in bits 31 to 16. Each component is a
16-bit two's complement number with full scale 1 (Q1.15). Lane 0 is the
earlier sample. Sample n of a stream is lane n mod L of beat floor(n / L). The
streams carry no TLAST, TKEEP or TSTRB. The bit on ``s_axis_tuser`` is copied to
``m_axis_tuser`` on the output beat that carries the same samples.

**************************
Clocking, Reset and Stalls
**************************

Clock
=====

One clock runs the whole block, and every port is synchronous to it. The block
has no clock-domain crossing.

Reset
=====

``rst_n`` asserts asynchronously and is released synchronously through a
two-stage synchronizer inside the block. While reset is asserted and until two
clock edges after its release, ``s_axis_tready``, ``s_orx_tready`` and
``pready`` are low, ``m_axis_tvalid`` is low and ``irq`` is low. From the first
cycle after that every port accepts transfers. An APB transfer whose setup
cycle lies before that cycle is taken in that cycle as its setup cycle
(Kohima DPD Actuator Registers, section Transfer timing).

Reset returns the block to the following state:

* every register takes its reset value from the register map, so bypass is on,
* every branch is disabled in both banks, bank 0 is in force and bank 1 is the
  shadow, and no table entry of either bank counts as written,
* no swap is pending, no capture is armed, running or valid, and no alignment
  runs or has a result,
* the transmit pipeline behaves as if every sample before the first beat after
  reset were zero, so no sample, amplitude or tag from before the reset reaches
  the output or a capture.

Table contents and capture RAM contents are data and keep their values through
reset. A TABLE write whose transfer is in progress when reset is asserted may
be lost, and the entry that it addresses is then unspecified. Every other entry
keeps its contents. Likewise, a reset asserted in the cycle after a capture
completes may lose the store of its last beat, whose words are then
unspecified (Kohima DPD Actuator Capture, section Reset). A table entry that
has not been written since reset is never used, because a swap to a bank with
such an entry in an enabled branch is refused. The block has one reset, so
there is no reset of one part alone.

Flow control
============

Both transmit streams pass through two-entry register slices. A slice accepts a
beat whenever it holds fewer than two, and it offers its oldest beat whenever
it holds one. The transmit pipeline advances by one step on every cycle in
which the input slice holds a beat and the output slice holds fewer than two,
and it does nothing in any other cycle. A low ``m_axis_tready`` therefore stops
the whole pipeline, and so does a missing input beat. The pipeline never
inserts a bubble.

The latency is a constant of the build. Output beat j carries input beat j,
and it enters the output slice on the step that consumes input beat j + N,
where N is the latency in beats given in the builds table. With
``m_axis_tready`` held high and input beats on every cycle, output beat j is
valid on ``m_axis_tdata`` exactly N + 2 cycles after the cycle in which input
beat j was accepted. The first N steps after reset put nothing into the output
slice. The last N beats of a stream stay inside the block until more input
arrives, and a test flushes them by sending N further beats.

Pipeline stages
===============

A step moves every beat one stage on. The beat that a step takes from the
input slice enters stage 0, and a beat enters the output slice from stage
N - 1. Two stages are visible at the registers, because they define when a
setting takes effect:

* stage 11, the envelope tap, where a beat takes the bank in force and the
  bypass setting as its tags,
* stage N - 1, after which a beat no longer uses banked state.

The observation stream has no backpressure. ``s_orx_tready`` is high in every
cycle out of reset, and each observation beat is used only by the capture
unit.

***************
Actuator path
***************

Amplitude
=========

For every sample x = I + jQ of the transmit input, with I and Q the integer
values of the two components, the block forms S = I^2 + Q^2 and the extended
amplitude

   A = isqrt(4 S) if 4 S < 2^32, and A = 65536 otherwise,

where isqrt is the integer square root rounded down. A lies in 0 to 65536 and
has LSB 2^-16 of full scale, so its error against the exact amplitude is below
one LSB. The 16-bit amplitude is a = min(A, 65535). The table position of the
sample is the index i = floor(A / 1024), 0 to 64, and the fraction f = A mod
1024. A sample whose amplitude exceeds full scale therefore takes i = 64 and
f = 0, the value at full scale.

Envelope and data delays
========================

The delays count samples across lanes. Branch b reads the table at the position
of sample n - e_b and multiplies the table value with sample n - l_b. Samples
before the first sample after reset are zero, with amplitude zero.

Interpolation
=============

Entry k of a table holds a complex value with an 18-bit two's complement
component each, Q2.16. For a position (i, f) the block reads entries i and
j = min(i + 1, 64) of the branch's table in the bank of the beat, and forms for
each component

   d = F_j - F_i (19 bits)
   F = F_i + floor((f d + 512) / 1024).

F lies between F_i and F_j, so it needs no saturation.

Branch product and sum
======================

For each enabled branch, with x = I + jQ the data sample and F = F_I + jF_Q the
interpolated value, the block forms the exact product components

   P_I = I F_I - Q F_Q
   P_Q = I F_Q + Q F_I

with LSB 2^-31. The sum of P over the enabled branches of the bank of the beat
is exact. A disabled branch adds zero. The output component is

   y = sat16(floor((sum + 2^15) / 2^16)),

where sat16 limits to -32768 to 32767. An output sample counts as saturated if
either component was limited. With no branch enabled the output is zero.

Bypass
======

A beat whose bypass tag is set leaves the block unchanged, with the same
latency, and it never counts as saturated. The bypass tag is the value of
CTRL.BYPASS in force at the step that moves the beat into the envelope tap.

*************
Table banks
*************

Every branch has two table banks, and the branch settings of the register map
(enable, data delay, envelope delay) are banked with them. One bank is in
force and the other is the shadow. APB reads and writes reach only the shadow
bank. A beat takes the bank in force as its bank tag at the step that moves it
into the envelope tap, and its table values, delays and enables all come from
that bank. No output sample mixes two banks.

A write of 1 to CMD.SWAP makes the shadow bank the bank in force for every beat
that reaches the envelope tap at a step in a later cycle than the first access
cycle of the write. The old bank becomes the shadow when no beat tagged with it
remains in the pipeline, which is at the 13th step (N - 11) in the cycles after
that access cycle. A step in the access cycle itself is not counted, because
the beat that it moves into the envelope tap still takes the old bank. Until
that step the swap is pending: STATUS.SWAP_PENDING reads 1 from the cycle after
the access cycle to the cycle of the 13th step, inclusive, and reads 0 from the
next cycle. While it reads 1, a write to a branch setting or a table entry and
another swap return ``pslverr`` and change nothing. Reads of the shadow bank
are allowed while a swap is pending, and they return the old bank in force.

The block keeps a written bit for each component of each entry of each branch
and bank. A write to a table entry sets the bit of that component. A swap is
refused when an enabled branch of the shadow bank has an entry with a clear
written bit. A refused swap returns ``pslverr``, sets STATUS.SWAP_REFUSED and
the ERROR interrupt status bit, and changes nothing else. STATUS.SWAP_REFUSED
clears with the next accepted swap.

Meeting requests
================

APB carries one access at a time, so a swap and a shadow write never arrive in
one cycle. A swap while a swap is pending is refused as given above. A write of
CTRL.BYPASS and a swap are independent: each takes effect for the beats that
reach the envelope tap after its own write, in whatever order they were
written. A bypass change never changes the latency or the bank of a beat.

*******
Capture
*******

The capture is specified in the document Kohima DPD Actuator Capture. It
covers the transmit tap, the observation-side delay, the integer and
fractional delays, the observation gain, arming, triggers, the capture, its
abort and the capture window.

*********
Alignment
*********

The alignment is specified in the document Kohima DPD Actuator Alignment. It
covers the correlation, the peak search, the fractional lag, the gain, the
peak metric, the not-found rules and the write-back.

Capture settings and write-back
===============================

A capture runs with the values of CAP_DELAY, CAP_GAIN_I and CAP_GAIN_Q that
stood at its arm command, and the capture unit holds them until the next arm
command. These are the settings D0, f0 and C0 of the capture. The registers
refuse writes only while a capture is armed or running and while an
alignment runs, so software can write them after a capture has completed and
before its alignment. Such a write is accepted, a read returns the written
value, and it takes effect at the next arm command.

ALIGN_LAG, ALIGN_GAIN_I and ALIGN_GAIN_Q are residuals against D0, f0 and
C0. No register shows these settings once software has written new ones, so
software that composes a result itself, with WRITE_BACK clear, must keep the
values that it armed the capture with.

A write-back composes the residual of an alignment with D0, f0 and C0 of the
capture being aligned, never with the register values, as the section
Write-back of the alignment document gives. A found result with WRITE_BACK
set loads the composed delay, fraction and gain into CAP_DELAY, CAP_GAIN_I
and CAP_GAIN_Q, and it replaces any value that software wrote after the arm
command. The outcome of the requests that meet on these registers is given in
the table below, where a register write is an accepted write of CAP_DELAY,
CAP_GAIN_I or CAP_GAIN_Q between a capture and its alignment.

==============================================  ================================================
Requests that meet                              Outcome
==============================================  ================================================
Register write, then a write-back               The write-back composes with D0, f0 and C0 and
                                                replaces the written values
Register write, then a not-found alignment      The registers keep the written values, which
                                                take effect at the next arm command
Register write, then WRITE_BACK clear           The registers keep the written values
Write-back and an APB write of the registers    Never in one cycle, because the write is
                                                refused while ALIGN_BUSY reads 1
==============================================  ================================================

*********
Registers
*********

The registers are specified in the document Kohima DPD Actuator Registers.
