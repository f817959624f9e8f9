# Failures Against the Specification

Each case below was seen at the ports of kcf_top by a top-level test and
checked against the specification before it was written down. Cycles are
counted in rising clock edges from the start of the run.

## F5 A second commit while a commit is pending is ignored

Closed: the specification now says that such a write has no effect.

## F6 A publication of statistics shows one cycle early

- Top-level tests: earlier versions of ``stats_windows`` (large build, seed
  2020: ACCEPTED_TOTAL[0] read in cycle 50252, expected 0xE, observed 0x0) and
  of a probe of the clear edge (small build: WINDOW_COUNT expected 1, observed
  2). The publication probes of ``edge_cycles`` cover the case once F7 is
  fixed.
- Stimulus (``stats_windows``, small build, seed 2020, in an earlier version
  of the test): clean flow, no stall. The step that publishes window 5 (the
  step that takes input beat b + N + 4, with b the first beat of window 6) is
  in cycle s = 49680, and a CTRL write of 0x2 (STATS_CLEAR) has its access
  cycle in the same cycle s.
- Expected: the clear holds from cycle s + 1 and the publication from cycle
  s + 2, so the publication comes after the clear. The _TOTAL registers then
  hold the counts of window 5 (ACCEPTED_TOTAL[0] = 8) and WINDOW_COUNT is 1.
- Observed: ACCEPTED_TOTAL[0] reads 0 in cycle 49693, so the publication
  holds from cycle s + 1 at the latest and meets the clear in one cycle.
- Specification: "A publication of statistics shows from the second cycle
  after the pipeline step that makes it." (Simultaneous events), read like
  the window start in the sentence before it, as reads whose setup cycle is
  s + 2 or later. If the sentence means reads whose access cycle is s + 2, or
  if the four pipeline steps count the step that takes beat b + N, the block
  is right and the model changes (model question 5).

## F7 A window start shows one cycle early

- Top-level test: ``edge_cycles`` (large build, seed 2121) stops on the
  ACT_THRESHOLD read in cycle 13113 (expected 0x4000, observed 0x4001). The
  small build fails the same way in cycle 12551.
- Stimulus: clean flow, no stall. A commit that changes only DP_THRESHOLD
  (0x4000 to 0x4001) is complete, and the first beat of the next window is
  accepted in cycle t - 1, so the window starts and takes the commit in
  cycle t = 13111. ACT_THRESHOLD is read with its setup cycle in t + 1.
- Expected: the read returns 0x4000, because the window start shows only to
  reads whose setup cycle is t + 2 or later.
- Observed: the read returns 0x4001.
- Specification: "A window start shows in CTRL, STATUS, FLAGS and the ACT_
  registers to reads whose setup cycle is the second cycle after the window
  start or later." (Simultaneous events). The block matches the earlier text
  ("from the second cycle after the acceptance of its first beat at the
  latest"), which the specification no longer has. F6 is the same step for
  the statistics.

## F8 Commit weights and pulse one cycle early

- Top-level tests: ``proto_reads`` (large build, seed 1717) stops on the
  CAR_WEIGHT[0] read in cycle 10003 (expected 0xAAAC, observed 0x10000), and
  ``latency_all`` (large build, seed 1818) stops on the STATUS read in cycle
  28607 (expected 0x3, observed 0x5). The small build fails the same way.
- Stimulus (``proto_reads``): a three-carrier table is in force and no update
  runs. A commit of two of the carriers has its CTRL write in access cycle
  a = 8758 (C_N = 1243), and CAR_WEIGHT[0] is read with its setup cycle in
  a + 1 + C_N = 10002.
- Expected: the old weight 0xAAAC, because the new weights appear in cycle
  a + 2 + C_N.
- Observed: the new weight 0x10000.
- Stimulus (``latency_all``): a commit of three carriers has its CTRL write in
  access cycle a = 25822 while an update that started in cycle 25394 runs
  (the request abandons it before u + C_U). The target bank is free. STATUS
  is read with its setup cycle in a + 11 + C_N + 510 N = 28606.
- Expected: 0x3 (BUILDING), because PULSE_READY is set in cycle
  a + 12 + C_N + 510 N. Observed: 0x5 (PULSE_READY).
- Specification: "the commit request is made in cycle a + 2, and the placed
  log weights and all linear weights appear together in cycle a + 2 + C_N"
  (Timing, carrier weights) and the build timing table (STATUS.PULSE_READY is
  set a + 12 + C_N + 510 N). Both observations fit a normalization one cycle
  shorter than C_N.
