..
   ============================================================================
   alignment.rst
   Delay, gain and phase alignment of the DPD captures
   ============================================================================

####################################
Kohima DPD Actuator Alignment
####################################

.. sectnum::
   :depth: 2

******
Design
******

The alignment unit ``kcf_dpd_align`` measures the delay, gain and phase of
the observation capture against the transmit capture. Both captures were
taken with the delay and gain settings of the capture unit, so the unit
measures what is left over, the residual. It cross-correlates the two captures
over a programmable range of lags on a segment of 1024 samples, takes the lag
of the largest correlation, and then sums over the whole capture at that lag
and its two neighbours. A parabola through the three squared magnitudes gives
the fraction of a sample in steps of 1/64. The correlation interpolated to
that fraction, divided by the transmit energy, gives the complex gain. With
write-back enabled, a found result is composed with the capture settings, so
that the next capture is aligned.

The unit runs on command and reads the captures through the capture RAM read
port. Every quantity below is an integer, and a fixed-point model that
follows this document predicts every result bit for bit. The divisions run in
one sequential divider.

Notation
========

The captures hold the transmit samples tx(m) and the observation samples
obs(n), with m and n from 0 to 4095. Each sample is a complex number whose
components are the 16-bit integers of the sample format. conj is the complex
conjugate, and \|z\|^2 is the sum of the squares of the components of z.

The following functions are used on integers:

* floor(x) is the largest integer not above x, and x >> k is floor(x / 2^k)
  for any sign of x.
* bitlen(x) of an integer x >= 0 is the number of bits of x, so bitlen(0) = 0
  and bitlen(1) = 1.
* norm(x) of an integer x >= 0 is the pair (k, x >> k) with
  k = max(0, bitlen(x) - 17). The second value, the mantissa, is below 2^17.
* rnd(x) of a rational x is sgn(x) floor(\|x\| + 1/2), which rounds half away
  from zero.
* sat18(x) limits x to -131072 to 131071, and sat16u(x) limits x to 0 to
  65535.

********
Settings
********

The settings of an alignment are given in the table below. The unit reads the
alignment settings in the cycle of the start command. D, f and C are the
settings that the capture being aligned was taken with, which the capture unit
latched at its arm command and holds until the next one. They can differ from
the registers, which accept writes once the capture has completed. The unit
reads them after the full-length pass, and they cannot change during an
alignment because an arm command is refused while it runs.

==================  ====================  =====================================================
Setting             Register              Use
==================  ====================  =====================================================
t0                  ALIGN_RANGE[10:0]     First lag, signed, -1024 to 1021
c                   ALIGN_RANGE[25:16]    Lag count, 3 to 512, with t0 + c - 1 at most 1023
WRITE_BACK          ALIGN_CTRL[0]         Composes a found result with the capture settings
F                   ALIGN_FLOOR[15:0]     Metric floor, Q0.16
D, f                CAP_DELAY at the arm  Integer delay and fraction of the capture
C                   CAP_GAIN_I, _Q at     Observation gain of the capture, Q2.16
                    the arm
==================  ====================  =====================================================

The register unit refuses a range outside these limits, so the unit never
receives one.

**********
Lag search
**********

Correlation
===========

The correlation at lag t is

   r(t) = sum over n of obs(n) conj(tx(n - t)),

so t is positive when the observation is later than the transmit capture. Its
components are

   Re r = sum of (oI tI + oQ tQ)
   Im r = sum of (oQ tI - oI tQ),

where oI and oQ are the components of obs(n), and tI and tQ those of
tx(n - t). Every product and every sum is exact.

Search
======

The search covers the lags t0 to t0 + c - 1 on the segment of the 1024
observation samples n = 1536 to 2559. The segment sum at lag t is

   s(t) = sum over n = 1536 to 2559 of obs(n) conj(tx(n - t)),

which reads transmit samples 513 to 3583 at most. Each component of s(t) is
at most 2^41 in magnitude.

Each lag gets the key

   Q(t) = 4^k ((\|Re s\| >> k)^2 + (\|Im s\| >> k)^2),

where k is the first value of norm(max(\|Re s\|, \|Im s\|)). Q(t) is
\|s(t)\|^2 with each component cut to 17 significant bits. The peak lag p is the lag with the
largest key. Among lags with equal keys the lowest lag is the peak.

A peak at the first or the last lag of the range (p = t0 or p = t0 + c - 1)
means that the largest correlation may lie outside the range. The alignment
then ends with the not-found result of the section Not found, and software
moves the range towards the peak and starts again.

*****************
Full-length sums
*****************

For a peak p inside the range, the unit sums over every observation sample at
which the three lags p - 1, p and p + 1 all find a transmit sample, which is

   n = max(0, p + 1) to min(4095, 4094 + p).

Over these samples it forms the three correlations and two energies of the
table below. Every sum is exact, and each is below 2^43 in magnitude.

==========  ============================================  ===================================
Sum         Terms                                         Use
==========  ============================================  ===================================
R-          obs(n) conj(tx(n - p + 1))                    Correlation at lag p - 1
R0          obs(n) conj(tx(n - p))                        Correlation at lag p
R+          obs(n) conj(tx(n - p - 1))                    Correlation at lag p + 1
T           \|tx(n - p)\|^2                               Transmit energy at lag p
O           \|obs(n)\|^2                                  Observation energy
==========  ============================================  ===================================

The three correlations share one mantissa scale. With e the first value of
norm(m), where m is the largest magnitude of the six components of R-, R0 and
R+, the mantissas are

   x_j = Re R_j >> e,   y_j = Im R_j >> e,   j in {-, 0, +},

each an 18-bit signed value of -131072 to 131071. The energies are scaled
alone, as (eT, t) = norm(T) and (eO, o) = norm(O).

**************
Fractional lag
**************

The squared magnitudes of the three mantissas,

   P_j = x_j^2 + y_j^2,

feed a parabola whose vertex lies at p + d with

   d = N / (2 M),   N = P+ - P-,   M = 2 P0 - P- - P+.

The fraction is taken in steps of 1/64 as the signed step count u, from -32 to
32:

* If M <= 0 or \|N\| >= M, the vertex lies at or beyond half a sample, and
  u = 32 sgn(N), which is 0 when N = 0.
* Otherwise, with (k, q) = norm(M) and n = \|N\| >> k,
  u = sgn(N) floor((64 n + q) / (2 q)).

The second case rounds 32 n / q half away from zero, and it never exceeds 32.
The residual delay is p + u/64 samples, and it is reported as the integer lag
and the fraction

   lag = p - 1 and frac = 64 + u   if u < 0,
   lag = p     and frac = u        if u >= 0.

****
Gain
****

Interpolated correlation
========================

The correlation at p + u/64 is interpolated by the quadratic through the three
lags. For each component, with a_j = x_j for the real part and a_j = y_j for
the imaginary part,

   a_i = 8192 a_0 + 64 u (a+ - a-) + u^2 (a+ - 2 a_0 + a-),

which is 8192 times the interpolated mantissa and lies below 2^31 in
magnitude. The interpolated correlation is r_i = (x_i + j y_i) 2^e / 8192.

Residual gain
=============

The residual gain is g = r_i / T. In Q2.16, with t the mantissa of T,

   G_I = sat18(rnd(x_i 2^(e + 3 - eT) / t))
   G_Q = sat18(rnd(y_i 2^(e + 3 - eT) / t)).

G = G_I + j G_Q is the published gain. It is the gain of the observation path
left over after the capture gain, so a perfectly aligned capture gives
G = 65536.

Reciprocal
==========

The write-back uses the reciprocal H = 2^32 conj(G) / \|G\|^2, also in Q2.16.
With (eV, v) = norm(G_I^2 + G_Q^2),

   H_I = sat18(rnd(G_I 2^(32 - eV) / v))
   H_Q = sat18(rnd(-G_Q 2^(32 - eV) / v)).

******
Metric
******

The metric is the squared correlation coefficient \|r_i\|^2 / (T O) in Q0.16.
With kI the first value of norm(max(\|x_i\|, \|y_i\|)), the interpolated
magnitude is taken from S = (\|x_i\| >> kI)^2 + (\|y_i\| >> kI)^2, and the
energy product from (eW, w) = norm(t o). The metric is

   metric = sat16u(floor(S 2^(2 kI + 2 e - 10 - eT - eO - eW) / w)).

For a clean linear path it lies close to 65535, and it falls with noise,
distortion and a wrong range.

*********
Not found
*********

A result is not found in each case of the table below. The first case that
applies decides the published values.

===================================================  ====================================================
Case                                                 Published result
===================================================  ====================================================
Peak at the first or last lag of the range           lag p, frac 0, gain 0, metric 0
T = 0 or O = 0                                       lag and frac of the section Fractional lag, gain 0,
                                                     metric 0
G = 0                                                lag, frac, gain 0 and metric as computed
metric < F                                           lag, frac, gain and metric as computed
WRITE_BACK set and the composed delay out of range   lag, frac, gain and metric as computed
===================================================  ====================================================

A not-found result writes nothing back. In every other case the result is
found.

**********
Write-back
**********

With WRITE_BACK set, a found result is composed with the settings D, f and C
of the capture being aligned. The delay in 1/64 sample becomes

   W = 64 D + f + 64 lag + frac = 64 D + f + 64 p + u,

with carry and borrow between the integer and the fraction. A value W outside
0 to 65535 (1023 samples and 63/64) is refused, and the result is not found.
Otherwise the new settings are D' = W >> 6 and f' = W mod 64.

The observation gain is multiplied by the reciprocal and rounded once:

   C'_I = sat18(floor((C_I H_I - C_Q H_Q + 2^15) / 2^16))
   C'_Q = sat18(floor((C_I H_Q + C_Q H_I + 2^15) / 2^16)).

The write-back loads D', f' and C' into CAP_DELAY, CAP_GAIN_I and CAP_GAIN_Q,
replacing any value that software wrote after the arm command, and clears the
valid state of the capture, so the next alignment needs a new capture, which
is taken with the new settings. A result that writes nothing back leaves the
capture valid and the registers as software last wrote them. The outcome of a
register write between a capture and its alignment is given in the Kohima DPD
Actuator Interface Specification, section Capture settings and write-back.

*********************
Results and timing
*********************

Results
=======

The results of the table below are published when the alignment completes.
They keep their values until the next alignment completes or a reset.

=================  =================  ===============================================
Register           Field              Value
=================  =================  ===============================================
ALIGN_LAG          bits 10 to 0       lag, signed
ALIGN_LAG          bits 21 to 16      frac, 0 to 63
ALIGN_GAIN_I       bits 17 to 0       G_I
ALIGN_GAIN_Q       bits 17 to 0       G_Q
ALIGN_METRIC       bits 15 to 0       metric
STATUS             ALIGN_NOT_FOUND    1 when not found
=================  =================  ===============================================

Run time
========

The unit reads the captures in passes. A pass of the search takes the segment
sums of K lags in 2 (1024/L + P) cycles, where L is the number of samples per
beat and P the number of beats read ahead of the segment. The unit requests
one beat per cycle and uses its transmit and observation halves in alternate
cycles, so that the two captures can be read at different addresses. Four
complex multipliers work in every cycle of a pass. The full-length sums take
one pass over the whole capture. The figures of both builds are given in the
table below.

=============================  ===========  ===========
Quantity                       Large        Small
=============================  ===========  ===========
Lags per pass K                4            8
Beats read ahead P             2            7
Search pass (cycles)           1028         2062
Full-length pass (cycles)      4100         8206
Search of 512 lags (cycles)    131584       131968
=============================  ===========  ===========

With the start command in cycle s, the alignment completes in cycle s + R with

   R = 2 + ceil(c / K) Tp + 40                     for a peak at the edge,
   R = 2 + ceil(c / K) Tp + 40 + Tf + 560          otherwise,

where Tp and Tf are the search and full-length pass lengths. R does not depend
on the data. An alignment of 512 lags takes 136,286 cycles (0.277 ms) in the
large build and 140,776 cycles (0.286 ms) in the small build.

Unit interface
==============

The ports of ``kcf_dpd_align`` are given in the table below. The types come
from ``kcf_dpd_pkg``.

=================  =====  ========================  ====================================================
Port               Dir    Type                      Description
=================  =====  ========================  ====================================================
``clk``            in     logic                     Clock
``rst_n``          in     logic                     Reset, active low, synchronized by the top
``cfg``            in     kcf_dpd_align_cfg_t       Alignment settings
``cap_cfg``        in     kcf_dpd_cap_cfg_t         Settings held by the capture unit since its arm
``start``          in     logic                     One cycle, starts an alignment
``status``         out    kcf_dpd_align_status_t    Busy, completion pulse and result
``write_back``     out    kcf_dpd_write_back_t      One cycle, the composed capture settings
``clear_valid``    out    logic                     One cycle, clears the capture valid state
``rd_req``         out    kcf_dpd_cap_rd_req_t      Capture RAM read request
``rd_rsp``         in     kcf_dpd_cap_rd_rsp_t      Capture RAM read response, RD_LAT cycles later
=================  =====  ========================  ====================================================

A start in cycle s is accepted when ``status.busy`` is low in cycle s.
``status.busy`` is high from cycle s + 1 up to and including cycle s + R, the
completion cycle, in which ``status.done`` is high. ``status.result`` carries
the new result from cycle s + R. A found result with WRITE_BACK set raises
``write_back.valid`` and ``clear_valid`` in cycle s + R, and neither is raised
in any other cycle. ``rd_req.valid`` is high only in cycles s + 2 to
s + R - 3, and every response arrives before the completion cycle. The top
gives the capture read port to the unit while ``status.busy`` is high.

************************
Reset and meeting events
************************

Reset stops an alignment at once. The unit is idle from the first cycle after
reset, with no pulse on ``status.done``, ``write_back.valid`` or
``clear_valid``, and its result fields read zero. The block has one reset, so
the capture unit is reset with it and the capture is no longer valid.

The outcome of events that meet in one cycle is given in the table below.

=================================================  ===============================================
Events in one cycle                                Outcome
=================================================  ===============================================
Start while ``status.busy`` is high                Ignored
Start in the completion cycle                      Ignored, because busy is still high
Write-back and ``clear_valid``                     Always together, in the completion cycle
Completion and an APB write of a setting           Cannot meet, the write is refused while busy
Reset and completion                               Reset wins, no pulse and no result
=================================================  ===============================================

********
Accuracy
********

The method assumes that \|r\|^2 is smooth around its peak, which holds for
signals whose occupied bandwidth is well below the sample rate, such as one or
two 100 MHz carriers. The parabola is exact for a quadratic peak, so its error
is smallest near zero residual, where a second run lands after a first run
with write-back. The mantissas keep 17 significant bits, a relative error of
at most 2^-16 in each component.
