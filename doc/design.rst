..
   ============================================================================
   design.rst
   Microarchitecture of the block
   ============================================================================

##################
Design Description
##################

.. sectnum::
   :depth: 2

*********
Structure
*********

The block is a chain of cancellation iterations between two stream slices,
with a control cluster and a register file beside it. The structure is shown
below.

.. code-block:: text

     s_axis                                                            m_axis
       |                                                                 ^
   +---v----+   +-------------+   +-------------+       +-------------+  |
   | input  |-->| iteration 0 |-->| iteration 1 |-->..->| iteration n |--+-> output
   | slice  |   +-------------+   +-------------+       +-------------+    slice
   +--------+      ^  |  ^  |        ^  |  ^  |            ^  |  ^  |
                   |  |  |  |        |  |  |  |            |  |  |  |
         contexts  |  |  |  | pulse writes, bank holds,    |  |  |  | statistics
                +--+--v--+--v--------+--v--+--v------------+--v--+--v--+
                |  kcf_ctrl: window control, kcf_synth, kcf_fair       |<-- s_pwr
                +-------------------------------+----------------------+
                                                |
                                       +--------v--------+
                                       |    kcf_regs     |<--> APB
                                       +-----------------+

   One iteration:

   in --> kcf_detect --> kcf_alloc --> kcf_excess --> kcf_cpg --+
    |                                                           |
    +-------------------> kcf_cancel (delay line) --------------+--> out

The table below lists the modules and their roles.

==================  ===========================================================
Module              Role
==================  ===========================================================
kcf_top             Slices, pipeline enable, output priming, unit wiring
kcf_iteration       One cancellation iteration
kcf_detect          Half-band interpolation, power, parabolic height, guard
kcf_halfband        59-tap interpolator, odd phase only
kcf_detect_guard    Maximum tree over the 64-position look-ahead, near test
kcf_alloc           Primary and secondary peaks, generators, bank holds
kcf_excess          Correction pipeline aimed at the level of the iteration
kcf_rsqrt           Reciprocal square root, table seed and two Newton steps
kcf_recip           Reciprocal, table seed and two Newton steps
kcf_excess_mul      Wide product split into 18-bit partial products
kcf_cpg             Generator bank and per-lane pulse sum
kcf_cpg_gen         One generator with its four pulse memories
kcf_cpg_sum         Pipelined adder tree over the generators
kcf_cancel          Delay-matched main path, subtraction, residual overs
kcf_delay           Delay line on the one-read-one-write register file
kcf_ctrl            Control cluster wrapper
kcf_window          Window starts, window contexts, swaps and overruns
kcf_synth           Prototype memory, build sequencer, bank targets
kcf_synth_dp        Composite pulse arithmetic with the NCO
kcf_fair            Log weights, normalization, power reports
kcf_fair_math       Sequential exponent and reciprocal engine
kcf_regs            APB register file, shadows and commit
kcf_stats           Per-window statistics and totals
kcf_ram_1p          One-port RAM wrapper
kcf_ram_1r1w        One-read-one-write RAM wrapper
kcf_rst_sync        Reset synchronizer
kcf_axis_slice      Two-entry stream register slice
==================  ===========================================================

****************
Sample pipeline
****************

Enable
======

Every register, counter and memory access of the sample path is qualified by
one enable. It is the AND of the input slice's valid flag and the output
slice's room flag, both flop outputs, so the enable net starts at two
registers and has a full clock cycle to reach its loads. Synthesis and layout
buffer it as a high-fanout net. The control cluster runs on every clock cycle,
so a build or a weight update does not stop when the stream stalls.

Latency budget
==============

The latency of an iteration is the sum of fixed unit latencies, which are
constants of the package. The units pad to their budget where they are faster.
The budget is given in the table below, in beats.

==================================  =======  =======
Stage                               Large    Small
==================================  =======  =======
kcf_detect (with 64-position look)  41       57
kcf_alloc                           4        4
kcf_excess                          40       40
kcf_cpg to the first pulse beat     8        8
Pulse beats ahead of the peak       64       127
Subtraction and saturation          3        3
Iteration                           160      239
Block                               480      478
==================================  =======  =======

The delay line of kcf_cancel covers everything but the last three stages, 157
beats in the large build and 236 in the small. The large build keeps 64-bit
beats in two 128-word register files. The small build packs two 32-bit beats
into one 64-bit word and fits one register file. The window marker and parity
travel in flops beside the delay line.

Allocation
==========

kcf_alloc looks up the window context in stage 1, merges and accepts peaks in
stage 2 and assigns the generator in stage 3. Whether the peak in stage 3
starts is known only in that stage, but the merge next to the last start
already applies to the beat in stage 2. Stage 2 therefore takes the start of
the stage 3 peak directly, as soon as stage 3 sees a free generator. The
reserve test for a secondary peak counts the generators whose busy count is at
most one, less the one that stage 3 takes, which is exactly the free count
that its beat will see in stage 3.

The target threshold of a correction is formed in the first stages of
kcf_excess, beside the energies, so it adds no stage.

Windows and banks
=================

Every beat carries one parity bit that toggles at each window start. The
control cluster keeps one context per parity (enable, threshold, guard, the
level of every iteration, bank and bank validity), and every unit reads the
context of its own beat's parity. A context is rewritten only at the start of a window of the same
parity, at least 8192 beats after the previous one, and the pipeline is much
shorter than that, so a context never changes under a beat that uses it.

kcf_alloc keeps, for every generator, the reservation of its current pulse and
the hold of its previous pulse. A bank is busy while any hold is on it or while
the window at an allocation stage uses it. kcf_synth writes only the bank that
is not active and only while it is not busy. A generator latches its bank at
its start and reads nothing else until its last tap.

*************
Control path
*************

A commit or a weight update first normalizes the log weights into linear
weights in kcf_fair, which takes a fixed number of cycles. kcf_synth then makes
one pass over the prototype words, with one carrier term per cycle. Each word
supplies two coefficients for four offsets, so the prototype port is used at
most every other cycle and an APB access waits one cycle at most. Every
finished tap is written into the free bank of every generator of every
iteration in the same cycle.

The window control compares the build state with the window start, takes a
complete pulse, applies a commit, or abandons a late build and flags the
overrun. kcf_regs publishes the statistics of a window when its last beat has
passed the residual test, using the parity carried by every event.

**********
Memories
**********

The memories of the large build are listed in the table below. The small
build has the same kinds with 48 pulse memories, two delay-line register files
and an 8-slot prototype memory.

========================  =====  ===============  ==========================
Memory                    Count  Size             Wrapper
========================  =====  ===============  ==========================
Pulse taps                96     256 x 32         kcf_ram_1p
Delay line                6      128 x 64         kcf_ram_1r1w
Prototype                 1      2048 x 32        kcf_ram_1p
========================  =====  ===============  ==========================

*****
Reset
*****

One asynchronous reset is released synchronously by kcf_rst_sync. Every
control register is reset. The interpolator and power histories of kcf_detect
are reset to zero, which implements the zero samples before the first beat.
The delay line memories are not reset, and the output slice is masked until
input beat 0 reaches it, so no unwritten word is ever output.
