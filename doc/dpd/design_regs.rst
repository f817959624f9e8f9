..
   ============================================================================
   design_regs.rst
   Register unit of the DPD block
   ============================================================================

##############
Register Unit
##############

.. sectnum::
   :depth: 2

*********
Structure
*********

``kcf_dpd_regs`` is the APB4 slave of the block. It holds the control,
capture and alignment settings in flops, reaches the shadow tables and branch
settings through the request port of ``kcf_dpd_lut``, and reads the capture
RAMs through the read port of ``kcf_dpd_obs``. The submodule
``kcf_dpd_stats`` holds the four statistics counters and the interrupt status,
mask and output. The behaviour seen at the bus is specified in the document
Kohima DPD Actuator Registers.

The unit has the ports of the table below, besides ``clk``, ``rst_n`` and the
APB signals.

=================  =====  ====================================================
Port               Dir    Content
=================  =====  ====================================================
``bypass``         out    CTRL.BYPASS, sampled by the envelope tap
``lut_req``        out    Table and setting accesses and swaps, one cycle
``lut_rsp``        in     Response one cycle after the request
``lut_status``     in     Bank in force and pending swap
``swap_done``      in     One cycle per accepted swap
``saturated``      in     Per lane, output sample limited
``sat_valid``      in     A real output beat enters the output slice
``cap_cfg``        out    Capture settings, TX_TAP included
``cap_cmd``        out    Arm, disarm and software trigger, one cycle
``cap_status``     in     Capture state and its done and abort pulses
``align_cfg``      out    Alignment settings
``align_start``    out    One cycle, accepted CMD.ALIGN
``align_status``   in     Busy, completion pulse and result
``write_back``     in     Composed capture settings, one cycle
``cap_rd_req``     out    Capture RAM read, beat address
``cap_rd_rsp``     in     Both RAM beats, RD_LAT cycles later
``irq``            out    Interrupt, a flop output
=================  =====  ====================================================

**********
Transfers
**********

A transfer is decoded in its setup cycle. The address selects one register
code of an enumeration, and the checks that need only the address, the
strobes and the write data (unmapped address, write to a read-only register,
strobe clear, more than one command bit, ALIGN_RANGE limits) give one error
flag. The code, the flag, the write data and the table and capture indices
are registered, so the first access cycle works from flops and from the state
of the other units in that cycle. The checks that depend on that state are
made there, and so every refusal and every write uses one cycle for its
decision. The transfer states are given in the table below.

===========  ================================================================
State        Meaning
===========  ================================================================
Idle         No transfer, or the setup cycle of the next one
Access       First access cycle. A register access completes here.
Table        Response cycle of the table unit
Capture      Waits RD_LAT cycles for the capture RAM
===========  ================================================================

Because the request to the table unit comes from registered fields in the
access cycle and the response is registered in that unit, the table path adds
one wait cycle and no combinational path from ``paddr`` to the tables. The
capture read request is gated by the busy check of the access cycle, so a read
never reaches the RAM port while the capture unit is armed or capturing or the
alignment unit owns the port. Read data of a register access is selected in
the access cycle from the registered code.

The table request has registers of its own, loaded in the setup cycle of a
table transfer. Only its valid is reset, so a reset near a clock edge can cut a
table write short but never changes its operation, branch, entry, component or
data. These registers drive only the request, so none of them reaches
``pready``, ``pslverr`` or a command output.

The table unit refuses a write while a swap is pending and a swap with an
unwritten entry in an enabled branch, and its response does not say which. The
unit registers ``lut_status.pending`` in the request cycle, which is the flop
the table unit decides on, and sets SWAP_REFUSED and ERROR only for a refused
swap that met no pending swap.

**********************
Alignment and capture
**********************

``align_start`` sets a flag that stays high until ``align_status.done``.
ALIGN_BUSY is this flag or ``align_status.busy``, so the locks on the capture
and alignment settings cover the whole run even if the busy output of the
alignment unit started later than the cycle after the command. The result is
copied into the unit at the completion pulse, so ALIGN_LAG, ALIGN_GAIN_I,
ALIGN_GAIN_Q and ALIGN_METRIC do not depend on when the alignment unit
changes its result outputs. The write-back loads the capture settings with
priority over an APB write, and an assertion checks that the two never meet.

CMD.DISARM passes the same one-hot check as the other command bits and has no
state check, so it is never refused. It leaves on ``cap_cmd.disarm`` in the
access cycle. The capture unit shows state Idle from the next cycle, and the
next transfer has its access cycle at least one cycle after that, so its busy
check already sees the unit disarmed. The capture settings, TX_TAP and the
capture window are then open again without a reset.

**********
Statistics
**********

Each 32-bit counter is held as two 16-bit halves and a carry flop, as in the
CFR block. The low half adds the events of the cycle, its carry waits one
cycle in its own flop and enters the high half at the next add, so no adder is
wider than 17 bits. The value (high + carry) 2^16 + low is exact in every
cycle, and the read path forms it with a 16-bit increment. A counter goes to
2^32 - 1 and stays there when high + carry is all ones and the low half
overflows. A clear in the same cycle as an event wins.

The interrupt flop takes the OR of the next status and the next mask, so
``irq`` equals the OR of IRQ_STATUS AND IRQ_MASK in every cycle and is still a
flop output.

**********
Assertions
**********

The concurrent assertions at the end of both modules are listed in the table
below.

=================================  ===========================================================
Assertion                          Checks
=================================  ===========================================================
APB protocol                       Enable with select, setup then access, held access, stable
                                   transfer, ready only in access, error with ready, read data
                                   only in a successful read, at most RD_LAT wait cycles
``a_lut_response``                 A table response one cycle after each request, and none
                                   without one
``a_lut_write_refused_pending``    A refused table write met a pending swap
``a_lut_branch_range``,            Requests carry a branch and an entry of the build
``a_lut_entry_range``
``a_lut_request_access``,          The request is valid only in the access cycle of a table
``a_lut_request_copy``,            transfer, its fields match the transfer and hold through
``a_lut_request_held``             the response
``a_capture_response``             Capture read data RD_LAT cycles after the request
``a_capture_idle``                 No capture read while armed, capturing or aligning
``a_one_command``                  At most one command or table request per cycle
``a_disarm_never_refused``         A CMD.DISARM that passed the setup checks is accepted
``a_disarm_frees_capture``         ARMED and CAPTURING are clear in the cycle after a disarm
``a_align_start_valid``            An alignment starts only on a valid capture
``a_write_back_alone``             A write-back never meets an APB write of the same registers
``a_settings_stable``              The capture settings hold while a capture or alignment runs
``a_irq_level``                    ``irq`` equals the OR of status AND mask
``a_split_no_overflow``            High half plus carry of a counter never overflows
``a_saturated_monotonic``          A count never falls except on a clear
=================================  ===========================================================

*******
Results
*******

The unit was linted alone with ``verilator --lint-only -Wall`` and
``slang --quiet -Werror`` in both builds, with no warning.

The results of ``make synth-unit-kcf_dpd_regs`` are given in the table below,
at the slow corner with a clock of 2034 ps and 500 ps of input and output
delay on every port.

=======  =====  ===========  ==========  ===========================================
Build    Cells  Area (um2)   WNS (ps)    Worst path
=======  =====  ===========  ==========  ===========================================
Large    2559   371.8        +601.4      ``align_status`` to ``prdata``
Small    2337   339.8        +667.3      ``align_status`` busy to ``align_start``
=======  =====  ===========  ==========  ===========================================

The large row was measured on the present RTL and the small row before the
disarm command and the table request without reset.

The worst paths run from an input port to an output port through the busy
check of the access cycle, and the 1000 ps of port delay is most of them.
