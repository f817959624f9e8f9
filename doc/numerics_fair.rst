..
   ============================================================================
   numerics_fair.rst
   Carrier weight normalization and power reports
   ============================================================================

Weights
=======

Every carrier has a log weight lw_k (CAR_LOGW, Q5.11 signed) and a linear
weight w_k (CAR_WEIGHT, Q1.17 unsigned). Reset sets both to zero for every
carrier. A carrier is in use when it is enabled in the table that the weights
are normalized for. The linear weights of the carriers in use are proportional
to 2^lw_k and add up to exactly 2^17, so the composite pulse has a center of
exactly 1.0. Every other carrier has a linear weight of zero.

In this release the weights change only through the normalization of a commit.
The per-window weight update is not implemented, CAR_EVM reads zero, and
FLAGS.MISSING_REPORT, FLAGS.ZERO_POWER and FLAGS.QUIET_WINDOW are never set.

Normalization
-------------

A commit normalizes the weights for the committed table in the five steps
below. Every quantity is an integer, lw and the differences d have LSB 2^-11,
and >> is a shift to the right.

1. Carriers enabled in the committed table but not in the table in force start
   at the mean log weight of the carriers enabled in the table in force. The
   mean is their sum divided by their count, truncated toward zero, and it is
   zero when the table in force has no enabled carrier. The log weights of all
   other carriers are kept.
2. M is the largest log weight of the carriers in use.
3. For each carrier in use, d = M - lw_k, n = d >> 11 and f = d mod 2048. Start
   with x = 131072. For i from 10 down to 0, wherever bit i of f is set,
   x = (x K_i + 2^16) >> 17 with the constants K_i of the table below. The
   carrier's share is e_k = x >> n, which is zero for n of 18 or more.
4. S is the sum of e_k over the carriers in use, and R = floor(2^34 / S). The
   carrier with the largest log weight has e_k = 2^17, so S lies between 2^17
   and 2^20.
5. The reference carrier is the lowest-numbered carrier in use with d = 0. Every
   other carrier in use gets w_k = (e_k R + 2^16) >> 17, and the reference
   carrier gets 2^17 minus the sum of those weights.

With one carrier in use its weight is exactly 2^17.

The constants of step 3 are K_i = round(2^17 2^(-2^i / 2048)), as listed in the
table below.

=====  ========
i      K_i
=====  ========
0      131028
1      130983
2      130895
3      130718
4      130364
5      129660
6      128263
7      125515
8      120194
9      110218
10     92682
=====  ========

Normalization timing
--------------------

The normalization takes C_N = 27 K + 44 cycles for every number of carriers in
use, with K the number of carriers of the build. C_N is 260 in the large build
and 152 in the small build. For a CTRL write that sets CTRL.COMMIT in access
cycle a, the new log weights and all linear weights appear in CAR_LOGW and
CAR_WEIGHT together in cycle a + 2 + C_N, so a read whose access cycle is
a + 3 + C_N or later returns them. A commit whose table has no enabled
carrier sets every linear weight to zero in the same way. Such a commit can take
effect before its normalization ends, and a commit written while a normalization
is still running starts it over.

Power reports
=============

``s_pwr_tready`` is high in every cycle outside reset. A beat whose carrier
index is below the number of carriers of the build writes ``s_pwr_tdata`` to
CAR_POWER of that carrier, which holds the new value from the cycle after the
transfer. A beat with a higher index (possible only in the small build) changes
no power and sets FLAGS.SIDEBAND_INDEX. ``s_pwr_tlast`` has no effect in this
release.

Prototype energy
================

SLOT_ENERGY of a slot holds the energy of one phase of its prototype at the
sample rate, which is half the energy of the whole prototype at twice the rate.
With p(0) = 1 and p(-v) = p(v),

  E = round( 2^16 (1/2) sum over u = -255 to 255 of p(u)^2 ),

with the coefficients p(v) as stored in Q1.15. The per-window weight update
uses E.
