..
   ============================================================================
   registers.rst
   DPD actuator register map and access rules
   ============================================================================

####################################
Kohima DPD Actuator Registers
####################################

.. sectnum::
   :depth: 2

******
Access
******

Access types
============

The registers sit on an APB4 slave with a 16-bit byte address. Every register
is 32 bits wide and word aligned. The access types used in the map are given in
the table below.

======  ===========================================================================
Type    Meaning
======  ===========================================================================
RO      Read only. A write returns ``pslverr`` and changes nothing.
RW      Read and write.
SH      Shadow bank, read and write. A write while a swap is pending returns
        ``pslverr`` and changes nothing.
WO      Command, write only. A read returns zero.
======  ===========================================================================

Every write must have all four ``pstrb`` bits set. A write with any strobe
clear returns ``pslverr`` and changes nothing. An access to an address that is
not in the map returns ``pslverr``, a read of it returns zero, and a write
changes nothing. Reserved bits read as zero and ignore writes. ``pprot`` is
ignored, and so is ``pstrb`` on a read. An address with bit 1 or bit 0 set is
not in the map. A write that returns ``pslverr`` never changes any state.
``prdata`` is zero in every cycle except the one that completes a read without
``pslverr``.

Transfer timing
===============

The first access cycle of a transfer is the cycle after its setup cycle. Every
transfer acts in its first access cycle, called cycle a below. A read returns
the value that the register or entry holds in cycle a. A write takes effect at
the end of cycle a, so a read whose first access cycle is a + 1 or later
returns the new value, and an output of the register unit such as the bypass
setting changes in cycle a + 1. Where the interface specification times an
effect from the cycle of a write (Table banks, Bypass), that cycle is cycle a.
Every check that depends on the state of the block, for example on a STATUS
bit, uses the state in cycle a. A transfer whose setup cycle lies in the reset
window, before the first cycle in which the ports accept transfers, is taken
in that first cycle as if it were its setup cycle, so its cycle a is the cycle
after it.

The number of wait cycles of each kind of access is given in the table below.
``pready`` is high in cycle a plus the number of wait cycles.

=============================================  ===========  ================================
Access                                         Wait cycles  Response
=============================================  ===========  ================================
Register, including WO registers               0            Register unit
BRANCH[b], TABLE[b][k].I or .Q                 1            Table unit, request in cycle a
CMD with SWAP set                              1            Table unit, request in cycle a
CAP_TX[n] or CAP_OBS[n] read                   2            Capture RAM, request in cycle a
Any access refused by the register unit        0            Register unit
=============================================  ===========  ================================

The register unit refuses an access for its address, its type, its strobes or
the value written, and for the state checks of the section Refused accesses. A
refusal by the table unit (a shadow write or a swap that is not accepted)
comes with the response, so such an access has one wait cycle. The most wait
cycles of any access is therefore two.

************
Register map
************

Map
===

The map is given in the table below. B is the number of branches of the build.
Addresses of branches beyond the build are unmapped.

====================  ===================  ======  ============  ==============================================
Address               Name                 Type    Reset         Content
====================  ===================  ======  ============  ==============================================
0x0000                ID                   RO      0x4B445002    Block identification and version
0x0004                BUILD                RO      see below     Build parameters
0x0008                LATENCY              RO      24            Latency in beats
0x0010                CTRL                 RW      0x1           Bit 0 BYPASS, bit 1 TX_TAP
0x0014                CMD                  WO      0             Bit 0 SWAP, bit 1 ARM, bit 2 TRIGGER,
                                                                 bit 3 ALIGN, bit 4 STATS_CLEAR,
                                                                 bit 5 DISARM
0x0018                STATUS               RO      0             State, see below
0x0020                IRQ_STATUS           RO      0             Interrupt status, see below
0x0024                IRQ_MASK             RW      0             Bit m enables interrupt status bit m
0x0028                IRQ_CLEAR            WO      0             Writing 1 to bit m clears status bit m
0x0030                STAT_SATURATED       RO      0             Saturated output samples, saturating count
0x0034                STAT_CAPTURES        RO      0             Completed captures, saturating count
0x0038                STAT_ABORTS          RO      0             Aborted captures, saturating count
0x003C                STAT_SWAPS           RO      0             Accepted swaps, saturating count
0x0040 + 4b           BRANCH[b]            SH      0             Bit 0 ENABLE, bits 6 to 4 DATA_DELAY,
                                                                 bits 10 to 8 ENV_DELAY, of the shadow bank
0x0100                CAP_CTRL             RW      0             Bits 1 to 0 TRIGGER_SOURCE
0x0104                CAP_LEVEL            RW      0xFFFF        Bits 15 to 0 amplitude level, LSB 2^-16
0x0108                CAP_DELAY            RW      0             Bits 9 to 0 integer delay D, samples,
                                                                 bits 21 to 16 fraction, 1/64 sample
0x010C                CAP_GAIN_I           RW      0x10000       Bits 17 to 0 observation gain I, Q2.16
0x0110                CAP_GAIN_Q           RW      0             Bits 17 to 0 observation gain Q, Q2.16
0x0140                ALIGN_CTRL           RW      0             Bit 0 WRITE_BACK
0x0144                ALIGN_RANGE          RW      0x00400000    Bits 10 to 0 first lag, signed,
                                                                 bits 25 to 16 lag count, 3 to 512
0x0148                ALIGN_FLOOR          RW      0x1000        Bits 15 to 0 metric floor, Q0.16
0x0150                ALIGN_LAG            RO      0             Bits 10 to 0 integer lag, signed,
                                                                 bits 21 to 16 fraction, 1/64 sample
0x0154                ALIGN_GAIN_I         RO      0             Bits 17 to 0 residual gain I, Q2.16
0x0158                ALIGN_GAIN_Q         RO      0             Bits 17 to 0 residual gain Q, Q2.16
0x015C                ALIGN_METRIC         RO      0             Bits 15 to 0 normalized peak metric, Q0.16
0x4000 + 0x400 b      TABLE[b][k].I        SH      none          Bits 17 to 0 entry k of branch b, I, Q2.16,
  + 8 k                                                          k from 0 to 64
0x4004 + 0x400 b      TABLE[b][k].Q        SH      none          Bits 17 to 0 entry k of branch b, Q, Q2.16
  + 8 k
0x8000 + 4 n          CAP_TX[n]            RO      none          Transmit capture sample n, 0 to 4095
0xC000 + 4 n          CAP_OBS[n]           RO      none          Observation capture sample n, 0 to 4095
====================  ===================  ======  ============  ==============================================

A table entry reads back sign-extended to 32 bits. A capture word holds one
sample in the sample format, I in bits 15 to 0 and Q in bits 31 to 16. Every
other signed field (the Q2.16 gains and the lags) reads back in its own bits
with zeros above, as any field does.

Identification
==============

ID reads 0x4B445002 and LATENCY reads the latency N of the build in beats. The
BUILD register holds the build parameters in the fields of the table below.

=======  =====================================
Bits     Field
=======  =====================================
3:0      Samples per beat
11:4     Branches
15:12    Maximum delay (7)
=======  =====================================

BUILD reads 0x000070C2 in the large build and 0x00007081 in the small build.

STATUS
======

The STATUS register holds the state bits of the table below.

=====  ==================  =========================================================
Bit    Field               Meaning
=====  ==================  =========================================================
0      ACTIVE_BANK         Bank in force for beats entering the envelope tap
1      SWAP_PENDING        A swap is pending
2      SWAP_REFUSED        The last swap command was refused
4      ARMED               The capture unit is armed and waits for a trigger
5      CAPTURING           A capture runs
6      CAPTURE_VALID       The captures hold a complete capture not yet aligned
7      CAPTURE_ABORTED     The last capture was aborted
8      ALIGN_BUSY          An alignment runs
9      ALIGN_VALID         The alignment registers hold a result
10     ALIGN_NOT_FOUND     The last result was not found
=====  ==================  =========================================================

ACTIVE_BANK and SWAP_PENDING follow the rules of the document Kohima DPD
Actuator Interface Specification, section Table banks. ARMED, CAPTURING,
CAPTURE_VALID and CAPTURE_ABORTED show the state of the capture unit in cycle
a, as the document Kohima DPD Actuator Capture, section Capture states,
defines it. The other bits are set and cleared as the section Register
descriptions gives.

Interrupts
==========

The IRQ_STATUS register holds the interrupt status bits of the table below.
Each is set by its event and cleared through IRQ_CLEAR. ``irq`` is high while
any bit of IRQ_STATUS with its IRQ_MASK bit set is 1.

=====  ==================  =========================================================
Bit    Interrupt           Set when
=====  ==================  =========================================================
0      CAPTURE_DONE        A capture completed
1      ALIGN_DONE          An alignment completed, found or not
2      ERROR               A swap was refused, a capture was aborted, or an
                           alignment was not found
=====  ==================  =========================================================

A status bit reads 1 from the cycle after its event, and the cycle of each
event is given in the section Event cycles. ``irq`` comes from a flop that
takes the next status and mask, so in every cycle ``irq`` equals the OR of
IRQ_STATUS AND IRQ_MASK as a read in that cycle would return them. A write of
IRQ_CLEAR or IRQ_MASK in cycle a therefore acts on ``irq`` in cycle a + 1.

*********************
Register descriptions
*********************

CTRL, CMD and STATUS
====================

CTRL.BYPASS (reset 1) sets the bypass tag that beats take at the envelope tap,
and CTRL.TX_TAP (reset 0) selects the transmit tap of the capture, 0 for the
actuator input and 1 for the actuator output.

CMD carries one command per write. A write with none of bits 5 to 0 set does
nothing and returns no error, and a write with more than one set returns
``pslverr`` and changes nothing. The commands are given in the table below.

===========  ===============================================================================
Bit          Command
===========  ===============================================================================
SWAP         Makes the shadow bank the bank in force (Interface Specification, section
             Table banks). It has one wait cycle.
ARM          Arms the capture unit (Capture, section Arming).
TRIGGER      Software trigger of the capture unit (Capture, section Triggers). It is
             never refused.
ALIGN        Starts an alignment of the valid capture (Alignment).
STATS_CLEAR  Clears the four statistics registers.
DISARM       Returns the capture unit from state Armed or Capture to state Idle (Capture,
             section Disarming). It is never refused.
===========  ===============================================================================

The documents named in the table are the Kohima DPD Actuator documents of
those titles. Each command reaches its unit in cycle a.

A swap that the table unit refuses returns ``pslverr`` in its second access
cycle. If SWAP_PENDING read 1 in cycle a, the swap changes nothing. Otherwise
it was refused for an unwritten entry in an enabled branch of the shadow bank,
and STATUS.SWAP_REFUSED and IRQ_STATUS.ERROR read 1 from cycle a + 2. An
accepted swap clears SWAP_REFUSED from cycle a + 2.

After CMD.DISARM in cycle a, ARMED and CAPTURING read 0 from cycle a + 1. The
first access cycle of the next transfer is a + 2 or later, so that transfer is
decided on state Idle. Capture setting writes, TX_TAP changes and capture
window reads are then accepted unless ALIGN_BUSY reads 1. A disarm of an armed
or running capture leaves CAPTURE_VALID at 0, so CMD.ALIGN is refused until
the next capture completes, and the stopped capture sets no interrupt and is
counted in no statistic. In state Idle the command changes nothing, so
CAPTURE_VALID, CAPTURE_ABORTED and a running alignment are not affected.

ALIGN_BUSY reads 1 from cycle a + 1 of an accepted CMD.ALIGN up to and
including the completion cycle of the alignment. ALIGN_VALID reads 0 from
cycle a + 1 of an accepted CMD.ALIGN, and 1 from the cycle after the alignment
completes. ALIGN_NOT_FOUND reads the not-found flag of the completed alignment
while ALIGN_VALID reads 1, and 0 otherwise.

Statistics
==========

STAT_SATURATED adds the number of saturated samples (0 to L) of each output
beat. STAT_CAPTURES, STAT_ABORTS and STAT_SWAPS add 1 for every completed
capture, aborted capture and accepted swap. Each counter saturates at
2^32 - 1, and it counts an event of cycle c in every read whose first access
cycle is c + 1 or later. The cycle of each event is given in the section
Event cycles.

CMD.STATS_CLEAR in cycle a clears all four counters at the end of cycle a. An
event in cycle a is lost, and events from cycle a + 1 on are counted.

Branch settings and tables
==========================

BRANCH[b] and the table entries reach only the shadow bank, through the table
unit. A read of BRANCH[b] returns ENABLE, DATA_DELAY and ENV_DELAY of the
shadow bank in their bits. A read of an entry returns the 18-bit value of the
shadow bank sign-extended to 32 bits, whatever it is, including an entry not
written since reset. A write of an entry takes bits 17 to 0 and sets the
written bit of that component. Reads are accepted while a swap is pending and
return the old bank in force, and writes are refused then, both as the
section Table banks of the Kohima DPD Actuator Interface Specification gives.

Capture settings and capture window
===================================

CAP_CTRL.TRIGGER_SOURCE selects the trigger, 0 for CMD.TRIGGER, 1 for the
``trigger`` port, 2 for the window marker and 3 for the amplitude level of
CAP_LEVEL. CAP_DELAY, CAP_GAIN_I and CAP_GAIN_Q set the integer delay, the
fraction and the complex gain of the observation side, as the document Kohima
DPD Actuator Capture gives. Every field takes any value.

A write-back of an alignment loads CAP_DELAY, CAP_GAIN_I and CAP_GAIN_Q at the
end of its completion cycle, and a read whose first access cycle is later
returns the loaded values. A write to these registers after a capture and
before its alignment is accepted, and the write-back replaces it, as the
Kohima DPD Actuator Interface Specification gives in section Capture settings
and write-back.

CAP_TX[n] and CAP_OBS[n] read word n of the transmit and the observation
capture, as the capture RAMs hold it. In the large build, word n is lane
n mod 2 of beat n / 2 of a RAM.

Alignment settings and results
==============================

ALIGN_CTRL.WRITE_BACK enables the write-back of a found alignment. ALIGN_RANGE
gives the first lag of the search, signed in samples, and the number of lags,
3 to 512, so that the last lag is at most 1023. ALIGN_FLOOR is the metric
below which a result is not found. Their use is given in the document Kohima
DPD Actuator Alignment.

ALIGN_LAG, ALIGN_GAIN_I, ALIGN_GAIN_Q and ALIGN_METRIC hold the result of the
last completed alignment, found or not. They take it at the end of the
completion cycle and keep it while a later alignment runs, until that one
completes. After reset they read zero.

****************
Refused accesses
****************

Every access in the table below returns ``pslverr`` and changes nothing,
except where the table says otherwise. The STATUS bits named in the table are
those of cycle a.

==========================================  ====================================================
Access                                      Refused when
==========================================  ====================================================
Any                                         Address not in the map, including branches
                                            beyond the build, entries above 64 and
                                            addresses with bit 1 or bit 0 set
Any write                                   A ``pstrb`` bit is clear, or the register is RO
CMD write                                   More than one of bits 5 to 0 is set
CMD.SWAP                                    SWAP_PENDING is 1, or the swap is refused
                                            (both refusals of the table unit, with one
                                            wait cycle; a refused swap sets SWAP_REFUSED
                                            and ERROR, see the section CTRL, CMD and
                                            STATUS)
BRANCH[b] or TABLE write                    SWAP_PENDING is 1 (a refusal of the table
                                            unit, with one wait cycle)
CMD.ARM                                     ALIGN_BUSY is 1
CMD.ALIGN                                   CAPTURE_VALID is 0, or ARMED, CAPTURING or
                                            ALIGN_BUSY is 1
CAP_CTRL, CAP_LEVEL, CAP_DELAY,             ARMED, CAPTURING or ALIGN_BUSY is 1
CAP_GAIN_I or CAP_GAIN_Q write
CTRL write that changes TX_TAP              ARMED, CAPTURING or ALIGN_BUSY is 1
ALIGN_CTRL, ALIGN_RANGE or ALIGN_FLOOR      ALIGN_BUSY is 1
write
ALIGN_RANGE write                           Lag count outside 3 to 512, or last lag
                                            (first lag + count - 1) above 1023
CAP_TX[n] or CAP_OBS[n] read                ARMED, CAPTURING or ALIGN_BUSY is 1
==========================================  ====================================================

A CTRL write that keeps TX_TAP is never refused, so BYPASS can be changed
while a capture or an alignment runs. The capture and alignment settings are
locked so that a capture reads one set of settings from its arming to its end,
an alignment reads one set from its start to its end, and an APB write never
meets a write-back. The capture window is closed while the capture unit is
armed, because a capture can then start in any cycle and overwrite the words
being read. CMD.DISARM, which is never refused, returns the unit to state Idle,
so the settings and the window can be reached again without a reset.

******
Events
******

Event cycles
============

The events that set interrupt status bits and add to the statistics happen
in the cycles of the table below.

=============================  ==========================================================
Event                          Cycle
=============================  ==========================================================
Saturated output sample        The step that moves its beat into the output slice
Capture completed              The cycle in which ``done`` of the capture unit is high
Capture aborted                The cycle in which ``aborting`` of the capture unit is high
Swap accepted                  Cycle a + 1 of the CMD.SWAP write
Swap refused, none pending     Cycle a + 1 of the CMD.SWAP write
Alignment completed            The completion cycle of the alignment
=============================  ==========================================================

The capture unit raises ``done`` and ``aborting`` in the cycle after the last
capture cycle (Capture, section Capture states).

Simultaneous events
===================

APB carries one access at a time, so two register accesses never meet. The
outcome of the other requests and events that can meet on one register or
table entry is given in the table below.

===============================================  ===============================================
Requests that meet                               Outcome
===============================================  ===============================================
A swap and a shadow write                        Never in one cycle. A shadow write after an
                                                 accepted swap and before SWAP_PENDING reads 0
                                                 is refused.
A swap while a swap is pending                   Refused, with nothing changed (section CTRL,
                                                 CMD and STATUS)
A CTRL.BYPASS write while a swap is pending      Accepted. Bypass and swap each apply to the
                                                 beats that reach the envelope tap after their
                                                 own cycle a, in either order.
A statistics event and CMD.STATS_CLEAR           The clear wins, and the event is not counted
An interrupt event and IRQ_CLEAR of its bit      The event wins, and the bit stays set
An interrupt event and an IRQ_MASK write         Both apply, and ``irq`` from cycle a + 1
                                                 follows the new status and mask
A write-back and an APB write of CAP_DELAY,      Never in one cycle, because the write is
CAP_GAIN_I or CAP_GAIN_Q                         refused while ALIGN_BUSY reads 1
A write-back and an APB read of those            The read returns the value before the
registers                                        write-back
CMD.TRIGGER and CMD.ARM                          Never in one cycle, because a CMD write with
                                                 both bits set is refused. A hardware trigger
                                                 and CMD.ARM are given in the document Kohima
                                                 DPD Actuator Capture, section Meeting events.
CMD.DISARM and any other command                 Never in one cycle, because a CMD write with
                                                 more than one bit set is refused
CMD.DISARM and a hardware trigger, the start,    Decided by the capture unit in cycle a. It is
the end or an abort of a capture                 in state Idle from cycle a + 1 and raises no
                                                 ``done`` or ``aborting`` for the capture that
                                                 it stops (Kohima DPD Actuator Capture,
                                                 section Meeting events), so that capture is
                                                 not counted and sets no interrupt.
CMD.DISARM and the next access                   The access is decided on state Idle, because
                                                 ARMED and CAPTURING read 0 from cycle a + 1
CMD.DISARM while an alignment runs               No effect, because the capture unit is in
                                                 state Idle. The alignment and its write-back
                                                 go on.
CMD.ALIGN and the end of a capture               Decided on STATUS in cycle a. The command is
                                                 refused while CAPTURING reads 1 or
                                                 CAPTURE_VALID reads 0, and accepted in the
                                                 first cycle in which CAPTURE_VALID reads 1
                                                 and CAPTURING reads 0.
CMD.ALIGN or CMD.ARM and the completion of an    Refused, because ALIGN_BUSY reads 1 in the
alignment                                        completion cycle
A capture setting write and the end of a         Decided on STATUS in cycle a, as for
capture or alignment                             CMD.ALIGN
A refused swap and a capture abort               ERROR is set once, and STAT_ABORTS counts
                                                 the abort
===============================================  ===============================================
