# Failures Against the Specification

Each case below was seen at the ports of kcf_top by a top-level test and
checked against the specification before it was written down. Cycles are
counted in rising clock edges from the start of the run.

## F5 A second commit while a commit is pending is ignored

Closed: the specification now says that such a write has no effect.
