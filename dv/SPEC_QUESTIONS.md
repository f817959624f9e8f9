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
3. **Events in one cycle.** The order is not stated for an APB write that
   completes in the same cycle as a stream or power transfer (for example
   CTRL.COMMIT with a window's first beat, or CTRL.STATS_CLEAR with a
   publication). The tests hand them to the model in the order APB, power,
   stream, and they rely on the model to flag such a case as open.
4. **Window length for the targets.** The fairness target counts windows but
   does not fix their length. The tests use one OFDM symbol per window
   (16384 beats in both builds), so that each window's EVM is measured on
   whole symbols.

## Reference model

1. **Window start cycle.** The section on windows fixes a window's context
   when its first beat is accepted, the section on builds counts a window
   start from the cycle in which that beat enters the pipeline, and the
   register section shows the start from the second cycle after the
   acceptance at the latest. These differ when the output stalls. The model
   takes the cycle after the acceptance as the start, shows it to reads from
   the second cycle after the acceptance, and flags a hazard when a stall
   could move the start across a commit or a pass completion.
2. **Empty commit beside a window start.** The section on builds counts a
   commit from cycle a + 2 on, while the table of simultaneous events takes
   a commit that needs no build at a window start in the same cycle. The
   model applies a + 2 and flags a window start in cycle a + 1 as a hazard.
3. **Bank free cycle.** The specification defines a free bank by the
   reservations and the allocation stages, but it does not give the pipeline
   step of an assignment relative to the beat of its peak, so the first cycle
   of a pass that waits for its bank is known only to a few beats. The model
   flags a window start near the resulting completion.
4. **PULSE_READY after a second commit.** The cycle in which a commit clears
   STATUS.PULSE_READY of a complete pulse that it abandons is not given. The
   model accepts either value in cycles a + 3 and a + 4.
5. **PROTO_DATA beyond the build.** A read with a slot number beyond the
   build returns ``pslverr``. The model returns zero, leaves PROTO_ADDR
   unchanged and sets FLAGS.PROTO_REFUSED.
6. **Flag cycles.** The cycles from which FLAGS.SIDEBAND_INDEX (after the
   power transfer) and FLAGS.SHORT_WINDOW (after the acceptance of the
   marker) show are not given. The model accepts either value in the second
   and third cycle after the event.
7. **Residual overs without a bank.** The count depends only on the enable
   bit of the window. A window with the enable bit set and no valid bank
   still counts its residual overs in the model.
