..
   ============================================================================
   interface.rst
   Port, register and behaviour specification
   ============================================================================

######################################
Kohima-CFR Interface Specification
######################################

.. sectnum::
   :depth: 3

********
Overview
********

Kohima-CFR is a peak-cancellation crest-factor reduction engine for a
composite signal of up to eight carriers. It subtracts scaled and shifted
copies of one composite cancellation pulse from the signal wherever the
envelope exceeds a programmed threshold. The pulse is the weighted sum of
per-carrier band-limited prototypes, so the clipping noise falls inside the
carriers. A per-window control loop sets the carrier weights so that every
carrier's EVM stays in proportion to its budget.

The sample path is a fixed-latency pipeline of cancellation iterations. Each
iteration interpolates its input by two for detection, qualifies peaks,
assigns each accepted peak to a pulse generator, computes its complex
correction and subtracts the sum of the running pulses from a delay-matched
copy of its input. Once per window the control path updates the weights and
builds the next composite pulse into the free one of two pulse banks.

This document specifies everything that can be observed at the ports and
registers. A fixed-point model written from it predicts every output sample,
every peak decision and every register value bit for bit.

Builds
======

The block has exactly two builds, selected at compile time. The large build is
the default, and the define ``KCF_BUILD_SMALL`` selects the small one. The
parameters of each build are given in the table below.

==========================  ===========  ===========
Parameter                   Large        Small
==========================  ===========  ===========
Samples per beat (L)        2            1
Sample rate                 983.04 Msps  491.52 Msps
Clock                       491.52 MHz   491.52 MHz
Carriers (K)                8            4
Iterations                  3            2
Generators per iteration    8            6
Beats per pulse             128          255
Prototype slots             16           8
Latency (beats)             480          478
==========================  ===========  ===========

*****
Ports
*****

Port list
=========

All ports are synchronous to ``clk``. The ports are listed in the table below,
with L the number of samples per beat.

===================  =====  =========  =================================================
Port                 Dir    Width      Description
===================  =====  =========  =================================================
``clk``              in     1          Clock, 491.52 MHz
``rst_n``            in     1          Asynchronous reset, active low
``s_axis_tvalid``    in     1          Input sample stream valid
``s_axis_tready``    out    1          Input sample stream ready
``s_axis_tdata``     in     32 L       Input samples, lane 0 in the low 32 bits
``s_axis_tuser``     in     1          Window marker, first beat of a window
``m_axis_tvalid``    out    1          Output sample stream valid
``m_axis_tready``    in     1          Output sample stream ready
``m_axis_tdata``     out    32 L       Output samples
``m_axis_tuser``     out    1          Window marker of the same beat at the input
``s_pwr_tvalid``     in     1          Carrier power report valid
``s_pwr_tready``     out    1          Carrier power report ready
``s_pwr_tdata``      in     32         Mean power per sample of one carrier
``s_pwr_tid``        in     3          Carrier index
``s_pwr_tlast``      in     1          Last carrier of a report
``psel``             in     1          APB select
``penable``          in     1          APB enable
``pwrite``           in     1          APB write
``paddr``            in     12         APB byte address
``pwdata``           in     32         APB write data
``pstrb``            in     4          APB write strobes
``pprot``            in     3          APB protection, ignored
``pready``           out    1          APB ready
``prdata``           out    32         APB read data
``pslverr``          out    1          APB error
===================  =====  =========  =================================================

Sample format
=============

Each lane of ``s_axis_tdata`` and ``m_axis_tdata`` is 32 bits wide and carries
one complex sample, with I in bits 15 to 0 and Q in bits 31 to 16. Each
component is a 16-bit two's complement number with full scale 1 (Q1.15). Lane 0
is the earlier sample. Sample n of the stream is lane n mod L of beat
floor(n / L). The streams carry no TLAST, TKEEP or TSTRB. The window marker on
``s_axis_tuser`` is copied to ``m_axis_tuser`` on the output beat that carries
the same samples.

Signal band
===========

Every carrier must lie with its whole occupied band inside plus and minus
0.45 Fs, where Fs is the sample rate of the build. This is plus and minus
442.4 MHz in the large build and 221.2 MHz in the small build. The band is the
passband of the interpolator that the detection path uses to find peaks
between input samples, as the section Detection samples gives. The block
refuses no carrier offset, and it processes a signal outside the band bit for
bit as this document specifies. Such a signal falls into the transition band
of the interpolator, however, so the odd detection samples no longer follow
the band-limited signal. Peaks between input samples can then be missed or
corrected to the wrong height, and the output PAPR is not held near the
threshold.

Power report format
===================

The combiner sends one power report per window on the ``s_pwr`` stream. A
report is a sequence of beats up to the one with ``s_pwr_tlast`` set. Each beat
carries a carrier index on ``s_pwr_tid`` and the mean power per sample of that
carrier on ``s_pwr_tdata`` as a 32-bit unsigned number with LSB 2^-30 of full-scale power
(the scale of I^2 + Q^2 of a sample). ``s_pwr_tlast`` marks the last beat of the
report. A report describes the window that has just ended and arrives after
that window's end marker. The handling of reports is specified in the section
on carrier weights.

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
clock edges after its release, ``s_axis_tready``, ``s_pwr_tready`` and
``pready`` are low and ``m_axis_tvalid`` is low. From the first cycle after
that every port accepts transfers.

Reset returns the block to the following state:

* every register takes its reset value from the register map,
* the carrier table in force has every carrier disabled,
* the datapath controls in force have the enable bit clear and the levels of
  the register map,
* both pulse banks are invalid, and no window has a valid bank until a commit
  has built one,
* every generator is idle, every reservation is released, and the log weights
  are zero,
* the injected energy, length and band sums of the window in progress are
  cleared, and no update is pending,
* the pipeline behaves as if every sample before the first beat after reset
  were zero, so no sample, peak or pulse from before the reset reaches the
  output.

Note that a pulse of a peak in the first beats after reset reaches up to 127
samples back, into the zero samples before the first beat. Those samples are
never output, but the next iteration sees them as part of its input, exactly
as it sees any other corrected sample.

The prototype memory keeps its contents through reset, and a commit after
reset builds from them. A PROTO_DATA write whose transfer is in progress when
reset is asserted may be lost, and the word that it addresses is then
unspecified. Every other word keeps its contents. The pulse memories and the input delay line of the
energy measurement keep their contents too, but nothing reads them before they
have been written after the reset. The block has one reset, so there is no
reset of one part alone.

Flow control
============

Both sample streams pass through two-entry register slices. A slice accepts a
beat whenever it holds fewer than two, and it offers its oldest beat whenever
it holds one. The sample pipeline advances by one beat on every cycle in which
the input slice holds a beat and the output slice holds fewer than two, and it
does nothing in any other cycle. A low ``m_axis_tready`` therefore stops the
whole pipeline, and so does a missing input beat. The pipeline never inserts a
bubble.

The latency is a constant of the build. Output beat j carries input beat j,
and it enters the output slice on the pipeline step that consumes input beat
j + N, where N is the latency in beats given in the builds table. With
``m_axis_tready`` held high and input beats on every cycle, output beat j is
valid on ``m_axis_tdata`` exactly N + 2 cycles after the cycle in which input
beat j was accepted. The last N beats of a stream stay inside the block until
more input arrives. This is normal for a continuous sample stream, and a test
flushes them by sending N further beats.

*******
Windows
*******

A window starts with the input beat whose ``s_axis_tuser`` bit is set. Every
sample is processed with the datapath controls and the pulse bank of its own
window, even where a peak near the end of a window is allocated after the next
window's first beat has entered the block.

A window must be at least 8192 beats long. A marker that arrives fewer than
8192 beats after the marker that started the current window does not start a
window. It is still copied to the output, and it sets the short window flag.
The first marker after reset always starts a window. The beats before it form
a window with the controls and bank that reset gives, so no peak is accepted
there.

A window starts in the cycle in which its first beat enters the pipeline,
which is at least one cycle after the ``s_axis`` handshake of that beat. At
that moment the block fixes the window's context from its state, as the table
below specifies.

====================================================  =====================================================
Condition at the first beat                           Context of the new window
====================================================  =====================================================
A commit is pending and its pulse is complete         Committed controls and table, the new bank; the
                                                      commit bit clears
A commit is pending and the committed table has no    Committed controls and table, no valid bank; the
enabled carrier                                       commit bit clears
A pulse for the table in force is complete            Controls and table in force, the new bank
A build is in progress but not complete               Previous window's context; the build is abandoned
                                                      and restarted, and the overrun flag is set
Otherwise                                             Previous window's context
====================================================  =====================================================

A window without a valid bank accepts no peak. While a window's enable bit is
clear, no peak of that window is accepted, merged, dropped or counted, and the
window is passed through unchanged except that pulses of peaks in the
neighbouring windows reach up to 127 samples into it. Pulses in flight keep the
bank that their window used.

***************
Peak detection
***************

Each iteration interpolates its input by two on the detection path and looks
for qualified peaks among the detection samples.

.. include:: numerics_detect.rst

**********
Allocation
**********

Merging and acceptance
======================

Qualified peaks are processed in order of their detection index m. A peak is
ignored entirely when its window's enable bit is clear or its window has no
valid bank. An ignored peak is not counted and changes no state.

Two detection indices are kept per iteration, each with a valid bit that
reset clears. m_last is the index of the last primary peak, and m_start is
the index of the last peak that got a generator. A peak is primary when it is
not guarded and either m_last is not valid or m - m_last > G, where G is the
guard of the peak's window. Every other peak is secondary. The rules below
are applied in order.

1. A peak with m_start valid and m - m_start <= 4 is merged. When it is
   primary it still becomes the new m_last.
2. A primary peak is accepted and becomes the new m_last, whether or not it
   gets a generator.
3. A secondary peak of the second or a later iteration is accepted when more
   than three generators of its iteration are free for its beat. It takes a
   generator and leaves m_last unchanged.
4. Any other secondary peak is merged. In the first iteration this includes
   every guarded peak, so the first iteration starts exactly the peaks that
   pass the full guard.

Every qualified peak that is not ignored is therefore counted once, as
accepted or as merged. A merged peak has no other effect than the update of
rule 1. After reset neither index is valid, so the first peak of an iteration
that is not guarded is primary and never merged.

A secondary peak is one that the guard would have passed over. It is a
smaller local maximum followed by a larger one within G, or a peak within G
after the last primary peak. It needs its own pulse because the main lobe of
the pulse of a band-filling carrier set is about two samples wide, far
narrower than the guards that generator capacity requires. The reserve of
three free generators limits the drops of later primary peaks that secondary
starts can cause.

Two peaks of one beat lie at most three positions apart. When the first gets
a generator the second is merged by rule 1, and when the first is dropped no
generator is free for the second, so at most one peak per beat gets a
generator.

Generators
==========

An accepted primary peak takes the lowest-numbered free generator of its
iteration. With no free generator it is dropped, and it is counted as both
accepted and dropped. An accepted secondary peak always finds a free generator
and takes the lowest-numbered one. A generator assigned to a peak of beat b
cannot be assigned again to a peak of an earlier beat than b + B, with B = 129
in the large build and 255 in the small build. It is free for a peak of beat
b + B and later, and this is also the count of free generators for rule 3.

Bank holds
==========

Allocation runs a fixed number of pipeline steps behind the input of its
iteration. Step k is the pipeline step that consumes input beat k of the
block, counted from the first beat after reset. The steps at which allocation
handles input beat j in iteration i, counted from 0, are given in the table
below.

===========================================  ================  ================
Step for input beat j in iteration i         Large build       Small build
===========================================  ================  ================
Last step before its peaks reach allocation  j + 160 i + 40    j + 239 i + 56
Assignment of a generator to its peak        j + 160 i + 43    j + 239 i + 59
Last step of the bank hold of that peak      j + 160 i + 222   j + 239 i + 364
===========================================  ================  ================

The beats and the peaks hold banks as follows.

* Input beat j of a window with a valid bank holds that bank in iteration i
  from the cycle after the first step of the table through the cycle of the
  assignment step, whether or not the window's enable bit is set.
* A peak that is assigned a generator holds the bank of its window from the
  cycle after the assignment step through the cycle of the last step of its
  hold, B + 50 steps after the assignment.

A bank is free in a cycle when neither a beat nor a peak of any
iteration held it in the previous cycle. A bank that is held is never written,
and a pass that waits for its target bank starts as the build timing gives.
Because the beats of a window pass the allocation of every iteration in order,
the bank of a window stays held until its last beat has passed the allocation
of the last iteration and the holds of its assignments have ended. No pulse
therefore reads a bank that a pass writes, and no pulse mixes two banks.

**********
Correction
**********

For every accepted peak that got a generator the iteration computes a complex
correction c from the detection samples d[m-1], d[m] and d[m+1] and the target
threshold T', which is the threshold T of the peak's window scaled by the
level of the iteration in that window. In real arithmetic it is
c = x (1 - T' / \|x\|), where x is the detection sample d[m] scaled to the
height of a parabola through the squared magnitudes of the three detection
samples, with its excess over \|d[m]\|^2 doubled. The correction is a 19-bit
signed number per component with LSB 2^-16. Its error against the
real-arithmetic value, saturated per component to the output range, is below
2^-15 for every input.

.. include:: numerics_excess.rst

*********************************
Pulse generation and cancellation
*********************************

Pulse taps
==========

The composite pulse of a bank has 255 taps in each of two phases. A peak at
detection index m sits at sample s = floor(m / 2) with phase f = m mod 2. Tap t
(0 to 254) of phase f is added to output sample s + t - 127, and it is the
composite pulse at offset u = 2t - 254 - f half-samples from the peak. Tap 127
of phase 0 is the pulse center, at u = 0. Pulse coefficients are 16-bit signed
numbers per component with LSB 2^-14 (Q2.14).

Generator output
================

A generator multiplies every tap p of its pulse by the correction c of its
peak. With p and c as integers (LSB 2^-14 and 2^-16), the exact products are

* yI = pI cI - pQ cQ,
* yQ = pI cQ + pQ cI,

with LSB 2^-30. Each component is rounded to LSB 2^-17 as
g = (y + 2^12) >> 13, where >> is an arithmetic shift. The sum S of g over
every generator of the iteration that has a tap on a given sample is exact.

Cancellation
============

The output sample of an iteration is its input sample minus the pulse sum,
per component:

  out = sat16( x - ((S + 2) >> 2) )

where sat16 saturates to the range -32768 to 32767 and x is the input sample in
LSB 2^-15. The window marker passes unchanged. The output of iteration i is the
input of iteration i + 1, and the output of the last iteration is the block
output.

Residual overs
==============

After the last iteration every output sample y whose window has its enable bit
set is compared with the threshold of its window, whether or not the window has
a valid bank. The sample is a residual
over when 4 (yI^2 + yQ^2) > T^2, with yI and yQ as integers with LSB 2^-15 and
T as an integer with LSB 2^-16.

***************
Pulse synthesis
***************

The composite pulse is built from the carrier table, the per-slot prototypes
and the carrier weights.

.. include:: numerics_synth.rst

***************
Carrier weights
***************

.. include:: numerics_fair.rst

*************
Band estimate
*************

The band sums F and F_k of the carrier weights are measured from the
difference of the delay-matched input and the output as given below.

.. include:: numerics_band.rst

*********
Registers
*********

.. include:: registers.rst
