..
   ============================================================================
   design_obs.rst
   Capture unit of the DPD block
   ============================================================================

####################
Capture Unit Design
####################

.. sectnum::
   :depth: 2

*********
Structure
*********

``kcf_dpd_obs`` implements the capture as the document Kohima DPD Actuator
Capture specifies it. The transmit tap and the observation stream each run
through a pipeline that advances only when its own stream moves, so both
pipelines hold their samples while a stream stalls and stay indexed by sample.
During a capture both streams move in every cycle, so the two pipelines run in
lockstep and their outputs reach the capture RAMs in the same cycle. The
modules of the unit are listed in the table below.

===========================  ================================================
Module                       Content
===========================  ================================================
``kcf_dpd_obs``              Tap select, integer delay line, observation
                             delay, write lane shift, capture RAMs, read port
``kcf_dpd_capture``          Settings taken at the arm command, fill count,
                             triggers, state, write sequence, abort, disarm
``kcf_dpd_frac``             Sample window and the 8-tap fractional filter
``kcf_dpd_obs_gain``         Complex observation gain
``kcf_dpd_frac_coef_pkg``    Coefficient table, written by
                             ``scripts/gen_dpd_frac.py``
===========================  ================================================

*************
Transmit path
*************

The tap register takes the actuator input or output beat on every tap move,
as the setting taken at the arm selects. The integer delay line is a register
file behind ``kcf_ram_1r1w`` that holds one beat per word, 512 beats of 64
bits in the large build and 1024 beats of 32 bits in the small build. D splits
into a beat shift of D / L beats and, in the large build, a lane shift of
D mod 2. On every move the tap register is written at the write pointer and
the word at the write pointer less the beat shift is read. A beat shift of 0
is taken from a bypass register instead, because that read would meet the
write of the same word. The read address is never more than 511 (large) or
1023 (small) words behind the write, so a read never meets a write in the
register file. For an odd D, the lane shift combines the upper lane of the
previous delayed beat with the lower lane of the current one.

The delayed beats enter a window of 5 beats (large) or 8 beats (small) that
holds the 8 samples each output lane needs, 3 ahead of the output sample and
4 behind it. The filter stages are given in the table below. Every product and
every adder over 24 bits has a stage of its own.

=====  ================  =================================================
Stage  Register          Content
=====  ================  =================================================
1      ``product_q``     16 x 18 products, 8 per lane and component
2      ``pair_q``        Sums of two products, 37 bits
3      ``quad_q``        Sums of four products
4      ``total_q``       Sum of eight products
5      ``rounded_q``     Sum plus 2^15
6      ``out_q``         Arithmetic shift by 16, limited to 16 bits
=====  ================  =================================================

The coefficients of the phase are read from the constant table into
``coef_q`` on every cycle. The phase changes only at an arm command, long
before a capture can start, so the table read has a whole cycle.

****************
Observation path
****************

The gain unit registers the observation beat, forms the four 16 x 18
products per lane, the two 35-bit sums, the rounding sum and the saturated
word, in five stages. A delay of 6 (large) or 7 (small) beats follows it, so
that the observation side has the same number of registers as the transmit
side. The delay contains the 3 samples of filter look-ahead, which is the
fixed observation-side delay of the specification.

The transmit side has 11 registers from the tap port to the writer in the
large build and 12 in the small build: the tap register, the delay line, the
window, the 2 or 3 beats of look-ahead and the six filter stages. That count
is the pipeline delay Q of the specification.

*****************
Capture control
*****************

``kcf_dpd_capture`` holds the state (Idle, Armed, Capture), the valid,
aborted and remembered-trigger flags, and the one-cycle ``done`` and
``aborting`` registers. It takes the settings from ``cfg`` at the arm command
and gives them to the datapath, so a register write can never change a
running capture. The same held settings leave the unit on ``settings`` for
the alignment, whose write-back must compose with the settings of the capture
and not with registers written after it. The fill count adds L on every tap
move in state Armed and stops once it reaches D + 8.

A disarm command in state Armed or Capture sets the state to Idle and clears
the remembered trigger, and it touches nothing else. It ranks below the arm
command and above every event of the state machine, and the start decision
also excludes it, so no capture starts in its cycle. The write enable comes
from the state, so the last write is the one issued in the command cycle. The
flags need no action because they are clear in both states. In state Idle the
command is ignored, so ``clear_valid`` keeps its own effect.

At the start, a countdown is loaded with Q - 1 + l0. In state Capture it
counts down to zero, after which a beat address counter steps on every cycle
and each step is one write. The capture completes on the write of beat
4096 / L - 1, unless either stream failed to move in the same cycle. A start
at lane 1 makes the writer combine the upper lane of the previous beat with
the lower lane of the current one, for both streams alike.

****************
Capture RAMs
****************

Each capture RAM is a ``kcf_ram_1p`` of 2048 beats of 64 bits (large) or
4096 beats of 32 bits (small). The port of both RAMs is driven from
registers, enable, write enable, address and write data, because each
address bit loads every macro of both RAMs and a multiplexer in front of
that load missed the clock. A write is therefore stored one cycle after its
beat leaves the pipeline, and a read request is registered before the RAM
reads it. To keep the read latency at RD_LAT = 2, the read data leave the
unit from the RAM output without a further register, gated to zero for a
request that arrived in state Capture.

Of the port registers only the enable is reset. The write enable, address and
write data are loaded on every cycle without reset, so a reset near a clock
edge can only drop the enable of a write, which then stores its own beat or
nothing. This matters for the last beat, which is stored while ``done`` is
high. The read data gate comes from the enable register, so no register
without reset reaches a status output or ``rd_rsp.valid``.

************
Verification
************

The unit testbench in ``dv/dpd/unit/obs`` drives the unit in Verilator and
compares every status output and the held settings in every cycle, and every
read response, with a C++ model written from the capture document. The model
recomputes the coefficients from the Kaiser-windowed sinc with the standard
library's Bessel function. It does not read the generated table. The model takes its
lane count from the same define as the RTL, and the testbench does not
compile when the two differ. The tests ``fill`` and ``window`` also check the
start and completion cycles of the unit's own status outputs against the
figures of the capture document, beside the model. The tests are listed in
the table below.

==============  ==============================================================
Test            Content
==============  ==============================================================
identity        Reset settings, software trigger given during the fill
settings        Eight captures with random D (0, 1, 1023 among them), f,
                gain and tap, random stalls of both streams before the
                trigger, and new register values after each capture that
                the held settings must not take before the next arm
external        External trigger, with software triggers that are ignored
marker          TUSER marker, markers during the fill are lost
level           Level trigger on a quiet signal with rare peaks, starts at
                lane 1 in the large build
abort           A missed move of either stream at six points of the capture,
                including its last cycle, and a start without an observation
                beat
reset           Reset at a random point of a capture, arm in the first cycle
                after reset, then a complete capture
events          Arm with a trigger, arm during a capture and in cycle c_end,
                ``clear_valid`` with an arm, reads during a capture
saturation      Full-scale sign patterns with the half-sample phase and gains
                at the limits of Q2.16
fill            Start cycle by the fill rule for D of 3, 100 and 1023 with
                the tap moving every cycle, and for D of 3 and 100 with tap
                stalls, software trigger remembered from cycle a + 3
window          Capture length and ``done`` cycle from the build table, then a
                gap of either stream at c0 + 2059, c_end and c_end + 1
==============  ==============================================================

The results of ``make -C dv/dpd/unit/obs test_large test_small`` are given in
the table below. Every test passes in both builds with no mismatch.

=======  =====  =======  ========  ===============  ============
Build    Seed   Tests    Cycles    Words compared   Mismatches
=======  =====  =======  ========  ===============  ============
Large    1      11       217627    151552           0
Small    2      11       427298    151552           0
=======  =====  =======  ========  ===============  ============

*********
Synthesis
*********

The unit was synthesized alone for both builds with the block's Yosys script
and timed with OpenSTA at the slow corner, with 500 ps of input and output
delay on every port. The results are given in the table below.

=======  ========  ===========  ==============================  ================
Build    Cells     Area (um2)   Macros                          Worst slack (ps)
=======  ========  ===========  ==============================  ================
Large    65396     20645.5      32 fakeram7_256x32, 4 regfile   542.3
Small    35449     17795.7      32 fakeram7_256x32, 8 regfile   507.9
=======  ========  ===========  ==============================  ================

The large row was measured on the present RTL and the small row before the
disarm command and the capture port without reset. The macros take 12108.3
um2 of the large build and 13209.0 um2 of the small build. The worst path of
the small build runs from ``tap_amp`` through the level comparison and the
start decision to the write address counter, and that of the large build from
the settings taken at the arm to a product of the observation gain. The register
file macro is fakeregfile_128x64.
