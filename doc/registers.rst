..
   ============================================================================
   registers.rst
   APB register map and access rules
   ============================================================================

Access rules
============

The register file is an APB4 slave with a 12-bit byte address. Every register
is 32 bits wide and word aligned. Reads and writes complete with ``pready``
high in the first access cycle, except an access to the prototype data
register that does not return ``pslverr``. Such an access requests the
prototype memory port in its second access cycle. A write then has two wait
cycles and a read three, and either has one more when the request meets a
prototype read of a build pass. A PROTO_DATA access therefore has at most four
wait cycles, and ``pready`` is high in the fifth access cycle at the latest.
The access types used in the map are given in the table below.

======  ===========================================================================
Type    Meaning
======  ===========================================================================
RO      Read only. A write returns ``pslverr`` and changes nothing.
RW      Read and write.
SH      Shadow, read and write. A write whose access cycle is a cycle in which
        CTRL.COMMIT holds 1 returns ``pslverr`` and changes nothing.
W1C     Read, and write 1 to clear a bit.
W1S     Read, and write 1 to set a bit. Writing 0 has no effect.
======  ===========================================================================

Every write must have all four ``pstrb`` bits set. A write with any strobe
clear returns ``pslverr`` and changes nothing. An access to an address that is
not in the map returns ``pslverr``, a read of it returns zero, and a write
changes nothing. Reserved bits read as zero and ignore writes. ``pprot`` is
ignored. A read returns the value that the register held in the setup cycle
of the transfer. A write that returns ``pslverr`` never changes any state, including
the prototype address. An address with bit 1 or bit 0 set is not in the map.
Range checks look only at the defined bits of a field, because reserved bits
are ignored. CTRL.STATS_CLEAR reads as zero.

Register map
============

The map is given in the table below. K is the number of carriers, S the number
of prototype slots and I the number of iterations of the build. Addresses of
carriers, slots or iterations beyond the build are unmapped.

============  ===================  ======  =============  ==============================================
Address       Name                 Type    Reset          Content
============  ===================  ======  =============  ==============================================
0x000         ID                   RO      0x4B434601     Block identification and version
0x004         BUILD                RO      see below      Build parameters
0x008         LATENCY              RO      480 or 478     Latency in beats
0x010         CTRL                 W1S     0              Bit 0 COMMIT, bit 1 STATS_CLEAR
0x014         STATUS               RO      0              Bit 0 BANK_VALID, bit 1 BUILDING,
                                                          bit 2 PULSE_READY, bit 3 ACTIVE_BANK
0x018         FLAGS                W1C     0              Sticky flags, see below
0x020         DP_ENABLE            SH      0              Bit 0 enable of the datapath
0x024         DP_THRESHOLD         SH      0x8000         Bits 15 to 0 threshold T, Q0.16
0x028         DP_GUARD             SH      16             Bits 6 to 0 guard G, 4 to 64
0x030         ACT_ENABLE           RO      0              Enable in force
0x034         ACT_THRESHOLD        RO      0x8000         Threshold in force
0x038         ACT_GUARD            RO      16             Guard in force
0x040         FAIR_STEP            RW      0x2000         Bits 15 to 0 step mu, Q0.16
0x044         FAIR_FLOOR           RW      0xE000         Bits 15 to 0 log2 weight floor, Q5.11 signed
0x048         FAIR_CEILING         RW      0x2000         Bits 15 to 0 log2 weight ceiling, Q5.11 signed
0x050         PROTO_ADDR           RW      0              Bits 6 to 0 word, bits 11 to 8 slot
0x054         PROTO_DATA           RW      none           Prototype memory word at PROTO_ADDR
0x060         PULSE_CENTER         RO      0              Center tap of the last built pulse, I in bits
                                                          15 to 0 and Q in bits 31 to 16
0x064         WINDOW_COUNT         RO      0              Windows whose statistics were published
0x070 + 4i    DP_LEVEL[i]          SH      see below      Bits 15 to 0 level of iteration i, Q1.15
0x080 + 4i    ACT_LEVEL[i]         RO      see below      Level in force
0x100 + 16k   CAR_OFFSET[k]        SH      0              Carrier offset, signed, units of Fs / 2^32
0x104 + 16k   CAR_CONFIG[k]        SH      0              Bit 0 enable, bits 11 to 8 prototype slot
0x108 + 16k   CAR_BUDGET[k]        SH      0x1000         Bits 15 to 0 EVM budget, LSB 2^-16
0x200 + 16k   ACT_OFFSET[k]        RO      0              Offset in force
0x204 + 16k   ACT_CONFIG[k]        RO      0              Enable and slot in force
0x208 + 16k   ACT_BUDGET[k]        RO      0x1000         Budget in force
0x300 + 4s    SLOT_ENERGY[s]       RW      0              Bits 23 to 0 in-band energy, LSB 2^-16
0x340 + 4s    SLOT_WIDTH[s]        RW      0              Bits 15 to 0 occupied width, Fs / 2^16
0x400 + 16k   CAR_POWER[k]         RO      0              Last reported power, LSB 2^-30
0x404 + 16k   CAR_EVM[k]           RO      0              Bits 15 to 0 EVM estimate, log2 of EVM^2,
                                                          Q8.8 signed
0x408 + 16k   CAR_WEIGHT[k]        RO      0              Bits 17 to 0 linear weight, Q1.17
0x40C + 16k   CAR_LOGW[k]          RO      0              Bits 15 to 0 log2 weight, Q5.11 signed
0x500 + 32i   ACCEPTED_LAST[i]     RO      0              Accepted peaks of the last published window
0x504 + 32i   MERGED_LAST[i]       RO      0              Merged peaks of the last published window
0x508 + 32i   DROPPED_LAST[i]      RO      0              Dropped peaks of the last published window
0x510 + 32i   ACCEPTED_TOTAL[i]    RO      0              Accepted peaks since the last clear, saturating
0x514 + 32i   MERGED_TOTAL[i]      RO      0              Merged peaks since the last clear, saturating
0x518 + 32i   DROPPED_TOTAL[i]     RO      0              Dropped peaks since the last clear, saturating
0x580         RESIDUAL_LAST        RO      0              Residual overs of the last published window
0x584         RESIDUAL_TOTAL       RO      0              Residual overs since the last clear, saturating
============  ===================  ======  =============  ==============================================

The BUILD register holds the build parameters in the fields of the table below.

=======  =====================================
Bits     Field
=======  =====================================
3:0      Samples per beat
7:4      Iterations
11:8     Generators per iteration
15:12    Carriers
20:16    Prototype slots
=======  =====================================

The level of iteration i is the fraction of the threshold that the
corrections of that iteration aim at. Detection always compares against the
threshold itself. The reset values of DP_LEVEL and ACT_LEVEL are given in the
table below. They were chosen on one set of simulated OFDM seeds with carriers
filling the band and checked on another.

=========  ========  =====
Iteration  Reset     Level
=========  ========  =====
0          0x799A    0.950
1          0x799A    0.950
2          0x8000    1.000
=========  ========  =====

The FLAGS register holds the sticky flags of the table below. Each is set by
its event and cleared by writing 1 to it.

=====  ==================  =========================================================
Bit    Flag                Set when
=====  ==================  =========================================================
0      OVERRUN             A window started while a build was in progress
1      MISSING_REPORT      A weight update found no complete power report
2      ZERO_POWER          A report gave zero power for an enabled carrier
3      PROTO_REFUSED       A prototype, energy or width write to a slot in use, or
                           any PROTO_DATA access while PROTO_ADDR selects a slot
                           beyond the build, was refused
4      SIDEBAND_INDEX      A power report beat had a carrier index beyond the build
5      SHORT_WINDOW        A marker entered the pipeline fewer than 8192 beats after
                           the marker that started the window in progress
6      QUIET_WINDOW        A weight update found no injected energy in its window,
                           or none in its band spectrum
7      EMPTY_BAND          A weight update found an enabled carrier whose band holds
                           no bin centre
=====  ==================  =========================================================

Commit
======

Software writes the shadow registers (DP_ENABLE, DP_THRESHOLD, DP_GUARD,
DP_LEVEL and the carrier table) and then writes 1 to CTRL.COMMIT. While the
commit is pending, CTRL.COMMIT reads 1, and shadow writes are refused (type
SH). The weights are normalized for the carriers enabled in the committed
table, and the next pulse is built from that table, abandoning any build in
progress. At the first window start after the pulse is complete, the committed
controls, the committed table and the new pulse bank take effect together, and
CTRL.COMMIT clears. A commit whose table has no enabled carrier needs no build.
It takes effect at the next window start, and that window has no valid bank.

A write to DP_GUARD with bits 6 to 0 outside 4 to 64 returns ``pslverr``, and
so does a write to DP_LEVEL with bits 15 to 0 above 0x8000. A
write to CAR_CONFIG with a slot number beyond the build returns ``pslverr``.

A build is in progress, and STATUS.BUILDING reads 1, from the commit or weight
update that starts it, through the normalization and any wait for a free bank,
until its pulse is complete. A window start while STATUS.BUILDING reads 1 sets
FLAGS.OVERRUN. A commit with no enabled carrier sets every CAR_WEIGHT to zero,
keeps every CAR_LOGW and leaves STATUS.ACTIVE_BANK unchanged.

Prototype memory
================

The prototype memory holds one symmetric real prototype per slot, designed at
twice the sample rate. Each slot has 128 words. Word w holds the coefficient
for offset 2w + 1 half-samples in bits 15 to 0 and the coefficient for offset
2w + 2 in bits 31 to 16, each Q1.15 signed. The coefficient for offset 256 in
word 127 is unused and reads back as written. The center coefficient is 1.0
and is not stored.

FLAGS.PROTO_REFUSED is set only by an access that would otherwise be
accepted, so a write with a strobe clear returns ``pslverr`` without setting
it.

PROTO_ADDR selects a slot and a word. Every access to PROTO_DATA that does not
return ``pslverr`` increments the word field, wrapping from 127 to 0 within the
slot. A write to PROTO_DATA, SLOT_ENERGY or SLOT_WIDTH for a slot that an
enabled carrier of the table in force, of the shadow table or of the build in
progress uses returns ``pslverr``, changes nothing and sets
FLAGS.PROTO_REFUSED. A slot
number beyond the build in PROTO_ADDR is refused the same way on any access to
PROTO_DATA, and such a read returns zero.

Statistics
==========

Each iteration counts, for every window, its accepted, merged and dropped
peaks, and the last iteration counts the residual overs. The counts of one
window are published together into the _LAST registers four pipeline steps
after the step that moves the first beat of the next window into the output
slice, and at the same moment they are added to the _TOTAL registers, which
saturate at 2^32 - 1. WINDOW_COUNT increments at each publication and wraps at
2^32. The window that reset starts ends at the first window start and is
published like any other, with zero counts, and WINDOW_COUNT counts it. The
count of one window saturates at 2^32 - 1 like the totals. Writing 1 to
CTRL.STATS_CLEAR clears every _TOTAL register and WINDOW_COUNT in the cycle of
the write. The _LAST registers keep their values.

Simultaneous events
===================

The outcome of events that meet in one cycle is given in the table below.
Where the table says the order is free, either outcome can occur and software
or a test must not depend on it.

============================================  =================================================
Events in one cycle                           Outcome
============================================  =================================================
A flag's event and a write of 1 to that flag  The flag stays set
A SLOT_WIDTH write and a window start, with   The write is refused or accepted exactly as a
or without a commit taking effect             SLOT_ENERGY write to the same slot would be. An
                                              accepted write changes no band of any window
STATS_CLEAR and a publication                 The _LAST registers take the published counts,
                                              and the _TOTAL registers and WINDOW_COUNT clear
A window start and STATUS.PULSE_READY rising  Order free: this window or the next takes the pulse
A window start and a register read            The read returns the value of its setup cycle
A commit request and a window start that      Order free: the window may take the pulse, or
takes an update's complete pulse              the request may abandon it
A write of FAIR_STEP, FAIR_FLOOR or           The write is accepted, and the run reads the
FAIR_CEILING and the start of an update or    value from before the write
a commit placement
A CTRL.COMMIT write and the window start      The write has no effect, and the commit bit
that applies the pending commit, in the       clears
write's access cycle
============================================  =================================================

A commit whose CTRL write has its access cycle in cycle a is seen by every
window start in cycle a + 2 or later, and by none before. A window start shows
in CTRL, STATUS, FLAGS and the ``ACT_`` registers to reads whose setup cycle is
the cycle after the window start or later. A publication of statistics shows
to reads whose setup cycle is the cycle after the pipeline step that makes it
or later, and a STATS_CLEAR write whose access cycle is that pipeline step
meets the publication in one cycle. Every other
flag and status change shows to reads whose setup cycle is at most three
cycles after its event.

A write of FAIR_STEP, FAIR_FLOOR or FAIR_CEILING whose access cycle is w is
read by every update and commit placement that starts in cycle w + 1 or later,
and by none that starts earlier. A run keeps the values that it read at its
start until it ends. A write while an update or a commit is pending or running
is therefore never refused, changes nothing in a run already started and takes
effect at the next start. A commit placement reads the values written before
its CTRL write and none written after it, because its request comes in the
cycle after the access cycle of the CTRL write.
