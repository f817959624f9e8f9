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

Closed: the specification now makes the commit request in cycle a + 1, so the
weights of a commit appear in cycle a + 1 + C_N. ``proto_reads`` checks the new
cycles in both builds.
