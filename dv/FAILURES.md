# Failures Against the Specification

Each case below was seen at the ports of kcf_top by a top-level test and
checked against the specification before it was written down. Cycles are
counted in rising clock edges from the start of the run.

## F5 A second commit while a commit is pending is ignored

Closed: the specification now says that such a write has no effect.

## F6 A publication of statistics shows one cycle early

Closed: the specification now shows a publication to reads whose setup cycle
is the cycle after the publishing step, and a STATS_CLEAR whose access cycle
is that step meets the publication. ``edge_cycles`` checks the new rule.

## F7 A window start shows one cycle early

Closed: the specification now shows a window start to reads whose setup cycle
is the cycle after the window start. ``edge_cycles`` checks the new rule.

## F8 Commit weights and pulse one cycle early

- Top-level tests: ``proto_reads`` (large build, seed 1717) stops on the
  CAR_WEIGHT[0] read in cycle 10003 (expected 0xAAAC, observed 0x10000), and
  the small build in cycle 8899 in the same way. An earlier version of
  ``latency_all`` (large build, seed 1818) met the same fault on a STATUS read
  in cycle 28607 (expected 0x3, observed 0x5).
- Stimulus (``proto_reads``): a three-carrier table is in force and no update
  runs. A commit of two of the carriers has its CTRL write in access cycle
  a = 8758 (C_N = 1243), and CAR_WEIGHT[0] is read with its setup cycle in
  a + 1 + C_N = 10002.
- Expected: the old weight 0xAAAC, because the new weights appear in cycle
  a + 2 + C_N.
- Observed: the new weight 0x10000.
- Stimulus (``latency_all``, earlier version): a commit of three carriers has
  its CTRL write in access cycle a = 25822 while an update that started in
  cycle 25394 runs, and the target bank is free. STATUS is read with its
  setup cycle in a + 11 + C_N + 510 N = 28606.
- Expected: 0x3 (BUILDING), because PULSE_READY is set in cycle
  a + 12 + C_N + 510 N. Observed: 0x5 (PULSE_READY).
- Specification: "the commit request is made in cycle a + 2, and the placed
  log weights and all linear weights appear together in cycle a + 2 + C_N"
  (Timing, carrier weights) and the build timing table (STATUS.PULSE_READY is
  set in cycle a + 12 + C_N + 510 N). Both observations fit a normalization
  one cycle shorter than C_N.
