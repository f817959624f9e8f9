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
       published four pipeline steps after the step that moves the next
       window's first beat into the output slice.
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


*****************************
Band estimate of the EVM
*****************************

The replacement of the split of D by the share of the injected noise that
lands in each carrier's band was reviewed in the same way before its RTL. The
findings were settled on the reference model with the band estimate driving
the controller, as described in the Kohima-CFR Verification Plan, section EVM
estimate study. The column "Covered by" names the tests of the block and the
model runs and self-tests that cover a case. A second review of the plan for
the RTL found case B16. The cases are listed in the table below, B1 to B8 and
B16 as faults and the rest as cases worked without a fault.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - With leaked noise, the loop gain of a carrier falls below the 2 that
       the controller and the commit placement assume. A gain below about
       1.3 would miss the spread target after 16 windows, and a budget
       change at a swap would leave the ratios unbalanced.
     - High
     - None needed. The fitted gain is 1.64 to 1.97 for the fairness set,
       1.78 to 1.86 for a touching pair 10 dB apart and 1.24 to 1.46 for the
       band-edge pair. Every spread target is met with the controller, the
       step and the placement unchanged (1.045 after 16 windows and 1.114
       after a swap in the worst runs).
     - Model runs with ``+study=band`` of fairness and fair_swap on the test
       seed, the seeds from 7000 and the ten sweep seeds
   * - B2
     - The number of bin centres inside a 20 MHz band changes between 9 and
       10 with the carrier offset, a bias that more windows do not remove,
       and the study covered only two bin phases in the large build.
     - High
     - None needed. Over eighths of a bin the mean error moves by 0.20 dB
       and no window exceeds 0.19 dB, so the centre rule is kept.
     - Model runs with ``+study=band`` of fair_estimate, 20 and 60 MHz
       carriers at eight bin phases
   * - B3
     - F and F_k are not copied when an update starts, and the next window's
       sums are captured about 340 cycles after the last read of an update
       that starts late.
     - Low
     - F and F_k are copied with D and L when the update starts.
     - ``unit_fair`` with an update started just before the next window
       start
   * - B4
     - A window with D above zero but no energy left in any bin after the
       FFT rounding gives no estimate and no flag, and a nonzero width below
       one bin gives an empty band without EMPTY_BAND.
     - Low
     - F = 0 signals QUIET_WINDOW and holds the weights, and EMPTY_BAND is
       set for every enabled carrier whose band holds no bin centre.
     - ``fair_corners`` and the unit test of the band unit
   * - B5
     - Tests that enable carriers without writing SLOT_WIDTH see no carrier
       measured, so the weights freeze. A carrier with a band but no
       SLOT_ENERGY is measured but not placed.
     - Medium
     - The testbench's common carrier setup writes SLOT_WIDTH of every slot.
       Being measured needs a band, and the placement still needs
       SLOT_ENERGY, as the specification states.
     - Every test that enables carriers, and ``regs``
   * - B6
     - F of the last window is known up to about N + 560 beats after the next
       window start, beyond the flush of N beats.
     - Low
     - The drain bound is specified and the flush grows to N + 576 beats.
     - ``fair_estimate`` and ``stats_windows``
   * - B7
     - The rounding of the taper product and of the rotator sums was not
       stated bit for bit.
     - Low
     - The specification gives every rounding and saturation.
     - Model self-test band_fft, band_join and band_fold, and the unit test
       of the band unit against the model
   * - B8
     - The sums were sized for 2^60, which forced a shift by 3 before the
       logarithm and truncated small band energies.
     - Low
     - Each block's power sums to at most 2^35, so the sums are 52 bits and
       go to the logarithm unshifted.
     - Model self-test band_fft (Parseval bound), and the unit test of the
       band unit with saturating d
   * - B9
     - A swap with pulses in flight. The blocks that straddle the window
       start carry up to 255 beats of the other window, measured with the
       bands of the window that they are given to.
     - None
     - The band edges of each window are latched at its start and are not
       overwritten before the drain ends. The straddle is at most 1 block in
       32, and the carrier moved at a swap stays within 0.21 dB.
     - ``fair_estimate`` moved set and fairness on the model with
       ``+study=band``, and ``swap_in_flight``
   * - B10
     - A window edge under backpressure.
     - None
     - The fold and FFT move only on pushed beats and later stages carry
       zeros between bins, so a stall delays F but never changes it, and
       the decision waits for F.
     - ``fair_backpressure`` with a stall inside the drain
   * - B11
     - A carrier reporting zero power.
     - None
     - The carrier is not measured and keeps its estimate and weight, and
       its band energy still counts in F.
     - ``fair_corners``
   * - B12
     - Two carriers whose bands touch.
     - None
     - Bands are half open, so a bin centre on a shared edge belongs to the
       upper band only.
     - Touching pair on the model with ``+study=band``, at most 0.29 dB,
       and model self-test band_edges
   * - B13
     - Adjacent carriers 10 dB apart, where the strong carrier's noise leaks
       into the weak carrier's band.
     - None
     - The leaked noise is real in-band noise and is measured. The taper
       smears by about 0.75 bin, well inside the transition bands.
     - Touching and band-edge pairs on the model with ``+study=band``, at
       most 0.39 dB, spread at most 1.029
   * - B14
     - A carrier at the band edge.
     - None
     - Bins are signed in [-N/2, N/2) and do not wrap. A legal band edge at
       0.45 Fs lies below the top bin centre.
     - Band-edge pair on the model with ``+study=band``, and model
       self-test band_edges
   * - B15
     - A reset in the middle of a window or of a block.
     - None
     - Reset clears the block counter, the band edges, the window tags and
       the sums. The held values of the fold read as zero for the first
       block, and no FFT output counts before the first block after reset.
       The window in progress is lost, as its D is.
     - ``reset_mid`` with the drain in flight
   * - B16
     - The fold keeps the tapered difference of a position for the next
       block unsaturated. With d = 65535 at a position where the rising
       taper is near 1, the held value is 185530, above the 18 bits of the
       FFT input, and 256 beats later d = -65535 brings the block value back
       near 300. An 18-bit held value gives -54159 there.
     - Low
     - The held values keep 19 bits (256 x 38 bits per lane, two 128 x 64
       register files), and only the block value saturates to 18 bits.
     - The unit test of the band unit with saturating differences

*******************************************************
Weight update sum, prototype port and boundary hold
*******************************************************

Three changes were reviewed in the same way before their RTL: the weight
update gives the remainders of its two divisions back to the carriers in use,
the prototype memory port takes its write fields from flops without reset,
and the layout constraints split hold at unit boundaries at a fixed time after
the clock. Cases W1, W5 and W8 were found in the block and started the
changes, and the others came from the review. The cases are listed in the
table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - Four carriers of equal power and budget, carrier 3 reporting zero
       power, carriers 0 and 1 reporting a tenth in some windows. Steps 3 and
       5 of the controller divide with truncation, so the sum of the log
       weights in use reached -18 after window 24 in the large build, and
       CAR_WEIGHT of carrier 3 read 0x08024.
     - High
     - The remainders of the mean move and the recentring shift go back, one
       LSB each, to the lowest-numbered carriers in use, so an update without
       a clamp keeps the sum exactly.
     - ``fair_mean``, model self-tests control_hand and control_noise, unit
       test of the weight loop
   * - W2
     - A carrier held at a bound by the first clamp. Its share of the
       recentring shift is taken back by the second clamp, so the sum of the
       log weights in use moves for good. Three carriers in use needing a
       ratio of 128 and then equal weights leave a silent carrier with 34.6%
       of the pulse instead of 25%.
     - Medium
     - None in the RTL. The specification states that a held carrier moves
       the sum and that the move stays. A clamp acts only past the ratios of
       W3 with the reset bounds. Listed as a known issue.
     - Model self-test control_hand (clamp case)
   * - W3
     - The specification said that with the reset bounds the clamps act only
       when two weights must differ by more than a factor of 256. With three
       carriers in use one carrier reaches the bound at a ratio of 64.
     - Low
     - The specification gives the limit as a distance of 4 (log2) from the
       mean and the ratio 2^(4n/(n - 1)).
     - None (specification only)
   * - W4
     - Each commit keeps the mean log weight to within one LSB, and the
       errors of many commits add up (0, 1, 1, 2, 3, 4 after six commits in
       one case).
     - Low
     - The specification says that the mean can move by up to one LSB per
       commit.
     - None (specification only)
   * - W5
     - A reset that falls shortly before a clock edge while a PROTO_DATA
       write is at the prototype memory port. Enable, write enable, address
       and data came from flops that the reset cleared at once, so a wrong
       word could be written into a slot in use.
     - High
     - The write flag, slot, word, data and the port select are copies in
       flops without reset. Only the request valid and the fetch flag, whose
       OR is the enable, are reset, so a reset can only drop the enable.
     - Assertions of ``kcf_regs`` and ``kcf_synth`` in every test. No
       simulation can place a reset inside a setup window.
   * - W6
     - Taking PROTO_ADDR itself out of reset would leave it at its old value
       after a reset, so a PROTO_DATA write after reset would go to the old
       word.
     - High
     - PROTO_ADDR keeps its reset. The port fields are separate copies,
       loaded when the request is issued.
     - ``regs`` and ``reset_mid``, which read every reset value
   * - W7
     - The outcome of a PROTO_DATA write whose transfer meets a reset was not
       specified, and the enable can still fall inside the setup window of
       the memory.
     - Medium
     - The Reset section of the interface specification says that such a
       write may be lost and leaves the word it addresses unspecified.
     - None (specification only)
   * - W8
     - The minimum input delay of the unit runs held 50 ps for logic in the
       neighbouring unit that no run checked, and the minimum output delay of
       -20 ps checked only a hold time after the ideal edge.
     - Medium
     - Hold at a boundary is split 25 ps after the clock edge at the flops,
       with the minimum delays referred to the run's earliest and latest
       flops (Kohima-CFR Synthesis, Timing and Layout, section Constraints).
     - ``make pnr``, sign-off in each run's ``6_corners.rpt``
   * - W9
     - A first proposal set the minimum input delay to 123 ps and the minimum
       output delay to -120 ps. The capturing side added the driving-cell
       delay to its inputs and both sides assumed a clock-to-output and a
       hold time that no run checked, so a boundary could fail hold by 2 ps
       while both runs passed.
     - Medium
     - One split time on both sides, no driving cell and a 10 ps transition
       on the minimum side of the inputs, and a minimum load of 0.5 fF on
       the outputs, so the boundary keeps at least the sum of the two slacks.
     - ``make pnr``
   * - W10
     - The layout results said that runs under the earlier constraints hold
       under the present ones, which was never checked.
     - Medium
     - Each run names its constraints, and ``make pnr-report`` fails a run
       that was not timed with the boundary constraints.
     - ``make pnr-report``

*******************************************************
Layout and synthesis sign-off
*******************************************************

The layout flow was changed so that every run fits its pins and ``make synth``
and ``make pnr`` cover both blocks. The changes were given to a reviewer
before the layout runs that depend on them, and its cases are listed in the
table below with L1 to L10. L11 and L12 were found by the layout runs.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A run started again in an existing folder kept its old floorplan,
       because the flow's floorplan step does not depend on the settings.
     - High
     - ``make pnr-unit-<run>`` starts from an empty folder.
     - ``make pnr``
   * - L2
     - A small run whose die is sized by its pins (220 pins around 1.5 um2)
       lost about 62 pin positions to the corners and failed pin placement.
     - Low
     - 2 um more on each die side, and a core of at least 10.8 um.
     - ``syn/pnr/utilization.py``
   * - L3
     - A slack of -0.04 ps was written as -0.0 and passed the report.
     - Medium
     - The sign-off writes the slack to 1 fs.
     - ``make pnr-report``
   * - L4
     - The sign-off read the constraints that the flow writes out, so a
       flow step or hook that changed them would reach the sign-off.
     - Medium
     - The sign-off reads ``syn/pnr/kcf.sdc`` itself. No check of unclocked
       endpoints was added.
     - ``syn/pnr/corners.tcl``
   * - L5
     - A run file left out of the runs of ``make pnr`` would pass unseen.
     - Medium
     - The report fails on a run file that is not among the runs, and every
       module of both blocks now has a run (Synthesis, Timing and Layout,
       section Layout).
     - ``make pnr-report``
   * - L6
     - The synthesis constraints held a false path through every net that
       reaches a reset pin, which also removed the data paths of the port
       gates and the observation valid that read the synchronized reset.
     - High
     - A copy of the synchronized reset from its own flop gates the ports,
       and the exception is removed.
     - ``make synth``, every top-level test
   * - L7
     - Two runs of 40,000 cells at once could exceed the memory of a 24 GB
       machine.
     - Medium
     - Runs over 30,000 cells take a lock and never overlap.
     - ``make pnr``
   * - L8
     - ``make pnr`` runs none of the netlist checks of the requirements.
     - Low
     - Not changed. The README names the targets that a release runs.
     - README
   * - L9
     - The cell count of a run read the first module of the synthesis
       statistics, which would undercount a hierarchical netlist.
     - Low
     - The die sizing requires exactly one module. The cell check of
       ``make pnr-unit-<run>`` is unchanged and relies on the flow's flat
       synthesis.
     - ``syn/pnr/utilization.py``
   * - L10
     - ``run.txt`` did not mark uncommitted changes to the layout settings.
     - Low
     - The plus sign also covers ``syn/pnr``.
     - ``make pnr-unit-<run>``
   * - L11
     - ``kcf_fair_shell`` and ``kcf_dpd_lut_shell`` ran out of hold buffers
       after clock tree synthesis. Most of their ports only passed a net
       between two submodules, and each such wire was timed against the
       run's own tree at both ends.
     - Medium
     - Shell runs drop the output bits that are input bits and the inputs
       left unused.
     - ``make pnr``
   * - L12
     - ``kcf_dpd_obs_shell`` ran out of hold buffers with the default repair
       limit, because the clock tree of its 36 RAM macros spans the die.
     - Medium
     - Its run file raises the repair limit to 60% of the instances. The
       sign-off checks are unchanged.
     - ``make pnr``
