..
   ============================================================================
   verification.rst
   DPD actuator verification plan and results
   ============================================================================

##########################################
Kohima DPD Actuator Verification Plan
##########################################

.. sectnum::

********
Approach
********

The actuator has one transaction-level reference model in C++
(``dv/dpd/model``). It was written from the Kohima DPD Actuator Interface
Specification and the Kohima DPD Actuator Registers document alone, without
reading the RTL. It predicts every output beat bit for bit, and it mirrors the
flow control of the block cycle by cycle, so that it also predicts the value
of every output port in every cycle. A double-precision evaluation of the GMP
from the same tables runs beside it and bounds the arithmetic error.

The top-level testbench (``dv/dpd/tb``) is a C++ Verilator harness around
``kcf_dpd_top``, built once per build with assertions enabled. It starts from
random initial state, drives the transmit and observation streams with random
gaps, the sink with random backpressure, the trigger input and the APB port,
and compares every output port with the model in every cycle. Tests run on
fixed seeds.

***************
Reference model
***************

Actuator datapath
=================

The model forms the extended amplitude, the table position, the interpolated
gain, the exact complex products and the rounded and saturated output exactly
as the sections Amplitude, Interpolation and Branch product and sum of the
interface specification give them. It keeps the input samples of the stream
since the last reset, with zeros before the first sample, and reads sample
n - l_b and the position of sample n - e_b for each enabled branch of the bank
that the beat took as its tag. A beat with the bypass tag leaves unchanged and
never counts as saturated.

The double-precision evaluation uses the exact magnitude of x instead of the
integer square root, the exact linear interpolation between the two table
entries, and exact products and sums with no rounding or saturation. It reads
the same tables, delays, enables and tags as the fixed-point model.

Cycle mirror
============

The model is clocked with the port values of each cycle. It holds the two
register slices, the N pipeline stages and the reset synchronizer, and steps
exactly when the input slice holds a beat and the output slice holds fewer
than two. The beat that a step moves into stage 11 takes the bank in force and
the bypass setting before the edge as its tags, and its output is formed
there, because no write can reach its bank before it leaves. From this the
model predicts ``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tdata``,
``m_axis_tuser``, ``s_orx_tready`` and ``irq`` in every cycle, which checks
the latency of N + 2 cycles, the fill of the first N steps and the stall rules
in every test.

Registers
=========

The register model decodes every address of the map and gives each access its
wait cycles, its ``pslverr``, its read data and its effect in its first access
cycle, as the section Transfer timing of the register document gives them,
including a transfer whose setup cycle lies in the reset window. It
holds both banks with their settings, tables and written bits, the pending
count of 13 steps after a swap, the refused-swap flag, IRQ_STATUS, IRQ_MASK,
the registered ``irq`` and the four saturating statistics counters. The
verdict of a swap reaches STATUS, IRQ_STATUS and STAT_SWAPS at the end of its
response cycle, and a statistics clear wins over an event of its own cycle. Table
contents survive reset, and an entry that has not been written since power-up
reads as unknown and is not compared.

The capture and alignment model plugs into the register model through one
interface (``kcf_dpd::ObsUnit``). It receives the accesses of the capture and
alignment registers and windows, the capture commands, and at every edge the
beat at stage N - 1 with the observation beat and the trigger input, and it
returns the STATUS bits and the events that set interrupts and statistics.

Model self-test
===============

``make -C dv/dpd/model check`` builds the model with its self-test cases,
which live in files named ``*_test.cpp``, and prints one line per case and a
closing count. The cases of the actuator part are listed in the table below.

========================  =======================================================
Case                      Check
========================  =======================================================
amplitude_hand            A, index and fraction of hand-worked samples
amplitude_random          Integer square-root bound on 200,000 random samples
interpolate_hand          Rounding of the interpolation toward minus infinity
round_saturate_hand       Output rounding at the half LSB and saturation
coef_words                Sign extension and width of table words
unity_gain                Unity table reproduces full-scale inputs
negative_unity_saturates  Gain -1 on -1 saturates and is flagged
no_branch_is_zero         No enabled branch gives zero, bypass gives x
direct_random             Model against a direct evaluation over a flat stream
delay_lines               Data delays 0 to 7 across lanes, zero history
envelope_delay            Envelope delay 3 across lanes
ideal_close               Fixed point within 80 dB of the double evaluation
register_reset_values     Reset value of every register
register_errors           Unmapped, read-only, strobe, command and range refusals
register_disarm           CMD.DISARM in Idle and Armed, with another command bit, and
                          the access after it decided on Idle
register_wait_cycles      Wait cycles of every kind of access
refused_swap              Pending state, refused swap, written bits per component
refused_swap_timing       SWAP_REFUSED and ``irq`` from cycle a + 2
written_bits_reset        Written bits cleared and tables kept by reset
stats_clear_wins          A clear wins over a saturated beat of its cycle
latency_stream            N + 2 cycles, one beat per cycle, order
backpressure_slices       Slice fill and the step condition under a stalled sink
swap_tag_rule             Bank tags around a swap, end of the pending state
statistics_irq            Saturation count, clear, mask and ``irq`` level
reset_outputs             Ports low in reset and until two edges after release
========================  =======================================================

*********
Testbench
*********

Drivers and checks
==================

The drivers and checks of the testbench are given in the table below.

========================  ============================================================
Part                      Behaviour
========================  ============================================================
``s_axis``                Queue of beats, random idle cycles, TUSER on random beats
``m_axis``                Random stalls of random length, or a hold for a test
``s_orx`` and trigger     Queue or per-cycle source with random gaps, trigger pulses
APB                       One transfer at a time, setup then access, waits for
                          ``pready``, random ``pprot`` and read ``pstrb``
Port checker              Every output port against the model in every cycle,
                          ``prdata`` zero outside a completed read
Watchdog                  Stops a test after 20,000,000 cycles, and an access after
                          16 access cycles
Assertions                RTL assertions are enabled and stop the run
========================  ============================================================

The checker starts with the first clock edge, because before it the flops of
the simulation hold random initial values and a reset that is low from time
zero gives no reset edge.

Software layer
==============

Tests program the block as software would. Each branch holds GMP
coefficients a_k, and its table is F_b(k/64) = sum a_kb (k/64)^k for k from 0
to 64, rounded to Q2.16 and saturated to 18 bits. A program writes every entry
of every enabled branch and every setting into the shadow bank and then
swaps.

Adding tests
============

A test is a function registered with ``KCF_DPD_TEST(name, seed)`` from
``kcf_dpd_tb_bench.h`` in any file of ``dv/dpd/tb``. Every ``.cpp`` file of
``dv/dpd/tb`` and ``dv/dpd/model`` except the self-test files is compiled into
the testbench, so a new file needs no change elsewhere. The register header
``sw/kcf_dpd_regs.h`` is compiled into the testbench, and static assertions
compare its offsets, fields and reset values with the testbench register map.

*********
Test list
*********

The actuator tests are listed in the table below. Each runs in both builds on
its own seed, and ``make dpd_test_large TESTS=name`` runs one test alone.

=========================  ===========================================================
Test                       Purpose
=========================  ===========================================================
smoke                      Bypass, then a realistic program, bit-exact output
random_tables              Random programs and raw random tables, delays 0 to 7,
                           random enables, random full-range inputs
full_scale                 Full-scale components and amplitudes above full scale,
                           unity gain, saturation and its count
accuracy                   Output error against the double evaluation
throughput                 One beat per cycle, N + 2 cycles for every beat, every
                           offered beat taken with the sink ready
backpressure               Random gaps and stalls, observation noise, triggers
reset_traffic              Reset under traffic and in an access, beats and an
                           access in the first cycle after reset, and an access
                           whose setup cycle lies in the reset window
reset_history              Bypass cleared before the first beat after reset, delays
                           of 7, no sample from before the reset in the output
reset_pending              Reset in the pending state and in a shadow write
bypass_traffic             Bypass changes under traffic and backpressure
swap_traffic               Swaps of random banks under traffic, bypass changes in
                           the pending state, swap count
swap_delay_change          A branch from l = e = 2 to l = 0, e = 3 across a swap at
                           several steps
swap_stalled               Swap while ``m_axis_tready`` is low, shadow writes and a
                           second swap refused in the pending state
pending_edge               Shadow writes and swaps on every cycle around the end of
                           the pending state, with and without stalls
refused_swap               Unwritten entry in an enabled branch, SWAP_REFUSED and
                           ERROR, recovery, disabled branches never block
random_ops                 Random accesses of every kind, swaps, commands and
                           resets under random traffic
register_map               Reset values, writable and reserved bits, BUILD
register_errors            Every refusal that does not depend on a capture
register_capture_errors    Refusals while armed, capture window after a capture
register_align_errors      Refusals while an alignment runs
statistics                 Saturated samples and swaps, reads and a clear under
                           traffic
interrupts                 Mask, clear, ``irq`` level
=========================  ===========================================================

*******************
Targets and results
*******************

The two targets of the actuator are given with their results in the table
below. They were measured with ``make dpd_test`` on the test seeds. A test
that misses a target prints a MISS line with the target name
(``double_error`` or ``throughput``).

===================================================  ===========  ===========
Target                                               Large        Small
===================================================  ===========  ===========
Output error below signal power, at least 70 dB      85.0 dB      85.0 dB
Beats per cycle with both sides ready                1            1
Cycles from input to output with both sides ready    26           26
===================================================  ===========  ===========

The accuracy test runs 16,384 samples of a noise-like multitone signal at
-13 dBFS RMS through six branches in the small build and eight in the large
build, with gains near 1 and memory of up to three samples. The error is
dominated by the rounding of the output to 16 bits.

Every actuator test passed in both builds on its own seed, and also on seeds
3101, 3202 and 3303. The tests random_ops, random_tables, bypass_traffic,
swap_traffic and pending_edge also passed on the twenty seeds 9001 to 9020.

*************
Runs and logs
*************

The make targets are given in the table below. ``DPD_TB_BUILD_DIR`` sets the
build folder (``build/dpd`` by default), ``TESTS`` selects tests by name and
``DPD_TB_JOBS`` runs that many at once.

==================  ==========================================================
Target              Action
==================  ==========================================================
dpd_tb_large        Builds the large testbench
dpd_tb_small        Builds the small testbench
dpd_test_large      Runs the tests of the large build
dpd_test_small      Runs the tests of the small build
dpd_test            Runs the tests of both builds
dpd_model_check     Builds and runs the model self-test
==================  ==========================================================

A log opens with ``TEST name build large seed n`` and ends with ``PASS name``
or ``FAIL name``. Notes are indented by two spaces, a failed check prints an
``ERROR`` line and ends the test, and a missed target prints a ``MISS`` line
and the test runs on. ``dv/dpd/tb/run_tests.sh`` prints one verdict per run
and closes with the counts of passed and failed runs. A test listed in
``dv/dpd/known_failures.txt`` reports KNOWN-FAIL and does not fail the run
only when every failed check in its log is a MISS of a target listed for it.

*****************
Not covered here
*****************

The statistics counters saturate at 2^32 - 1, which no test reaches in
simulation, so the saturation itself is not checked.

**********************
Capture and alignment
**********************

Capture and alignment model
===========================

The capture and alignment part of the reference model
(``dv/dpd/model/kcf_dpd_model_obs.cpp``) was written from the Kohima DPD
Actuator Capture and the Kohima DPD Actuator Alignment specifications alone,
without reading the RTL. It registers itself as the ``ObsUnit`` of the register
model, so every test of the testbench runs with it.

The capture model holds the states Idle, Armed and Capture, the valid and
aborted flags, the remembered trigger and the fill count, which counts the tap
samples moved after the arm cycle. It starts a capture in the first cycle that
meets every start condition, takes the start lane of the level trigger, and
ends it in cycle c0 + Q + l0 + 4096 / L - 1 or aborts it in the first cycle in
which either stream does not move. The ``done`` and ``aborting`` pulses, and
with them the statistics and interrupts, come one cycle later. A disarm command
returns the unit from Armed or Capture to Idle with no pulse and no count. It
wins over a trigger, a start, the last write cycle and an abort of its own
cycle, and it has no effect in Idle. The model records the tap stream from the
arm on and the observation stream from the start, and at completion forms the
transmit words with the 8-tap filter and the observation words with the gain
product. The filter coefficients are computed from the Kaiser-windowed sinc of
the specification in double precision and rounded. Words of an aborted capture,
of a capture stopped by an arm or a disarm command or by reset, and the capture
RAM contents after power-up are unknown to the model, and reads of them are not
compared.

The alignment model computes the whole result at the start command from the
captured words: the segment sums and their 17-bit keys, the full-length sums,
the parabola steps, the interpolated correlation, the gain, the reciprocal,
the metric, the not-found cases in their order and the composed settings, in
64-bit and 128-bit integers. The write-back composes with the delay, fraction
and gain that the capture took at its arm, so a write of CAP_DELAY or CAP_GAIN
after the capture changes the registers but not the composition. The model
publishes the result in cycle s + R, with R from the run-time formula, and
busy, ALIGN_VALID, the write-back and the clear of the capture's valid state
follow the unit's timing.

The self-test cases of this part are listed in the table below.

=============================  =======================================================
Case                           Check
=============================  =======================================================
frac_table                     Phase 0 and phase 32 against the specification, tap
                               sums, 18-bit range, sum of magnitudes below 1.5945
frac_delay_error               Delay error of every phase below -60 dB within 0.1 Fs
gain_product_hand              Rounding at the half LSB and saturation of the gain
capture_software_words         Remembered software trigger, start at F >= D + 8,
                               done in c_end + 1, words t(m0 + k - D) and g o(n0 + k)
capture_level_lane1            Level strictly above L, start at lane 1, c_end
capture_marker_before_fill     A marker before the fill is lost
capture_external_and_sources   Other sources ignored, an external trigger remembered
capture_abort_rules            Gap mid-capture, stall in c_end, gap in c0
capture_arm_meets              Arm in c_end, arm with a trigger, align refused
capture_disarm_armed           Every source armed for 2000 cycles of full-scale
                               amplitudes, locks, disarm to Idle with no pulse or
                               count, armed settings kept, a capture with new settings
capture_disarm_capture         Disarm in mid-capture: Idle, flags clear, words unknown,
                               no pulse up to c_end
capture_disarm_meets           Disarm with an external trigger, a remembered trigger
                               or a level start in its cycle, in c_end, with an
                               observation gap, and with an idle observation in c0
capture_disarm_idle            Disarm in Idle keeps valid, words and aborted, and
                               leaves a running alignment and its ``clear_valid`` alone
align_integer_and_gain         Integer lag and gain on a known path
align_fraction                 Fraction within 2/64 over residuals of -40 to 40/64
align_not_found_cases          Both edges, floor, silent observation, write-back
                               above the range and at its top
align_write_back_compose       Borrow from the integer part, gain C / g
align_armed_settings           Settings rewritten after the capture: the write-back
                               composes with the armed ones, which fit where the
                               written ones would leave the range
align_armed_out_of_range       The armed settings leave the range: not found, the
                               written settings kept, the capture still valid, and
                               the same capture found without write-back
align_run_time                 R for 512 lags in both builds and at the edge
align_unit_timing              Busy from s + 1, completion in s + R, locks, result
=============================  =======================================================

Observation and PA harness
==========================

The transmit input is a record of whole OFDM symbols, fed cyclically from its
first sample after every reset. Each carrier is a 100 MHz NR carrier of 273
resource blocks at 30 kHz with random 256QAM symbols, and a symbol is one
period of the FFT (32,768 samples in the large build and 16,384 in the small
build), with no cyclic prefix.

The observation stream is built on the coincidence rule of the capture
specification. In every cycle the testbench offers the observation beat that
is coincident with the tap beat that the model moves out of stage N - 1 in
that cycle, from a periodic record indexed by tap sample. Sample m of that
record is the observation path's response at m - P to the PA response to the
actuator output, so a path of delay P is matched by D + f/64 = P and C g = 1.
The path applies a delay by a 96-tap Kaiser-windowed sinc, a gain, a phase and
complex white noise 45 dB below the observed signal power, and rounds to 16
bits.

The PA model and the software adaptation are given in the table below.

====================  ====================================================================
Part                  Model
====================  ====================================================================
PA                    Memory polynomial of orders 1 to 7 (odd and even) over the present
                      and three past samples. The static curve is a soft limiter fitted
                      by least squares, compressed 1.5 dB at the 1e-4 amplitude of the
                      test record, with 4 degrees of AM/PM there. Taps 1 to 3 hold 30,
                      12 and 5 percent of the nonlinear terms.
Alignment             Search over 512 lags from lag -8 with write-back, stepped by 504
                      lags while not found, then a refining run over lags -4 to 11 on
                      a new capture
Estimation            Indirect learning on the output tap: least squares of the
                      transmit words against x(n - l) \|x(n - e)\|^k of the observation
                      words, k from 0 to 6, for 12 branches (large) or 8 (small) with
                      delays up to 4, a ridge of 1e-5 on unit-norm columns
Tables                F_b(k/64) in Q2.16 through the software layer, every branch
                      written, a swap, bypass cleared after the first round
Trigger               Level trigger at 0.8 of the 1e-4 amplitude, so that every capture
                      holds a peak
ACLR                  Adjacent 100 MHz channel against the nearest carrier, the worse
                      side, on the FFT of whole symbols of the PA output
NMSE                  PA output against the input, with the least-squares complex gain
====================  ====================================================================

The small ridge is needed because the cross-term columns are nearly collinear
on a signal this oversampled. Without it the fit cancels large branch values
that the Q2.16 tables cannot hold.

Tests
=====

The capture and alignment tests are listed in the table below. Every capture
word and alignment result is read over APB and compared with the model, and
the STATUS, interrupt and statistics reads and ``irq`` are compared in every
cycle.

=========================  ==================================================================
Test                       Purpose
=========================  ==================================================================
capture_triggers           Software, external, marker and level triggers, both taps, random
                           D, f and gain, a level start at lane 1, all 8192 words per
                           capture, words against the stimulus where f = 0
capture_abort_stall        Abort on an output stall and on an input gap near c_end, ERROR,
                           STAT_ABORTS, align refused, a clean capture after
capture_abort_gap          Observation gaps in c0, mid-capture and in c_end
capture_reset              Reset in a capture, first transfer in the first open cycle,
                           settings and counts reset, a capture after
align_reset                Reset in an alignment, results zero, the sequence again
capture_backpressure       Random gaps, stalls and observation gaps while armed, captures
                           and alignments under traffic, a capture under backpressure
capture_disarm_level       Level trigger with CAP_LEVEL at its reset value and full-scale
                           inputs, armed for 20,000 cycles under traffic on both streams,
                           the refused accesses, then CMD.DISARM: Idle with no interrupt
                           or count, settings, TX_TAP and window open, and a capture with
                           new settings read whole
capture_disarm_external    The same with the external source and no pulse on ``trigger``
capture_disarm_marker      The same with the marker source and no marker
capture_disarm_level_lost  The same with a level that the carriers, turned down 20 dB
                           after the arm, no longer exceed
capture_disarm_meets       Disarm in mid-capture, with an external trigger, with a held
                           software trigger on the first tap move, in c_end, with an
                           observation gap, while aligning and in the completion cycle
                           of a write-back
capture_disarm_commands    Disarm in Idle with a valid and with an aborted capture, CMD
                           with DISARM and another bit refused in Idle and Armed,
                           reserved bits, arm and disarm back to back
capture_disarm_random      Random settings, arms, disarms, triggers, window reads and
                           alignments under traffic, then a capture read whole
align_d1                   Path 300.5 samples, -6 dB, 90 degrees: two runs compose, the
                           written-back capture is not aligned again, NMSE of capture 3
align_long_delay           Path 1000 samples plus a random fraction, input tap, stepped range
align_edges                Peak at the first and last lag, write-back above 1023 63/64 and
                           below zero refused, the same result found without write-back
align_settings_changed     CAP_DELAY and CAP_GAIN rewritten between a capture and its
                           alignment: the write-back composes with the capture's own
                           settings, a second run composes with the first, the written
                           settings leave or the capture's leave the range, the next arm
                           takes the written settings, and without write-back the
                           registers keep them
align_run_time             R for 512, 3 (edge) and 61 lags against the specified formula
align_accuracy             Six random paths (target below)
loop_one_carrier           Closed loop, one 100 MHz carrier (target below)
loop_two_carriers          Closed loop, two 100 MHz carriers, 200 MHz, large build only
=========================  ==================================================================

Targets and results
===================

The targets of capture, alignment and the closed loop are given with their
results in the table below. They were measured with ``make dpd_test`` on the
test seeds, and the test names are given. A missed target prints a MISS line
with one of the names ``align_lag``, ``align_frac``, ``align_gain``,
``align_phase``, ``align_nmse``, ``align_runs``, ``loop_aclr`` and
``loop_nmse``.

==============================================  =================  ==============  ==============
Target                                          Test               Large           Small
==============================================  =================  ==============  ==============
Integer lag exact                               align_accuracy     6 of 6 paths    6 of 6 paths
Fraction within 1/32 sample                     align_accuracy     0.0127 sample   0.0092 sample
Gain within 0.05 dB                             align_accuracy     0.0019 dB       0.0013 dB
Phase within 0.5 degree                         align_accuracy     0.002 degree    0.003 degree
Runs per search range, at most 2                align_accuracy     2               2
Aligned-capture NMSE, -40 dB or lower           align_accuracy     -44.29 dB       -44.00 dB
ACLR improvement, at least 15 dB, one carrier   loop_one_carrier   34.16 dB        20.87 dB
NMSE, -35 dB or lower, one carrier              loop_one_carrier   -55.37 dB       -53.96 dB
ACLR improvement, two carriers                  loop_two_carriers  29.47 dB        not run
NMSE, two carriers                              loop_two_carriers  -50.46 dB       not run
Alignment of 512 lags                           align_run_time     136,286 cycles  140,776 cycles
==============================================  =================  ==============  ==============

The alignment figures are the worst over the six paths of the test, with
delays of 34 to 1000 samples and gains of -6 to +6 dB. In the large build
three of the paths carry two carriers. A path is found by one run in each
search range and refined by a second run. The closed-loop figures are taken
after the fifth round. The loop starts from bypass with 1.5 dB of compression,
an ACLR of 37.6 dB (one carrier, large), 36.7 dB (two carriers) and 39.7 dB
(small) and an NMSE of -29.8 to -31.0 dB, and on the test seeds it meets both
targets from the first round on. Two carriers occupy 200 MHz, so that test
exists in the large build only. The D1 case ends with a residual below 0.0001
sample, 0.002 dB and 0.005 degree and an aligned-capture NMSE of -44.87 dB
(large) and -44.90 dB (small), and the 1000-sample path with a residual below
0.0001 sample and an NMSE of -45.04 dB (large) and -45.05 dB (small). Every
capture and alignment test passed in both builds on its own seed, and the
disarm tests also passed on seeds 3101, 3202 and 3303.

The closed-loop tests and align_accuracy were also run on the held-out seeds
7101, 7202, 7303 and 7404, which took no part in choosing the PA, the path or
the adaptation, with ``make dpd_loop_seeds`` outside CI. Every run passed. The
worst result over the four seeds is given in the table below.

===================================  ==============  ==============
Result, worst of four seeds          Large           Small
===================================  ==============  ==============
ACLR improvement, one carrier        26.36 dB        26.52 dB
NMSE, one carrier                    -49.94 dB       -48.76 dB
ACLR improvement, two carriers       23.93 dB        not run
NMSE, two carriers                   -43.63 dB       not run
Alignment fraction residual          0.0138 sample   0.0085 sample
Alignment gain residual              0.0020 dB       0.0015 dB
Alignment phase residual             0.016 degree    0.009 degree
Aligned-capture NMSE                 -44.05 dB       -44.04 dB
Integer lag errors                   0               0
===================================  ==============  ==============

*********************
Gate-level simulation
*********************

The netlist that ``make synth-dpd`` writes is simulated in Icarus Verilog 13
with the RVT cell models and ``empty.v`` of
``$FLOW_HOME/platforms/asap7/verilog/stdcell``. It holds the two macros of the
CFR block, ``fakeram7_256x32`` (capture RAMs, table mirror) and
``fakeregfile_128x64`` (integer delay line), so it uses the macro models of
``dv/gate`` (Kohima-CFR Verification Plan, section Macro models). The runs have
zero delay and check the logic of synthesis and the reset, not timing. They run
by hand, outside CI, and each fails when its netlist, a cell model or a tool is
missing, or when Icarus is older than release 13.

Targets
=======

The targets are given in the table below. The netlists default to
``build/syn-dpd-small/kcf_dpd_top.v`` (``GATE_DPD_NETLIST_SMALL``) and
``build/syn-dpd/kcf_dpd_top.v`` (``GATE_DPD_NETLIST_LARGE``).

==========================  ======================================================
Target                      Run
==========================  ======================================================
``gate-dpd-x-small``        Reset from X on the small netlist
``gate-dpd-x-large``        Reset from X on the large netlist
``gate-dpd-sim-small``      ``gate_smoke`` on the small netlist
``gate-dpd-sim-large``      ``gate_smoke`` on the large netlist
``gate-dpd-sim-rtl-small``  ``gate_smoke`` on the small RTL, elaborated by Yosys
``gate-dpd-sim-rtl-large``  ``gate_smoke`` on the large RTL, elaborated by Yosys
==========================  ======================================================

Icarus does not read the RTL, so the RTL targets have Yosys elaborate the file
list with the behavioural RAM wrappers into plain Verilog. They check the
testbench and its link without a netlist. Every target prints the wall time
and peak memory of its compile and its run.

Scenario
========

``gate-dpd-sim-*`` runs the C++ testbench of ``dv/dpd/tb`` against the netlist
in ``vvp``. The testbench and the reference model are compiled with g++ against
the port header of ``dv/dpd/gate/link`` in place of the one that Verilator
writes. Each evaluation of the ports goes to ``vvp`` through two pipes, and
``kcf_dpd_gate_sim_tb.sv`` applies the inputs, lets the netlist settle for one
time unit and returns the outputs. The bench compares every output port with
the model in every cycle, as in every RTL run. Every flop and macro word starts
at X, and the run also fails on an X or Z after reset is first asserted on a
control output (``s_axis_tready``, ``m_axis_tvalid``, ``s_orx_tready``,
``pready``, ``pslverr``, ``irq``), on ``m_axis_tdata`` or ``m_axis_tuser``
while ``m_axis_tvalid`` is high, or on ``prdata`` in any cycle.

The scenario ``gate_smoke`` runs on seed 6501 with one OFDM carrier at
-20 dBFS on the transmit input and its observation through a linear path of
6.25 samples, -3 dB and 40 degrees. Its steps are given in the table below.

====  ========================================================================
Step  Action and check
====  ========================================================================
1     Reset, ID read, every interrupt unmasked
2     Two branches written into the shadow bank, the tables of the other
      branches written with zeros
3     Swap and bypass off with beats in flight, then ``GATE_DPD_BEATS`` beats
      (256), STATUS shows bank 1
4     Capture of the input tap on the software trigger, 256 words of each
      capture read and checked against the stimulus
5     Alignment over lags 5 to 7 with write-back, under traffic. The result
      is found and written back, and the settings then match the path within
      1/32 sample, 0.05 dB and 0.5 degree
6     Flush of every beat, STAT_SWAPS and STAT_CAPTURES
====  ========================================================================

The zeros of step 2 are needed in simulation only. A disabled branch takes a
zero sample but still multiplies it by its table value, which reads X until
the entry is written, and X times zero is X in the RTL and in the cell models.

Step 4 reads words 16 k + (k mod 16) for k = 0 to 255, which reach every macro
row of both RAMs and every value of the four low address bits. A full read
would take 32,768 cycles. The alignment reads every word of both captures and
its sums are exact, so a wrong word shows in its results.

While the integer delay is 0, the register files of the delay line report a
read and a write of one word on one edge. The delay line then bypasses the
register file, so that read data is never used.

Reset from X
============

``kcf_dpd_gate_x_tb.sv`` starts the netlist with every flop and macro word at
X, holds every input idle with ``m_axis_tready`` high, asserts reset for 8
cycles and then runs 200 cycles. The make target lists every ``DFFASRHQNx1``
whose reset or set pin is not tied off. The test passes when the following
rules hold:

* Every listed flop holds the value of its reset or set pin before the first
  clock edge after reset asserts and at every falling edge while it is
  asserted. The first check comes before any edge, because a flop whose reset
  is lost can load a known value from its D input.
* While reset is asserted and until two rising edges after its release,
  ``s_axis_tready``, ``m_axis_tvalid``, ``s_orx_tready``, ``pready`` and
  ``irq`` are 0 and ``prdata`` is zero.
* From the next cycle, every control output is 0 or 1, both stream ready
  outputs are 1, ``m_axis_tvalid``, ``pready`` and ``irq`` are 0 and
  ``prdata`` is zero.

Two faults planted in a copy of the small netlist were caught. The reset pin
of the output valid flop tied high breaks the first rule, and its D input
moved to an unwritten table flop breaks the third.

Results
=======

The runs in the table below used the netlists of ``make synth-dpd
SYN_BUILD=small`` and ``make synth-dpd`` from the RTL of commit a8d50dd. The
small one has 350,238 cells, 17,165 flops with a reset, 41 ``fakeram7_256x32``
and 8 ``fakeregfile_128x64``. The RTL runs
read a later working tree, with the write-back change of commit 92ebb1e. The machine was shared with layout runs, so the wall
times are longer than on an idle one. ``gate-dpd-x-large`` was run again on the
netlist of ``make synth`` from the RTL of commit 18682bf, with the disarm
command, the write fields without reset and the copy of the synchronized
reset. That netlist has 664,450 cells and 30,955 flops with a reset, and the
run passed in 3 min 54 s with 7.9 GB at the peak. The other rows were not run
again on the present RTL.

======================  ======  ======  ==================  ==================
Target                  Result  Cycles  Compile             Run
======================  ======  ======  ==================  ==================
gate-dpd-x-small        Pass    210     35 s, 4.1 GB        1 min 22 s, 1.6 GB
gate-dpd-x-large        Pass    210     55 s, 7.9 GB        2 min 56 s, 3.0 GB
gate-dpd-sim-small      Pass    20,761  35 s, 4.0 GB        1 h 45 min, 1.6 GB
gate-dpd-sim-rtl-small  Pass    20,761  45 s, 0.3 GB        6 min 15 s, 0.1 GB
gate-dpd-sim-rtl-large  Pass    15,140  2 min 11 s, 0.6 GB  6 min 20 s, 0.2 GB
======================  ======  ======  ==================  ==================

On the small netlist, 16,029 output beats and 512 capture words matched the
model, and the alignment gave lag 6, fraction 15/64, gain (35551, 29800) and
metric 65508 in 10,870 cycles, as the model did. The settings written back
differ from the path by -1/64 sample, 0.001 dB and 0.03 degree. The netlist ran
at 2.6 to 4.4 cycles per second. The reset check of the large netlist
(668,142 cells, 31,102 flops with a reset, from the same commit) passed, and
``gate_smoke`` has not run on it, because it would take two to three hours.
