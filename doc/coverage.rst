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
which also binds a small hook into the module under test of each testbench.
Its final block writes the coverage database of the run through
``dv/kcf_cover_dump.cpp``, because the testbenches do not write it themselves.

The runs in the table below contribute to the figures. Each is built and
run in both builds.

========================  ===================================================
Run                       Content
========================  ===================================================
Top-level tests           Every test that ``kcf_tb +list`` names
Unit tests                Every unit testbench directory that the test
                          target runs (``UNIT_DIRS`` of the Makefile), with
                          its own ``test_large`` and ``test_small`` targets
========================  ===================================================

A unit testbench is built through its own makefile, with the coverage flags
added to its Verilator command and its build directory moved under
``cov-bin``. Its model must run its final blocks (``final()``) before the
program ends, because that is where the hook writes the data. A testbench
that leaves no data fails the target.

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

``make coverage`` builds the instrumented testbenches under ``build/cov-bin``,
writes the data of every run to ``build/cov-data`` and the merged data, the
annotated sources and the summary to ``build/cov-report``. The three folders
move with ``BUILD_DIR`` (``make coverage BUILD_DIR=build-cov``), which is
taken from the repository root when it is relative. The steps can also be run
alone with ``make coverage-top``, ``make coverage-unit`` and ``make
coverage-report``, in that order.

The top-level models are built first, with ``COVER_BUILD_JOBS`` compile jobs
(2 unless set), and the unit testbenches follow one at a time, because each
unit makefile compiles with two jobs of its own. At most two compilers
therefore run at once. The top-level tests run ``COVER_JOBS`` at a time, half
the cores unless set.

A run from a clean tree took 626 s with two compile jobs. The two top-level
models take about 105 s each to compile, and their tests of both builds take
83 s with four tests at a time. The six unit testbenches take 330 s with their
own compilation, and the merge, the annotation and the report take a few
seconds. A second run reuses every model whose sources did not change.

*******
Results
*******

The figures per module are given in the table below. They were measured
with ``make coverage`` from a clean build folder, on every top-level test
that passes (32 in the large build and 30 in the small) and with the unit
testbenches of detection, correction, the control cluster, the weight loop,
the band transform and the band sums. The known failures (papr_mixed and
papr_edges in the small build) did not contribute. The run was part of a CI run of 1422 s in all, beside the other stages. The
merged figures are 99.4% of lines and 98.8% of branches.

==================  =====================  ===================
Module              Lines                  Branches
==================  =====================  ===================
kcf_alloc           94/94 (100%)           39/40 (97.5%)
kcf_axis_slice      8/8 (100%)             8/8 (100%)
kcf_band_fft        16/16 (100%)           18/18 (100%)
kcf_band_fft_delay  7/7 (100%)             6/6 (100%)
kcf_band_fft_stage  18/18 (100%)           6/6 (100%)
kcf_band_fold       23/23 (100%)           16/18 (88.9%)
kcf_band_join       11/11 (100%)           4/4 (100%)
kcf_band_rotate     4/4 (100%)             8/8 (100%)
kcf_band_sum        20/20 (100%)           10/10 (100%)
kcf_cancel          67/67 (100%)           16/16 (100%)
kcf_cpg             6/6 (100%)             2/2 (100%)
kcf_cpg_gen         70/70 (100%)           34/34 (100%)
kcf_cpg_sum         5/5 (100%)             2/2 (100%)
kcf_ctrl            5/5 (100%)             2/2 (100%)
kcf_delay           17/17 (100%)           32/32 (100%)
kcf_detect          74/74 (100%)           20/20 (100%)
kcf_detect_guard    19/19 (100%)           6/6 (100%)
kcf_excess          48/50 (96.0%)          37/38 (97.4%)
kcf_excess_mul      4/4 (100%)             4/4 (100%)
kcf_fair            41/41 (100%)           49/50 (98.0%)
kcf_fair_acc        15/15 (100%)           10/10 (100%)
kcf_fair_band       77/77 (100%)           48/48 (100%)
kcf_fair_div        23/23 (100%)           12/12 (100%)
kcf_fair_log        24/24 (100%)           10/10 (100%)
kcf_fair_loop       89/89 (100%)           10/10 (100%)
kcf_fair_loop_dp    171/178 (96.1%)        70/72 (97.2%)
kcf_fair_math       107/107 (100%)         34/34 (100%)
kcf_fair_operand    33/33 (100%)           10/10 (100%)
kcf_fair_tap        25/25 (100%)           12/12 (100%)
kcf_halfband        43/43 (100%)           15/15 (100%)
kcf_iteration       3/3 (100%)             2/2 (100%)
kcf_ram_1p          1/1 (100%)             4/4 (100%)
kcf_ram_1r1w        2/2 (100%)             4/4 (100%)
kcf_recip           13/13 (100%)           10/10 (100%)
kcf_regs            195/195 (100%)         70/70 (100%)
kcf_rsqrt           13/13 (100%)           12/12 (100%)
kcf_rst_sync        1/1 (100%)             2/2 (100%)
kcf_stats           83/83 (100%)           11/12 (91.7%)
kcf_synth           62/62 (100%)           36/36 (100%)
kcf_synth_dp        108/110 (98.2%)        23/24 (95.8%)
kcf_top             6/6 (100%)             4/4 (100%)
kcf_window          51/51 (100%)           14/14 (100%)
All                 1702/1713 (99.4%)      742/751 (98.8%)
==================  =====================  ===================

**********
Exclusions
**********

A point is excluded only when no stimulus can reach it. The exclusions are
kept in ``dv/coverage_waivers.txt``, one per line with the source line it
applies to. The 13 waivers are listed in the table below, grouped where they
share a reason, and together they remove 34 points. The band estimate path
needs none.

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
kcf_regs, ``level_reset``                       Constant function that forms the DP_LEVEL
                                                reset values. It runs only during elaboration.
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

================================================  ==============================================
Point                                             Stimulus that would reach it
================================================  ==============================================
kcf_excess, saturating arms of the correction     A unit_excess request with a center component
                                                  beyond 1.8 x 2^16, neighbours that give the
                                                  largest parabola scaling and T = 0. The top
                                                  level cannot reach it, because detection
                                                  samples stay within 2.55 of full scale. The
                                                  arms end in a return, so they read zero even
                                                  when taken.
kcf_synth_dp, saturating arms of ``sat16``        None found. The weights of the carriers in use
                                                  sum to 2^17, and prototype and oscillator
                                                  magnitudes are at most one, so a coefficient
                                                  stays within 2^14. A proof of that bound would
                                                  make it an exclusion. The arms end in a
                                                  return.
kcf_fair, window term of ``term``                 Taken by every test with peaks. The arm ends
                                                  in a return, so it reads zero.
kcf_fair, saturation of the window length         A window longer than 2^24 - 1 beats.
kcf_fair_loop_dp, three arms of ``accumulate``    Taken by every weight update. The arms end in
                                                  a return, so they read zero.
kcf_fair_loop_dp, floor of ``clamp``              A log weight driven below FAIR_FLOOR, for
                                                  example a carrier whose EVM stays far below
                                                  its budget while the others exceed theirs.
kcf_fair_loop_dp, limits of the EVM estimate      An EVM estimate outside the Q8.8 range, which
                                                  needs a carrier power or an injected noise at
                                                  the end of its range, such as a carrier that
                                                  reports a power of one LSB.
kcf_fair_loop_dp, limits of the controller error  A move about the midpoint beyond 2^22 in the
                                                  units of the controller, that is carriers
                                                  whose EVM-to-budget ratios lie very far apart.
kcf_alloc, saturating arm of ``advance``          Taken by every test. The distances from the
                                                  last accepted and the last started peak leave
                                                  reset at their limit of 255 positions and stay
                                                  there until such a peak arrives. They return
                                                  to it after about 63 beats without one in the
                                                  large build and 127 in the small. The arm ends
                                                  in a return, so it reads zero.
kcf_stats, saturation of a total                  A total register reaching 2^32 - 1. This takes
                                                  about 2^32 events and is out of reach of
                                                  simulation.
kcf_band_fold, saturating arms of                 Taken by unit_band, which drives differences
``saturate_sum``                                  over the whole 17-bit range and checks more
                                                  than 100,000 limited values per seed against
                                                  the model. The arms end in a return, so they
                                                  read zero. A copy of the function with a
                                                  single return counted both arms about 10^5
                                                  times on one seed.
================================================  ==============================================

************
Cover points
************

The cover points of the test plan and the cover statements that detect them
are listed in the table below, with the number of hits in the merged data
and the runs that reached each point. Where a point has several statements,
the count is that of the least frequent one.

==================================================  =============================  ======  =========================
Cover point                                         Statements                     Hits    Reached by
==================================================  =============================  ======  =========================
Qualified peak in each detection position           ``c_peak_position_0`` to       45789   unit_detect and every
                                                    ``c_peak_position_3``                  top-level test
Peak qualified only by the parabolic height         ``c_peak_parabola_only``       28574   unit_detect, random and
                                                                                           others
Two peaks closer than the guard across a lane edge  ``c_guard_pair_lane_edge``     44601   unit_detect, straddle and
                                                                                           others (large build)
Two peaks closer than the guard across a beat edge  ``c_guard_pair_beat_edge``     120356  unit_detect, straddle and
                                                                                           others
Merged peak                                         ``c_merged_peak``              63727   random, burst and others
Secondary peak started                              ``c_secondary_start``          6337    papr_full, papr_mixed and
                                                                                           others
Secondary peak merged in a later iteration          ``c_secondary_merged``         7035    papr_full, papr_mixed and
                                                                                           others
Dropped peak with every generator busy              ``c_dropped_peak``             12667   burst, burst_all and
                                                                                           others
Generator reused on the first free beat             ``c_reuse_first_free``         1444    burst, reuse_stall and
                                                                                           others
Start in each lane and phase                        ``c_start_lane_0_phase_0`` to  18547   random and others
                                                    ``c_start_lane_1_phase_1``
Saturation in cancellation                          ``c_saturation``               1954    full_scale, burst and
                                                                                           others
Saturation counted in the injected energy           ``c_saturation_injected``      575     full_scale, burst and
                                                                                           others
Marker inside a measured window                     ``c_marker_measured_window``   10      unit_synth
Window after a swap split by the new bank record    ``c_swap_window_end``          158     fair_estimate, fairness
                                                                                           and others
Window start with a complete pulse                  ``c_start_with_pulse``         424     smoke, swap_in_flight and
                                                                                           others
Window start with a build in progress               ``c_start_while_building``     15      latency_all,
                                                                                           swap_near_pass and
                                                                                           unit_synth
Window start in the cycle its pulse is ready        ``c_start_at_ready``           2       swap_near_pass
Pass waiting for the bank of the previous window    ``c_pass_waited_bank``         14      swap_near_pass and
                                                                                           unit_synth
Commit with no enabled carrier                      ``c_commit_empty_table``       10      regs, empty_commit and
                                                                                           others
Marker inside the minimum window                    ``c_short_window_marker``      12      regs, unit_synth
Shadow write while a commit is pending              ``c_shadow_write_pending``     4       regs
Prototype write to a slot in use                    ``c_proto_write_in_use``       14      regs, proto_release
Backpressure for more than one pulse length         ``c_long_backpressure``        59905   swap_in_flight, latency
                                                                                           and others
Reset with pulses running and a build in progress   ``c_reset_in_operation``       1       reset_mid (small build)
Window with no power in any bin                     ``c_band_total_zero``          146     fair_corners, unit_band
                                                                                           and others
Enabled carrier with an empty band                  ``c_band_empty``               140     fair_corners, unit_band
Stall while band sums drain                         ``c_band_drain_stall``         35099   fair_backpressure and
                                                                                           others
Reset while band sums drain                         ``c_band_reset_pending``       2       reset_mid
==================================================  =============================  ======  =========================

Every cover point was hit.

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
* A window has no power in any bin when its sums are published with a total
  of zero. The empty band point counts published sums that flag the band of
  an enabled carrier as empty.
* The band sums of a window are pending from the start that ends it until
  its done pulse. The drain stall point needs 255 cycles in a row without an
  output push while sums are pending, and it counts every cycle after that.
* The band reset point samples the pending state at the falling edge of
  ``rst_n`` and skips time zero, as the reset point does. The band unit
  testbench does not advance simulation time, so its resets in a drain are
  not counted.

************
Not measured
************

Toggle, expression and state machine coverage are not collected. The
synthesized netlist and the formal proofs do not contribute to the figures.
The data of a test that fails, including the known failures, is not used, so
the code that only those tests reach counts as uncovered.

Verilator 5.052 does not count an arm of an ``if`` or ``case`` inside a
function when the arm ends in a ``return``. Such an arm reads zero however
often it runs. This was confirmed on a small module and on kcf_alloc alone,
where the distances stayed at 255 for 40 enabled beats after reset while the
saturating arm of ``advance`` read zero. It affects ``saturate`` in
kcf_excess and kcf_halfband, ``sat16`` in kcf_synth_dp, ``term`` in kcf_fair,
``accumulate`` in kcf_fair_loop_dp, ``advance`` in kcf_alloc and
``saturate_sum`` in kcf_band_fold. Functions with one assignment per arm and a
single return at the end are counted normally.

Functions declared in a package carry no points at all, because Verilator
does not instrument them. This leaves ``saturate`` and ``digit_reverse`` of
the band transform package unmeasured.
