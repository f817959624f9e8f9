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
was written from the Kohima-CFR Interface Specification alone, without reading
the RTL, and it
predicts every output beat, every peak decision, every generator start with its
correction, the band sums of every window and every published statistic bit
for bit. A double-precision model
takes the peak, allocation, bank and weight decisions of the fixed-point model
and recomputes the values without rounding. It saturates each iteration's
output to full scale, as the sample path does, so that a clipped sample does
not change what the next iteration sees. Output samples that the double model
puts beyond full scale are counted as saturated and left out of the error sum,
which bounds the arithmetic error of the block.

The top-level testbench (``dv/tb``) is a C++ Verilator harness. It drives both
sample streams with random gaps and backpressure, the APB port and the power
sideband, starts from random initial state with assertions enabled, and checks
the output against the model beat by beat. Stimulus is built from OFDM carriers
with random 256QAM symbols at 30 kHz subcarrier spacing, and the carrier
prototypes are designed with SciPy (``dv/tests/cases``).

Six units have testbenches of their own because their arithmetic or their
timing is the hardest to reach from the top. The detection testbench checks
the peak rule against an independent implementation, and the correction
testbench checks the correction against double precision over the whole input
range. The control-cluster testbench checks builds, commits and weight updates
cycle by cycle, and the weight-loop testbench checks the estimator and the
controller against a model of the documented recipe. The FFT testbench checks
every bin of every block against the model's FFT, and the band testbench
checks the window sums and the cycle of their done pulse against the model's
band recipes, with saturating differences, empty and touching bands and resets
while the sums drain.

*********
Test list
*********

The tests are listed in the table below. Each runs in both builds on a fixed
seed. A top-level test can be run alone with ``make test_large TESTS=name`` or
``make test_small TESTS=name``. The six unit tests are not top-level tests.
They run with ``make unit``, or with ``make test_large test_small`` in their
own folder under ``dv/unit`` (``dv/unit/detect`` for unit_detect).

=================  ==============================================================
Test               Purpose
=================  ==============================================================
unit_detect        Peak rule, interpolator, guard, positions across lanes and beats
unit_excess        Correction against the exact formula over the input range
unit_synth         Control cluster: commits, updates, pulse taps, reset mid-pass
unit_fair          Weight loop: estimates, controller, reports, flags, timing
unit_fft           Band FFT and rotator: every bin, gaps between pushes, reset
unit_band          Band sums: fold, join, bin map, window sums, done cycle, reset
smoke              One carrier, one commit, bit-exact output
random             Several carriers, backpressure, gaps, statistics per window
full_scale         Full-scale input on both components, saturation
burst              Generator exhaustion, drops counted exactly
reset_mid          Reset in mid-traffic, then every port in the first cycle after,
                   and a reset while the band sums of a window drain
latency            Latency constant across stalls, resets and swaps
window_enable      Enable toggled at window boundaries
swap_in_flight     Table swap with pulses in flight and long backpressure, and the
                   estimates of the windows on both sides of the swap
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
stats_windows      Statistics of consecutive windows with peaks at their ends, and
                   a last window whose band sums complete inside the flush
edge_cycles        Register visibility of window starts, publications and clears
fair_backpressure  Weights, estimates and output unchanged by a stall after a start
                   and by a stall while the band sums of a window drain
fair_swap          EVM-to-budget spread per window after a move and a budget change
fair_corners       Quiet window, zero power, missing report, new and single carriers,
                   a window with D above zero and F zero, and an empty band
fair_drift         Mean log weight of the carriers in use through power steps
fair_mean          Log weights in use keep their sum beside a silent carrier
proto_release      Prototype slot released once a moved carrier's table is in force
fair_estimate      EVM estimate against measured EVM: band-filling, single carriers
                   of 60 and 20 MHz, and a carrier moved at a swap
papr_mixed         PAPR target on channels of 20 to 100 MHz across the band, no drop
papr_edges         PAPR target on two 100 MHz channels at the band edges, no drop
swap_near_pass     Window starts around the ready cycle of a pass, and passes that
                   wait for the bank of the window before a swap
=================  ==============================================================

The model tests (``make model_check``, which runs ``make -C dv/model check``)
include ``injected_saturation``, which checks the injected energy of every
window against the sum of the squared input-output differences computed by the
test from its own input and the model's output, with saturated samples at a
window edge and a marker that starts no window. The band recipes are checked
against direct computations in double precision. ``band_fft`` compares the
transform with a 256-point DFT on an impulse, a tone and random full-scale
blocks, and bounds the block power by 2^35. ``band_join`` compares two joined
lanes with a 512-point DFT, ``band_fold`` checks the taper energy and the fold
of a constant input, and ``band_edges`` counts bin centres in bands at both
bin phases, on shared edges and at the band edge. The loop tests recompute F
and F_k of a window from its own differences by the block rule, and
``loop_band_quiet``, ``loop_empty_band`` and ``loop_band_timing`` check a
window with D above zero and F zero, an empty band and an update that waits
for F. ``control_hand`` works the controller through hand cases, among them
remainders of the mean move and of the recentring shift that go to the
lowest-numbered carriers in use, and compares it with a restatement of steps 1
to 6 on random cases. ``control_noise`` closes the loop of the section Loop
dynamics with the reset values of FAIR_STEP, FAIR_FLOOR and FAIR_CEILING. Each
rho_k follows the log weights of two updates earlier with gain 2, plus an
offset of half a unit per carrier and Gaussian noise of 0.05 to 0.2 dB, on a
fixed seed. It runs 2 x 10^6 updates with two carriers in use and 4 x 10^6 each
with three and four, checks that no clamp acts, that no update changes the sum
of the log weights and that the mean is zero at the end. The same loop with
both remainders dropped runs beside it on the same noise and must move its
mean by at least 512 LSB, which shows that the check detects a walking mean.

*****************
Runs and verdicts
*****************

``make test`` runs the unit tests and the model tests, and then the top-level
tests of both builds. The top-level tests are started by ``dv/tb/run_tests.sh``,
``TB_JOBS`` at a time, and each gets its verdict from its exit status and its
log. The lines of a log are given in the table below.

========================  ==================================================
Line                      Content
========================  ==================================================
``TEST name build seed``  First line, with the build and the seed
Two spaces, then text     A note, such as a measured figure or a count
``MISS target text``      A target measurement outside its bound, with the
                          figure. The test runs on.
``ERROR text``            A failed check, after which the test ends
``PASS name``             Verdict of a test with no miss and no error
``FAIL name``             Verdict of any other test, last line
========================  ==================================================

An ERROR line covers every functional check. Among them are a mismatch
against the model, an APB response or a port that breaks the protocol, a stop
by the cycle watchdog, a pulse center off 1.0 and a test case that the
stimulus did not reach. An assertion or a crash stops the run with its own
message and no verdict line. The target measurements and their names on a MISS
line are given in the table below.

================  ===============================================================
Target            Measurement
================  ===============================================================
``papr_bound``    Output PAPR at the 1e-4 point against the threshold
``drops``         Dropped peaks in a PAPR test
``evm_spread``    Largest over smallest EVM/budget
``evm_estimate``  EVM estimate against the EVM that the testbench measures
``double_error``  Output error against the double model, below signal power
================  ===============================================================

A test passes when it exits with status 0, prints ``PASS`` and has no MISS or
ERROR line. A test that is listed in ``dv/known_failures.txt`` reports
KNOWN-FAIL, and does not fail the run, only when its log reads as a finished
run whose every failed check is a listed miss. The log must open with its TEST
line and end with ``FAIL``, the exit status must be 1, every other line must
be a note or a MISS line, and every MISS line must name a target that the list
allows for that test. A listed test that breaks any of these rules is a
failure, and the run script prints the rule that it broke. A mismatch, an
assertion, a watchdog stop or a crash in a listed test therefore fails the
run. Each line of the list holds the test name, with ``@large`` or ``@small``
when only one build fails, the targets that the test may miss separated by
commas, and the reason.

The PAPR figures on held-out seeds (section Figures after the change) are
printed by ``make papr_seeds``. It runs the model alone with ``+estimate=16``
from seed 9000 for papr, papr_full, papr_mixed and papr_edges, in both builds
or in one with ``make papr_seeds_large`` or ``make papr_seeds_small``. It runs
outside CI.

The EVM estimate on held-out seeds is printed by ``make evm_seeds``. It runs
fairness and fair_estimate on the block in both builds on the seeds 6001 to
6008 (``EVM_SEEDS``), which took no part in choosing the estimate, and prints
the largest estimate error of each run. It runs outside CI.

The register header ``sw/kcf_regs.h`` is compiled into the top-level
testbench of each build (``dv/tb/kcf_tb_header.cpp``). Static assertions
compare every register offset, field and reset value that the testbench uses
with the testbench's own register map, which was written from the register
map of the specification, so a header that drifts stops the build.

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
Secondary peak started                               papr_full, papr_mixed
Secondary peak merged in a later iteration           papr_full, papr_mixed
Dropped peak with every generator busy               burst
Generator reused on the first free beat              burst
Start in each lane and phase                         random
Saturation in cancellation                           full_scale
Saturation counted in the injected energy            full_scale
Marker inside a measured window                      unit_synth
Window after a swap split by the new bank record     fair_estimate, fairness
Window start with a complete pulse                   smoke, swap_in_flight
Window start with a build in progress                latency_all
Window start in the cycle its pulse is ready         swap_near_pass
Pass waiting for the bank of the previous window     swap_near_pass
Commit with no enabled carrier                       regs
Marker inside the minimum window                     regs
Shadow write while a commit is pending               regs
Prototype write to a slot in use                     regs
Backpressure for more than one pulse length          swap_in_flight
Reset with pulses running and a build in progress    reset_mid
Window with no power in any bin                      fair_corners
Enabled carrier with an empty band                   fair_corners
Stall while band sums drain                          fair_backpressure
Reset while band sums drain                          reset_mid
===================================================  =============================

*******************************
Test conditions and open points
*******************************

The target tests run under the conditions below, which the specification
leaves to the test.

* The fairness tests use windows of one OFDM symbol, 16384 beats in both
  builds, so that every window's EVM is measured on whole symbols. The other
  weight-loop tests use the minimum window of 8192 beats.
* fairness and fair_estimate compare the estimate of every window from the
  third on with the EVM measured on that window's symbol, for every enabled
  carrier. With ``+estimate=N`` both run the reference model alone on N seeds
  from the test's seed, without the block, and report the mean and the worst
  error per carrier.
* The common carrier setup writes SLOT_WIDTH of every prototype slot with the
  occupied width of its carrier, 12 subcarriers per resource block at 30 kHz,
  in units of Fs / 2^16. A test that enables carriers therefore measures all
  of them.
* The band sums of a window are known at the latest C_B cycles after output
  beat s + 558 is pushed, s being the first beat of the next window, and that
  push needs input beat s + N + 558. Every test therefore ends with a flush of
  N + 576 beats, and the update of the last ended window is decided inside it.
* fair_drift lowers carriers A and B by 10 dB at window 4 and restores A at
  window 12 and B at window 18. The check that A leads B reads the weights of
  window 17, five updates after A recovers. Leakage between bands lowers the
  loop gain below 2 (Kohima-CFR Interface Specification, section Loop
  dynamics), and on four sweep seeds of the large build A still lay below B
  three updates after its recovery. At window 17 A leads B by at least 279 LSB
  of CAR_LOGW in the large build and 1453 LSB in the small build, on the
  test seed and the ten sweep seeds.
* fair_mean sets four carriers of equal power and budget 0x1000, 100 MHz wide
  in the large build and 80 MHz in the small one, centred at
  -0.36 Fs + w/2 + k (0.72 Fs - w)/3, with the threshold 7 dB above the RMS,
  DP_GUARD 64 and the weight-loop registers at reset. One commit from reset
  places every log weight at zero. It runs 38 windows of 8192 beats, each
  report 300 cycles after the end of its window. Carrier 3 always reports zero
  power, carriers 0 and 1 report a tenth of their power for windows 7 to 12
  and carrier 1 alone for windows 13 to 18, and the plan repeats from window
  25. CAR_LOGW is read after every update, and the sum over carriers 0 to 2
  must stay zero unless a clamp can act, which the test decides from steps 1
  to 3 with the model's rho_k. No clamp acts on the test seed.
* With the log weights in use summing to zero and carrier 3 at zero, the
  exact weight of carrier 3 is at most 2^15 by convexity, and it equals 2^15
  only while the others are equal. Every multiply of step 3 of the
  normalization is off by at most one LSB, so each share is within 11 of its
  exact value and T within 33. CAR_WEIGHT of carrier 3 may therefore exceed
  2^15 by at most 10 while the largest log weight is below 2048 and by at
  most 19 otherwise, and fair_mean checks these bounds.
* The quiet window of the band corners in fair_corners holds one spike on the
  record scaled by 1/16. The 32 samples on each side of the spike are set to
  zero, so that its two interpolated neighbours are equal and the correction
  is the spike's own excess over the threshold. With the uneven neighbours of
  the scaled record, the doubled parabola excess can raise the correction to
  several LSB, and F of the window was then not zero on two sweep seeds.
* The specification gives F = 0 when every difference of a window is at most
  one LSB per component and the changed samples of each lane lie within
  fewer than 16 consecutive beats, because the second stage of the transform
  then rounds every value to zero. How far the pulse of a small correction
  reaches depends on the weights, so fair_corners tries spike heights from
  the threshold upward on the model alone, with the programming of the run,
  and takes the first whose window has D above zero and F zero. It fails as
  not reaching its case after 64 heights. On the test seed and the sweep seeds
  the first height above the threshold (14638 LSB) gave D of 1 or 2 and F zero
  in both builds.
* PAPR is the 1e-4 point of the CCDF of the instantaneous power of the
  4x-interpolated output over its mean power, and it is compared with the
  threshold, which is set 7 dB above the RMS of the input. Cancellation lowers
  the output power by about 0.07 dB with carriers that fill the band.
* Every PAPR test fails on a dropped peak. The band-filling tests use guard 40
  in the large build and 64 in the small one. Their carrier sets and the
  drops that the model alone gives per run are listed in the table below.

  ==========  ==========================================  =====  =====
  Test        Channels (large build, then small build)    Large  Small
  ==========  ==========================================  =====  =====
  papr_full   Eight of 100 MHz 112 MHz apart, edges at    0.00   0.19
              +-442 MHz. Four of 100 MHz 114.7 MHz
              apart, edges at +-221 MHz.
  papr_mixed  100, 40, 100, 20, 60, 100, 80 and 100 MHz   0.00   0.19
              40 MHz apart, edges at +-440 MHz. 20, 100,
              60 and 100 MHz 52.7 MHz apart, edges at
              +-219 MHz.
  papr_edges  Two of 100 MHz with edges at +-440 MHz.     0.00   0.06
              Two of 100 MHz with edges at +-219 MHz.
  ==========  ==========================================  =====  =====
* The model takes the first cycle of a pass that waits for its bank from the
  bank holds of the specification. The last step that holds the old bank
  comes at most 541 steps (large build) or 602 steps (small build) after the
  step of the first beat of the window that swapped the banks, and the next
  window starts at least 8192 steps later. A window start therefore never
  meets a waiting pass or its completion. swap_near_pass checks the waiting
  pass by reading STATUS in the cycle before, in and after the one in which
  its pulse is ready, and it places window starts in the same three cycles
  around the ready cycle of a commit's pass. The model flags a window start
  only where stalls leave the ready cycle open.
* A commit request and a window start that takes a complete pulse of a weight
  update can meet in one cycle. The order is free there, so the model flags
  the case and no test depends on it.

**********
Seed sweep
**********

``make sweep`` runs 23 top-level tests in both builds on ten further fixed
seeds, two runs at a time and with assertions on. The tests are smoke,
random, full_scale, burst, reset_mid, latency, window_enable, swap_in_flight,
regs, recommit, burst_all, straddle, reuse_stall, proto_reads, latency_all,
empty_commit, stats_windows, edge_cycles, fair_backpressure, fair_swap,
fair_corners, fair_drift and proto_release, and the seeds are 3101 to 4010
in steps of 101 (``SWEEP_TESTS`` and ``SWEEP_SEEDS``). The PAPR, fairness,
accuracy and EVM estimate tests are not swept. The testbench has no overall
cycle limit, so each run is stopped after 1800 s (``SWEEP_LIMIT``) and then
fails as a hang. The target fails on any failure and is not part of CI.

A seed can give stimulus that does not reach the case a test checks, or that
meets a case the specification leaves open. Four tests then extend their
stimulus within a bound and fail as not reaching their case when the bound is
hit. The default seeds take none of these paths, so their runs are unchanged.
The extensions are listed in the table below.

==============  ==========================================  =====================
Test            Extension                                   Bound
==============  ==========================================  =====================
reset_mid       Traffic runs on until a pulse is in flight  1500 cycles, and the
                at the reset, and the build is checked to   build must still run
                be still in progress
swap_in_flight  Later spans of 4000 beats are searched for  Four spans on each of
                a strobe placement, then new carriers are   four carrier sets
                drawn
burst_all       Further windows of bursts are queued until  Four windows
                every iteration reuses a generator on its
                first free beat
window_enable   A commit is held while a trial commit on a  4096 cycles
                model fed with the same port events meets
                a weight update whose start is open
==============  ==========================================  =====================

The latency test also ends any random sink stall before it checks exact
latency after the input runs dry, because the specification gives exact
latency only with ``m_axis_tready`` held high.

The sweep before the band estimate took 8 minutes 49 seconds on the shared
build machine and passed 456 of its 460 runs. No run stopped on an output mismatch against the
model, an assertion, a protocol or reset check, the time limit or a crash, so
the sweep found no data corruption and no hang. The runs that took an
extension are given in the table below.

==============  =====  ======================  ===================================
Test            Build  Seeds                   Extension taken
==============  =====  ======================  ===================================
reset_mid       Both   3202, 3303, 3909        Waits of 66 to 680 cycles
swap_in_flight  Large  3101, 3303, 3707        Placement in the second or third
                                               span
swap_in_flight  Large  3606                    Placement with the third carrier
                                               set
burst_all       Small  3808, 3909              One further window
window_enable   Large  3404                    Last commit held 256 cycles
==============  =====  ======================  ===================================

In that sweep the only failures were the fair_swap runs of the large build on seeds 3202,
3505, 3707 and 4010. Each missed the EVM/budget spread target of 1.15 in one
window after the swap, with spreads of 1.173, 1.164, 1.163 and 1.177. The
output was bit-exact, and the model alone gave the same spreads
(``+estimate=1``), so the miss lay in the split estimate and not in its
implementation. The largest spread of a run after the swap was 1.152 on
average over the ten seeds in the large build, and at most 1.126 in the small
build.

A sweep after the band estimate passed 454 of its 460 runs, and fair_swap
passed on every seed in both builds (section Band estimate in the block). The
six failures were stimulus checks of fair_drift on seeds 3101, 3404, 3707 and
3808 of the large build and of fair_corners on seed 3606 of the large build
and seed 3202 of the small build. After the changes described in section
Test conditions and open points, both tests pass on all ten seeds in both
builds, and a full sweep on the present RTL and testbench passed all 460 runs
(``make sweep``).

*******************
PAPR residual study
*******************

The peak rule, the correction and the allocation were changed after the
study in this section, which split the residual of the PAPR target on
carriers that fill plus and minus 0.45 Fs into its causes. It was run on the
reference model alone with ``make papr_study``, which runs
``kcf_tb +test=papr_full +estimate=16 +study=causes`` in both builds. The
carrier sets and guards are those of papr_full, on the 16 OFDM seeds from
1212, with T 7 dB above the RMS.

Method
======

For each seed the testbench takes the input record and the pulse that the
fixed-point model built and runs the algorithm again in double precision
(``dv/tb/kcf_tb_study.cpp``). Switches remove one cause at a time with an
oracle. The exact height is the peak of the band-limited input of the
iteration, used both to qualify and to correct. The exact placement puts the
pulse at the true peak, interpolated from the pulse taps. Further switches
set the guard to 4 with nothing merged, give every accepted peak a generator,
or add an iteration. Without switches the run reproduces the fixed-point
model as it was before the change, with 7.53 dB from both over the 16 seeds in
the large build and 7.66 dB from both over the first four seeds in the small
build.

Every output sample of the 4x-interpolated output above T + 0.3 dB is also
assigned one cause from what the last iteration did there. Regrowth means the
point was at or below T at the input of the last iteration. Otherwise the
decision of the last iteration at the nearest local maximum gives the cause:
the estimate stayed below T while the 4x peak was above, a larger power within
G after it suppressed it, it was merged, it was dropped, or it was started and
left above T by the height estimate or by the pulse placed off the peak,
whichever shortfall is larger.

Results
=======

The table below gives the 1e-4 point of the output, in dB above the RMS and
as a mean over the 16 seeds, with the algorithm that was in force before the
change and one cause removed at a time.

==============================================  ======  ======
Cause removed                                   Large   Small
==============================================  ======  ======
None                                            7.53    7.67
Height estimate                                 7.24    7.55
Pulse placement                                 7.50    7.61
Height estimate and placement                   7.17    7.54
Guard and merging (guard 4, no drop)            7.50    7.52
Drops                                           7.53    7.67
Regrowth of the last iteration (one more)       7.53    7.57
==============================================  ======  ======

The table below splits the output samples above T + 0.3 dB by cause, in
units of 1e-4 of all output samples. The target needs a total below 1.

==============================================  ======  ======
Cause                                           Large   Small
==============================================  ======  ======
Height estimate, peak started                   2.79    3.31
Height estimate, peak never qualified           0.87    0.47
Guard, larger peak within G after               1.24    2.31
Guard, merged after an accepted peak            0.58    1.42
Pulse placement off the peak                    0.01    0.02
Regrowth of the last iteration                  0       0
Dropped peaks                                   0       0
No decision within 1.5 samples                  0.23    0.27
Total                                           5.72    7.79
==============================================  ======  ======

Against the 4x peak, the three-point power parabola was 0.057 dB low on
average in the large build, with 1% of the started peaks more than 0.50 dB
low and 99% less than 0.12 dB high. The small build gave 0.052, 0.50 and
0.12 dB. Over a run the iterations of the large build started 3104, 2547 and
2188 peaks and merged 871, 733 and 608, and those of the small build started
2456 and 2170 and merged 1128 and 1026. 0.06 and 0.19 peaks were dropped per
run, all in the first iteration.

The height estimate was the main cause in both builds, and the guard was as
large in the small build, where guard 64 is needed for generator capacity.
Placement off the peak, drops and regrowth contributed almost nothing. The
change therefore doubles the parabola excess, lets each iteration aim below
T, and gives a generator to peaks that the guard passes over from the second
iteration on.

Figures after the change
========================

The values of the change (excess factor, levels, reserve, secondary guard)
were chosen on the seeds from 1212 with ``+study=candidates``,
``+study=tune`` and ``+study=reserve``. A reserve of 4 gives the small build
the drop rate it had before the change, but its 1e-4 point then lies 0.33 dB
above the threshold on average, so the reserve is 3. The table below gives
the fixed-point model alone on the 16 seeds from 9000, which played no part
in the choice (``kcf_tb +test=NAME +estimate=16 +seed=9000``). A run with a
drop counts as a failure, so each entry gives the number of runs without a
drop, the mean and the largest 1e-4 point of those runs in dB, and the mean
drops per run.

===========  =========================  =========================
Test         Large                      Small
===========  =========================  =========================
papr_full    16, 7.09, 7.11, 0.00       13, 7.22, 7.26, 0.19
papr         16, 7.08, 7.11, 0.00       16, 7.03, 7.06, 0.00
papr_mixed   16, 7.13, 7.15, 0.00       13, 7.41, 7.45, 0.19
papr_edges   16, 7.13, 7.16, 0.00       15, 7.44, 7.47, 0.06
===========  =========================  =========================

The other targets were checked on the model alone in the same way, on four
seeds from each test's own seed (``+estimate=4``). The table below gives the
results. The error against the double model is taken over the whole output
of each run.

=============================================  ==========  ==========  ========
Figure                                         Large       Small       Target
=============================================  ==========  ==========  ========
Error below signal power, accuracy (smallest)  78.0 dB     78.5 dB     70 dB
EVM/budget spread, fairness (largest)          1.110       1.055       1.15
EVM/budget spread after the swap, fair_swap    1.148       1.128       1.15
=============================================  ==========  ==========  ========

The small build misses the target on the mixed and the edge sets, which are
known failures. The split of the previous section was run on the papr_full
sets only. For these two sets the double run was repeated on four seeds with
the change in place (``+study=chosen``). With the exact height the edge pair
still reaches 7.32 dB, and the mixed set needs a third iteration, or every
secondary peak started with no reserve and no drop, to reach 7.31 dB.

******************
EVM estimate study
******************

The per-carrier EVM estimate of the weight loop and the candidates for a new
estimator were compared with the EVM that the testbench measures, on the
reference model alone. ``make evm_study`` runs ``kcf_tb +test=fairness
+estimate=8 +study=evm`` and the same for fair_estimate in both builds
(``dv/tb/kcf_tb_evm_study.cpp``). It takes every carrier and window that the
two tests check, on 8 seeds from each test's own seed, and
``EVM_STUDY_FIRST=7000`` repeats the run on the 8 seeds from 7000. With
fair_estimate it also runs further sets that no test checks. These are the
single carriers moved up by a quarter, a half and three quarters of Fs/256, a
100 MHz and a 20 MHz channel 10 dB apart whose channel edges touch, and the
same pair with the outer channel edges at plus and minus 0.45 Fs.

Method
======

Each candidate estimates EVM^2 of every enabled carrier in a window. The value
is rounded to the resolution of CAR_EVM and compared with the measured EVM in
dB. The error of a window is split into its common part, which is the mean
over the carriers of the window, and its per-carrier part, which is the rest.
The candidates are listed in the table below.

=====  ========================================================================
Label  Estimate
=====  ========================================================================
(a)    The present split, D times w_k^2 E_k over the sum of w_j^2 E_j
(b)    D times the share of the energy of the window's pulse (phase 0) that lies
       inside the occupied band of carrier k
(c)    D times the share of the energy of d, the delay-matched input minus the
       output, that lies inside the band, from FFTs of blocks of d
(d)    The in-band error that the testbench computes itself, over the reported
       power, which bounds what any estimator can reach
=====  ========================================================================

The variants of (c) differ in taper, FFT length and band rule. A rect block
has no taper and no overlap, and Hann and sine blocks overlap by half unless
stated otherwise. In a folded variant such as 256 of 512, a sine taper of 512
samples is folded onto a 256-point FFT and a block starts every 256 samples,
so every sample enters two blocks whose squared weights add up to one. A block
belongs to the window that holds the middle of its taper. The chosen variant
uses the folded form with 256 points per lane, which is 512 points in the
large build, so a bin is 1.92 MHz wide in both builds. A bin belongs to a
band when its centre lies in the band, or in proportion to its overlap with
the band where the table says edges. The energy variant takes the band energy
itself in place of a share of D. The chosen variant was also run in 18-bit
integer arithmetic with an FFT input LSB of 2^-17, and with d scaled by 1/16
before it is quantized, which stands for a window with 24 dB less injected
energy. The tables give its 18-bit figures.

Results
=======

The table below gives the largest error in dB over every checked carrier and
window of the 8 seeds from the test seed, and in parentheses its common and
per-carrier parts. The estimate columns cover every set of fair_estimate.

===============================  ==================  ==================  ==================  ==================
Candidate                        Large, fairness     Large, estimate     Small, fairness     Small, estimate
===============================  ==================  ==================  ==================  ==================
(a) present split                1.18 (0.30, 1.00)   0.41 (0.31, 0.36)   0.69 (0.21, 0.62)   0.29 (0.19, 0.26)
(b) pulse, symbol grid           1.12 (0.24, 1.00)   0.36 (0.07, 0.36)   0.66 (0.17, 0.62)   0.26 (0.06, 0.26)
(c) 256 rect                     0.25 (0.22, 0.12)   0.33 (0.33, 0.10)   0.18 (0.10, 0.18)   0.62 (0.62, 0.09)
(c) 1024 rect                    0.23 (0.08, 0.25)   0.24 (0.24, 0.09)   0.29 (0.06, 0.24)   0.28 (0.28, 0.14)
(c) 256 Hann, no overlap         0.46 (0.23, 0.38)   0.42 (0.19, 0.36)   0.37 (0.13, 0.34)   0.45 (0.32, 0.43)
(c) 256 sine                     0.12 (0.06, 0.11)   0.08 (0.06, 0.05)   0.12 (0.05, 0.09)   0.21 (0.21, 0.06)
(c) 256 sine, 1 block in 4       0.65 (0.20, 0.52)   0.49 (0.17, 0.44)   0.77 (0.23, 0.54)   0.57 (0.33, 0.54)
(c) 128 of 256 folded, edges     0.24 (0.11, 0.14)   0.61 (0.61, 0.14)   0.28 (0.09, 0.20)   0.16 (0.15, 0.15)
(c) 256 of 512 folded            0.23 (0.10, 0.21)   0.17 (0.10, 0.16)   0.30 (0.08, 0.22)   0.14 (0.14, 0.13)
(c) 256 of 512 folded, edges     0.25 (0.09, 0.18)   0.14 (0.10, 0.12)   0.28 (0.09, 0.19)   0.12 (0.07, 0.13)
(c) 256 per lane, energy         0.25 (0.16, 0.15)   0.96 (0.96, 0.15)   0.31 (0.18, 0.22)   1.22 (1.22, 0.13)
(c) 256 per lane, 18 bits        0.21 (0.06, 0.15)   0.14 (0.14, 0.14)   0.30 (0.08, 0.22)   0.14 (0.14, 0.13)
(d) testbench in-band error      0.01 (0.00, 0.01)   0.01 (0.01, 0.01)   0.01 (0.00, 0.01)   0.01 (0.01, 0.01)
===============================  ==================  ==================  ==================  ==================

The table below gives the largest error of the main candidates over both
tests on the seeds from 7000, and on the further sets, where the figure is the
larger of the two seed ranges.

===============================  ============  ============  ============  ============
Candidate                        Large, 7000   Small, 7000   Large, sets   Small, sets
===============================  ============  ============  ============  ============
(a) present split                1.15          0.70          1.59          1.13
(b) pulse, symbol grid           1.10          0.66          1.73          1.25
(c) 256 sine                     0.11          0.21          0.58          0.34
(c) 1024 rect                    0.27          0.21          0.60          0.73
(c) 256 of 512 folded            0.25          0.25          0.57          0.45
(c) 256 of 512 folded, edges     0.23          0.24          0.34          0.36
(c) 256 per lane, 18 bits        0.27          0.25          0.43          0.45
===============================  ============  ============  ============  ============

The present split misses the target in fairness, mostly in its per-carrier
part. On average it charges the 80 MHz carrier at -6.5 dB with 0.240 of D in
the large build while 0.204 lands in its band, and the strongest carrier with
0.550 against 0.577, but the larger part of the error changes from window to
window with the peaks of the window. The share of the pulse (b) removes most
of the common part, which comes from the energy in the transition bands. It
cannot follow where the noise of one window lands, so its per-carrier part
stays at 1.00 dB, and a 256-point FFT of the pulse with weighted edge bins
gives the same figures within 0.01 dB.

A measurement of d meets the target when every sample enters with about the
same weight and when leakage and bin width stay small against a 20 MHz band.
A Hann taper without overlap and one block in four add sampling noise. A
rectangular block leaks and misses for narrow carriers, at 256 points on the
single 20 MHz carrier of the small build and at 1024 points on the 20 MHz
carrier beside a stronger one in the further sets.
Bins of 3.84 MHz lose part of a 20 MHz band that lies between bin centres, so
in the large build 256 sine misses on the further sets and 256 of 512 folded
reaches 0.57 dB, unless the edge bins are weighted. The band energy itself is
right on average but misses by up to 1.22 dB in single windows, because the
blocks at the window edges and the cross terms of the fold change the total
from window to window. Its share of D keeps the total exact.

The chosen variant keeps every checked carrier and window within 0.30 dB on
both seed ranges. On the further sets it reaches 0.45 dB once, for the weak
carrier of the touching pair on the seeds from 7000, and a run on the seeds
from 8000 gave at most 0.34 dB there. Giving a block to the window of its
first sample instead of its middle moves the largest figures by up to
0.21 dB either way over these three seed ranges, which is sampling noise. In
18-bit arithmetic the estimate lies at most 0.01 dB from double precision,
and with d at -24 dB at most 0.07 dB, where an input LSB of 2^-16 gives up to
0.22 dB. No FFT input saturated in any run.

The cost of each candidate in the block is estimated in the table below, from
a registered 18 x 18 multiply of 147 um2 and a registered 24-bit adder of
41 um2, each synthesized alone with Yosys to the ASAP7 RVT cells at the slow
corner, a 128 x 64 register file of 275 um2 as the macro area of the
whole-block synthesis gives it (Kohima-CFR Synthesis, Timing and Layout,
section Results), and 0.29 um2 per flop bit.

=============================  ===========  ===========  ==================
Candidate                      Multipliers  Memory       Area, large/small
=============================  ===========  ===========  ==================
(a) present split              built        built        built
(b) FFT of each built pulse    4            24 kbit      3,200/3,000 um2
(c) 256 per lane, folded       40/18        39/20 kbit   16,600/7,800 um2
(c) 256 of 512 folded, edges   40/18        19/20 kbit   17,000/8,400 um2
(c) 1024 rect                  40/18        37/37 kbit   16,600/9,400 um2
(d) testbench in-band error    none         none         not buildable
=============================  ===========  ===========  ==================

The testbench error (d) needs the transmitted symbols, which the block never
has. The chosen variant costs about 9% of the large block and 10% of the small
block. Weighted edge bins need a small multiplier per carrier and lane for the
edge weights, which outweighs the memory that the shorter FFT saves in the
large build, and a rectangular block of twice the length costs as much or more
and misses on narrow carriers.

Band estimate in the loop
=========================

The chosen estimate was then put in place of the split inside the model, so
that it drives the controller, with the controller, its step of 1/8 and the
commit placement unchanged. The testbench option ``+study=band`` installs it
in the model of the model-alone runs of fairness, fair_swap and
fair_estimate (``kcf_tb +test=fairness +estimate=8 +study=band``). In that
mode fair_estimate also runs single 20 MHz and 60 MHz carriers moved up in
eighths of a bin (240 kHz) and the touching and band-edge pairs for 24
windows. Each run also fits the loop gain per carrier, the change of
lg EVM^2 over the change of lg w between consecutive windows of one table,
both taken against their mean over the carriers. The split gives exactly 2.

The seeds 5000 to 5007 were kept for the choice between an unchanged
controller, a scaled commit placement, a step per build and the split kept in
the controller. The unchanged controller, tried first, met both spread targets
there, so the other options were not run. The figures below are on seeds that
took no part in the choice. The table below gives, for fairness, the spread
of windows 16 to 19 and of the windows after the swap, and for fair_swap the
largest spread of any window after the swap, over the test seed and over the
ten seeds of ``make sweep``. Other pairs of figures are for the test seeds and
for the seeds from 7000, with 4 seeds each for fair_estimate and the further
sets.

========================  ===============  ===============  ===============  ===============
Run                       Large, spread    Large, error     Small, spread    Small, error
========================  ===============  ===============  ===============  ===============
fairness, test seed       1.008 / 1.018    0.11 dB          1.011 / 1.016    0.15 dB
fairness, 8 from 7000     1.045 / 1.031    0.24 dB          1.026 / 1.024    0.25 dB
fair_swap, test seed      1.081            not checked      1.059            not checked
fair_swap, sweep seeds    1.114            not checked      1.079            not checked
fair_estimate             not checked      0.13 / 0.16 dB   not checked      0.13 / 0.21 dB
eighths of a bin          not checked      0.15 / 0.16 dB   not checked      0.17 / 0.19 dB
touching pair             1.012 / 1.012    0.25 / 0.29 dB   1.010 / 1.017    0.26 / 0.27 dB
band-edge pair            1.022 / 1.029    0.36 / 0.39 dB   1.023 / 1.022    0.37 / 0.32 dB
========================  ===============  ===============  ===============  ===============

On the tuning seeds fair_swap reached 1.116 (large) and 1.071 (small) with the
band estimate, and 1.176 and 1.105 with the present split.

The fitted loop gain lies between 1.64 and 1.97 for the fairness set in every
run, between 1.78 and 1.86 for the touching pair, and between 1.24 and 1.46 for
the band-edge pair, where the weak carrier takes a larger part of the strong
carrier's noise. The pair still settles within 1.03 by window 16, because the
commit placement starts it near balance. The band-filling and moved sets give
no usable fit, because their weights hardly move.

The bin count of a 20 MHz band (1224 units, 9.56 bins) changes between 9 and
10 as the carrier moves across a bin. Over the eighths of a bin the mean error
of the single 20 MHz carrier moves between -0.14 and +0.06 dB, and no window
exceeds 0.19 dB, so the centre rule is kept and the edge bins are not
weighted.

The figures of this section were taken while the model still held the split.
The band estimate is now the model's own estimate, so ``+study=band`` no
longer replaces it. It checks F and F_k of every update against the recipes
run block by block on the model's differences and against the study form in
integers, and it fits the loop gain as before. ``make evm_loop`` gives the
figures of the table above unchanged, among them 1.114 and 1.079 on the sweep
seeds. With ``+study=evm`` the controller of the model is driven by the band
estimate, so candidate (a) is formed in double precision from the bank record,
and the figures of the Results tables, which were taken with the split in the
loop, shift by up to a few hundredths of a dB. Candidate (a) gives 1.21 dB in
place of 1.18 dB for fairness in the large build.

Band estimate in the block
==========================

The block carries the band estimate, and its estimates and weights are
bit-exact to the model in every test. The table below gives the largest
estimate error of a run in dB and the largest EVM/budget spread, on the test
seeds (``make test``) and over the eight held-out seeds 6001 to 6008
(``make evm_seeds``). The spread of fairness is given for windows 16 to 19 and
for the windows after the swap, and that of fair_swap for the windows after
the swap on the ten sweep seeds
(``make sweep SWEEP_TESTS=fair_swap``), as the largest and the mean over the
seeds.

===========================  ===============  ===============  ===============  ===============
Run                          Large, spread    Large, error     Small, spread    Small, error
===========================  ===============  ===============  ===============  ===============
fairness, test seed          1.008 / 1.018    0.11 dB          1.011 / 1.016    0.15 dB
fairness, held-out seeds     1.027 / 1.023    0.20 dB          1.031 / 1.029    0.20 dB
fair_estimate, test seed     not checked      0.10 dB          not checked      0.10 dB
fair_estimate, held-out      not checked      0.16 dB          not checked      0.18 dB
fair_swap, sweep seeds       1.114, 1.077     not checked      1.079, 1.058     not checked
===========================  ===============  ===============  ===============  ===============

Every run meets the targets of 0.5 dB and 1.15. The largest spread of
fair_swap after the swap came on seed 3707 in the large build and on seed 4010
in the small build.

**************
Planted faults
**************

The planted faults are deliberate test bugs. Each is a one-line change to one
RTL line, and ``scripts/mutants.py`` applies it to a copy of the tree under
``build/mutants``, never to the design itself, and runs the copy against the
test named in its row of ``dv/mutants/mutants.tsv``. A fault is killed when
that test fails, and a stop by the cycle watchdog of the testbench counts as a
failure. A build error or a wall-clock time-out is not a kill.

The lines were drawn once with ``shuf`` on a fixed random source, half from
control logic and half from datapath logic, and each fault was taken from a
fixed list of operators. The table was committed before the first run. A row
leaves the table only when its fault does not build or its line is gone, and
later draws append rows on lines not yet drawn
(``python3 scripts/mutants.py draw --add N --kind data``). Rows that leave are
kept with the status ``no-build`` or ``line-gone``.

Outcome
=======

The outcome of the table is given below.

======================  =====  =======================================
Rows                    Count  Ids
======================  =====  =======================================
Drawn                   43     1 to 38, 55 to 59
Did not build           6      21, 24, 26, 27, 31, 58
Line gone               3      15, 19, 32
Killed                  32     All others
Proved equivalent       1      17
Waived                  1      13
Survived                0
======================  =====  =======================================

The four rows that did not build in the first run (21, 24, 26 and 27) were
datapath rows. Three stop Verilator with a width or range warning, which the
unit test makefiles treat as fatal, and one trips the elaboration check on the
interpolator latency. Rows 31 to 34 were drawn in their place. Row 31 did not
build either and row 35 was drawn for it.

Three lines were later rewritten. The tap sum of row 15 was split into parts
of at most 24 bits, the position cast of row 19 went with the new allocation
rules, and the carrier test of row 32 moved into kcf_fair_operand. One control
row (36) and two datapath rows (37 and 38) were drawn in their place and are
killed by the tests that the table names.

The weight loop was later split into kcf_fair_loop and kcf_fair_loop_dp. The
lines of rows 35 and 37 moved unchanged into kcf_fair_loop_dp, so their rows
now name that file and the new line numbers. Both rows were run again and
unit_fair still kills them.

The band estimate path added kcf_fair_band and the kcf_band units and moved
the lines of rows 7, 35, 36 and 37, whose rows now give the new line numbers.
Rows 55 to 58 were drawn from the band units alone, two from control and two
from datapath lines. Row 58 did not build, because the band unit test treats
the width warning of its shortened cast as fatal, and row 59 was drawn in its
place after the table was committed, and unit_fft kills it. Rows 1, 7, 35,
36 and 37, which name unit_fair or top_regs or lie in a changed file, were run
again against the new tests and are still killed.

Row 56 sets the reset value of the held-value write enable in kcf_band_fold
to 1, so a write still pending at a reset is carried out. The outputs cannot
show it, because block 0 after a reset reads zero in place of the held values
and rewrites every position before it is read again. The band unit test
therefore gained a directed case in which the last write before a reset is at
position 0 and the first push after the reset reads position 0. In both
builds the faulty write then meets that read and fails the assertion
a_write_behind_read of kcf_band_fold, while the outputs still match the model.

Reassigned tests
================

Four rows survived the test first named for their unit. Each is killed by the
test given in the table below.

===  =================================================  ==============  =============
Row  Fault                                              First test      Killed by
===  =================================================  ==============  =============
1    Reset of the slots-in-use register inverted, so    smoke           regs
     prototype write protection never acts
6    Commit applied on any complete pulse, so a weight  swap_in_flight  fair_corners
     update pulse applies a phantom commit
11   Bank hold of the previous pulse dropped            burst           reuse_stall
12   Slot of the last build kept write-protected after  smoke           proto_release
     no table or build uses it
===  =================================================  ==============  =============

Row 12 survived every existing test, so ``proto_release`` was written for it
from the prototype memory rules of the register map. Its stimulus was chosen
after reading the mutated line, while its expected values come from the
register map and the reference model. Note that a carrier move
alone does not expose the fault, because the next build already uses the new
slot. The test therefore ends with a commit of a table with no enabled carrier,
which needs no build, and then expects writes to both slots to succeed.

Equivalent rows
===============

Row 17 cannot change any output and is proved equivalent to the RTL with
eqy. Each proof reads the module alone with ``read_slang``, the RTL as
gold and the mutated copy as gate, and runs in both builds. The proofs are
listed in the table below.

===  ===============  ==============================================  ========
Row  Module           Fault                                           Proof
===  ===============  ==============================================  ========
17   kcf_synth_dp     Arithmetic shift of the tap offset made         m17.eqy
                      logical, on a sum cut to 8 bits
===  ===============  ==============================================  ========

``make mutants-eqy`` runs the proof in both builds and passes. As a check of the setup, the same eqy script run against row 11, which
a test kills, reports the designs as different.

Waiver
======

Row 13 sets the reset value of the stage 1 marker flop of kcf_cancel to 1. It
is waived because the flop is shifted out ahead of the first input beat while
the outputs are still masked, so no port can show it. It is the only waiver.

Run
===

``make mutants`` runs every active row, with half as many copies at a time as
the machine has cores, and prints the outcome of each row and then
``N passed, M failed`` for killed and surviving rows. It exits non-zero when an active row survives or does not build. The
equivalent, waived and no-build rows are listed but not run. The last full run
killed 28 of 28 active rows, before the band path was added. Since then only
rows 1, 7, 35 to 37 and 55 to 58 have been run, one copy at a time.

*********************
Gate-level simulation
*********************

The netlist that ``make synth`` writes is simulated in Icarus Verilog 13 with
the standard-cell models of the PDK (the RVT files and ``empty.v`` of
``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and with macro models written
for the block in ``dv/gate``. The cell models are functional and the runs have
zero delay, so they check the logic of synthesis and the reset, not timing.
The targets are run by hand, outside CI. Each fails when its netlist, a cell
model or a tool is missing. Each also stops with an error on an Icarus
release older than 13, which never clocks the flop models of the PDK, so that
every control output reads X even while reset is asserted.

Targets
=======

The targets and their inputs are given in the table below.

================  ============================================================
Target            Run
================  ============================================================
``gate-sim``      The top-level test ``smoke_short`` on the small netlist
                  ``GATE_NETLIST_SMALL``
``gate-x``        Reset from X on the small netlist
``gate-x-large``  Reset from X on the large netlist ``GATE_NETLIST_LARGE``
================  ============================================================

The small netlist defaults to ``build/syn-small/kcf_top.v``, as written by
``make synth SYN_BUILD=small``, and the large one to
``build/syn/kcf_top.v``.

Top-level test
==============

``gate-sim`` runs the C++ testbench of ``dv/tb`` against the netlist in
Icarus. The testbench and the reference model are compiled with g++ against
the port headers of ``dv/gate/link`` in place of those that Verilator writes.
Each evaluation of the ports is passed to ``vvp`` through two pipes, and
``dv/gate/kcf_gate_sim_tb.sv`` applies the inputs, lets the netlist settle for
one time unit and returns the outputs. The port drivers, the scoreboard and the
reference model are those of every RTL run, so every output beat and every
register read is checked bit for bit against the model alone. Every flop and
macro word starts at X, and reset is asserted for four cycles. The run also
fails on an X or Z at any of the following after reset is first asserted:

* a control output (``s_axis_tready``, ``m_axis_tvalid``, ``s_pwr_tready``,
  ``pready`` or ``pslverr``)
* ``m_axis_tdata`` or ``m_axis_tuser`` while ``m_axis_tvalid`` is high
* ``prdata`` in the cycle that completes a read

The test ``smoke_short`` (``dv/gate/kcf_gate_main.cpp``) is the smoke test cut
to what a gate-level run can afford. It programs the smoke carrier (100 MHz at
75 MHz, threshold 7 dB above the RMS, guard 16) and loads only that carrier's
prototype. It then commits, waits for ``PULSE_READY`` and checks the pulse
center. One window of ``GATE_BEATS`` beats (default 1024) follows with the
flush beats. The statistics registers are read once the first beat of the
window has left the block, and again at the end. The test needs at least one
started peak, and it runs on seed 101, as smoke does. It lasts about 3,500
cycles, against about 30,000 for smoke.

A Verilator build of the testbench around the small netlist was tried first
and did not finish. It was stopped after 32 minutes and 4.8 GB, still in the
module inlining pass, whose run time grows with the square of the instance
count. Keeping the cells as separate modules skips that pass, but the C++ of
such a build of an 11,282-cell unit netlist had not compiled after 15 minutes
on one core, against 69 s on two cores with the cells inlined. Icarus compiles
the small netlist in about 1.5 minutes and runs it at one to two cycles per
second, so the test is kept short instead.

Macro models
============

The models of the PDK do not fit this netlist (see Kohima-CFR Synthesis,
Timing and Layout, section Read data hold). ``fakeram7_256x32`` and
``fakeregfile_128x64`` are therefore modelled behind the pins of their liberty
views. The macros keep the
ASAP7 names, so the netlist binds to them unchanged. The models give a known
value only where the macro data sheet gives one. Their behaviour at a rising
clock edge is given in the table below.

=====================================  ====================  =================
Cycle                                  Stored word           Read data
=====================================  ====================  =================
Read                                   Unchanged             Word at the
                                                             address
No read                                Unchanged             X
Write                                  Write data, under     X (one-port)
                                       the mask in the
                                       register file
Read and write of one word on one      Write data            X
edge (register file)
Possible write, enable unknown         X at the address      X (one-port)
Possible write, address unknown        Every word X          X (one-port)
=====================================  ====================  =================

A word that has never been written reads X in both targets. The register file
reports the first read and write of one word on one edge.

Reset from X
============

The Icarus testbench ``dv/gate/kcf_gate_x_tb.sv`` starts the netlist with every
flop and macro word at X. All inputs are held idle and ``m_axis_tready`` is
high. Reset is asserted for 8 cycles and released, and the testbench then runs
200 cycles. The outputs are sampled at every falling clock edge against the
rules below. The test passes when no sample breaks a rule.

* While reset is asserted and until two rising edges after its release,
  ``s_axis_tready``, ``m_axis_tvalid``, ``s_pwr_tready`` and ``pready`` are 0.
* From the first cycle after that, ``s_axis_tready``, ``m_axis_tvalid``,
  ``s_pwr_tready``, ``pready`` and ``pslverr`` are all 0 or 1, never X or Z.
* In the same cycles ``s_axis_tready`` and ``s_pwr_tready`` are 1 and
  ``m_axis_tvalid`` is 0, because no beat has been sent.

Results
=======

The small netlist of ``make synth SYN_BUILD=small`` was made again from RTL
commit 7e4d792, which carries the band estimate path, and ``make gate-x`` and
``make gate-sim`` passed on it. That netlist has 493,749 cells, among them 52
``fakeram7_256x32`` and 8 ``fakeregfile_128x64`` macros. ``gate-x`` took
2 min 19 s. ``gate-sim`` checked 1,600 output beats bit-exact over 4,053
cycles, with 8 peaks started in the first iteration and an error against the
double-precision model of 86.6 dB below signal power, and took 29 min 11 s to
run. The longer run comes from the flush of N + 576 beats. The large netlist
has not been made again with that path.

The earlier runs below used the netlists written by ``make synth
SYN_BUILD=small`` and ``make synth`` from RTL commit
``91c512c392a67762aaf05c188d8b1aa5988e4e88``.
The small netlist has 449,099 cells, among them 52 ``fakeram7_256x32`` and 4
``fakeregfile_128x64`` macros, and the large one 1,049,514 cells with 104 and
10 of them. Neither has another macro type. The tool was Icarus Verilog 13.0, and the testbench
was compiled with g++ 12. The machine was shared with layout and synthesis
runs, so the times are those of a loaded machine. The results are given in
the table below.

=================  ===================================  ===========================
Run                Result                               Wall time, peak memory
=================  ===================================  ===========================
``gate-sim``       Pass. 1040 output beats bit-exact,   32 min 30 s, of which 67 s
                   4 peaks started, all register reads  to compile the netlist and
                   as the model predicts, 3,493 cycles  31 min 22 s to run. 5.5 GB
                                                        at the peak
``gate-x``         Pass. Every control output known,    3 min 51 s, of which 72 s
                   and the ports open, in all 200       to compile. 5.5 GB at the
                   cycles after the release             peak
``gate-x-large``   Pass. Every control output known,    7 min 10 s, of which
                   and the ports open, in all 200       149 s to compile. 12.6 GB
                   cycles after the release             at the peak
=================  ===================================  ===========================

The error of the ``gate-sim`` output against the double-precision model was
95.9 dB below signal power. The testbench and the model took 162 s to compile
with g++ in one job, on top of the time in the table.

As a check of the testbench itself, a stand-in top level with one output left
at X failed ``gate-x`` in every cycle after the release. ``smoke_short`` was
also run on the netlist of RTL commit
``05555286672d5e386481449538ac9e13540a4589``, which predates the pulse-write,
peak-rule and estimator changes that the reference model follows. It matched
the first 958 output beats and failed at beat 958, one LSB off in I, after
3,272 cycles and 47 minutes.

What was not run
================

No test other than ``smoke_short`` and the reset checks ran on a netlist, and
only the reset check ran on the large netlist. There was no simulation with back-annotated
delays.
