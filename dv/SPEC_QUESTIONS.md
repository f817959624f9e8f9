# Specification Questions

Open points found while writing the tests. Each names the reading that the
tests use until the specification settles it.

## Top-level testbench

1. **Prototype energy.** The requirements describe E_k as the in-band energy
   of the prototype, while the section on prototype energy defines
   SLOT_ENERGY as the whole energy of one phase. For a 20 MHz prototype at
   983.04 Msps the two differ by about 0.3 dB, which matters against the
   0.5 dB target of the EVM estimate. The tests program the value of the
   formula in the specification.
2. **Report length.** A power report has one beat per carrier, but it is not
   stated whether that means every carrier of the build or only the enabled
   ones. The tests send one beat per carrier of the build, in index order,
   with zero power for carriers that carry no signal.
3. **Window length for the targets.** The fairness target counts windows but
   does not fix their length. The tests use one OFDM symbol per window
   (16384 beats in both builds), so that each window's EVM is measured on
   whole symbols.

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
4. **Writes beside a window start.** CTRL.COMMIT reads 1 until the second
   cycle after the window start that takes the commit. It is not stated
   whether a commit or shadow write whose access cycle lies between the two
   counts the commit as pending. The model flags such a write as a hazard and
   otherwise decides every write on the register file as it holds in the
   access cycle.
5. **Publication and statistics clear.** The model reads "shows from the
   second cycle after the pipeline step" as reads whose setup cycle is that
   cycle or later, like a window start. A STATS_CLEAR write and a
   publication meet in one cycle when the access cycle of the write is the
   cycle after the step. The block shows the publication one cycle earlier
   (failure F6).
6. **Report of a window that is not measured.** Updates and commits read
   the latest report "taken as the report of a window". The model matches
   reports to every window, measured or not, so a report of a window without
   a bank also counts.
7. **Length of an update that moves nothing.** An update that only writes
   the estimates is taken to keep the loop busy for C_U cycles like any
   other update, which delays a later update start. The model also takes the
   loop as free from the cycle in which the weights of a commit or an update
   appear, so a waiting update starts in that cycle.
8. **Update beside a waiting pulse.** When an update that moves the log
   weights starts while the pulse of an earlier build waits for a window
   start (possible only after an overrun), the model abandons that pulse at
   the update start, as a commit would.
9. **FAIR_ registers while the loop runs.** The cycle in which the loop
   samples FAIR_STEP, FAIR_FLOOR and FAIR_CEILING is not given. The model
   samples them at the update start or the commit request and flags a write
   while an update or a commit placement is pending or running.
