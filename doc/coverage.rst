..
   ============================================================================
   coverage.rst
   Code coverage and cover points of the RTL
   ============================================================================

#############
Coverage
#############

.. sectnum::

***********
Measurement
***********

Coverage is collected by Verilator from the same testbenches that the test
target runs. Every testbench is rebuilt with ``--coverage-line`` and
``--coverage-user``, which instrument every statement block and every arm of
every ``if``, ``case`` and conditional operator of the RTL, and every
``cover property`` statement. The cover statements of the test plan are kept
out of the RTL. They are bound into the RTL modules from ``dv/kcf_cover.sv``,
which also binds a small hook into each testbench top. Its final block writes
the coverage database of the run through ``dv/kcf_cover_dump.cpp``, because
the testbenches do not write it themselves.

The runs below contribute to the figures. Each is built and run in both
builds.

========================  ===================================================
Run                       Content
========================  ===================================================
Top-level tests           Every test that ``kcf_tb +list`` names
unit_detect               Detection testbench (``dv/unit/detect``)
unit_excess               Correction testbench (``dv/unit/excess``)
Control unit tests        Window control, synthesis, normalization and
                          weight arithmetic testbenches (``dv/unit/synth``)
========================  ===================================================

Only the data of a run that passed is used. A top-level test on the
known-failures list still runs, but its data is left out, because the model
stops checking at the failure. The data of all runs is merged with
``verilator_coverage --write``, annotated with ``verilator_coverage
--annotate``, and reduced to figures by ``scripts/coverage_report.py``. A
point is counted once, however many instances or builds contain it, and it is
covered when any run reached it.

The figures are defined as follows.

* A source line of the RTL is covered when every statement block that
  contains it was executed at least once.
* A branch is one arm of an ``if``, a ``case`` or a conditional operator. It
  is covered when it was taken at least once.
* A cover point of the test plan is hit when each of its cover statements
  matched at least once.

``make coverage`` fails when the merged line or branch figure is below 90%,
when a cover point of the test plan has no cover statement or was not hit,
when a waiver no longer matches its source line or names a point that was
hit, or when any build or test fails.

*******
Running
*******

``make coverage`` builds the instrumented testbenches under
``build/cov-bin``, writes the data of every run to ``build/cov-data`` and the
merged data, the annotated sources and the summary to ``build/cov-report``.
The steps can also be run alone with ``make coverage-top``, ``make
coverage-unit`` and ``make coverage-report``, in that order.

A run from a clean tree takes 523 s on one machine with two compile jobs,
of which about 450 s is compilation of the instrumented models. The
top-level tests take 35 s and the unit tests about 50 s.

*******
Results
*******

The figures per module are given in the table below. They were measured with
every top-level test that passes in both builds (smoke, random, full_scale,
burst, reset_mid, latency, window_enable, swap_in_flight, regs and papr) and
with every unit testbench. The two known failures, recommit and fairness, did
not contribute.

================  ===================  ===================
Module            Lines                Branches
================  ===================  ===================
kcf_alloc         62/62 (100%)         36/36 (100%)
kcf_axis_slice    8/8 (100%)           8/8 (100%)
kcf_cancel        67/67 (100%)         16/16 (100%)
kcf_cpg           1/1 (100%)           2/2 (100%)
kcf_cpg_gen       70/70 (100%)         34/34 (100%)
kcf_cpg_sum       5/5 (100%)           2/2 (100%)
kcf_ctrl          5/5 (100%)           2/2 (100%)
kcf_delay         17/17 (100%)         32/32 (100%)
kcf_detect        73/73 (100%)         20/20 (100%)
kcf_detect_guard  18/18 (100%)         6/6 (100%)
kcf_excess        52/54 (96.3%)        41/42 (97.6%)
kcf_excess_mul    4/4 (100%)           4/4 (100%)
kcf_fair          6/6 (100%)           10/10 (100%)
kcf_fair_math     107/107 (100%)       34/34 (100%)
kcf_halfband      43/43 (100%)         15/15 (100%)
kcf_iteration     3/3 (100%)           2/2 (100%)
kcf_ram_1p        1/1 (100%)           4/4 (100%)
kcf_ram_1r1w      2/2 (100%)           4/4 (100%)
kcf_recip         13/13 (100%)         10/10 (100%)
kcf_regs          159/159 (100%)       51/52 (98.1%)
kcf_rsqrt         13/13 (100%)         12/12 (100%)
kcf_rst_sync      1/1 (100%)           2/2 (100%)
kcf_stats         64/64 (100%)         11/12 (91.7%)
kcf_synth         58/58 (100%)         34/34 (100%)
kcf_synth_dp      91/93 (97.8%)        23/24 (95.8%)
kcf_top           6/6 (100%)           4/4 (100%)
kcf_window        38/46 (82.6%)        14/14 (100%)
**All**           **987/999 (98.8%)**  **433/437 (99.1%)**
================  ===================  ===================

**********
Exclusions
**********

A point is excluded only when no stimulus can reach it. The exclusions are
kept in ``dv/coverage_waivers.txt``, one per line with the source line it
applies to, and they are listed in the table below. Together they remove 30
points.

==============================================  ==============================================
Point                                           Reason
==============================================  ==============================================
kcf_detect, ``eval_delay``                      Constant function that sizes the guard delay.
                                                It runs only during elaboration.
kcf_detect_guard, ``relative``, ``line_depth``  Constant functions that place the taps and
                                                size the lines of the maximum tree. They run
                                                only during elaboration.
kcf_halfband, four sizing functions             ``depth_of``, ``slot_of``, ``acc_width`` and
                                                ``history_depth`` place the filter taps and
                                                size the accumulator and the history. They run
                                                only during elaboration.
kcf_halfband, saturating arms of ``saturate``   The odd-phase taps sum to 2.542 in magnitude,
                                                so an odd detection sample stays within plus
                                                and minus 2.55 and never reaches the 18-bit
                                                limit of plus and minus 4.
kcf_regs, default arm of the report decode      The two entry address bits select one of four
                                                registers, so every value has its own arm.
kcf_regs, default arm of the APB state          Reset and every arm leave the state in one of
                                                its five encodings.
kcf_regs, default arm of the table write        A table write needs a map hit, and the fourth
                                                word of a carrier entry is unmapped, so no
                                                write arrives with that entry.
==============================================  ==============================================

Assertion code is not instrumented, so it needs no exclusion. The generate
branches of one build are reached by the tests of that build, so the merge of
both builds needs no exclusion for them either.

****************
Uncovered points
****************

The points that no test reaches are listed in the table below, with the
stimulus that would reach each of them.

=====================================================  ==============================================
Point                                                  Stimulus that would reach it
=====================================================  ==============================================
kcf_excess, saturating arms of the correction          A unit_excess request with a center component
                                                       near the 18-bit limit (beyond 1.8 x 2^16),
                                                       neighbours that give the largest parabola
                                                       scaling and T = 0. The top level cannot reach
                                                       it, because detection samples stay within 2.55
                                                       of full scale.
kcf_synth_dp, saturating arms of ``sat16``             None found. The weights of the carriers in use
                                                       sum to 2^17, and prototype and oscillator
                                                       magnitudes are at most one, so a coefficient
                                                       stays within 2^14. A proof of that bound would
                                                       make it an exclusion.
kcf_regs, waiting arm of the prototype access          An APB read or write of PROTO_DATA while a
                                                       build fetches prototypes, that is within the
                                                       first few hundred cycles after CTRL.COMMIT is
                                                       written.
kcf_stats, saturation of a total                       A total register reaching 2^32 - 1. This takes
                                                       about 2^32 events and is out of reach of
                                                       simulation.
kcf_window, start with a pulse for the table in force  A pulse built for the table in force without a
                                                       pending commit, which is the per-window
                                                       rebuild of the fairness loop. It is reached
                                                       once the fairness test passes.
=====================================================  ==============================================

************
Cover points
************

The cover points of the test plan and the cover statements that detect them
are listed in the table below, with the number of hits in the merged data
and the runs that reached each point. Where a point has several statements,
the count is that of the least frequent one.

==================================================  =============================  =====  =========================
Cover point                                         Statements                     Hits   Reached by
==================================================  =============================  =====  =========================
Qualified peak in each detection position           ``c_peak_position_0`` to       13459  unit_detect and every
                                                    ``c_peak_position_3``                 top-level test
Peak qualified only by the parabolic height         ``c_peak_parabola_only``       6354   unit_detect, random and
                                                                                          others
Two peaks closer than the guard across a lane edge  ``c_guard_pair_lane_edge``     5106   unit_detect, random and
                                                                                          others (large build)
Two peaks closer than the guard across a beat edge  ``c_guard_pair_beat_edge``     24830  unit_detect, random and
                                                                                          others
Merged peak                                         ``c_merged_peak``              3473   random, burst and others
Dropped peak with every generator busy              ``c_dropped_peak``             2509   burst, full_scale,
                                                                                          swap_in_flight,
                                                                                          window_enable
Generator reused on the first free beat             ``c_reuse_first_free``         226    burst, random and others
Start in each lane and phase                        ``c_start_lane_0_phase_0`` to  2406   random and others
                                                    ``c_start_lane_1_phase_1``
Saturation in cancellation                          ``c_saturation``               1854   full_scale
Window start with a complete pulse                  ``c_start_with_pulse``         64     smoke, swap_in_flight and
                                                                                          others
Window start with a build in progress               ``c_start_while_building``     6      control unit test only
Commit with no enabled carrier                      ``c_commit_empty_table``       4      regs, control unit test
Marker inside the minimum window                    ``c_short_window_marker``      12     regs, control unit test
Shadow write while a commit is pending              ``c_shadow_write_pending``     4      regs
Prototype write to a slot in use                    ``c_proto_write_in_use``       4      regs
Backpressure for more than one pulse length         ``c_long_backpressure``        5543   latency, swap_in_flight
Reset with pulses running and a build in progress   ``c_reset_in_operation``       2      reset_mid
==================================================  =============================  =====  =========================

Every cover point was hit. The window start with a build in progress is
reached only by the control unit testbench, not by swap_in_flight, which the
test plan names for it. A top-level test reaches it by starting a window
within the normalization time after CTRL.COMMIT is written.

The cover statements are defined as follows where the name alone leaves room.

* A qualified peak counts once it is reported, that is on an enable with the
  detection output live.
* A parabola-only peak is a reported peak whose center power was not above
  T^2, so that only the parabolic height qualified it.
* Two peaks form a guard pair when their detection indices differ by at most
  the guard of the later one's window. The pair crosses a lane edge when the
  two positions lie in different lanes, and a beat edge when they lie in
  different beats. The lane edge exists only in the large build.
* A generator is reused on its first free beat when it is granted on the
  first enable after its busy count reached zero.
* Saturation counts a difference beyond the 16-bit range in any iteration.
* The long backpressure point needs the output held with ``m_axis_tready``
  low for more than one pulse length in cycles (128 in the large build, 255
  in the small build) while a generator is running.
* The reset point samples the state at the falling edge of ``rst_n``. The
  edge at time zero is skipped, because the state there is the random
  initial one.

************
Not measured
************

Toggle, expression and state machine coverage are not collected. The
synthesized netlist and the formal proofs do not contribute to the figures.
The data of a test that fails, including the known failures, is not used, so
the code that only those tests reach counts as uncovered.
