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
over the committed table follows. A build always uses the committed table while
a commit is pending and the table in force otherwise. A table with no enabled
carrier needs no pass, and none is made. The prototype slot of a carrier is its
slot number modulo the number of slots of the build, both for the pass and for
the protection of slots in use.

A bank is free in a cycle when, in the previous cycle, no generator
reservation of any iteration held it and no allocation stage of any iteration
held a beat of a window that uses it. The window at the pipeline input always
uses the active bank, so it never holds the target. The pass starts in the cycle
after the first cycle in which the weights are ready and the target bank is
free.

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

The pass reads the prototype memory in at most every other cycle. An access to
PROTO_DATA therefore waits at most one cycle for the port, and the length of a
pass never depends on register traffic.

The build timing is given in the table below for a commit whose CTRL write has
its access cycle in cycle a, with the target bank free. Each entry is the first
cycle in which the event holds in the register file. A read returns what the
register file holds in the setup cycle of the transfer, so the first read that
returns a new value has its access cycle one cycle after the entry. C_N is the
normalization time of the section on carrier weights.

======================================  ==========================
Event                                   Cycle
======================================  ==========================
STATUS.BUILDING is set                  a + 2
New weights in CAR_WEIGHT               a + 2 + C_N
First cycle of the pass                 a + 3 + C_N
Last pulse memory write                 a + 11 + C_N + 510 N
STATUS.PULSE_READY is set               a + 12 + C_N + 510 N
======================================  ==========================

STATUS.BUILDING clears in the cycle in which STATUS.PULSE_READY is set. A window
start counts a commit from cycle a + 2 on, so a window whose first beat enters
the pipeline in cycle a + 1 or earlier does not apply it. A commit of a table
with no enabled carrier never sets STATUS.BUILDING.

Abandoned builds
----------------

A commit abandons any build, including a complete pulse that no window has taken
yet, and starts over with the normalization. A commit here is a write of 1 to
CTRL.COMMIT while no commit is pending. A write of 1 while a commit is pending
has no effect, because the shadow registers cannot have changed since. A window start in a cycle in which
STATUS.BUILDING is set sets FLAGS.OVERRUN, whether the normalization is still
running, the pass waits for its bank or the pass has begun. If the pass has begun, or its
weights are ready and it waits for the bank, the pass is abandoned and starts
again from its first cycle. With the window start in cycle t, it starts again in
the cycle after the first cycle from t + 1 on in which the target bank is free,
which is cycle t + 2 when the bank is free. A normalization in progress is not
affected by a window start. Here and in the window rules, a window start is the
cycle in which the first beat of the window enters the pipeline.

A complete pulse stays ready until a window start takes it. A window start
takes the pulse when STATUS.PULSE_READY is set in the cycle of the window start,
and it then inverts STATUS.ACTIVE_BANK. A window start that applies a commit with
no enabled carrier keeps STATUS.ACTIVE_BANK. PULSE_CENTER holds
the center coefficient of the last complete pulse, I in bits 15 to 0 and Q in
bits 31 to 16, from the cycle in which STATUS.PULSE_READY is set.
