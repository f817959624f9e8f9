..
   ============================================================================
   verification.rst
   Verification plan, cover points and sign-off status
   ============================================================================

#################
Verification Plan
#################

.. sectnum::

********
Approach
********

The block has one transaction-level reference model in C++ (``dv/model``). It
was written from this specification alone, without reading the RTL, and it
predicts every output beat, every peak decision, every generator start with its
correction and every published statistic bit for bit. A double-precision model
takes the peak, allocation, bank and weight decisions of the fixed-point model
and recomputes the values without rounding. It bounds the arithmetic error of
the block.

The top-level testbench (``dv/tb``) is a C++ Verilator harness. It drives both
sample streams with random gaps and backpressure, the APB port and the power
sideband, starts from random initial state with assertions enabled, and checks
the output against the model beat by beat. Stimulus is built from OFDM carriers
with random 256QAM symbols at 30 kHz subcarrier spacing, and the carrier
prototypes are designed with SciPy (``dv/tests/cases``).

Four units have testbenches of their own because their arithmetic or their
timing is the hardest to reach from the top. The detection testbench checks
the peak rule against an independent implementation, and the correction
testbench checks the correction against double precision over the whole input
range. The control-cluster testbench checks builds, commits and weight updates
cycle by cycle, and the weight-loop testbench checks the estimator and the
controller against a model of the documented recipe.

*********
Test list
*********

The tests are listed in the table below. Each runs in both builds on a fixed
seed, and each can be run alone with ``make test_large TESTS=name`` or
``make test_small TESTS=name``.

=================  ==============================================================
Test               Purpose
=================  ==============================================================
unit_detect        Peak rule, interpolator, guard, positions across lanes and beats
unit_excess        Correction against the exact formula over the input range
unit_synth         Control cluster: commits, updates, pulse taps, reset mid-pass
unit_fair          Weight loop: estimates, controller, reports, flags, timing
smoke              One carrier, one commit, bit-exact output
random             Several carriers, backpressure, gaps, statistics per window
full_scale         Full-scale input on both components, saturation
burst              Generator exhaustion, drops counted exactly
reset_mid          Reset in mid-traffic, then every port in the first cycle after
latency            Latency constant across stalls, resets and swaps
window_enable      Enable toggled at window boundaries
swap_in_flight     Table swap with pulses in flight and long backpressure
regs               Reset values, access types and every error response
recommit           A second commit write while a complete pulse waits
papr               Output PAPR at the 1e-4 point on the 4x-interpolated output
fairness           EVM-to-budget spread and EVM estimate against measured EVM
papr_full          PAPR target on carriers filling the band, with no drop
accuracy           Error against the double model on carriers filling the band
burst_all          Generator exhaustion in every iteration, drops per window
straddle           Peaks closer than the guard across lane and beat edges
reuse_stall        Generator reuse across a bank swap, build under backpressure
proto_reads        PROTO_DATA reads through a pass, build timing to the cycle
latency_all        Latency across resets, swaps, an overrun, stalls and gaps
empty_commit       Commit of a table with no enabled carrier, then a later one
stats_windows      Statistics of consecutive windows with peaks at their ends
edge_cycles        Register visibility of window starts, publications and clears
fair_backpressure  Weights, estimates and output unchanged by a stall after a start
fair_swap          EVM-to-budget spread per window after a move and a budget change
fair_corners       Quiet window, zero power, missing report, new and single carriers
fair_drift         Mean log weight of the carriers in use through power steps
proto_release      Prototype slot released once a moved carrier's table is in force
=================  ==============================================================

************
Cover points
************

The cover points are listed in the table below. A cover point is reached when
a test of the list above produces the event and the model checks its effect.

===================================================  =============================
Cover point                                          Test
===================================================  =============================
Qualified peak in each detection position            unit_detect, random
Peak qualified only by the parabolic height          unit_detect
Two peaks closer than the guard across a lane edge   unit_detect
Two peaks closer than the guard across a beat edge   unit_detect
Merged peak                                          random, burst
Dropped peak with every generator busy               burst
Generator reused on the first free beat              burst
Start in each lane and phase                         random
Saturation in cancellation                           full_scale
Window start with a complete pulse                   smoke, swap_in_flight
Window start with a build in progress                swap_in_flight
Commit with no enabled carrier                       regs
Marker inside the minimum window                     regs
Shadow write while a commit is pending               regs
Prototype write to a slot in use                     regs
Backpressure for more than one pulse length          swap_in_flight
Reset with pulses running and a build in progress    reset_mid
===================================================  =============================
