..
   ============================================================================
   numerics_fair.rst
   Carrier weight loop arithmetic and timing
   ============================================================================

Weights
=======

Every carrier k has a log weight lw_k (CAR_LOGW, Q5.11 signed) and a linear
weight w_k (CAR_WEIGHT, Q1.17 unsigned). The linear weights of the carriers
enabled in the table that a pulse is built for are proportional to 2^lw_k and
add up to exactly 2^17, so the composite pulse has a center of exactly 1.0.
Every other carrier has a linear weight of zero. Reset sets every log weight
and every linear weight to zero.

Once per window the block estimates the EVM that the cancellation pulses gave
each carrier from the energy that it injected and the share of that energy
that lies in the carrier's band. It moves the log weights so that the ratios
of EVM to budget become equal, normalizes the weights and builds the next
pulse from them. A commit places the log weights for the committed table and
then normalizes them in the same way. Every quantity below is an integer. The
shift x >> n is arithmetic and rounds toward minus infinity, div(x, n) is
x / n truncated toward zero with div(x, 0) = 0, and
clamp(x) = min(max(x, FLOOR), CEILING) with FAIR_FLOOR and FAIR_CEILING read
as signed Q5.11 values, so the ceiling wins when the floor is above it.

Window measurement
==================

Injected energy and length
--------------------------

The estimate starts from the energy that the block added to the signal, which
is measured at the ports. The block holds every input beat for the latency N
of the build in a delay line, so the input samples of a beat are at hand when
the output beat that carries them leaves. For every output beat and for every
lane, it forms the difference of the input and output samples per component,

  dI = xI - yI,  dQ = xQ - yQ,

as 17-bit signed integers with LSB 2^-15. The beat energy is the sum over the
lanes of dI^2 + dQ^2, an unsigned integer of at most 34 bits with LSB 2^-30.
The injected energy D of a window is the sum of the beat energies of the output
beats that carry the window's input beats, from its first beat up to the beat
before the first beat of the next window. It is held in 58 bits, which cannot
overflow within the 2^24 - 1 beats that L can count. D therefore contains
every change that the block made to the window's samples, which includes
saturation in any iteration and the parts of pulses of neighbouring windows
that reach up to 127 samples into the window. The length L of a window is its
number of beats at the pipeline input, saturated at 2^24 - 1.

The windows of the output beats are the windows that the block started, so a
marker that starts no window (a short window) neither ends D nor starts a new
one, even though it is copied to ``m_axis_tuser``. The block therefore takes
the window of an output beat from the window context that the beat carries
through the pipeline, not from the marker at the output.

A window ends at the start of the next window. Let t be that window start and
e the cycle of the enable number N after it, with the enable of t counted as
number 0. In enable N the first beat of the next window enters the output
slice. D and L of the ended window are complete in cycle e + 6 and known from
cycle e + 7. The energy of an output beat reaches the sum a fixed number of
cycles after the enable that moves the beat into the output slice, whatever
the enables after it, so backpressure can delay D but never change it.

The structure assumed by these cycle counts registers the difference in the
cycle after the enable, then the squares, the sum per lane, the sum over the
lanes and the running sum, one step per cycle. The running sum is kept as
parts of 24, 24 and 10 bits with a registered carry between neighbouring
parts. When the next window's first beat reaches the running sum, the parts
and the carries still pending are captured, and the captured total is formed
in the next cycle by one adder that sits alone in its stage. Each adder wider
than 24 bits and each multiply then sits alone in its stage.

A window is measured when its context has a valid bank and its enable bit set.
Windows that are not measured change no weight, no estimate and no flag of
this section.

Band energy
-----------

The block also measures where in frequency the injected difference lies. It
forms the power spectrum of the differences dI + j dQ in blocks of output
beats and sums, for every window, the power F over all bins of the window's
blocks and the power F_k over the bins that belong to the band of carrier k.
The band of an enabled carrier is formed from its offset and SLOT_WIDTH of its
slot. The blocks, the bins, the bands, the sums and the cycle from which F and
F_k of a window are known are specified with the band measurement, where an
empty band is also defined. A SLOT_WIDTH write never changes the bands of a
window, because a write to a slot that an enabled carrier of the table in
force uses is refused.

Bank records
------------

Every pass records, for each carrier, the enable bit and the budget of the
table that the pass builds from, which is the committed table while a commit
is pending and the table in force otherwise. When a window ends, the record of
the bank that it used is copied. A bank is never written while a window uses
it, so the copy holds the table that the window's pulse was built from. This
includes the first window of a swap, which is measured with the record of the
new bank. Below, the enable bits and B_k are the values of this copy.

Power reports
=============

Beats and reports
-----------------

``s_pwr_tready`` is high in every cycle outside reset. A beat whose carrier
index is below the number of carriers of the build writes ``s_pwr_tdata`` to
CAR_POWER of that carrier, which shows the new value from the cycle after the
transfer. A beat with a higher index (possible only in the small build) changes
no power and sets FLAGS.SIDEBAND_INDEX.

A report is the sequence of beats up to and including a beat with
``s_pwr_tlast`` set. It can have any number of beats in any order. Its powers
P_k are the values of CAR_POWER after its last beat, so a carrier without a
beat in the report keeps its previous power. The combiner should send a beat
for every carrier of the build that carries signal, including a carrier that a
later commit will enable, because a commit places a new carrier from its
reported power.

Report of a window
------------------

Reports are matched to windows by the cycle of their last beat. For a window
that ends at the window start t, and with t0 the window start before t, the
report of the window is the first report whose last beat is transferred after
cycle t0 + 1024 and no later than cycle t + 1024. For the first window after
reset the interval starts at the reset. Further reports in that interval update
CAR_POWER only. The rule also covers a report that the combiner sends while the
first beat of the next window still waits at the input.

The report is decided in the cycle after its last beat. When no report comes
in time, the report is missing, which is decided in cycle t + 1025. Updates and
commits read the powers of the latest report that was taken as the report of a
window, in the cycle in which they start, and they read zero for every carrier
before the first such report. An update or a commit placement that starts in
the cycle in which a report is decided, or later, reads its powers. With one
report per window this is the report of the window being updated. Every report
is matched to its window in this way, whether or not that window has a valid
bank and is measured.

Logarithm
=========

The base-2 logarithm lg(x) of an unsigned integer x of up to 58 bits has LSB
2^-16 and is computed as follows.

1. n is the position of the most significant one of x, and lg(0) = 0.
2. The mantissa is m = x << (17 - n) for n below 17 and m = x >> (n - 17)
   otherwise, so that 2^17 <= m < 2^18.
3. For j from 1 to 16 the square q = m m is formed. When q >= 2^35, bit j of
   the fraction is one and m = q >> 18. Otherwise bit j is zero and
   m = q >> 17.
4. lg(x) = 2^16 n + f, where f has bit j of the fraction at weight 2^(16-j).

The result is never above the exact logarithm and at most 2.4 LSB below it,
because every step truncates.

Weight update
=============

Start and events
----------------

The update of a measured window is decided in the first cycle d in which D is
known, F and F_k are known and the report of the window is decided. In cycle
d + 1 the following events are signalled, each under its condition, and the
FLAGS bit is set from cycle d + 2.

* MISSING_REPORT when the report is missing.
* QUIET_WINDOW when the report is present and D = 0 or F = 0.
* ZERO_POWER when the report is present and a carrier enabled in the table in
  force in cycle d has zero power in the latest report taken by cycle d, which
  holds the powers that an update starting then would read.
* EMPTY_BAND when the report is present and a carrier that has a band among
  the window's bands has an empty band.

ZERO_POWER and EMPTY_BAND can come with QUIET_WINDOW, with each other or with
an update. A missing report, D = 0 or F = 0 holds every estimate and every
weight. Otherwise the update starts in the first cycle u from d + 1 on in
which no commit request is made and no update, commit or normalization is
running. It takes D, L, F, F_k and the copied record in cycle u, so a later
window can end and complete its sums while the update runs. An update that
has not started when the next window starts is dropped.

Estimate
--------

Carrier k is charged with the part D F_k / F of the injected energy that lies
in its band. An estimate is made for the measured carriers, which are enabled
in the record and have P_k and F_k nonzero. With lambda = 1 in the large build
and lambda = 0 in the small build, the estimate and the EVM-to-budget ratio of
a measured carrier are

  X     = lg(D) - lg(L) - lg(F) - 2^16 lambda,
  V_k   = X + lg(F_k) - lg(P_k),
  rho_k = V_k - 2 lg(B_k) + 2^16 32.

V_k is log2 of EVM_k^2 = D F_k / (F L 2^lambda P_k) with LSB 2^-16, where
L 2^lambda is the length in samples. D and P_k have the same LSB, and so do F
and F_k. rho_k is log2 of EVM_k^2 / B_k^2. CAR_EVM of every measured carrier
becomes sat16((V_k + 128) >> 8), where sat16 limits to the range -32768 to
32767. CAR_EVM of the other carriers is kept. The estimates are written even
while a commit is pending.

Note that a carrier that reports zero power is not measured, but its band
energy still counts in F. Energy that the pulses put between and beside the
carriers counts in F and in no F_k, so it is charged to no carrier.

Controller
----------

The carriers in use are the measured carriers that are enabled in the table in
force and have B_k nonzero. With n carriers in use, no commit pending and n of
at least 2, the log weights of the carriers in use move as follows, with mu
the value of FAIR_STEP. FAIR_STEP, FAIR_FLOOR and FAIR_CEILING are read in the
cycle in which an update or a commit placement starts and hold for the whole
run. A write that meets a pending or running update or placement is covered in
the section Simultaneous events.

1. h and l are the largest and smallest rho_k, and the midpoint is
   mid = (h + l) >> 1.
2. For each carrier in use, e_k = (rho_k - mid) >> 5 limited to the range
   -131072 to 131071, and the move is v_k = -((mu e_k + 2^15) >> 16), with
   LSB 2^-11.
3. The mean move is vbar = div(sum of v_k, n), with the remainder
   r = sum of v_k - n vbar.
4. The trial log weight is t_k = clamp(lw_k + v_k - vbar - a_k), where a_k is
   sgn(r) for the \|r\| lowest-numbered carriers in use and zero for the others.
5. The recentring shift is s = div(S, n) with S = sum of lw_k - sum of t_k,
   both sums over the carriers in use, and the remainder is r' = S - n s.
6. The new log weight is lw_k = clamp(t_k + s + b_k), where b_k is sgn(r') for
   the \|r'\| lowest-numbered carriers in use and zero for the others.

Every other carrier keeps its log weight. The weights are then normalized over
the carriers enabled in the table in force, and a pass builds the next pulse
from that table. With fewer than two carriers in use, or while a commit is
pending, the update only writes the estimates. A carrier that reports zero
power is never in use, so it keeps its weight, and with one carrier in use its
log weight cannot move. With a single enabled carrier the normalization gives
it a weight of exactly 1.0.

Steps 3 and 4 give every LSB of the remainder back to one carrier, so without
a clamp an update leaves the sum of the log weights of the carriers in use
unchanged, and S and s of step 5 are zero. When the first clamp holds a
carrier at a bound, steps 5 and 6 spread what the clamp removed over all
carriers in use, and the second clamp keeps every log weight within the
bounds. The second clamp then takes back the held carrier's share of the
shift, so the sum moves by that share, and the move stays after the carrier
leaves the bound. Log weights start at zero, and each commit keeps their mean
to within one LSB, so the mean can move by up to one LSB per commit. With the
reset values of FAIR_FLOOR and FAIR_CEILING (plus and minus 4 in log2) and the
mean at zero, the clamps act only when a carrier in use must lie more than 4
from the mean. With n carriers in use and one of them apart from the others,
that is a weight ratio above 2^(4n/(n - 1)), which is 256 for two carriers, 64
for three and 40 for four.

Commit
======

Placement
---------

A commit request places the log weights for the committed table before it
normalizes them. A placed carrier starts near the log weight that makes its
EVM-to-budget ratio equal to that of the others, so a change of budget or
prototype, or a new carrier, keeps the ratios balanced across the swap.

For a table T (the table in force or the committed table), B_k^T is the budget
of carrier k and E_k^T is SLOT_ENERGY of its slot. With P_k from the latest
report, the target of carrier k is

  g_k^T = 2 lg(B_k^T) + lg(P_k) - lg(E_k^T),

which is log2(B_k^T sqrt(P_k / E_k^T)) with LSB 2^-17. A log weight times 64
has the same LSB. The carriers in use for the placement are those enabled in
the table in force with B_k, E_k and P_k nonzero, and there are n_U of them.
The placement takes the following steps.

1. A carrier enabled in both tables is retained and takes
   x_k = 64 lw_k + g_k^C - g_k^A, where C stands for the committed table and A
   for the table in force. P_k cancels in this difference. When any of
   B_k^A, E_k^A, B_k^C and E_k^C is zero, x_k = 64 lw_k.
2. A carrier enabled only in the committed table, with B_k^C, E_k^C and P_k
   nonzero, is seeded when n_U is at least 1. It takes
   x_k = r + g_k^C, with r = div(sum of (64 lw_j - g_j^A), n_U) over the
   carriers in use.
3. The retained and seeded carriers are placed, and there are n_F of them.
   When the table in force has n_A >= 1 enabled carriers and n_F >= 1, the
   shift is z = div(64 times the sum of lw_j over the n_A carriers, n_A) minus
   div(sum of x_j over the placed carriers, n_F), and z = 0 otherwise.
4. Every placed carrier takes lw_k = clamp((x_k + z + 32) >> 6).

Every other carrier keeps its log weight until the normalization.

Normalization
-------------

The normalization works on a set of carriers in use, which is the committed
table for a commit and the table in force for an update, and a subset of
placed carriers, which is every carrier in use for an update. Every quantity is
an integer, and lw and the differences d have LSB 2^-11.

1. A carrier in use that is not placed takes the mean div(sum of lw_j, count)
   over the placed carriers, which is zero when no carrier is placed. A commit
   therefore starts a new carrier that it cannot seed at the mean log weight of
   the placed carriers.
2. M is the largest log weight of the carriers in use.
3. For each carrier in use, d = M - lw_k, q = d >> 11 and f = d mod 2048.
   Start with x = 131072. For i from 10 down to 0, wherever bit i of f is set,
   x = (x K_i + 2^16) >> 17 with the constants K_i of the table below. The
   carrier's share is e_k = x >> q, which is zero for q of 18 or more.
4. T is the sum of e_k over the carriers in use, and R = floor(2^34 / T). The
   carrier with the largest log weight has e_k = 2^17, so T lies between 2^17
   and 2^20.
5. The reference carrier is the lowest-numbered carrier in use with d = 0. Every
   other carrier in use gets w_k = (e_k R + 2^16) >> 17, and the reference
   carrier gets 2^17 minus the sum of those weights.

Every carrier that is not in use gets a weight of zero, and a commit whose
table has no enabled carrier sets every weight to zero and keeps every log
weight. The constants of step 3 are K_i = round(2^17 2^(-2^i / 2048)), as
listed in the table below.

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

Timing
======

The cycle counts of the loop are fixed for each build, whatever the number of
enabled carriers, the data or the pipeline enable. They are given in the table
below, with K the number of carriers of the build.

============================================  ===========  =====  =====
Interval                                      Formula      Large  Small
============================================  ===========  =====  =====
Enables from a window start to D, N           latency      480    478
Update start to new CAR_EVM, C_E              62 + 61 K    550    306
Update start to new weights, C_U              180 + 99 K   972    576
Commit request to new weights, C_N            155 + 136 K  1243   699
============================================  ===========  =====  =====

N is the latency of the build in beats.

The events of a commit whose CTRL write has its access cycle in cycle a, and of
an update that starts in cycle u, are given in the table below. For a register
field the entry is the first setup cycle of a read that returns the new value,
which is the first cycle in which the register file holds it. The commit
request is a cycle inside the block.

========================================  ===========
Event                                     Cycle
========================================  ===========
Commit request                            a + 1
New CAR_LOGW and CAR_WEIGHT of a commit   a + 1 + C_N
New CAR_EVM of an update                  u + C_E
New CAR_LOGW and CAR_WEIGHT of an update  u + C_U
========================================  ===========

A commit shows the placed log weights and all linear weights together, and a
commit whose table has no enabled carrier sets every weight to zero in the
same cycle. Only an update that moves the log weights writes CAR_LOGW and
CAR_WEIGHT, and it then builds the pulse in the same way as a commit. A commit
or an update runs until the cycle before its weights show, and an update that
only writes the estimates runs until the cycle in which they show. A waiting
update can start in the cycle after that.

A commit request abandons any update, placement or normalization in progress,
and a commit placement then starts over. An abandoned update changes no
estimate when the request comes before the cycle in which its estimates would
show, and no weight when it comes before the cycle in which its weights would
show. When the report comes within 1024 cycles of the window start, the pulse
of the update is complete before the next window start, even under
backpressure, unless a commit intervenes.

Loop dynamics
=============

D, L and F are common to all carriers, so they cancel in rho_k - mid, and the
balance that the loop reaches depends only on the band energies, powers and
budgets. When the noise in a carrier's band comes from its own part of the
pulse, rho_k - mid changes by 2 for every unit of log weight near that
balance. The pulse built from the update of window n is first used in window
n + 2, so a deviation of the log weights obeys x(n + 1) = x(n) - 2 mu x(n - 1).
The reset value of FAIR_STEP, mu = 1/8, puts both roots of z^2 - z + 2 mu at
0.5, which is the fastest response without overshoot. A larger step overshoots
with roots of magnitude sqrt(2 mu), and a step of 1/2 or more is unstable.
With the reset value, four carriers with powers spanning 10 dB and budgets
spanning 2:1 start from equal weights with a spread of up to 5.3 in rho, and
the recursion brings it below 0.4, which is a ratio of 1.15 in EVM to budget,
within eight windows of the first measured window. Noise that leaks into a
band from a neighbouring carrier lowers the gain g below 2, and the recursion
x(n + 1) = x(n) - g mu x(n - 1) then settles more slowly, still without
overshoot.

Prototype energy
================

SLOT_ENERGY of a slot holds the in-band energy of one phase of its prototype
at the sample rate, for the occupied bandwidth B of the carrier that uses the
slot. Only the commit placement uses it. With Fs the sample rate, p(0) = 1,
p(-v) = p(v) and the coefficients p(v) as stored in Q1.15,

  E = round( 2^16 (1/2) sum over u and v from -255 to 255 of p(u) p(v) beta sinc(beta (u - v)) ),

where beta = B / (2 Fs) and sinc(x) = sin(pi x) / (pi x). This is half of the
energy of the prototype at twice the sample rate within the band from -B/2 to
B/2, which is the part of a pulse that lands on the carrier's subcarriers. The
block uses the register value as written. With beta = 1 the sum gives the whole
energy of one phase instead, which shifts the log weight that a commit places
for carriers of different widths by the ratio of whole to in-band energy
(about 0.3 dB for a 20 MHz carrier in the large build).
