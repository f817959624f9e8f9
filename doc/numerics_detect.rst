..
   ============================================================================
   numerics_detect.rst
   Interpolation and peak rule of the detection path
   ============================================================================

Detection samples
=================

Peaks are searched at twice the sample rate. The detection index m counts
half samples, so d[2n] is input sample x[n] and d[2n+1] lies halfway between
x[n] and x[n+1]. Sample n is lane n mod L of beat floor(n / L), and every
sample before the first beat after reset is zero. The interpolation serves
detection only and never reaches the sample path.

An even detection sample is the input sample with each component
sign-extended to 18 bits, keeping the LSB of 2^-15. Each component of an odd
detection sample is::

  S        = sum over k = 0 to 14 of h_k (x[n-k] + x[n+1+k])
  d[2n+1]  = sat18((S + 2^16) >> 17)

with x and h_k as integers, every product exact, >> an arithmetic shift and
sat18 a limit to the range -2^17 to 2^17 - 1. Detection samples are 18-bit
signed numbers with LSB 2^-15 (Q3.15).

The coefficients h_k are 18-bit signed integers with LSB 2^-17, given in the
table below.

===  ========  ===  ========  ===  ========
k    h_k       k    h_k       k    h_k
===  ========  ===  ========  ===  ========
0    83263     5    -5800     10   1372
1    -27277    6    4393      11   -977
2    15806     7    -3335     12   672
3    -10711    8    2516      13   -440
4    7759      9    -1876     14   403
===  ========  ===  ========  ===  ========

They are the odd phase of a 59-tap half-band filter, designed with the
Parks-McClellan algorithm of SciPy (``signal.remez``) for a passband of plus
and minus 0.45 Fs and a stopband from 0.55 Fs, where Fs is the input sample
rate. The filter is scaled to a gain of two, so that its even phase is the
identity, and each odd tap is rounded to the nearest multiple of 2^-17. The
interpolator then has a passband ripple of 0.031 dB peak to peak and an image
rejection of 55.0 dB. The odd-phase magnitudes sum to 2.542, so an odd
detection sample stays below 2.55 of full scale and the saturation never
acts. On tones across plus and minus 0.43 Fs the odd samples lie within
-48.7 dB of the exact band-limited value, relative to the tone amplitude.

Power and threshold
===================

The power of a detection sample and the square of the threshold are::

  e[m] = (dI[m]^2 + dQ[m]^2) >> 14
  T2   = (T * T) >> 16

e[m] is a 22-bit unsigned number and T2 a 16-bit unsigned number, both with
LSB 2^-16 of full-scale power. T is the 16-bit threshold of the window (Q0.16).

Peak rule
=========

Position m is a qualified peak when all three conditions below hold. T2 and
the guard G are those of the window of the beat that holds sample
floor(m / 2), which is the beat of position m.

1. e[m] > T2, or 4 D (T2 - e[m]) < (e[m+1] - e[m-1])^2 with
   D = 2 e[m] - e[m-1] - e[m+1].
2. e[m] > e[m-1].
3. e[m] >= e[m+j] for every j from 1 to 4.

Every term of condition 1 is an exact signed integer. Its second half is the
division-free form of the test that the parabola through e[m-1], e[m] and
e[m+1], with its excess over e[m] doubled, has its vertex above T2. The
excess is doubled because the power of a signal that fills plus and minus
0.45 Fs is close to critically sampled on the detection grid. For such a
signal the plain parabola recovers only 0.42 to 0.55 of the true excess of a
peak that lies between detection samples, and the peak would be corrected to
about 0.3 dB above T. For narrow carrier sets the excess is small, so the
doubling costs little there.

A qualified position is guarded when e[m+j] > e[m] for some j from 5 to G.
With G = 4 no position is guarded. Condition 3 and the guard look forward
only. The later of two peaks closer than G can therefore qualify as well, and
merging them is left to allocation. Two neighbouring positions never both
qualify.

G lies between 4 and 64. A guard outside that range, which the registers
refuse, is taken as the nearest limit.

Positions and output
====================

Each beat holds 2L detection positions, and position p of beat b is
m = 2Lb + p. The positions are listed in the table below.

========  ===============================  ===============================
Position  Large build (L = 2)              Small build (L = 1)
========  ===============================  ===============================
0         Lane 0                           The sample
1         Between lane 0 and lane 1        Between the sample and the
                                           sample of the next beat
2         Lane 1                           Not used
3         Between lane 1 and lane 0 of     Not used
          the next beat
========  ===============================  ===============================

The peaks of beat b appear on ``peak`` on the enable exactly detect_lat
enables after the enable that took beat b on ``in_iq``, which is 41 enables in
the large build and 57 in the small build. The outputs are registered and
hold between enables. The qualified positions of the beat fill the slots in
position order from slot 0, and the remaining slots have ``valid`` clear and
every other field zero. At most L positions of a beat can qualify, so a
qualified position always finds a slot. The fields of a slot are given in the
table below.

==========  ======  ==============================================
Field       Bits    Content
==========  ======  ==============================================
valid       1       The slot holds a qualified peak
win         1       Window parity of beat b
pos         2       Position p of the peak in beat b
guarded     1       The peak is guarded
prev        36      d[m-1], I then Q, 18 bits each
center      36      d[m]
next        36      d[m+1]
==========  ======  ==============================================

``peak_win`` carries the window parity of beat b whether or not a slot is
valid.

The guard test always reads 64 positions ahead, so the latency does not
depend on G. The maxima of 2, 4, 8 and 16 consecutive powers are formed as the
stream passes, and the G positions after m are covered by up to three blocks
of 16, up to three blocks of 4 and one to four single positions. With
G - 1 = 16a + 4b + c, these are a blocks of 16, b blocks of 4 and c + 1
single positions, in that order. Condition 3 is the block of 4 at m + 1. Once
it holds, a position is guarded exactly when some power among m + 1 to m + G
exceeds e[m], so the guarded bit is the inverse of the full guard test.

Reset
=====

Reset clears the interpolator and the power history, so the first positions
after reset see zero samples before the stream. Positions before the first
beat are never reported, even where the interpolated sample d[-1] between
x[-1] = 0 and x[0] meets the rule. During the first detect_lat enables after
reset every output is zero.
