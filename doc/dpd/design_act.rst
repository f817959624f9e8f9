..
   ============================================================================
   design_act.rst
   Actuator datapath of the DPD block
   ============================================================================

####################
Actuator Datapath
####################

.. sectnum::
   :depth: 2

*********
Structure
*********

``kcf_dpd_act`` forms the predistorted output from the interpolated table
values that ``kcf_dpd_lut`` delivers at stage 15. It holds the transmit
samples in a data delay line from stage 1 on, selects the delayed sample of
every branch and lane beside the table value, multiplies the two, sums the
products of all branches in an adder tree and rounds and saturates the sum
once. A beat with its bypass tag set leaves with its input samples instead.
The unit also carries the input samples and their amplitudes to stage 23,
where the observation unit taps them. The sample select and the product of
each branch are held in a ``kcf_dpd_act_branch`` of their own, and the unit
holds one per branch beside the delay line, the adder tree and the output
stage.

Every register of the unit advances on ``step`` only, so the unit holds its
state while the transmit pipeline stalls. Reset clears every register, which
is the state that all-zero samples before beat 0 would leave. The unit has no
control state of its own.

The ports are given in the table below. Stage numbers count steps from the
register that takes a beat from the input slice (stage 0).

===============  =====  ===================================================
Port             Dir    Content
===============  =====  ===================================================
``step``         in     Pipeline enable
``in_beat``      in     Transmit beat at stage 0
``lut_in``       in     Tags, settings of the tagged bank and table values
                        F of every branch and lane, stage 15
``amp_in``       in     16-bit amplitude of every sample, stage 11
``out_beat``     out    Output beat at stage 23
``tap_beat``     out    Input beat at stage 23
``tap_amp``      out    Amplitudes of ``tap_beat`` at stage 23
``saturated``    out    Per lane, the output sample was limited, stage 23
===============  =====  ===================================================

The ports of ``kcf_dpd_act_branch`` are given in the table below. Its only
parameter is the build configuration, of which it uses the number of lanes.

================  =====  ==================================================
Port              Dir    Content
================  =====  ==================================================
``step``          in     Pipeline enable
``taps``          in     The eight delayed samples of every lane, stage 15
``enable``        in     Branch enable of the tagged bank, stage 15
``data_delay``    in     Data delay of the tagged bank, stage 15
``gain``          in     F of every lane of the branch, stage 15
``term``          out    P_I (index 0) and P_Q (index 1) of every lane,
                         stage 18
================  =====  ==================================================

******
Stages
******

The eight steps from ``lut_in`` to ``out_beat`` are listed in the table
below. Widths are per branch and lane up to stage 18 and per lane after it.
Both builds take the same eight steps. The registers of stages 16 to 18 are
in every ``kcf_dpd_act_branch`` and the others in ``kcf_dpd_act``.

=====  ===============  ========================================  ==========
Stage  Register         Content                                   Width
=====  ===============  ========================================  ==========
16     ``sample_q``     Sample x(n - l_b), zero in a disabled     2 x 16
                        branch
16     ``gain_q``       Table value F                             2 x 18
17     ``product_q``    I F_I, Q F_Q, I F_Q and Q F_I             4 x 34
18     ``term``         P_I and P_Q                               2 x 35
19     Tree level 1     Sums of two branches                      2 x 36
20     Tree level 2     Sums of four branches                     2 x 37
21     Tree level 3     Sums of eight branches                    2 x 38
22     Tree level 4     Sum of all branches                       2 x 39
23     ``out_q``        Rounded and saturated y, or x in bypass   2 x 16
23     ``saturated_q``  Limit flag                                1
=====  ===============  ========================================  ==========

Every real multiply has a stage of its own, and so has every adder over 24
bits. A tree level with an odd number of nodes passes the last node on
unchanged. The large build sums 12 branches in the levels 12, 6, 3, 2 and 1,
and the small build sums 8 branches in the levels 8, 4, 2 and 1 and then
delays the sum by one stage. The bypass tag of ``lut_in`` moves beside the
sum from stage 16 to stage 22.

*****************
Data delay line
*****************

The data delay line is a chain of beat registers for stages 1 to 23. The
branch delays count samples across lanes, so a delay of 7 reaches 4 beats
back in the large build and 7 beats back in the small build. The window of
samples that a delay can select is therefore taken from the beats at stages 15
to 19 (large) or 15 to 22 (small). For lane k and delay l, the tap is sample
L H + k - l of the window, where L is the number of lanes, H the number of
beats back and sample 0 the first lane of the oldest beat. Each branch and
lane selects one of the eight taps with its data delay. The taps are formed
once in ``kcf_dpd_act`` and go to every branch. The delay and the enable come
from ``lut_in.settings``, so they belong to the bank of the beat.

Because the chain resets to zero and every stage advances on the same step,
the samples before beat 0 read as zero, as the interface requires.

***************
Product and sum
***************

With 16-bit samples and 18-bit table values, each real product fits in 34
bits. P_I and P_Q lie between -2^33 and 2^33, so they fit in 35 bits
(``PROD_W``). Each tree level adds one bit, and the sum of up to 16 branches
fits in the 39 bits of ``ACC_W``. The sum is exact, with LSB 2^-31.

The output stage rounds once. The rounded value is the sum shifted right by
16 bits plus bit 15 of the sum, which equals floor((sum + 2^15) / 2^16). It
is 23 bits wide, so the increment and the saturation to 16 bits share stage
23. A sample is flagged as saturated when either component was limited.

A bypassed beat takes its samples from the data delay line at stage 22, so it
leaves the unit unchanged with the same latency, and its saturation flags are
zero.

************
Capture taps
************

``tap_beat`` is the last register of the data delay line. It holds the input
samples of the beat that ``out_beat`` holds, and it is the same copy that the
bypass path uses, so the transmit tap of the capture has the latency of the
output for either setting of CTRL.TX_TAP. ``tap_amp`` carries the amplitudes
from ``amp_in`` through stages 12 to 23 beside it.

************
Verification
************

The unit testbench in ``dv/dpd/unit/act`` drives ``kcf_dpd_act`` alone and
compares every output, saturation flag, tap sample and tap amplitude in every
cycle with an independent evaluation of the branch product and sum formulas
of the interface specification. The stimulus covers random samples, small
and full-scale samples, random, scaled and extreme table values, random
enables and delays, bypassed beats, cycles without a step and resets under
traffic, each followed by a step in the first cycle. The results are given in
the table below.

=================  ==============  ==========  ==========  ========
Target             Sample checks   Saturated   In range    Result
=================  ==============  ==========  ==========  ========
``test_large``     450108          141067      138111      pass
``test_small``     225054          69159       70424       pass
=================  ==============  ==========  ==========  ========

*********
Synthesis
*********

The unit was synthesized alone for ASAP7 at the slow corner with
``make synth-unit-kcf_dpd_act`` (``SYN_BUILD=small`` for the small build),
with 500 ps of input and output delay on its ports. The results are given in
the table below. The large build was synthesized with the branches in
``kcf_dpd_act_branch`` and the small build before that split, which moved
logic between modules and changed no register. The worst path in both builds
runs from the table value register through a multiplier into ``product_q``.

=======  ========  ==============  ======================
Build    Cells     Area (um2)      Worst setup slack (ps)
=======  ========  ==============  ======================
Large    175802    23125.2         558.7
Small    60187     7935.5          609.1
=======  ========  ==============  ======================
