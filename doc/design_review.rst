..
   ============================================================================
   design_review.rst
   Failing cases found in the plan and their cover
   ============================================================================

#############
Design Review
#############

.. sectnum::

*******
Method
*******

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each of them worked concrete cases through the plan
and reported only faults that a case could show. A second reading of the plan
against the requirements added the cases of the second table. Every row names
the fix that the design carries and the test or run that covers it. Test names
are those of the top-level test list (``make test``) unless a unit test is
named.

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
     - ``burst`` in both builds, and the assertion in kcf_cpg that no start
       reaches a busy generator
   * - R2
     - A bank is counted free while a start that uses it is still inside the
       correction pipeline, and is rewritten under it.
     - High
     - Bank holds come from the reservations and start at assignment.
     - ``swap_in_flight`` with the no-mix assertion in kcf_cpg and the
       bit-exact output check
   * - R3
     - The weight update starts before the correction energy of the window is
       complete, so backpressure changes its result.
     - Medium
     - The energy is complete when the next window's first beat has passed
       the last iteration's correction unit, and the update waits for it and
       the power report.
     - Not covered yet, because the estimator is not built
   * - R4
     - Peaks between detection samples are left up to 0.6 dB above the
       threshold, so the 1e-4 CCDF point lands about 0.55 dB high.
     - High
     - Detection qualifies on a three-point parabolic height, and the
       correction is scaled to that height.
     - Detection unit test (peaks between detection samples), excess unit
       test; the PAPR target run is not built yet
   * - R5
     - The first window after a table swap is cancelled with the pulse built
       from the old table.
     - High
     - A commit builds from the committed table, and the table, the controls
       and the new bank take effect together.
     - ``swap_in_flight`` (bit-exact against the model, which applies the
       rule)
   * - R6
     - A window with no peaks, or a newly enabled carrier, drives every other
       weight to its floor.
     - High
     - Zero energy or a missing report holds the weights; only carriers in use
       take part; a new carrier starts at the mean log weight.
     - Not covered yet, because the controller is not built
   * - R7
     - Back-to-back APB reads of the prototype memory stretch a build past the
       next window start.
     - Medium
     - Two coefficients per word, so synthesis never waits and APB waits a
       few cycles. Slots in use are write protected.
     - ``regs`` (reads during a build, refused writes)
   * - R8
     - Weights in Q1.17 cannot normalize a prototype with a small center.
     - Medium
     - Every prototype has its center at exactly 1.0, so the weights sum to 1.
     - ``smoke`` and ``regs`` read PULSE_CENTER after every swap, including a
       single carrier
   * - R9
     - The EVM estimate uses the energy at twice the rate and reads 3 dB high.
     - Medium
     - The energy is that of one phase at the sample rate, and L counts
       samples.
     - Not covered yet, because the estimator is not built
   * - R10
     - An 80% half-band passband cannot carry a full carrier load.
     - High
     - The band of the block is plus and minus 0.45 Fs, and the 59-tap
       half-band covers it.
     - Detection unit test of the interpolator across the band
   * - R11
     - The small build's delay line has no two-port macro of its depth.
     - Medium
     - Two beats are packed per word of the 128 by 64 register file.
     - ``latency`` in the small build
   * - R12
     - A band-filling signal offers more peaks than the generators take.
     - Medium
     - The PAPR run states its expected drops and fails on any drop. A
       generator is reused as soon as its pulse has ended.
     - ``burst`` (drops counted exactly); the PAPR run is not built yet
   * - R13
     - A disabled window is not a plain delay at its edges.
     - Medium
     - The specification states that neighbouring pulses reach into it.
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
     - ``swap_in_flight`` with long backpressure after the swap
   * - S2
     - A commit with no enabled carrier never completes, so the shadow
       registers stay locked until reset.
     - Medium
     - Such a commit needs no build. It takes effect at the next window start,
       and that window has no valid bank.
     - ``regs`` (empty commit)
   * - S3
     - Moves about the midpoint let the log weights of the carriers in use
       drift together, so a zero-power carrier takes over the pulse.
     - Medium
     - Not built yet. The controller is to keep the mean log weight of the
       updated carriers.
     - Not covered yet
   * - S4
     - A swap that changes a budget or enables a carrier leaves the
       EVM-to-budget ratio far from 1 for several windows.
     - Medium
     - Not built yet. A commit is to shift each log weight by the change of
       its target and seed new carriers the same way.
     - Not covered yet
   * - S5
     - An 18-bit correction wraps on full-scale input.
     - High
     - The correction is 19 bits per component with range plus and minus 4.
     - ``full_scale`` and the excess unit test at full scale
   * - S6
     - One snapshot event mixes the statistics of two windows.
     - Medium
     - Every event carries its window, and the counts of a window are
       published when the next window's first beat leaves the last
       iteration.
     - ``random`` (statistics against the model per window)
