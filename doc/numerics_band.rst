..
   ============================================================================
   numerics_band.rst
   Band energy of the injected noise, arithmetic and timing
   ============================================================================

Blocks
======

The band estimate measures where in frequency the changes that the
cancellation makes to the signal land. It takes the differences dI and dQ of every lane of every output
beat, as defined in the section Injected energy and length, and forms a
short-time spectrum of them in blocks of 256 beats. Every quantity below is an
integer. The shift x >> n is arithmetic and rounds toward minus infinity, and
sat18(x) limits x to the range -2^17 to 2^17 - 1.

Output beats are counted from 0 at reset, so beat 0 is the first beat pushed
into the output slice after reset. Sample n of the difference is lane
n mod L of beat floor(n / L), with L the number of lanes. Block h is formed from
beats 256(h - 1) to 256h + 255 and completes on the push of beat 256h + 255.
Blocks overlap by half, and beats before beat 0 count as zero, so block 0 is
formed from beats 0 to 255 alone.

Block h belongs to the window of beat 256h. For the band sums, the beats
before the first window start after reset belong to no window, and the blocks
whose beat 256h belongs to no window are discarded. A window of at least 256
beats therefore has at least one block, and its last block is the largest h
with 256h before the first beat of the next window.

Fold
====

Each lane folds its 512 samples of a block into 256 values with a sine taper.
The taper has 256 L entries, unsigned with LSB 2^-17,

  taper[i] = min(round(2^17 sin(pi (i + 0.5) / (512 L))), 2^17 - 1),

with round to the nearest integer and halves away from zero. For the beat at
position p = b mod 256 of beat b and for lane l, the two weights are

  u = taper[L p + l],    v = taper[256 L - 1 - L p - l],

and the taper product of a difference d and a weight w is
tp(d, w) = (d w + 2^14) >> 15. Each lane keeps a held value per position. On
the push of beat b each component (dI and dQ alike) of the folded value is

  X[p]    = sat18(H[p] + tp(d, v)),
  H[p]    = tp(d, u),

where the first line reads the held value that beat b - 256 left and the
second line replaces it. The held values are not limited and have 19 bits. For
block 0 every H[p] reads as zero. X[0] to X[255] of block h are formed on the
pushes of beats 256h to 256h + 255 and have LSB 2^-17.

Spectrum
========

Transform
---------

Each lane's block passes through a 256-point transform of four radix-4
stages with section lengths M = 256, 64, 16 and 4, scaled by 1/4 in each
stage. A stage splits its 256 input values x into sections of M consecutive
values. In each section, for n = 0 to M/4 - 1, with
a = x[n], b = x[n + M/4], c = x[n + M/2] and e = x[n + 3M/4] of the section,
it forms

  y0 = (a + c) + (b + e),
  y1 = (a - c) - j (b - e),
  y2 = (a + c) - (b + e),
  y3 = (a - c) + j (b - e),

exactly, then limits each component as yr = sat18((yr + 2) >> 2). In the
stages with M above 4, every yr with r n nonzero is then rotated by
W_M^(r n). The stage output at position r M/4 + n of the section is yr. After
the fourth stage, position i holds bin k, where k has the four base-4 digits of
i in reverse order.

Rotation
--------

A rotation by W_M^e = exp(-j 2 pi e / M) uses the coefficients

  C = round(65536 cos(2 pi e / M)),    S = round(-65536 sin(2 pi e / M)),

rounded to the nearest integer with halves away from zero, and gives

  re' = sat18((re C - im S + 2^15) >> 16),
  im' = sat18((re S + im C + 2^15) >> 16),

with every product and sum exact.

Join
----

The small build uses the 256 bins of its one lane as they are. In the large
build the transforms of lane 0 (A) and lane 1 (B) are joined into 512 bins.
For k = 0 to 255, T = B[k] rotated by W_512^k for k above 0 and T = B[0] for
k = 0, and per component

  Y[k]       = (A[k] + T + 1) >> 1,
  Y[k + 256] = (A[k] - T + 1) >> 1,

without saturation. Y[k] lies within 18 bits, but Y[k + 256] reaches 2^17
when A[k] is 2^17 - 1 and T is -2^17, so it is kept in 19 bits.

Power and bands
===============

The power of a bin is re^2 + im^2, an unsigned integer of at most 36 bits with
LSB 2^-34. With P = 256 L points, the bin with index k has the signed index
j = k for k below P/2 and j = k - P otherwise, and its centre lies at
j (65536 / P) in units of Fs / 2^16. Bins never wrap around.

The band of carrier k is half open, [low, high) in units of Fs / 2^16, with

  low  = (CAR_OFFSET >> 16) - (W >> 1),
  high = low + W,

where W is SLOT_WIDTH of the carrier's slot and the shift of CAR_OFFSET is
arithmetic. A bin belongs to the band of carrier k when the carrier is enabled
and low <= centre < high. A centre that lies on an edge shared by two bands
therefore belongs to the upper band only, and a bin can belong to several
overlapping bands. The band of an enabled carrier is empty when no centre of a
bin lies inside it.

The bands of a window are those of the carrier table in force when the first
beat of the window is pushed into the output slice, and they are held for the
window's blocks until its sums are complete.

Window sums
===========

For every window, F is the sum of the powers of all bins of the window's
blocks, and F_k is the sum of the powers of the bins of those blocks that
belong to the band of carrier k. Both are unsigned integers of 52 bits with
LSB 2^-34. A block adds at most about 2^35, so no window of fewer than
2^24 beats can reach 2^52, and the sums wrap modulo 2^52 beyond that. The sums
of a window are delivered to the weight loop with the fields given in the
table below.

==========  ====================================================================
Field       Value
==========  ====================================================================
done        One-cycle pulse in the first cycle in which the sums of a window
            are known
win         Parity of that window
total       F of the window
band[k]     F_k of the window
empty[k]    Carrier k is enabled in the window's bands and its band is empty
==========  ====================================================================

total, band and empty hold their values from one done pulse until the next
and are zero after reset until the first.

Timing
======

The fold and the transforms move only on output pushes, and the join, the
powers and the sums run on every cycle a fixed number of cycles behind them,
so backpressure can delay the sums but never change them. The timing is given
by two constants, K_B in pushes and C_B in cycles, which are the same in both
builds and are given in the table below.

==========  =======  ======
Constant    Value    Unit
==========  =======  ======
K_B         304      pushes
C_B         32       cycles
==========  =======  ======

Let t(b) be the cycle in which output beat b is pushed into the output slice.
A window that ends at the start s, which is the first beat of the next
window, has the block range h = floor((s - 1) / 256). The window's done pulse
is in cycle

  t(256h + 255 + K_B) + C_B + j,

where j is the number of windows that end at starts among beats 256h + 1 to
s - 1. In normal traffic every window is at least 8192 beats long, so j is
zero, h is the window's last block, and the sums are known at the latest
C_B cycles after the push of beat s + 558. A stream that stops earlier holds
the sums back until the pushes resume.

Several windows end in one block range only when windows are shorter than 256
beats. The first of them is the window of block h, when block h belongs to a
window, and it carries the sums of its blocks. Every other window that ends in
the range has no block. Its done pulse carries zero in total, every band[k]
and every empty[k].

The first window start after reset ends no window whose sums are formed, and
no done pulse is given for it.

Reset
=====

Reset clears the beat count, the latched bands, the window parities, the
block records and the sums, and restarts the transforms. The held values read
as zero for block 0 after reset. The window in progress at reset and every
window whose done pulse has not been given are lost, as their D is, and the
first window start after reset begins the first window whose sums are formed.
