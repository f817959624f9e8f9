..
   ============================================================================
   capture.rst
   Observation capture of the DPD actuator
   ============================================================================

####################################
Kohima DPD Actuator Capture
####################################

.. sectnum::
   :depth: 2

*************
Capture path
*************

The capture unit records the transmitted signal and the observed PA output
side by side, so that they can be aligned and used to estimate coefficients.
The transmit side is taken from a tap at the output stage of the actuator. It
passes through an integer delay of D samples and a fractional delay of f/64
sample, and is written to the transmit capture RAM. The observation stream is
multiplied by a complex gain and written to the observation capture RAM in the
same cycles. A capture holds 4096 consecutive samples of each stream.

The settings come from the register map as given in the table below.

==================  ==================  ==============================================
Setting             Register            Use
==================  ==================  ==============================================
Transmit tap        CTRL.TX_TAP         0 actuator input, 1 actuator output
Trigger source      CAP_CTRL            Software, external, marker or level
Level L             CAP_LEVEL           Amplitude level of the level trigger
Integer delay D     CAP_DELAY[9:0]      0 to 1023 samples
Fraction f          CAP_DELAY[21:16]    0 to 63, in 1/64 sample
Gain g              CAP_GAIN_I, _Q      Complex observation gain, Q2.16
==================  ==================  ==============================================

A capture uses the settings as they stand in the cycle of the arm command, and
the unit keeps them until the next arm command, through a disarm command too.
The register unit refuses writes to these settings while the unit is armed or
capturing, so a write in state Idle takes effect at the next arm. An alignment
composes its write-back with the settings that the unit keeps, which are those
of the capture being aligned. After reset the unit holds the reset values of
the register map.

Streams and coincidence
=======================

The transmit tap stream is the sequence of samples of the beats that leave
stage N - 1 of the actuator, in order. It moves in a cycle in which the
pipeline steps and the beat at stage N - 1 is a real beat, and each move
delivers one beat of L samples. Tap sample m is therefore transmit sample m
after reset. With CTRL.TX_TAP at 0 it is the actuator input x(m), taken from
the bypass-matched copy at the output stage, and with CTRL.TX_TAP at 1 it is
the output y(m). Both taps have the latency of the output, so the same path
delay applies to both.

The observation stream moves in every cycle in which ``s_orx`` transfers a
beat. Its samples are numbered o(n) in arrival order. An observation sample
and a tap sample are coincident when they arrive in the same cycle and in the
same lane. At the block ports, the tap beat that moves in a cycle is the
transmit beat that enters the output slice in that cycle.

The path delay P of an observation path is defined on coincidence. A path has
delay P when the observation sample coincident with tap sample m is the PA
response to the tap samples around m - P.

Integer delay
=============

The delayed tap stream is

   u(m) = t(m - D),

where t(m) is tap sample m and D the integer delay of 0 to 1023 samples. The
delay line sits in a register file behind the one-read one-write RAM wrapper
and counts samples across lanes, so an odd D in the large build moves each
sample to the other lane.

Fractional delay filter
=======================

The fractional delay of f/64 sample is made by an 8-tap filter with a phase for
each of the 64 values of f. Each component of transmit word s is

   S = sum over k = 0 to 7 of h_f[k] u(s + 3 - k)

   x(s) = sat16(floor((S + 2^15) / 2^16)),

with u and h_f[k] as integers, every product and the sum exact, and sat16 a
limit to -32768 to 32767. I and Q are filtered alike with the same
coefficients. Phase 0 is the identity, h_0[3] = 65536 and every other tap 0,
so x(s) = u(s) for f = 0. Phase f approximates u at position s - f/64, which
is u(s + 3 - k) at k = 3 + f/64. The filter looks 3 samples ahead of the
integer position, and the observation side is delayed by the same 3 samples,
as given in section Matching.

The coefficients h_f[k] are 18-bit two's complement integers with LSB 2^-16.
They are designed as a Kaiser-windowed sinc. For phase f and tap k, with
d = k - 3 - f/64,

   w = I0(6 sqrt(1 - (d / 4)^2)) / I0(6)

   r[k] = sinc(d) w, with sinc(d) = sin(pi d) / (pi d) and sinc(0) = 1

   h_f[k] = floor(65536 r[k] / (r[0] + ... + r[7]) + 1/2),

where I0 is the modified Bessel function of the first kind of order 0. The
taps of a phase are scaled to a sum of 1 before rounding, and no value lies
within 10^-6 of a rounding tie. Phase 32, the half-sample delay, is
-401, 2551, -9339, 39957, 39957, -9339, 2551, -401.

The error of the rounded table against an ideal delay of 3 + f/64 samples,
over all phases and relative to the signal amplitude, is given in the table
below. Fs is the sample rate.

===================  ===============
Band                 Worst error
===================  ===============
0 to 0.1 Fs          -63.5 dB
0 to 0.2 Fs          -59.1 dB
0 to 0.25 Fs         -57.2 dB
0 to 0.3 Fs          -32.5 dB
===================  ===============

The magnitudes of a phase sum to at most 1.5945, so a transmit word can
saturate only for tap samples within 4 dB of full scale in an unfavourable
pattern.

Observation gain
================

For an observation sample o = I + jQ and the gain g = gI + j gQ, both as
integers, the block forms the exact products

   P_I = I gI - Q gQ

   P_Q = I gQ + Q gI

with LSB 2^-31, and each component of the observation word is

   sat16(floor((P + 2^15) / 2^16)).

The reset gain 0x10000 (1.0) passes the observation unchanged.

Matching
========

A capture starts at tap sample m0 and at the coincident observation sample n0,
as given in section Start of a capture. For k from 0 to 4095, word k of the
transmit capture is x(m0 + k) and word k of the observation capture is the
gain-scaled o(n0 + k).

The transmit word k is therefore the tap signal at position
m0 + k - D - f/64, and the observation word k is coincident with tap sample
m0 + k. Settings D and f match a path of delay P when D + f/64 = P. An integer
delay of 0 and a fraction of 0 match a path delay of 0, and then word k of both
captures holds coincident samples.

To reach this, the observation stream is delayed inside the unit by 3 samples,
the look-ahead of the filter, and by the same pipeline as the transmit side.
The observation delay is fixed, so it reads no setting. A path taken from
``m_axis`` back to ``s_orx`` with no delay, with the output flowing without
backpressure, has a path delay of one beat (L samples), because a beat appears
on ``m_axis`` one cycle after it enters the output slice. Such a loop is matched
by D = L, which leaves at least one sample of room below it for a negative
residual fraction.

****************
Capture control
****************

Capture states
==============

Captures are one-shot. Software arms the unit, the first trigger while armed
starts a capture, and the capture ends by itself and returns the unit to state
Idle. Software can also return the unit to state Idle at any time with a
disarm command, for example when a trigger does not come (section Disarming).
The unit is in one of the states of the table below.

==========  ===========================================================
State       Meaning
==========  ===========================================================
Idle        Not armed and no capture runs
Armed       Waits for a trigger
Capture     A capture runs
==========  ===========================================================

Beside the state, the unit holds two flags. Valid is set when a capture
completes, and it means that the RAMs hold a complete capture that has not been
aligned with write-back. Aborted is set when a capture is aborted. The status
outputs are given in the table below. Each is a register output, so it shows
an event in the cycle after the event.

==============  ====================  ==============================================
Output          STATUS bit            High
==============  ====================  ==============================================
``armed``       ARMED                 In state Armed
``capturing``   CAPTURING             In state Capture
``valid``       CAPTURE_VALID         While the valid flag is set
``aborted``     CAPTURE_ABORTED       While the aborted flag is set
``done``        none                  One cycle, the first cycle after completion
``aborting``    none                  One cycle, the first cycle after an abort
==============  ====================  ==============================================

The register unit counts each ``done`` pulse in STAT_CAPTURES and sets the
CAPTURE_DONE interrupt, and it counts each ``aborting`` pulse in STAT_ABORTS
and sets the ERROR interrupt.

Arming
======

An arm command in cycle a puts the unit into state Armed from cycle a + 1,
whatever state it was in. It clears the valid and aborted flags and any
remembered trigger, takes the settings, and restarts the fill count. A capture
that runs in cycle a is stopped with no ``done`` or ``aborting`` pulse and is
counted nowhere. The capture RAMs then hold an unspecified mix of its words
and older ones. An arm while armed restarts the wait with the settings as they
stand in its cycle, and a disarm command leaves state Armed without a capture.

The fill count F is the number of tap samples that have moved in the cycles
after cycle a and before the current cycle. A trigger can start a capture only
in a cycle in which F >= D + 8. The delay line and the filter then hold only
tap samples that moved after the arm, taken with the new settings.

Triggers
========

The trigger source selects one of the four triggers of the table below. A
trigger of any other source is ignored.

=====  ===========  ========================================================
Code   Source       Trigger event in cycle c
=====  ===========  ========================================================
0      Software     CMD.TRIGGER is written in cycle c (``cmd.trigger``)
1      External     The ``trigger`` input is high in cycle c
2      Marker       The tap stream moves in cycle c, and the TUSER bit of
                    its beat is 1
3      Level        The tap stream moves in cycle c, and the amplitude a of
                    a sample of its beat exceeds L (a > L)
=====  ===========  ========================================================

The amplitude of the level trigger is the 16-bit amplitude a of the actuator
input sample, as defined in the interface specification, section Amplitude. It
is the same sample as the tap sample, and it is used with either transmit tap.
The reset level 0xFFFF can never be exceeded.

A software or external trigger in state Armed that cannot start a capture in
its own cycle is remembered until it starts one. A marker or level trigger
that cannot start a capture in its cycle is lost. A trigger in state Idle or
Capture, and a trigger in the cycle of an arm or disarm command, is ignored
and not remembered.

Start of a capture
==================

A capture starts in cycle c0 when all of the following hold in that cycle:

* the unit is in state Armed,
* no arm or disarm command is given,
* the tap stream moves,
* F >= D + 8,
* a trigger event of the selected source occurs, or a software or external
  trigger is remembered.

The start sample m0 is a sample of the tap beat that moves in cycle c0. It is
lane 0 of that beat for the software, external and marker triggers. For the
level trigger it is the lowest lane whose amplitude exceeds L, so in the large
build a capture can start at lane 1. The start lane is l0. The observation
start sample n0 is lane l0 of the observation beat that moves in cycle c0,
which is coincident with m0.

The unit is in state Capture from cycle c0 + 1. If the observation stream
does not move in cycle c0, the capture is aborted in its first cycle as given
in section Abort.

Writes and completion
=====================

A capture writes one beat of each capture RAM per cycle, both in the same
cycle. Beat j of a RAM holds capture words L j to L j + L - 1, with the lower
word in lane 0. Beat j leaves the pipeline of the unit in cycle
c0 + Q + l0 + j and is stored one cycle later. Q is the pipeline delay of the
unit. It is given in the table below with the cycle c_end in which the last
beat leaves the pipeline.

======================  ==========================  ==========================
Build                   Q (cycles)                  Last beat c_end
======================  ==========================  ==========================
Large                   11                          c0 + 2058 + l0
Small                   12                          c0 + 4107
======================  ==========================  ==========================

The capture completes at the end of cycle c_end. From cycle c_end + 1 the
unit is in state Idle with the valid flag set, and ``done`` is high in cycle
c_end + 1 only. The valid flag stays set until the next arm command, a
``clear_valid`` pulse or a reset. The alignment unit pulses ``clear_valid``
when it writes a result back, so no capture is aligned twice.

Abort
=====

A capture needs both streams to move in every cycle from c0 to c_end
inclusive, which is 2059 + l0 cycles in the large build and 4108 cycles in the
small build. The tap stream moves in a cycle with a step and a real beat at
stage N - 1, and the observation stream moves in a cycle in which ``s_orx``
transfers a beat. If in any of these cycles either stream does not move, the
capture is aborted at the end of that cycle. From the next cycle the unit is
in state Idle with the aborted flag set and the valid flag clear, and
``aborting`` is high for that one cycle. The aborted flag stays set until the
next arm command or a reset.

The writes stop with the abort. The capture RAMs then hold an unspecified mix
of words of the aborted capture and older words.

Disarming
=========

A disarm command in cycle a, in state Armed or Capture, puts the unit into
state Idle from cycle a + 1. It clears a remembered trigger. A capture that
runs in cycle a is stopped with no ``done`` or ``aborting`` pulse and is
counted nowhere, and the capture RAMs then hold an unspecified mix of its
words and older ones. The valid and aborted flags are clear in both states,
and they stay clear.

The unit keeps the settings taken at the last arm command, so ``settings``
does not change, and the alignment still composes with them. No capture is
valid after a disarm, however. The next arm command takes the settings as they
stand in its own cycle (section Arming).

In state Idle a disarm command has no effect. The valid and aborted flags, the
settings and the capture RAMs keep their values.

*****************
Capture RAM read
*****************

The capture RAMs are one-port RAMs behind the RAM wrapper. The transmit and
the observation RAM each hold 4096 samples, as 2048 beats of 64 bits in the
large build and 4096 beats of 32 bits in the small build. The read port takes
one request per cycle, with a beat address. A request in cycle c returns
``rd_rsp.valid`` in cycle c + 2 (RD_LAT), with the beat of the transmit RAM in
``tx`` and the beat of the observation RAM in ``obs``. Lane 0 holds the lower
word. The register unit selects lane n mod L for word n.

A request in a cycle in which the unit is in state Capture returns zero in
both beats and does not disturb the capture. A request in any other state,
including state Armed and the start cycle c0, returns the words as the RAMs
hold them. Reads never change the state.

*****
Reset
*****

Reset puts the unit into state Idle with the valid and aborted flags clear, no
remembered trigger, and the reset values of the settings. A capture that runs
during reset is stopped with no ``done`` or ``aborting`` pulse and is counted
nowhere. The capture RAMs keep their contents, and the words of a capture
stopped by reset are unspecified. The last beat of a completed capture is
stored in cycle c_end + 1, so a reset asserted in that cycle may lose it, and
the words of that beat are then unspecified. Every other word keeps its
contents. The contents of the delay line after a reset are unspecified. No
sample from before the reset reaches a capture, because a capture needs an arm
command and the fill count after it.

*****************
Meeting events
*****************

The outcome of events that meet in one cycle is given in the table below. An
arm command wins over every other event in its cycle, and a disarm command
wins over every event except an arm command. The register unit never gives an
arm and a disarm command in one cycle.

=================================================  ===============================================
Events in one cycle                                Outcome
=================================================  ===============================================
Arm and a trigger of the selected source           Armed, the trigger is ignored
Arm and the start conditions otherwise met         Armed, no capture starts
Arm during a capture                               Armed, the capture stops, no pulse, no count
Arm in cycle c_end                                 Armed, no ``done``, valid clear
Arm and an abort condition during a capture        Armed, no ``aborting``, aborted clear
Arm and ``clear_valid``                            Armed, valid clear
Disarm and a trigger of the selected source        Idle, the trigger is ignored and not remembered
Disarm and the start conditions otherwise met      Idle, no capture starts
Disarm during a capture                            Idle, the capture stops, no pulse, no count
Disarm in cycle c_end                              Idle, no ``done``, valid clear
Disarm and an abort condition during a capture     Idle, no ``aborting``, aborted clear
Disarm and ``clear_valid``                         Idle, valid clear
Disarm in state Idle                               No effect
Start and the observation stream not moving        Start and abort, ``aborting`` in c0 + 1
Trigger during a capture or in an abort cycle      Ignored, not remembered
Software and external trigger                      Only the selected source counts
Software trigger while one is remembered           No further effect
Abort condition in cycle c_end                     Abort, no ``done``, valid clear
``clear_valid`` and completion in cycle c_end      Valid set, ``done`` high
``clear_valid`` in states Armed or Capture         No effect, valid is already clear
Read request in state Capture                      Zero data, no effect on the capture
Read request in the start cycle c0                 RAM words returned
Read request in cycle c_end + 1                    Words of the completed capture
=================================================  ===============================================

*****
Ports
*****

The ports of ``kcf_dpd_obs`` are given in the table below. The types come from
``kcf_dpd_pkg``.

==================  =====  =======================  ==================================================
Port                Dir    Type                     Description
==================  =====  =======================  ==================================================
``clk``             in     logic                    Clock
``rst_n``           in     logic                    Reset, active low, synchronized by the top
``step``            in     logic                    Pipeline step
``tap_in_beat``     in     kcf_dpd_beat_t           Bypass-matched actuator input at stage N - 1
``tap_out_beat``    in     kcf_dpd_beat_t           Actuator output at stage N - 1
``tap_amp``         in     logic [L-1:0][15:0]      Amplitude of the samples of ``tap_in_beat``
``tap_user``        in     logic                    TUSER bit of the beat at stage N - 1
``tap_valid``       in     logic                    The beat at stage N - 1 is a real beat
``orx_valid``       in     logic                    An observation beat transfers
``orx_beat``        in     kcf_dpd_beat_t           Observation beat
``ext_trigger``     in     logic                    External trigger
``cfg``             in     kcf_dpd_cap_cfg_t        Capture settings
``cmd``             in     kcf_dpd_cap_cmd_t        One-cycle arm, disarm and trigger commands
``clear_valid``     in     logic                    One cycle, clears the valid flag
``settings``        out    kcf_dpd_cap_cfg_t        Settings taken at the last arm command
``status``          out    kcf_dpd_cap_status_t     State, flags and event pulses
``rd_req``          in     kcf_dpd_cap_rd_req_t     Capture RAM read request
``rd_rsp``          out    kcf_dpd_cap_rd_rsp_t     Capture RAM read response, RD_LAT cycles later
==================  =====  =======================  ==================================================

The field ``cmd.align`` is not used by the unit.
