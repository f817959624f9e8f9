..
   ============================================================================
   numerics_excess.rst
   Integer algorithm of the peak correction
   ============================================================================

Correction pipeline
===================

Each iteration has one correction pipeline. It takes at most one accepted
peak per beat and delivers the generator start with its correction exactly
40 beats later, whatever the input values. The
generator index, pulse bank, lane position and window marker of the peak pass
through unchanged. The pipeline advances only on the pipeline enable, so
backpressure never changes a result.

The correction aims at the target threshold T' of the peak, which is the
threshold T of the peak's window scaled by the level L of the peak's
iteration in that window (ACT_LEVEL). Detection still compares against T, so
a peak that qualifies is brought below T by the margin that L sets. A level
below 1 in the early iterations leaves fewer residual peaks for the later
ones, and the last iteration can use 1 to keep the output close to T. In
integer form, with T in LSB 2^-16 and L in LSB 2^-15, the target is::

  T' = (T * L + 2^14) >> 15

L is at most 0x8000, so T' never exceeds T and has the format of T. The
product is formed in the first stages of the pipeline, alongside the
energies, and T' is only needed in the gain step, so the latency does not
depend on it.

The real-arithmetic definition of the correction is the following. With
e_j = dI_j^2 + dQ_j^2 for the detection samples d[m-1], d[m] and d[m+1], the
height is eh = e_m + a^2 / (4 D) with a = e_{m+1} - e_{m-1} and
D = 2 e_m - e_{m-1} - e_{m+1}. This is the vertex of the parabola through the
three energies with its excess over e_m doubled, as in the peak rule. It is
replaced by e_m when D <= 0 and limited to at most 1.25 e_m. The correction
is c = (d[m] / \|d[m]\|) (sqrt(eh) - T'), with T' as a number in units of
full scale (T' / 2^16), and it is zero when sqrt(eh) <= T' or e_m = 0. A
qualified peak always has D > 0, and the other cases exist only to give every
input a defined result.

The hardware does not follow this formula literally. It writes the
correction as c = d[m] g with the gain

  g = sqrt(1 + u) - T' / \|d[m]\|,  u = a^2 / (4 D e_m),

where u is limited to 1/4 (the same limit as eh <= 1.25 e_m) and g to
g >= 0. The gain never exceeds sqrt(1.25), so it has a fixed-point format,
and the reciprocal square root of e_m, which can be as large as 2^15, only
enters through T' / \|d[m]\|.

Integer algorithm
=================

The correction is defined by the integer steps of this section, and a model
that follows them reproduces every output bit. Every variable is an integer
and every product is exact. The operator >> is an arithmetic shift to the
right, which rounds toward minus infinity, and << is a shift to the left.
Rounding to nearest happens only where a step adds half of the dropped
weight before the shift.

The inputs are listed in the table below.

=========  ===============  =======  ==================================
Symbol     Format           LSB      Meaning
=========  ===============  =======  ==================================
Ib, Qb     18-bit signed    2^-15    Detection sample d[m-1]
Ic, Qc     18-bit signed    2^-15    Detection sample d[m]
Ia, Qa     18-bit signed    2^-15    Detection sample d[m+1]
T          16-bit unsigned  2^-16    Threshold of the peak's window
L          16-bit unsigned  2^-15    Level of the peak's iteration
=========  ===============  =======  ==================================

T' is formed from T and L as given above.

Energies and parabola terms
---------------------------

The squared magnitudes are kept at full precision::

  E0 = Ib^2 + Qb^2
  E1 = Ic^2 + Qc^2
  E2 = Ia^2 + Qa^2
  a  = E2 - E0
  D  = 2 E1 - E0 - E2
  A  = |a|

The energies are at most 2^35, so \|a\| <= 2^35 and \|D\| <= 2^36. When E1 = 0
the correction is zero (c_i = c_q = 0), and the remaining steps
do not apply.

Reciprocal square root of E1
----------------------------

E1 is normalized by an even shift, a seed is read from the table RS, and two
Newton steps follow::

  z  = leading zeros of E1 in a 36-bit field
  k  = z >> 1
  N  = E1 << 2k
  y0 = RS[(N >> 29) - 32]
  h0 = (2^34 - (N >> 18) * y0^2) >> 12
  y1 = (y0 << 8) + ((y0 * h0) >> 15)
  h1 = (2^50 - (N >> 10) * ((y1 * y1) >> 8)) >> 22
  y2 = (y1 << 7) + ((y1 * h1) >> 22)

N lies in [2^34, 2^36), so the table index is 0 to 95. y2 approximates
2^24 / sqrt(N / 2^34), and 1 / \|d[m]\| is y2 2^(k-26) in units of full
scale. Each Newton step has the form y + y (1 - N y^2) / 2, with h0 and h1
holding the residual 1 - N y^2.

Reciprocal of D
---------------

This step and the next apply only when D > 0 and A > 0. Otherwise U = 0.
D is normalized, a seed is read from the table RC, and two Newton steps of
the form v + v (1 - M v) follow::

  w  = leading zeros of D in a 37-bit field
  M  = D << w
  v0 = RC[(M >> 30) - 64]
  g0 = (2^26 - (M >> 19) * v0) >> 4
  v1 = (v0 << 8) + ((v0 * g0) >> 14)
  g1 = (2^51 - (M >> 2) * v1) >> 21
  v2 = (v1 << 7) + ((v1 * g1) >> 23)

M lies in [2^36, 2^37), so the table index is 0 to 63, and v2 approximates
2^24 / (M / 2^36).

Parabola excess
---------------

A is normalized, and u = a^2 / (4 D E1) is formed as the square of A times
the reciprocal square root of E1, times the reciprocal of D. U is u in units
of 2^-24, limited to 2^22 (u = 1/4)::

  j  = leading zeros of A in a 36-bit field
  H  = A << j
  X  = ((H >> 11) * y2) >> 24
  X2 = (X * X) >> 24
  Q  = (X2 * v2) >> 24
  s  = w + 2k - 2j - 2
  U  = 2^22                       if s > 0
  U  = min(2^22, Q >> (-s))       if s <= 0

For s <= 0 the shift Q >> (-s) is floor(Q / 2^(-s)), which is zero for any
shift of 26 or more. Q lies in [2^21, 2^26), so U reaches its limit for every
s >= 0 as well.

Square root of 1 + u
--------------------

sqrt(1 + u) is interpolated by a second-order polynomial on 32 segments of
width 2^-7, with coefficients from the tables C0, C1 and C2. F approximates
2^26 sqrt(1 + U / 2^24)::

  i  = min(U >> 17, 31)
  x  = U - (i << 17) - 2^16
  F  = C0[i] + ((C1[i] * x) >> 16) - ((C2[i] * ((x * x) >> 15)) >> 22)

The offset x from the segment center lies in [-2^16, 2^16]. U = 2^22 falls
in segment 31 with x = 2^16.

Gain
----

The threshold term T' y2 is aligned to the LSB of F, and the gain G is the
difference, limited to zero::

  P  = T' * y2
  Y  = P >> (16 - k)              if k <= 16
  Y  = P << 1                     if k = 17
  G  = F - Y                      if F > Y
  G  = 0                          otherwise

G is the gain g in units of 2^-26.

Correction
----------

The correction is rounded to LSB 2^-16 and saturated symmetrically::

  c_i = sat((Ic * G + 2^24) >> 25)
  c_q = sat((Qc * G + 2^24) >> 25)

where sat limits its argument to the range -(2^18 - 1) to 2^18 - 1. Note
that -2^18 never occurs, so \|c_i\| and \|c_q\| fit in 18 bits. The weight
loop measures the injected energy at the ports and takes nothing from this
unit.

Intermediate ranges
-------------------

The table below gives the range of every stored intermediate value over all
inputs. A model that uses 64-bit integers cannot overflow.

=========  ===============================  ===================================
Value      Range                            Notes
=========  ===============================  ===================================
E0 to E2   0 to 2^35                        Unsigned, 36 bits
a          -2^35 to 2^35                    Signed, 37 bits
D          -2^36 to 2^36                    Signed, 38 bits
y0, v0     257 to 508                       Unsigned, 9 bits
h0, g0     within +-2^17                    Signed, 18 bits
y1, v1     below 2^17                       Unsigned, 17 bits
h1, g1     within +-2^17                    Signed, 18 bits
y2, v2     2^23 - 1 to 2^24 - 1             Unsigned, 24 bits
X          below 2^25                       Unsigned, 25 bits
X2, Q      below 2^26                       Unsigned, 26 bits
U          0 to 2^22                        Unsigned, 23 bits
x          -2^16 to 2^16                    Signed, 18 bits
F, G       below 2^27                       Unsigned, 27 bits
=========  ===============================  ===================================

Constant tables
===============

Every table entry is round(v) = floor(v + 1/2) of the value given in the
table below, evaluated in double precision. No value lies within 10^-3 of a
rounding tie, so any correctly rounded evaluation gives the same tables.

=====  =======  ==================================  ==============
Table  Entries  Value of entry n                    Entry range
=====  =======  ==================================  ==============
RS     96       4096 / sqrt(2n + 65)                257 to 508
RC     64       65536 / (2n + 129)                  257 to 508
C0     32       2^22 sqrt(2n + 257)                 below 2^27
C1     32       2^21 / sqrt(2n + 257)               below 2^17
C2     32       2^24 / ((2n + 257) sqrt(2n + 257))  below 2^12
=====  =======  ==================================  ==============

RS and RC hold the reciprocal square root and the reciprocal at the center
of each seed interval. C0, C1 and C2 are the value, the first derivative and
half the second derivative of sqrt(1 + u) at the segment center
u = (2n + 1) / 256, scaled to the units of F and U.

Accuracy
========

The rounding of c to LSB 2^-16 alone contributes up to 0.354 x 2^-15 to the
error magnitude. y2 and v2 have a relative error below 2^-22.9, and F differs
from 2^26 sqrt(1 + U / 2^24) by at most 2.1 LSB. The error magnitude
\|c - c_exact\| stays below 2^-15 for every input, where c_exact is the
real-arithmetic correction saturated per component to the same range as c.

The unit testbench (``make -C dv/unit/excess test_large test_small``) drives
about 4 million requests through each build, directed extremes followed by
random requests in the classes of the table below, with gaps in the enable
and resets in mid-traffic. A request has a random threshold unless its class
fixes it, and a level that is one of the reset levels half of the time and any
level up to 0x8000 otherwise. The class with sqrt(e_m) just above T uses a
level of 1. The
testbench checks every correction bit for bit against the integer algorithm
and measures the error magnitude against c_exact. The table gives the largest
error of each class in units of 2^-15, named as the testbench prints it.

=============================  ==============================================  ======  ======
Class                          Stimulus                                        Large   Small
=============================  ==============================================  ======  ======
full 18-bit range              Every component over the full 18-bit range      0.3551  0.3554
interpolated range +-2.54      Every component within +-2.54                   0.3550  0.3537
full scale on both components  Center at +-1, +-2.54 or the 18-bit limits      0.3585  0.3608
qualified peaks                Qualified peaks, magnitudes over 17 octaves     0.3530  0.3533
flat peaks (D tiny)            Neighbours within 4 LSB of d[m]                 0.3547  0.3532
neighbours equal to center     Neighbours equal to d[m] or of equal energy     0.3527  0.3526
e just above T^2               sqrt(e_m) just above T                          0.3542  0.3535
T = 0                          T = 0                                           0.3553  0.3564
tiny energies                  Components within +-4 LSB                       0.3535  0.3535
all                            Every request                                   0.3585  0.3608
=============================  ==============================================  ======  ======

Every correction of both builds, 4,005,824 per build, matched the integer
algorithm.
