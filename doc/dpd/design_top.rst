..
   ============================================================================
   design_top.rst
   Top level of the DPD block
   ============================================================================

##########################
DPD Actuator Top Level
##########################

.. sectnum::
   :depth: 2

*********
Structure
*********

``kcf_dpd_top`` places the transmit pipeline between two stream slices and
connects the table, capture, alignment and register units beside it. The
structure is shown below.

.. code-block:: text

     s_axis                                                               m_axis
       |              +-------------- stage 0 beat --------------+           ^
   +---v----+   +-----+---+   +---------+   +---------+   +------v-+   +-----+--+
   | input  |-->| stage 0 |-->|   env   |-->|   lut   |-->|  act   |-->| output |
   | slice  |   |         |   |         |   |         |   |        |   | slice  |
   +--------+   +---------+   +----^----+   +--^---^--+   +---+----+   +--------+
                                   | bypass    |   | tables   | taps, stage 23
                              +----+-----------+---+---+  +---v----+
                  APB <-----> |      kcf_dpd_regs      |<-|  obs   |<-- s_orx, trigger
                  irq <------ +-----------+------------+  +---^----+
                                          |                   | capture reads
                                          |               +---+----+
                                          +-------------->| align  |
                                                          +--------+

The modules are listed in the table below.

==================  =========================================================
Module              Role
==================  =========================================================
kcf_dpd_top         Slices, step, stage 0, window marker line, fill counter
kcf_dpd_env         Amplitude, table position, envelope delay, tags
kcf_dpd_lut         Banked tables and settings, interpolation, swaps
kcf_dpd_act         Data delay line, branch products, sum, rounding, bypass
kcf_dpd_obs         Transmit tap, delays, observation gain, capture RAMs
kcf_dpd_align       Correlation, lag and gain, write-back
kcf_dpd_regs        APB registers, commands, statistics, interrupt
kcf_rst_sync        Reset synchronizer
kcf_axis_slice      Two-entry stream register slice
==================  =========================================================

The transfer structs between units are type parameters with the package types
as defaults. The top passes the package types to both ends of each path, as
given in the table below.

==============  ==========================  ==========================
Parameter       Type                        Path
==============  ==========================  ==========================
``req_t``       ``kcf_dpd_lut_req_t``       kcf_dpd_regs to kcf_dpd_lut
``rsp_t``       ``kcf_dpd_lut_rsp_t``       kcf_dpd_lut to kcf_dpd_regs
``rd_req_t``    ``kcf_dpd_cap_rd_req_t``    kcf_dpd_regs and kcf_dpd_align
                                            to kcf_dpd_obs
``rd_rsp_t``    ``kcf_dpd_cap_rd_rsp_t``    kcf_dpd_obs to kcf_dpd_regs
                                            and kcf_dpd_align
==============  ==========================  ==========================

*****************
Transmit pipeline
*****************

Step
====

The transmit pipeline advances on ``step``, which is asserted when the input
slice holds a beat and the output slice holds fewer than two. Both terms are
flop outputs of the slices, so the step net starts at two registers and has
a full cycle to reach its loads. Every datapath register of ``kcf_dpd_env``,
``kcf_dpd_lut`` and ``kcf_dpd_act`` is enabled by it. The register, capture
and alignment units run on every cycle, and the capture unit follows the
transmit taps with ``step``.

Stage 0 is the register in the top that takes the beat from the input slice.
Both ``kcf_dpd_env`` and ``kcf_dpd_act`` read it. The stages of the budget
are given in the table below.

=========  =====================================================
Stage      Content
=========  =====================================================
0          Beat taken from the input slice
11         Envelope tap, bank and bypass tags
15         Interpolated table values
23         Output beat, input tap and amplitude tap
=========  =====================================================

The window marker of each beat moves through a 24-bit line beside the stages
and reaches the output slice with its beat.

Fill counter
============

Beat 0 after reset reaches stage 23 on step 24. A counter of 5 bits counts
the first 24 steps after reset and then stops. Until it has stopped, a step
pushes nothing into the output slice, because stage 23 still holds the zero
history of the reset. From then on every step pushes the beat at stage 23, so
output beat j enters the output slice on the step that takes input beat
j + 24. With both streams running at full rate, an output beat is valid 26
cycles after its input beat was accepted.

The counter also marks the beats at stage 23 as real for the capture unit
(``tap_valid``) and qualifies the saturation flags that the statistics count
(``sat_valid``, a step with the counter stopped).

*****************
Observation side
*****************

Transmit taps
=============

The capture unit receives both transmit taps at stage 23. The input tap is
the copy of the input beat that the bypass path of ``kcf_dpd_act`` uses,
with its amplitudes, and the output tap is the output beat itself. Both
therefore have the latency of the output, whichever tap CTRL.TX_TAP selects.
The window marker at stage 23 goes with them.

Capture RAM read port
=====================

The capture RAM read port of ``kcf_dpd_obs`` is driven by ``kcf_dpd_align``
while the alignment is busy and by ``kcf_dpd_regs`` otherwise. A two-bit
line records which side issued each read, and the response valid flag goes
only to that side two cycles later.

The observation stream has no backpressure. ``s_orx_tready`` is the copy of
the synchronized reset (section Reset), and a beat is passed to the capture
unit on every cycle in which ``s_orx_tvalid`` is high out of reset.

*****
Reset
*****

``rst_n`` passes through ``kcf_rst_sync``, and every unit is reset by the
synchronized reset (``rst_n_sync``), which drives reset pins only. The second
output of ``kcf_rst_sync`` (``released``) comes from a flop of its own that is
reset and loaded like the second synchronizer stage, and it equals
``rst_n_sync`` in every cycle. The top gates ``s_axis_tready``,
``m_axis_tvalid``, ``pready``, ``irq`` and the observation valid with it, and
drives ``s_orx_tready`` from it. These ports are low while reset is asserted
and for two clock edges after its release, regardless of the state of the
slices and registers in that time. Because no data path passes through the
reset net, the synthesis constraints can leave the reset pins untimed and
still time the gated ports and the observation valid into ``kcf_dpd_obs``.

*********
Synthesis
*********

The whole block was synthesized for ASAP7 at the slow corner with
``make synth-dpd`` (``SYN_BUILD=small`` for the small build). The results are
given in the table below. The capture RAMs map to macros. The worst path of
the large build lies in the alignment unit and that of the small build in
the branch multipliers of ``kcf_dpd_act``. The large build was synthesized on
the RTL of commit 18682bf, with the copy of the synchronized reset and the
present constraints, in 25 min and 2.79 GB. The small build was synthesized on
earlier RTL, before the disarm command, the write fields without reset and
the copy of the synchronized reset, and was timed with an exception on every
path through the reset net.

=======  ========  ==========  ==========  ======================
Build    Cells     Area (um2)  Macros      Worst setup slack (ps)
                               (um2)
=======  ========  ==========  ==========  ======================
Large    664450    111711.2    16580.1     448.1
Small    350238    67418.8     16304.9     568.1
=======  ========  ==========  ==========  ======================
