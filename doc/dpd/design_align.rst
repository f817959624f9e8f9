..
   ============================================================================
   design_align.rst
   Implementation of the DPD alignment unit
   ============================================================================

####################################
Kohima DPD Actuator Alignment Design
####################################

.. sectnum::
   :depth: 2

*********
Structure
*********

The alignment unit follows the document Kohima DPD Actuator Alignment. It is
split into the four modules of the table below.

=========================  ===================================================================
Module                     Content
=========================  ===================================================================
``kcf_dpd_align``          Sequencer, read requests and their tags, peak search, results
``kcf_dpd_corr``           Transmit window, four complex multipliers, accumulators, hold registers
``kcf_dpd_align_post``     Mantissas, parabola, interpolation, gain, reciprocal, metric, write-back
``kcf_dpd_div``            Sequential saturating divider with a power-of-two scale
=========================  ===================================================================

The sequencer walks through setup, the search passes, a fixed wait for the
peak decision, the full-length pass, a fixed wait for the post-processing and
the completion cycle. Both waits have a fixed length, so the run time is the
formula of the specification for any data.

**********
Correlator
**********

A pass reads one transmit beat and one observation beat every two cycles.
Every request carries a tag (transmit or observation, first and last beat of
the pass, full-length pass, lane phase and sample mask) through a delay line
of RD_LAT cycles, so the correlator needs no address of its own. Transmit
beats shift into a window of (P + 1) L samples, and each observation beat
takes a snapshot of the window. The window offset between the two streams is
constant within a pass, because K is a multiple of L. The stages of the
correlator are given in the table below.

======  ===================================================================
Stage   Content
======  ===================================================================
1       Response register
2       Window shift or snapshot
3, 4    Operand selection of group 0 and group 1
5       Sixteen 16x16 products
6       Complex sums, 33 bits, one adder per register
7       Accumulate, low 24 bits and high 21 bits with a registered carry
8       Hold registers, the high part takes the last carry
======  ===================================================================

In the large build the two groups are the two lanes of a beat and unit u
forms lag u. In the small build the two groups are lags 0 to 3 and 4 to 7 of
the one lane. In the full-length pass units 0 to 2 form R-, R0 and R+, and
unit 3 forms the two energies, with the transmit sample of lag p.

The last accumulation of a pass comes at least five cycles before the first
of the next pass, because the next pass reads P transmit beats ahead of its
first observation beat. The hold registers are therefore written without a
conflict, and the peak search reads them over the following pass.

***********
Peak search
***********

The peak search takes one lag per cycle from the hold registers through six
stages: the magnitudes (45-bit negation), the scale k from the OR of the two
magnitudes, the 17-bit mantissas, two 17x17 squares, their sum, and the
comparison. A key whose scale is two or more above the best key always wins,
because the mantissa sum of a scaled key is at least 2^32 and every sum is
below 2^35. Scales one apart compare one sum against four times the other.

***************
Post-processing
***************

The post-processing runs as a sequence of one-cycle steps around two shared
18x18 multipliers and the divider. Each step registers its result, so every
multiply and every adder wider than 24 bits sits alone in its stage. The
interpolation has four small multipliers of its own (7x20 and 11x21 bits).

The divider computes min(floor(A 2^s / B), 2^19 - 1) for A below 2^36, B below
2^18 and a signed s. It shifts A by s into a 37-bit dividend and flags a
dividend of more bits as saturated, which is exact, since such a dividend
gives a quotient of at least 2^19. It then runs 37 restoring steps on a 19-bit
remainder. The unit divides six times: u, the two gain components, the two
reciprocal components and the metric. The sequence ends well inside the 560
cycles that the sequencer allows it, and an assertion checks this in every
run.

The write-back composes with ``cap_cfg``, which the top connects to the
settings that the capture unit took at its last arm command, not to the
capture registers. The registers accept writes once a capture has completed,
and only the held settings match the capture being aligned. The post-processing
reads ``cap_cfg`` after the full-length pass, and an assertion checks that it
holds while the unit is busy.

************
Timing, area
************

Synthesis of the unit alone (``make synth-unit-kcf_dpd_align``, 2.034 ns,
ASAP7 slow corner) gave the results of the table below.

=========================  ============  ============
Quantity                   Large         Small
=========================  ============  ============
Cells                      54747         59766
Area (um2)                 7294.9        7962.3
Flop area (um2)            1814.7        2101.2
Worst setup slack (ps)     509.3         513.5
=========================  ============  ============

In both builds the worst path is the load of the divider numerator in the
post-processing, which selects among four sources by state. The next paths
are the post-processing multipliers and the correlator products in the large
build, and the accumulator selection by group in the small build.

************
Verification
************

The unit testbench (``make -C dv/dpd/unit/align test_large test_small``)
drives the unit through a model of the capture RAM port (RD_LAT = 2) and checks every result, write-back,
completion cycle and busy cycle against a separate C++ implementation of the
specification. Each seed runs 40 alignments: OFDM paths aligned in two runs
with write-back, full-scale captures of both signs, missing transmit and
observation energy, noise alone, peaks below and above the range, write-backs
out of range at both ends, the widest ranges at both ends, a saturated
write-back gain, a start while busy, random paths, ranges and settings, and a
reset at three points of a run, each followed by a start in the first cycle
after the reset. The two seeds of each build passed, with the accuracy given in
the table below.

============  ======  ==================  ==============  ===============
Build         Seed    Worst delay error   Worst gain      Worst phase
============  ======  ==================  ==============  ===============
Large         11      0.0164 sample       0.0008 dB       0.009 degree
Large         12      0.0035 sample       0.0012 dB       0.007 degree
Small         21      0.0065 sample       0.0009 dB       0.008 degree
Small         22      0.0063 sample       0.0013 dB       0.006 degree
============  ======  ==================  ==============  ===============

The paths have an integer delay of 1 to 991 samples, any fraction, a gain of
-6 to +6 dB, any phase and noise 45 dB below the signal, on one 100 MHz
carrier at the centre or, in the large build, two adjacent 100 MHz carriers.
The testbench delays the transmit capture with an ideal fractional delay
instead of the filter of the capture unit. Every path met the targets of
1/32 sample, 0.05 dB and 0.5 degree after its second run, and every integer
delay was exact.

The delay setting moves in steps of 1/64 sample, so up to 1/128 sample of
delay remains after a write-back. A carrier centred at f turns this into a
phase of up to 360 f / (128 fs) degrees, which exceeds 0.5 degree for a
carrier centred more than 87 MHz from DC in the small build. The targets
therefore hold for signals centred near DC, as the test signals are.
