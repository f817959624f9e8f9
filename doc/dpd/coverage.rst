..
   ============================================================================
   coverage.rst
   Code coverage and planted faults of the DPD actuator
   ============================================================================

##############################################
DPD Actuator Coverage and Planted Faults
##############################################

.. sectnum::
   :depth: 2

********
Coverage
********

Measurement
===========

Coverage of the DPD actuator is collected by Verilator from the testbenches
that its tests run. ``make dpd-coverage`` rebuilds the top-level testbench and
the five unit testbenches with ``--coverage-line`` and ``--coverage-user``,
which instrument every statement block and every arm of every ``if``,
``case`` and conditional operator. The testbenches do not write the coverage
database themselves. A small hook (``dv/dpd/kcf_dpd_cover.sv``) is bound into
the top module of each build, which the make names with
``KCF_DPD_COVER_TOP``, and its final block writes the database of the run
through ``dv/dpd/kcf_dpd_cover_dump.cpp``. The capture unit testbench builds a
new model for every test, so the hook writes one file per model and then
drops the points of that model.

The runs in the table below contribute to the figures. Each is built and run
in both builds.

========================  ===================================================
Run                       Content
========================  ===================================================
Top-level tests           Every test that ``kcf_dpd_tb +list`` names, on its
                          own seed
Unit tests                ``dv/dpd/unit/act``, ``align``, ``env``, ``lut``
                          and ``obs``, each through its own ``test_large``
                          and ``test_small`` targets
========================  ===================================================

A unit testbench is built through its own makefile, with the coverage flags
added to its Verilator command and its build directory moved under
``build/dpd-cov-bin``. Only the data of a run that passed is used. A test on
the DPD known-failures list still runs, but its data is left out, because
the model stops checking at the failure. The data is merged with
``verilator_coverage --write`` and reduced to figures by
``scripts/coverage_report.py``, which counts the files
``rtl/kcf_dpd_*.sv`` only. The RAM, reset and stream slice wrappers that the
DPD shares with the CFR are counted with the CFR. A point is counted once,
however many instances or builds contain it, and it is covered when any run
reached it.

The figures are defined as follows.

* A source line is covered when every statement block that contains it was
  executed at least once.
* A branch is one arm of an ``if``, a ``case`` or a conditional operator. It
  is covered when it was taken at least once.

The DPD RTL holds no cover statements, so the user coverage adds no figure.
``make dpd-coverage`` fails when the merged line or branch figure is below
90%, when a waiver no longer matches its source line or names a point that
was hit, when a unit testbench leaves no data, or when any build or test
fails.

Running
=======

The targets in the table below are defined in ``dv/dpd/coverage.mk``. The
last three can also be run alone, in the order given.

=======================  ====================================================
Target                   Action
=======================  ====================================================
``dpd-coverage``         Runs the top-level and the unit step side by side,
                         then the report
``dpd-coverage-top``     Builds both top-level testbenches and runs every
                         test, two at a time
``dpd-coverage-unit``    Builds and runs the unit testbenches, two units at
                         a time
``dpd-coverage-report``  Merges the data, annotates the sources and writes
                         the summary to ``build/dpd-cov-report``
``dpd-coverage-clean``   Removes ``build/dpd-cov-bin``, ``build/dpd-cov-data``
                         and ``build/dpd-cov-report``
=======================  ====================================================

Every Verilator build compiles with two jobs. The run recorded in section
Results rebuilt both instrumented top-level testbenches, reused the unit
builds and took 423 s. Run alone from a clean build, the top-level step took
601 s and the unit step 520 s. Most of that time is the compilation of the
twelve instrumented models.

Results
=======

The figures per module are given in the table below. They were measured with
``make dpd-coverage`` on every top-level test, all of which passed (45 in the large build and 44 in the small),
and on the five unit testbenches. The known-failures list of the DPD was
empty.

==================  =====================  =====================
Module              Lines                  Branches
==================  =====================  =====================
kcf_dpd_act         22/22 (100%)           18/18 (100%)
kcf_dpd_act_branch  13/13 (100%)           8/8 (100%)
kcf_dpd_align       83/83 (100%)           56/56 (100%)
kcf_dpd_align_post  218/218 (100%)         60/64 (93.8%)
kcf_dpd_capture     52/52 (100%)           18/18 (100%)
kcf_dpd_corr        73/73 (100%)           50/50 (100%)
kcf_dpd_div         13/13 (100%)           16/16 (100%)
kcf_dpd_env         37/37 (100%)           14/14 (100%)
kcf_dpd_frac        46/48 (95.8%)          11/12 (91.7%)
kcf_dpd_isqrt       18/18 (100%)           6/6 (100%)
kcf_dpd_lut         33/33 (100%)           18/18 (100%)
kcf_dpd_lut_branch  50/50 (100%)           22/22 (100%)
kcf_dpd_obs         30/30 (100%)           32/32 (100%)
kcf_dpd_obs_gain    22/24 (91.7%)          3/4 (75.0%)
kcf_dpd_regs        209/213 (98.1%)        54/54 (100%)
kcf_dpd_stats       37/37 (100%)           5/6 (83.3%)
kcf_dpd_top         13/13 (100%)           8/8 (100%)
All                 969/977 (99.2%)        399/406 (98.3%)
==================  =====================  =====================

The figures of each build alone are printed by the report step for
information and are given in the table below. Only the merged figures are
checked.

==================  =====================  =====================
Build               Lines                  Branches
==================  =====================  =====================
Large               969/977 (99.2%)        396/406 (97.5%)
Small               960/968 (99.2%)        384/394 (97.5%)
Both, merged        969/977 (99.2%)        399/406 (98.3%)
==================  =====================  =====================

Exclusions
==========

A point is excluded only when no stimulus can reach it. The exclusions are
kept in ``dv/dpd/coverage_waivers.txt``, one per line with the source line
that they apply to, and they are listed in the table below. Together they
remove 9 points.

=================================================  ==============================================
Point                                              Reason
=================================================  ==============================================
kcf_dpd_act, ``level_count``                       Constant function that checks the depth of the
                                                   adder tree. It runs only during elaboration.
kcf_dpd_frac, ``slot_of``                          Constant function that places the filter taps
                                                   in the sample window. It runs only during
                                                   elaboration.
kcf_dpd_align, default arm of the search state     Reset and every arm leave the state in one of
                                                   its seven encodings.
kcf_dpd_align_post, default arm of the state       Reset and every arm leave the state in one of
                                                   its named encodings.
kcf_dpd_capture, default arm of the trigger        The two trigger bits select one of four
decode                                             sources, so every value has its own arm.
kcf_dpd_regs, default arm of the APB state         Reset and every arm leave the state in one of
                                                   its four encodings.
kcf_dpd_align_post, both branches on a zero        A peak on the edge of the range ends the run
energy (``no_energy_q``)                           before the energies are formed, and a peak
                                                   inside the range has a nonzero correlation,
                                                   which needs a nonzero term in both energy
                                                   sums. The case T = 0 or O = 0 of the
                                                   alignment specification is therefore never
                                                   reached.
=================================================  ==============================================

Assertion code is not instrumented, so it needs no exclusion.

Uncovered points
================

The points that no test counts are listed in the table below, with the
stimulus that would reach each of them.

=================================================  ==============================================
Point                                              Stimulus that would reach it
=================================================  ==============================================
kcf_dpd_align_post, negative arm of ``rounded``    Taken by every alignment with a negative gain
                                                   component. The arm ends in a return, so it
                                                   reads zero.
kcf_dpd_align_post, both limits of                 A path gain above 6 dB. The arms end in a
``saturate_gain``                                  return, so they read zero even when taken.
kcf_dpd_align_post, branch on a zero gain          A found peak whose gain rounds to zero, that
(``square_q``)                                     is an observation far weaker than the
                                                   transmit signal with a weak correlation.
kcf_dpd_frac, both limits of ``saturate``          Taken by the saturation test of the capture
                                                   unit testbench, which limits transmit words.
                                                   The arms end in a return, so they read zero.
kcf_dpd_obs_gain, both limits of ``saturate``      An observation word beyond full scale after
                                                   the capture gain. The arms end in a return,
                                                   so they read zero even when taken.
kcf_dpd_regs, three arms of ``access_of``          Taken by every register access. The arms end
                                                   in a return, so they read zero.
kcf_dpd_stats, saturation of a count               A count reaching 2^32 - 1, which is out of
                                                   reach of simulation.
=================================================  ==============================================

Verilator 5.052 does not count an arm of an ``if`` or ``case`` inside a
function when the arm ends in a ``return``, as recorded in section Not
measured of the CFR Coverage document. Such an arm reads zero however often
it runs.

Not measured
============

Toggle, expression and state machine coverage are not collected. The formal
proofs and the synthesized netlist do not contribute to the figures. The data
of a test that fails is not used, so code that only such a test reaches
counts as uncovered.

**************
Planted faults
**************

Method
======

The planted faults of the DPD actuator are rows of the block's mutant table
(``dv/mutants/mutants.tsv``), which it shares with the CFR. They are
deliberate test bugs: each row is a one-line fault that
``scripts/mutants.py`` applies to a copy of the tree under ``build/mutants``,
never to the design itself, and then runs the test that the row names. A
fault that stops Verilator or the compiler, or a run that exceeds its
wall-clock limit (3600 s), is no kill. A failing check, an assertion and the
testbench's cycle watchdog are kills.

The rows of the DPD were drawn once, on lines picked with ``shuf`` across the
DPD units, eight in control logic and eight in data logic, with the commands
below. Later draws only add rows. The first run of these rows started about
14 minutes before the drawn table was committed, so the rule that the table is
committed before any run was not kept for them. The committed rows are the
rows of that draw without change.

.. code-block:: sh

   python3 scripts/mutants.py draw --add 8 --kind control --block dpd
   python3 scripts/mutants.py draw --add 8 --kind data --block dpd

Each unit names the test that is expected to catch a fault in it, as listed
in the table below. A name ``dpd_<test>`` runs one top-level test in both
builds, and ``unit_dpd_<unit>`` runs that unit testbench in both builds,
through ``dv/dpd/mutants.mk``.

===================================================  ========================
Units                                                Test
===================================================  ========================
kcf_dpd_act                                          ``unit_dpd_act``
kcf_dpd_env, kcf_dpd_isqrt                           ``unit_dpd_env``
kcf_dpd_lut                                          ``unit_dpd_lut``
kcf_dpd_align, kcf_dpd_align_post, kcf_dpd_corr,     ``unit_dpd_align``
kcf_dpd_div
kcf_dpd_obs, kcf_dpd_capture, kcf_dpd_frac,          ``unit_dpd_obs``
kcf_dpd_obs_gain
kcf_dpd_regs                                         ``dpd_register_map``
kcf_dpd_stats                                        ``dpd_statistics``
kcf_dpd_top                                          ``dpd_random_ops``
===================================================  ========================

Results
=======

The rows and their outcome are listed in the table below. They were run with
``python3 scripts/mutants.py run --ids 39,...,54 --jobs 2``. The run killed
ten rows, and rows 40, 41, 44, 47, 49 and 50 survived and were then resolved
as the table gives.

===  =========================  =======  ============================================  =========================  ======================
Row  Place                      Class    Fault                                         Test                       Outcome
===  =========================  =======  ============================================  =========================  ======================
39   kcf_dpd_top.sv:91          control  ``&&`` to ``||`` in ``s_axis_tready``         dpd_random_ops             Killed
40   kcf_dpd_align.sv:186       control  phase mask ``L - 1`` to ``L + 1``             unit_dpd_align             Equivalent (m40)
41   kcf_dpd_corr.sv:66         control  reset value of ``resp_last_q`` to 1           unit_dpd_align             Equivalent (m41)
42   kcf_dpd_align.sv:113       control  ``!rst_n`` to ``rst_n``                       unit_dpd_align             Killed
43   kcf_dpd_capture.sv:145     control  last address ``BEATS - 1`` to ``BEATS + 1``   unit_dpd_obs               Killed
44   kcf_dpd_corr.sv:178        control  reset value of ``op_valid_q`` to 1            unit_dpd_align             Equivalent (m44)
45   kcf_dpd_capture.sv:227     control  ``!=`` to ``==`` in ``write_shift``           unit_dpd_obs               Killed
46   kcf_dpd_align.sv:156       control  address step ``1'b1`` to ``1'b0``             unit_dpd_align             Killed
47   kcf_dpd_capture.sv:102     data     level lane loop ``>= 0`` to ``> 0``           dpd_capture_level_lanes    Killed by the new test
48   kcf_dpd_align.sv:168       data     ``-`` to ``+`` in ``base_q``                  unit_dpd_align             Killed
49   kcf_dpd_align_post.sv:435  data     ``||`` to ``&&`` in ``no_energy_q``           unit_dpd_align             Waived
50   kcf_dpd_act.sv:57          data     ``+`` to ``-`` in the line length check       unit_dpd_act               Equivalent (m50)
51   kcf_dpd_align.sv:155       data     ``!half_q`` to ``half_q``                     unit_dpd_align             Killed
52   kcf_dpd_align.sv:192       data     ``half_q`` set to 1 for the full pass          unit_dpd_align             Killed
53   kcf_dpd_capture.sv:190     data     ``aborting_q`` left at 0 on an abort           unit_dpd_obs               Killed
54   kcf_dpd_align_post.sv:592  data     ``+`` to ``-`` in the delay limit             unit_dpd_align             Killed
===  =========================  =======  ============================================  =========================  ======================

With the new test in place, the eleven active rows were run again with the
same command, and all eleven were killed. That run took 330 s with two rows
at a time.

A survivor gets a new test, an equivalence proof or a waiver. The two new
tests are in ``dv/dpd/tb/kcf_dpd_tb_mutants.cpp``, and their expected values
come from the reference model. ``capture_level_lanes`` starts a level-trigger
capture on a beat in which every lane exceeds the level, and it catches
row 47. ``align_silent`` aligns a silent observation and a silent transmit
input, whose correlations are all zero, and checks the not-found result at
the first lag. It catches none of the rows. Rows 40, 41, 44 and 50 are
proved equivalent in both builds by ``make mutants-eqy-<row>`` with the
files ``dv/mutants/eqy/m<row>.eqy``. The partitions are proved with
SymbiYosys, because the sat strategy of eqy passed a copy of row 40 that
masked the phase to zero. Row 49 is waived, because no stimulus reaches the
operator that it changes, for the reason given in section Exclusions.
