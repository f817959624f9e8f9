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
   | slice  |   +-------------+   +-------------+       +-------------+  |  slice
   +---+----+      ^  |  ^  |        ^  |  ^  |            ^  |  ^  |    |
       |           |  |  |  |        |  |  |  |            |  |  |  |    v
       +-----------|--|--|--|--------|--|--|--|------------|--|--|--|-> kcf_fair_tap
         contexts  |  |  |  | pulse writes, bank holds,    |  |  |  |    | beat
                +--+--v--+--v--------+--v--+--v------------+--v--+--v--+ | energy
                |  kcf_ctrl: window control, kcf_synth, kcf_fair       |<+
                +-------------------------------+----------------------+<-- s_pwr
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
kcf_fair            Window measurement, power reports, bank records
kcf_fair_tap        Input delay line and beat energy beside the output slice
kcf_fair_acc        Wide sum in 24-bit parts with registered carries
kcf_fair_band       Band sums of the injected difference per window
kcf_band_fold       Tapered fold of one lane's differences
kcf_band_fft        Streaming 256-point FFT of one lane
kcf_band_fft_stage  One radix-4 delay-feedback stage of the FFT
kcf_band_fft_delay  Feedback delay line of an FFT stage
kcf_band_rotate     Pipelined rotation by a twiddle
kcf_band_join       Join of two lane spectra into 512 bins
kcf_band_sum        Bin powers, band membership and window sums
kcf_fair_loop       Weight loop phases, logarithm and divider
kcf_fair_loop_dp    Estimate, weight step and commit placement arithmetic
kcf_fair_operand    Carrier sets, held window record, logarithm operands
kcf_fair_log        Sequential base-2 logarithm
kcf_fair_div        Sequential division by a carrier count
kcf_fair_math       Sequential exponent and reciprocal engine
kcf_regs            APB register file, shadows, commit and carrier bands
kcf_stats           Per-window statistics and totals
kcf_ram_1p          One-port RAM wrapper
kcf_ram_1r1w        One-read-one-write RAM wrapper
kcf_rst_sync        Reset synchronizer
kcf_axis_slice      Two-entry stream register slice
==================  ===========================================================

The transfer structs that pass between units are type parameters of the units
that send and receive them, with the package types as defaults. They are
listed in the table below. The module that connects two units passes the same
type to both ends.

===============  ======================  ======================================
Parameter        Default                 Path
===============  ======================  ======================================
``peak_t``       ``kcf_peak_t``          kcf_detect to kcf_alloc
``req_t``        ``kcf_excess_req_t``    kcf_alloc to kcf_excess
``start_t``      ``kcf_start_t``         kcf_excess to kcf_cpg and kcf_cpg_gen
``pulse_wr_t``   ``kcf_pulse_wr_t``      kcf_synth_dp to every kcf_cpg_gen
``proto_req_t``  ``kcf_proto_req_t``     kcf_regs to kcf_synth
``proto_rsp_t``  ``kcf_proto_rsp_t``     kcf_synth to kcf_regs
``band_diff_t``  ``kcf_band_diff_t``     kcf_fair_tap to kcf_fair_band
``bands_t``      ``kcf_bands_t``         kcf_regs to kcf_fair_band
``band_sums_t``  ``kcf_band_sums_t``     kcf_fair_band to kcf_ctrl and kcf_fair
===============  ======================  ======================================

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

The EVM estimate starts from the energy that the block injected, measured at
the ports. A delay line of N beats on one-read-one-write register files holds
the input beside the sample path, and each output beat is subtracted from the
input beat it carries. The squared difference is summed per window, using the
window parity that the beat carries, in three parts with registered carries so
that no adder in the loop is wider than 24 bits. This measurement was chosen
over two others compared on the model. A sum of the squared corrections, with
or without the cross terms of starts at the same position in successive
iterations, misses the overlap of pulses at nearby positions and reads 0.1 to
0.9 dB low. Carrying the running correction through every iteration's delay
line gets the total right but needs about as many register-file bits spread
over every iteration, changes every kcf_cancel, and misses saturation. The
measurement at the ports does not depend on how the corrections are computed,
so changes to the cancellation algorithm leave it valid. The sum is shared
among the carriers by the power spectrum of the same differences, in
proportion to the power in each carrier's band.

A commit or a weight update first normalizes the log weights into linear
weights in kcf_fair, which takes a fixed number of cycles. kcf_synth then makes
one pass over the prototype words, with one carrier term per cycle. Each word
supplies two coefficients for four offsets, so the pass uses the prototype
port at most every other cycle, and a register access that meets a fetch of
the pass gets the port in the next cycle. The APB wait of such an access is
given in Kohima-CFR Interface Specification, section Access rules. Every
finished tap is written into the free bank of every generator of every
iteration in the same cycle.

The write leaves kcf_synth from one register, and every generator registers
its own copy of it before its memories, so a tap reaches the pulse memories
one cycle after it leaves kcf_synth. The source register drives one flop per
generator (24 in the large build and 12 in the small), and each copy drives
the four memories of its generator. The copies hold equal values and carry a
keep attribute, because synthesis would otherwise merge them into one flop
that drives every pulse memory of the block. The last write of a pass reaches
the memories in the cycle in which the pulse becomes complete, and a window
that takes the pulse reads the bank only after its first peak has passed
detection, allocation and correction.

The window control compares the build state with the window start, takes a
complete pulse, applies a commit, or abandons a late build and flags the
overrun. kcf_regs publishes the statistics of a window when its last beat has
passed the residual test, using the parity carried by every event.

Wide sums
=========

Every counter and accumulator wider than 24 bits is kept in two halves, each
with its own adder. These are the window counts, totals and window count of
kcf_stats, and the oscillator phases and tap sums of kcf_synth_dp. The carry
out of the low half is held in a flop and enters the high half at the next
add, and a reader of the value adds it to the high half. No adder is then
wider than 24 bits, and the halves meet the clock with ripple-carry adders as
well. The split changes no value that leaves the unit, and no register timing.

Energy measurement
==================

kcf_fair_tap keeps every input beat in a delay line one beat longer than the
block latency. Its output register loads on the enable that pushes the
matching beat into the output slice, together with a copy of that beat. The
difference, the squares, the sum per lane and the sum over the lanes then take
one register stage each. These stages run on every cycle and carry zero
between pushed beats, so a stall never counts a beat twice. The first beat of
a window is the first pushed beat whose parity differs from the beat before,
and its start bit travels with its energy to kcf_fair. There kcf_fair_acc keeps
the window sum in parts of 24, 24 and 10 bits, and the start bit captures the
parts and the pending carries through one 34-bit adder into the held D.

kcf_fair copies the enables and budgets of the ended window's bank in the
cycle of the window start. The band sums of the window stay on their port
from their done pulse until the next one, so kcf_fair reads F and F_k there
for the decision and kcf_fair_operand copies them, with D, L and the record,
when the update starts. The next window can end, and its sums arrive, while an
update is still running.

kcf_fair_loop steps the weight loop through its phases, carriers and ops and
runs the logarithm and the divider. kcf_fair_loop_dp holds the window record,
the log sums and the values of every carrier, and acts on the phase, carrier
and cycle that kcf_fair_loop presents. Its sums are split in the same way, a
24-bit low part with its carry entering the high part one cycle later. The
logarithm of every op after the first of a carrier starts in the last cycle of
the op before, so each log sum has settled when it is read. The divider works
on 28-bit sums, which hold every reachable carrier sum, and starts four cycles
into its phase. In the cycle in which the quotient of a weight step arrives,
kcf_fair_loop_dp takes the remainder as the numerator less n times the
quotient, with the product formed by shifts and adds. The remainder is smaller
than n in magnitude, so the low five bits (four in the small build) hold it
exactly. A counter then gives one LSB of it to each of the lowest-numbered
carriers in use until none is left, as a fourth term of the adder that forms
the trial or the new log weight. None of this moves a result or an event by a
cycle.

Band estimate
=============

kcf_fair_tap also hands the difference of every pushed beat to kcf_fair_band
on ``band_diff``, with the beat's start bit and parity, two cycles after the
push. kcf_fair_band counts the pushed beats, folds the differences of each lane
into blocks of 256 values, transforms them and sums the bin powers per window,
in total and per carrier band. The fold and the FFT move only on pushes. The
join, the powers and the sums run on every cycle and carry a valid bit, so a
stall delays the sums but never changes them.

kcf_band_fold reads the taper weights and the held word of the beat's position
in the cycle of the push, forms the four taper products in the next cycle and
rounds, adds and saturates in the third. It writes the new held word three
cycles after the read, and the same position is read again only 256 pushes
later. The held words of one lane fill two 128 x 64 register files. For block
0 after reset a flag replaces the read word by zero, because nothing has been
written yet.

kcf_band_fft is a radix-4 single-path delay-feedback FFT of four stages. An
input taken on a push leaves 269 pushes later, in digit-reversed order with its
natural bin index and the tag of its block. Its stages are given in the table
below. Each stage has three feedback lines of a quarter of its length, all
written on every push. In the first three quarters of a section the lines take
the input and hand out the outputs y1 to y3 of the section before, and in the
last quarter the stage hands out y0 and stores y1 to y3. The butterfly rounds
and saturates as the specification gives, and the stages of length 256, 64 and
16 then turn output j by twiddle entry j in kcf_band_rotate. The rotator forms
the product with three multipliers, c(a + b), b(c + s) and a(s - c), which
gives exactly the result of four, each product in its own stage.

=============  ========  ==================================  ===============
Stage          Lines     Storage                             Latency, pushes
=============  ========  ==================================  ===============
Input          none      36 flops                            1
256            3 x 64    kcf_ram_1r1w 64 x 108, entry flops  196
64             3 x 16    flops                               52
16             3 x 4     flops                               16
4              3 x 1     flops and output register           4
Total                                                        269
=============  ========  ==================================  ===============

Every output of a block depends only on the inputs of that block, so words left
in the lines before a reset never reach a valid output. In the large build
kcf_band_join
turns the second lane's bin k by W_512^k in kcf_band_rotate, four cycles, and
forms the half sum and half difference in the fifth. kcf_band_sum squares each
component in one stage and adds the squares alone in the next, then adds the
powers to the total and to every band that holds the bin, in kcf_fair_acc parts
of 24, 24 and 4 bits.

The bands are latched when a window starts, already converted to ranges of
signed bin indices, ceil(low / S) to ceil(high / S) with S the bin spacing, so
the membership test compares 12-bit indices. Each block takes a copy of its
window's ranges into a ring of three when it starts, and its bins look up that
copy by the slot number in their tag. The last bin of a block leaves 524 pushes
after the block's first beat, well before the ring slot is written again 768
pushes later, so windows of any length keep their own bands.

Each block range keeps a record of the window starts in it, the parity of its
block's window and the empty flags of that window's bands. The tag of the next
block tells the sums to capture and restart at its first bin when the range
ended a window. The record fires on the push at position 47 of the block range
two ranges later, which is beat 256h + 255 + K_B with K_B = 304, and the done
pulse then waits 28 cycles so that it comes exactly C_B = 32 cycles after the
output push of that beat. The capture precedes the done by at least 34 pushes
and 18 cycles, so K_B and C_B stay fixed while the FFT latency stays below 304
pushes. A range that ends several windows gives one done per cycle after the
first, each with zero sums, which needs at most 256 cycles and ends before the
next range can fire.

**********
Memories
**********

The memories of the large build are listed in the table below. The small
build has the same kinds with 48 pulse memories, two delay-line register files,
two register files for the input delay of the energy measurement, two for the
held values of the band fold, two for the delay lines of the band FFT and an
8-slot prototype memory.

========================  =====  ===============  ==========================
Memory                    Count  Size             Wrapper
========================  =====  ===============  ==========================
Pulse taps                96     256 x 32         kcf_ram_1p
Delay line                6      128 x 64         kcf_ram_1r1w
Band fold, held values    4      128 x 64         kcf_ram_1r1w
Band FFT delay lines      4      128 x 64         kcf_ram_1r1w
Input delay, energy       4      128 x 64         kcf_ram_1r1w
Prototype                 1      2048 x 32        kcf_ram_1p
========================  =====  ===============  ==========================

*****
Reset
*****

One asynchronous reset is released synchronously by kcf_rst_sync. Every
control register is reset. The interpolator and power histories of kcf_detect
are reset to zero, which implements the zero samples before the first beat.
The delay line memories are not reset, and the output slice is masked until
input beat 0 reaches it, so no unwritten word is ever output. The input delay
of the energy measurement is read only for output beats, so it is never read
before it is written either.

kcf_rst_sync has two outputs, taken from two flops that are reset and loaded
alike, so they are equal in every cycle. The synchronized reset
(``rst_n_sync``) drives reset pins only. The copy (``released``) gates
``s_axis_tready``, ``s_pwr_tready``, ``pready`` and ``m_axis_tvalid``, which
are low while reset is asserted and for two clock edges after its release.
Because the reset net carries no data load, the synthesis constraints leave
the reset pins untimed without hiding a path to a port.

The pulse memories are written only by a pass, which writes every word that a
generator reads, and reset leaves both banks invalid. A word spoilt by a reset
is therefore never read. The prototype memory keeps its contents for the next
commit. Its enable comes from two reset flops, the fetch flag of kcf_synth and
the request valid of kcf_regs, while the select, write flag, address and data
come from flops without reset. A reset can then cut a register write short,
which leaves only the addressed word unspecified, but it never writes another
word.
