..
   ============================================================================
   numerics_synth.rst
   Composite pulse arithmetic and build timing
   ============================================================================

Composite pulse
===============

A pulse is built from the N carriers that are enabled in the table it is built
for. Carrier k has the offset F_k (CAR_OFFSET, a signed integer in units of
Fs / 2^32), the prototype slot s_k and the linear weight w_k (Q1.17) that the
normalization of the section on carrier weights gives. In real arithmetic the
coefficient at offset u half-samples is

  P(u) = sum over k of w_k p_k(\|u\|) exp(j 2 pi F_k u / 2^33),  for u = -255 to 254,

where p_k(v) is the coefficient of slot s_k at offset v and p_k(0) = 1. The
recipe below gives every coefficient bit for bit. Shifts are arithmetic, and
no intermediate value is rounded or limited except where the recipe says so.

Fixed-point recipe
------------------

Each carrier k contributes one term to each offset u, computed as follows.

1. The prototype value p is a signed integer with LSB 2^-15. It is 32768 for
   u = 0 and the stored Q1.15 coefficient of offset \|u\| of slot s_k for any
   other u.
2. The weighted value is b = (w_k p + 2^14) >> 15, with LSB 2^-17. Its
   magnitude never exceeds 2^17.
3. The oscillator phase is theta = (F_k \|u\| + 2^20) mod 2^33, with F_k taken
   as a signed integer, and the table index is i = theta >> 21 (0 to 4095).
4. The term is (b C[i], b S[i]) for u >= 0 and (b C[i], -b S[i]) for u < 0,
   with LSB 2^-33.

The terms of all N carriers are added without loss into (A_I, A_Q). The
coefficient is then, per component,

  P = sat16( (A + 2^18) >> 19 ),

a Q2.14 value, where sat16 limits to the range -32768 to 32767. At u = 0 the
phase is 2^20, so i = 0 and the term is (65536 w_k, 0). Because the weights of
the carriers in use sum to exactly 2^17, the center coefficient P(0) is exactly
(16384, 0) for every table with at least one enabled carrier.

P(u) is written as tap t = (u + 254 + f) / 2 of phase f = u mod 2, which is the
inverse of the tap mapping in the section on pulse taps.

Oscillator table
----------------

The sine table holds

  S[i] = round(65536 sin(2 pi i / 4096))  for 0 <= i <= 1024,

with halves rounded away from zero. The rest of the table follows from the
quarter-wave symmetries, S[i] = S[2048 - i] for 1024 < i <= 2048 and
S[i] = -S[i - 2048] for 2048 < i <= 4095. The cosine is C[i] = S[(i + 1024) mod
4096], so C[0] = 65536 exactly. Every entry fits in 18 bits signed.

Builds
======

Trigger and target
------------------

A pulse is always built into the bank that is not active (STATUS.ACTIVE_BANK,
zero after reset). Writing 1 to CTRL.COMMIT starts the normalization of the
weights for the committed table, and when the weights are ready a build pass
over the committed table follows. An update that moves the log weights starts a
build over the table in force in the same way. A build always uses the
committed table while a commit is pending and the table in force otherwise. A
table with no enabled carrier needs no pass, and none is made. The prototype
slot of a carrier is its slot number modulo the number of slots of the build,
both for the pass and for the protection of slots in use.

The window at the pipeline input always uses the active bank, so it never
holds the target. The pass starts once the weights are ready and the target
bank is free, as the section Bank holds defines it, in the cycle that the
build timing gives.

Pass
----

A pass over N carriers takes exactly 510 N cycles, one carrier term per cycle,
and runs on every clock cycle whatever the pipeline enable does. The loop
visits the prototype words 0 to 126 in order, and for each word every carrier in
order of its index. The word supplies the coefficients of offsets 2w + 1 and
2w + 2, which are used for the four offsets +(2w + 1), -(2w + 1), +(2w + 2) and
-(2w + 2) in consecutive cycles. Word 127 and the center close the pass, with
offset -255 and offset 0 in two cycles per carrier. The order changes no
result, because the sums are exact.

The pass reads the prototype memory in at most every other cycle and leaves
the port to register accesses in the other cycles, so the length of a pass
never depends on register traffic. The wait cycles of a PROTO_DATA access are
given in the section Access rules.

Build timing
------------

The cycles of a build are given in the table below. For a register field the
entry is the first setup cycle of a read that returns the new value, which is
the first cycle in which the register file holds it. The pass rows give cycles
inside the block. The references are the following:

* a is the access cycle of the CTRL write that commits,
* u is the cycle in which an update that moves the log weights starts,
* w is the first cycle that shows the new weights of the commit or update in
  CAR_WEIGHT, as given in the timing of the carrier weights,
* f is the first cycle from w on in which the target bank is free, or the
  first such cycle from t + 1 on when a window start in cycle t abandons the
  pass,
* p is the first cycle of the pass and N the number of carriers it builds.

================================================  =============
Event                                             Cycle
================================================  =============
STATUS.BUILDING set by a commit                   a + 2
STATUS.BUILDING set by an update                  u + 1
First cycle of the pass, p                        f + 1
Last pulse memory write                           p + 510 N + 8
STATUS.PULSE_READY set and STATUS.BUILDING clear  p + 510 N + 9
================================================  =============

The last write leaves kcf_synth in the cycle given in the table. Every
generator registers the write once more, so it is stored in the pulse memories
at the end of the next cycle, in which STATUS.PULSE_READY is set.

STATUS.BUILDING is set in the first cycle in which a window start sees the
commit, so a window start that sees a pending commit before its pulse is
complete sets FLAGS.OVERRUN, unless the committed table has no enabled carrier.
A commit of a table with no enabled carrier never sets STATUS.BUILDING.

Abandoned builds
----------------

A commit abandons any build, including a complete pulse that no window has taken
yet, and starts over with the normalization. A commit here is a write of 1 to
CTRL.COMMIT while no commit is pending. A write of 1 while a commit is pending
has no effect, because the shadow registers cannot have changed since. An
update that moves the log weights abandons a complete pulse in the same way. A
window start in a cycle in which STATUS.BUILDING is set sets FLAGS.OVERRUN,
whether the normalization is still running, the pass waits for its bank or the
pass has begun. If the pass has begun, or its weights are ready and it waits
for the bank, the pass is abandoned and starts again from its first cycle, as
the build timing gives. A normalization in progress is not affected by a window
start. Here and in the window rules, a window start is the cycle in which the
first beat of the window enters the pipeline.

A complete pulse stays ready until a window start takes it. A window start
takes the pulse when STATUS.PULSE_READY is set in the cycle of the window start,
and it then inverts STATUS.ACTIVE_BANK. A window start that applies a commit with
no enabled carrier keeps STATUS.ACTIVE_BANK. PULSE_CENTER holds
the center coefficient of the last complete pulse, I in bits 15 to 0 and Q in
bits 31 to 16, from the cycle in which STATUS.PULSE_READY is set.
