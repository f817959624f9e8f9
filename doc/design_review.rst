..
   ============================================================================
   design_review.rst
   Failing cases found in the architecture and their cover
   ============================================================================

#############
Design Review
#############

.. sectnum::

*******
Method
*******

The architecture, as the Design Description describes it, was reviewed before
design work by reviewers who had no part in it. Each of them worked concrete
cases through it and reported only faults that a case could show. A second
reading of the architecture added the cases of the second table. Every row
names the fix that the design carries and the test or run that covers it.
Test names are those of the top-level test list (``make test``) unless a unit
test is named.

*************
First reading
*************

The cases of the first reading are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A second peak gets the generator of a first peak whose start is still
       inside the correction pipeline, and overwrites its pulse.
     - High
     - The allocation unit owns the reservations, counted from assignment.
       The generator busy state is only checked against them by assertions.
     - ``burst`` and ``burst_all`` in both builds, the assertion in kcf_cpg
       that no start reaches a busy generator, and the formal proof of
       exclusive ownership (``make formal``)
   * - R2
     - A bank is counted free while a start that uses it is still inside the
       correction pipeline, and is rewritten under it.
     - High
     - Bank holds come from the reservations and start at assignment.
     - ``swap_in_flight`` with the no-mix assertion in kcf_cpg and the
       bit-exact output check
   * - R3
     - The weight update starts before the injected energy of the window is
       complete, so backpressure changes its result.
     - Medium
     - The energy is complete a fixed number of cycles after the next window's
       first beat has entered the output slice, and the update waits for it
       and the power report.
     - ``fair_backpressure``
   * - R4
     - Peaks between detection samples are left up to 0.6 dB above the
       threshold, so the 1e-4 CCDF point lands about 0.55 dB high.
     - High
     - Detection qualifies on a three-point parabolic height, and the
       correction is scaled to that height.
     - ``unit_detect`` (peaks between detection samples), ``unit_excess``,
       ``papr`` and ``papr_full``. In the small build ``papr_mixed`` and
       ``papr_edges`` miss the target and are known issues.
   * - R5
     - The first window after a table swap is cancelled with the pulse built
       from the old table.
     - High
     - A commit builds from the committed table, and the table, the controls
       and the new bank take effect together.
     - ``swap_in_flight`` and ``fair_swap`` (a carrier moved and a budget
       changed, ratio checked in every window after the swap)
   * - R6
     - A window with no peaks, or a newly enabled carrier, drives every other
       weight to its floor.
     - High
     - Zero energy or a missing report holds the weights; only carriers in use
       take part; a new carrier starts at the mean log weight.
     - ``fair_corners`` (quiet window, zero power, missing report, new
       carrier) and ``unit_fair``
   * - R7
     - Back-to-back APB reads of the prototype memory stretch a build past the
       next window start.
     - Medium
     - Two coefficients per word, so synthesis never waits and APB waits a
       few cycles. Slots in use are write protected.
     - ``proto_reads`` (back-to-back reads during a build, build time
       unchanged) and ``regs`` (refused writes)
   * - R8
     - Weights in Q1.17 cannot normalize a prototype with a small center.
     - Medium
     - Every prototype has its center at exactly 1.0, so the weights sum to 1.
     - ``fair_corners`` reads PULSE_CENTER after every swap with a single
       carrier, and every test checks it against the model
   * - R9
     - The EVM estimate uses the energy at twice the rate and reads 3 dB high.
     - Medium
     - The energy is that of one phase at the sample rate, and L counts
       samples.
     - ``fairness`` (the estimate misses the 0.5 dB target and is a known
       issue)
   * - R10
     - An 80% half-band passband cannot carry a full carrier load.
     - High
     - The band of the block is plus and minus 0.45 Fs, and the 59-tap
       half-band covers it.
     - ``unit_detect`` (tone sweep across the band) and ``papr_full``
   * - R11
     - The small build's delay line has no two-port macro of its depth.
     - Medium
     - Two beats are packed per word of the 128 by 64 register file.
     - ``latency`` and ``latency_all`` in the small build
   * - R12
     - A band-filling signal offers more peaks than the generators take.
     - Medium
     - The PAPR run states its expected drops and fails on any drop. A
       generator is reused as soon as its pulse has ended.
     - ``papr_full`` states its carrier set, guard and expected drops and
       fails on any drop; ``burst_all`` counts drops exactly
   * - R13
     - A disabled window is not a plain delay at its edges.
     - Medium
     - Kohima-CFR Interface Specification, section Windows, states that
       neighbouring pulses reach into it.
     - ``window_enable``

**************
Second reading
**************

The cases of the second reading are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A generator reused before its old pulse ends drops the hold on the old
       bank, which is then rewritten under the playing pulse while the output
       is stalled.
     - High
     - Each generator keeps a second hold for the bank of its previous pulse
       until that pulse's last tap has left.
     - ``reuse_stall``
   * - S2
     - A commit with no enabled carrier never completes, so the shadow
       registers stay locked until reset.
     - Medium
     - Such a commit needs no build. It takes effect at the next window start,
       and that window has no valid bank.
     - ``empty_commit``
   * - S3
     - Moves about the midpoint let the log weights of the carriers in use
       drift together, so a zero-power carrier takes over the pulse.
     - Medium
     - The controller subtracts the mean move and recentres after clamping,
       so an update keeps the mean log weight of the carriers it updates.
     - ``fair_drift`` and ``unit_fair``
   * - S4
     - A swap that changes a budget or enables a carrier leaves the
       EVM-to-budget ratio far from 1 for several windows.
     - Medium
     - A commit shifts each log weight by the change of log2(B sqrt(P/E)) and
       seeds a new carrier the same way, and every bank keeps the budgets it
       was built with.
     - ``fair_swap``
   * - S5
     - An 18-bit correction wraps on full-scale input.
     - High
     - The correction is 19 bits per component with range plus and minus 4.
     - ``full_scale`` and ``unit_excess`` at full scale
   * - S6
     - One snapshot event mixes the statistics of two windows.
     - Medium
     - Every event carries its window, and the counts of a window are
       published when the next window's first beat leaves the last
       iteration.
     - ``stats_windows`` and ``edge_cycles``

************************
Injected-energy estimate
************************

The change of the EVM estimate from the sum of the squared corrections to the
injected energy at the ports was reviewed in the same way. Its cases are
listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - The estimate no longer follows the sum of squared corrections, and in
       the four-carrier set the error moves between carriers instead of
       vanishing (carrier 2 passes with the old sum and fails with the new).
     - High
     - The injected energy is kept, because it is the only measurement that
       gets the total right on band-filling and single carriers. The error
       left in the four-carrier set is that of the split by w^2 E, which both
       measurements share, and it stays in the known-issues list with its
       figures.
     - ``fairness`` and ``fair_estimate``
   * - E2
     - The shares add up to D, so energy in the transition bands of the
       prototypes is charged to the carriers, most for a single narrow carrier.
     - Medium
     - The split keeps its form, and Kohima-CFR Interface Specification,
       section Estimate, states the bias with its measured size.
     - ``fair_estimate`` with single 20 MHz and 60 MHz carriers
   * - E3
     - A 48-bit D saturates within windows that L still counts.
     - Low
     - D is 58 bits, which cannot overflow within 2^24 - 1 beats, and the
       logarithm takes 58-bit inputs.
     - ``injected_saturation`` of the model tests
   * - E4
     - A marker that starts no window would close D at the output.
     - Low
     - The window of an output beat comes from the window context that the
       beat carries through the pipeline, not from the output marker.
     - ``injected_saturation`` of the model tests (short marker)
   * - E5
     - A test that recomputes D from the block's output cannot catch a fault
       that corrupts that output.
     - Low
     - Expected values of D come from the model's output and the test's own
       input, and the output is checked bit for bit in the same runs.
     - ``injected_saturation`` of the model tests
   * - E6
     - The after-swap estimate check had no named carrier set.
     - Low
     - Three 60 MHz carriers of equal power and budget, one of which moves at
       the swap, so that the split of D is exercised across the record copy
       without the split error of unequal carriers.
     - ``fair_estimate``
   * - E7
     - A model ahead of the block fails the weight-loop tests, and pulses of
       neighbouring windows make D of a quiet window nonzero.
     - Low
     - The model, the tests and the block change together, and the quiet
       window of ``fair_corners`` keeps peaks of its neighbours more than a
       pulse length from its edges.
     - ``fair_corners``, ``unit_fair``
   * - E8
     - Other documents still describe the correction energy.
     - Low
     - The correction unit no longer delivers a squared magnitude, and the
       documents describe the injected energy.
     - Review of the documents

*********************************
Peak rule and allocation change
*********************************

The change to the peak rule, the correction target and the allocation of
secondary peaks was reviewed in the same way before its RTL. The cases are
listed in the table below. Tests named ``model`` are cases of the model
self-test (``make -C dv/model check``).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A primary peak two to four positions after a secondary start is
       merged and leaves m_last behind, so later peaks that the guard would
       pass over become primary and skip the reserve.
     - Medium
     - A primary peak merged next to a start still becomes m_last.
     - ``model`` allocation_random, secondary and reserve
   * - P2
     - The PAPR figures counted runs with dropped peaks, and secondary
       starts doubled the drops of the small build.
     - High
     - A run with a drop fails and is left out of the PAPR figures. Every
       PAPR test states its expected drops and fails on a drop. The reserve
       was raised on the tuning seeds, and 4 missed the small-build target,
       so it stays at 3.
     - ``papr_full``, ``papr_mixed``, ``papr_edges``
   * - P3
     - The small mixed-width set was described as reaching past plus and
       minus 0.45 Fs, and the new tests stated no guard.
     - Medium
     - The sets are placed by nominal channel width inside the band, and
       every PAPR test states its guard.
     - ``papr_mixed``, ``papr_edges``
   * - P4
     - A level above 1 starts generators with a zero correction.
     - Low
     - DP_LEVEL refuses values above 0x8000.
     - ``model`` registers, ``regs``
   * - P5
     - Guarded peaks of the first iteration were neither accepted nor merged,
       which breaks the count of eligible peaks.
     - Low
     - The first iteration merges them, so every qualified peak of an
       enabled window with a bank is counted once.
     - ``model`` secondary and allocation_random
   * - P6
     - The reset state of m_start was not defined.
     - Low
     - m_start and m_last have valid bits that reset clears.
     - ``model`` early_peak

