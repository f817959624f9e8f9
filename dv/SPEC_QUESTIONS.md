# Specification Questions

Open points found while writing the tests. Each names the reading that the
tests use until the specification settles it.

## Top-level testbench

1. **Window length for the targets.** The fairness target counts windows but
   does not fix their length. The tests use one OFDM symbol per window
   (16384 beats in both builds), so that each window's EVM is measured on
   whole symbols.
2. **PROTO_DATA wait.** The register access rules say that a PROTO_DATA
   access "waits for an idle cycle of the prototype memory port (at most four
   cycles)". The tests read this as at most four wait cycles, so pready comes
   in the fifth access cycle at the latest. The block takes three wait cycles
   with the port idle and four during a pass, which breaks the other reading
   of four access cycles.
3. **Reference of the PAPR target.** The threshold is set 7 dB above the RMS
   of the input, while the PAPR of the output is measured against the mean
   power of the output, which cancellation lowers by about 0.07 dB with
   carriers that fill the band. The tests compare the measured PAPR with
   7.0 dB.

## Reference model

1. **Bank free cycle.** The specification defines a free bank by the
   reservations and the allocation stages, but it does not give the pipeline
   step of an assignment relative to the beat of its peak, so the first cycle
   of a pass that waits for its bank is known only to a few beats. The model
   flags a window start near the resulting completion.
2. **Refused PROTO_DATA read.** The data of a PROTO_DATA read that is refused
   for a slot beyond the build is not given. The model expects zero.
3. **Short window flag.** It is not stated whether the event of
   FLAGS.SHORT_WINDOW is the acceptance of the marker or its entry into the
   pipeline. The model accepts the flag from the second cycle after the
   acceptance to the fourth cycle after the entry.
4. **Writes beside a window start.** Settled: a window start now holds in
   the register file from the cycle after it, so there is no cycle in which
   the commit is taken but CTRL.COMMIT still reads 1. A commit or shadow
   write whose access cycle is the window start finds the commit pending, and
   a later one does not. The model decides every write on the register file
   of its access cycle, as the STATS_CLEAR rule implies, and flags such a
   write only where a stall leaves the cycle of the window start open.
5. **Publication and statistics clear.** Settled: a publication shows to
   reads whose setup cycle is the cycle after the publishing step, and a
   STATS_CLEAR whose access cycle is that step meets it. The model follows
   the new text, and failure F6 is closed.
6. **Report of a window that is not measured.** Updates and commits read
   the latest report "taken as the report of a window". The model matches
   reports to every window, measured or not, so a report of a window without
   a bank also counts.
7. **Length of an update that moves nothing.** Settled: an update that only
   writes the estimates runs until the cycle in which they show, and a commit
   or a moving update runs until the cycle before its weights show. A waiting
   update starts in the cycle after that, and the model follows.
8. **Update beside a waiting pulse.** Settled: an update that moves the log
   weights abandons a complete pulse in the same way as a commit. The model
   abandons it at the update start.
9. **FAIR_ registers while the loop runs.** The cycle in which the loop
   samples FAIR_STEP, FAIR_FLOOR and FAIR_CEILING is not given. The model
   samples them at the update start or the commit request and flags a write
   while an update or a commit placement is pending or running.
10. **Commit request beside a window start.** The commit request comes in
    cycle a + 1, while window starts see the commit only from a + 2. When a
    window start in cycle a + 1 takes a complete pulse of an update, it is not
    stated whether the request abandons that pulse, which would leave the
    window on its previous bank. The model lets the window take the pulse and
    flags the case as a hazard.
