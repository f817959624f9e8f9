..
   ============================================================================
   design.rst
   Design description of the DPD actuator
   ============================================================================

##################################
Kohima DPD Actuator Design
##################################

.. sectnum::
   :depth: 2

*********
Structure
*********

The actuator is a fixed-latency pipeline of three units between two stream
slices, with the capture, alignment and register units beside it. Every
pipeline register advances on one enable, the step, which is high when the
input slice holds a beat and the output slice has room. The stages of a beat
are given in the table below, counted in steps from the register that takes
the beat from the input slice.

========  ===============  ===========================================================
Stage     Unit             Work
========  ===============  ===========================================================
0         kcf_dpd_top      Beat taken from the input slice
1 to 10   kcf_dpd_env      Squares, power, integer square root at two bits a stage
11        kcf_dpd_env      Envelope tap of every branch, bank and bypass tags
12        kcf_dpd_lut      Two neighbouring entries of every branch and lane
13 to 15  kcf_dpd_lut      Difference, product with the fraction, sum
16 to 18  kcf_dpd_act      Data tap, four real products, complex sums
19 to 22  kcf_dpd_act      Adder tree over the branches, one adder a stage
23        kcf_dpd_act      Rounding, saturation and bypass
========  ===============  ===========================================================

A beat that leaves stage 23 enters the output slice, so the latency is 24
beats in both builds. The small build has three tree levels and one more
register, so its latency is the same.

The observation side reads the transmit tap at stage 23, where the
bypass-matched copy of the input and the output have the same latency, and it
writes both captures into one-port RAMs behind the shared wrapper. The
alignment engine reads the captures through the same port when no capture
runs. The register unit holds every setting, decodes APB and forwards table
accesses to the table unit with one wait cycle and capture reads to the
capture unit with two.

*****
Units
*****

Each unit has a design section of its own, listed in the table below.

====================  ==========================================
Unit                  Document
====================  ==========================================
kcf_dpd_top           DPD Actuator Top Level
kcf_dpd_env           Amplitude and Envelope Unit
kcf_dpd_lut           Gain Tables and Interpolation
kcf_dpd_lut_branch    Gain Tables and Interpolation
kcf_dpd_act           Actuator Datapath
kcf_dpd_act_branch    Actuator Datapath
kcf_dpd_obs           Capture Unit Design
kcf_dpd_align         Kohima DPD Actuator Alignment Design
kcf_dpd_regs          Register Unit
====================  ==========================================

********
Sizing
********

The tables are held in flops, as the architecture gives them, so that both
lanes of every branch read two entries in one cycle without RAM ports. They
hold 56,160 bits in the large build and 37,440 in the small build, which makes
kcf_dpd_lut the largest unit (352,555 cells in the large build before
placement). The register reads of the tables come from a RAM copy of both
banks, which saves a read multiplexer over every table flop. The capture RAMs
and the integer delay line of the capture map to macros.
