..
   ============================================================================
   design_env.rst
   Amplitude and envelope unit of the DPD block
   ============================================================================

############################
Amplitude and Envelope Unit
############################

.. sectnum::
   :depth: 2

*********
Structure
*********

``kcf_dpd_env`` computes the amplitude of every transmit sample and the table
position that each branch reads. It squares the two components of each
sample, adds the squares, takes the integer square root of four times the
power in ``kcf_dpd_isqrt`` and forms the extended amplitude A, the 16-bit
amplitude a and the position (i, f) of the interface specification. A delay
line of the last seven amplitudes lets each branch read the position of
sample n - e_b. The beat reaches the envelope tap at stage 11, where it takes
its bank and bypass tags.

Every register advances on ``step`` only and resets to zero, which is the
value that all-zero samples before beat 0 would leave in it. The square root
of zero is zero, so the reset state needs no special case. The unit has no
control state of its own.

The ports are given in the table below. Stage numbers count steps from the
register that takes a beat from the input slice (stage 0).

=====================  =====  ===================================================
Port                   Dir    Content
=====================  =====  ===================================================
``step``               in     Pipeline enable
``in_beat``            in     Transmit beat at stage 0
``bypass``             in     CTRL.BYPASS in force
``active_bank``        in     Bank in force, from ``kcf_dpd_lut``
``active_settings``    in     Settings of the bank in force, from
                              ``kcf_dpd_lut``. Only ENV_DELAY is used.
``env_out``            out    Tags and the position of sample n - e_b for every
                              branch and lane, stage 11
``amp_out``            out    Amplitude a of every sample of the beat, stage 11
=====================  =====  ===================================================

******
Stages
******

The eleven steps from ``in_beat`` to the envelope tap are listed in the table
below. Widths are per lane.

=======  =================  =========================================  ==============
Stage    Register           Content                                    Width
=======  =================  =========================================  ==============
1        ``square_i_q``     I^2                                        31
1        ``square_q_q``     Q^2                                        31
2        ``power_q``        S = I^2 + Q^2                              32
3 to 10  ``u_isqrt``        Remainder, partial root, radicand bits     17 + 16 + 32
                            not yet used
3 to 10  ``saturated_q``    S is 2^30 or more                          1
11       ``env_out.pos``    Position of sample n - e_b, per branch     17
11       ``env_out.tag``    Bank and bypass tags                       2 per beat
11       ``amp_out``        a = min(A, 65535)                          16
11       ``history_q``      A of the seven latest samples, shared      7 x 17
                            by the lanes
=======  =================  =========================================  ==============

Each 16 x 16 square has a stage of its own, and so has the 32-bit sum. The
square root uses only adders of 19 bits.

***********
Square root
***********

The radicand is 4 S truncated to 32 bits, and S is 2^30 or more exactly when
4 S reaches 2^32. That case is carried beside the root as ``saturated_q`` and
selects A = 65536 at stage 10, so the root itself never needs a 17th bit.

``kcf_dpd_isqrt`` is the restoring digit-by-digit method, two root bits per
stage over eight stages. For each root bit the remainder is shifted left by
two with the next two radicand bits appended, the trial value 4 r + 1 is
subtracted from it (r the partial root), and the subtraction is kept and a one
appended to the root if it does not borrow. The remainder never exceeds 2 r,
so it fits in 17 bits and each trial subtraction is 19 bits wide. The root
after the last stage is the integer square root rounded down.

The position is A itself, the index being bits 16 to 10 and the fraction bits
9 to 0. A saturated sample therefore takes index 64 and fraction 0.

***************************
Envelope delay and the tap
***************************

``history_q`` holds the extended amplitudes of the seven samples before the
beat at stage 10, newest first. With the L samples of that beat in front of
it, it forms a window of L + 7 samples ordered by age. For lane k and
envelope delay e, the position of sample n - e is the window sample of age
L - 1 - k + e. The window moves by L samples on every step.

The step into stage 11 takes the envelope delays, the bank and the bypass
setting that are in force in the cycle of that step. The delays come from
``active_settings``, the settings of the bank that the beat takes as its tag,
so a beat never combines the delay of one bank with the table of the other.

************
Verification
************

The unit testbench in ``dv/dpd/unit/env`` drives ``kcf_dpd_env`` alone and
compares ``env_out`` and ``amp_out`` in every cycle with a reference that
takes A from an exact integer square root of 4 S and applies the delays,
tags and zero history of the interface specification. The stimulus starts
with directed samples: zero, full scale on both components, sums of squares
within a few LSB of 2^30 on either side, amplitudes near a multiple of 1024
and small values. Random samples follow. Envelope delays, bank and bypass
change at random, ``step`` is held low at random for single cycles and long
stretches, and reset is asserted under traffic. The results are given in the
table below.

==============  ==========  ==========  ==========  ==========  ======
Target          Checks      Steps       A = 65536   A = 65535   Result
==============  ==========  ==========  ==========  ==========  ======
``test_large``  400000      241849      2500399     717394      pass
``test_small``  400000      254330      833853      230316      pass
==============  ==========  ==========  ==========  ==========  ======

The checks count cycles, and the A columns count compared positions.
