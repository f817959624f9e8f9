..
   ============================================================================
   design_lut.rst
   Gain tables, bank swap and interpolation of the DPD block
   ============================================================================

##############################
Gain Tables and Interpolation
##############################

.. sectnum::
   :depth: 2

*********
Structure
*********

``kcf_dpd_lut`` holds the banked settings of every branch, serves the table
and setting requests of ``kcf_dpd_regs``, runs the bank swap and carries the
tags of every beat. It holds one ``kcf_dpd_lut_branch`` per branch, which
contains the two table banks of that branch with their written bits and reads
and interpolates the table value F of every lane. A beat arrives from
``kcf_dpd_env`` at stage 11 with its bank tag and leaves at stage 15 with the
same tag, the settings of its bank and its table values. The unit also tells
``kcf_dpd_env`` which bank is in force and passes that bank's settings, so
that the envelope delay of a beat comes from the bank of its tag.

The interpolation registers advance on ``step`` only and reset to zero. The
bank state, the settings, the written bits and the response registers are
control state and are reset. The table entries are data and keep their values
through reset.

The ports are given in the table below.

===================  =====  =======================================================
Port                 Dir    Content
===================  =====  =======================================================
``step``             in     Pipeline enable
``env_in``           in     Tags and positions of every branch and lane, stage 11
``lut_out``          out    Tags, settings of the tagged bank and F of every branch
                            and lane, stage 15
``active_bank``      out    Bank in force
``active_settings``  out    Settings of the bank in force
``lut_req``          in     Table or setting access, or swap, for one cycle
``lut_rsp``          out    Response, one cycle after the request
``lut_status``       out    Bank in force and pending swap
``swap_done``        out    One cycle, in the response cycle of an accepted swap
===================  =====  =======================================================

The unit has type parameters for its request, response, tap, output and
settings types. They default to the package types, and the formal proof
replaces them with types of a reduced size.

The ports of ``kcf_dpd_lut_branch`` are given in the table below. Its only
parameter is the build configuration, of which it uses the number of lanes.
``kcf_dpd_lut`` drives the write inputs of every branch from the request and
the read inputs from ``env_in``.

===============  =====  ==========================================================
Port             Dir    Content
===============  =====  ==========================================================
``step``         in     Pipeline enable
``table_write``  in     Accepted table write to this branch
``write_bank``   in     Bank that takes the write, the shadow bank
``write_entry``  in     Entry of the write
``write_comp``   in     Component of the write, 0 for I and 1 for Q
``write_value``  in     18-bit value of the write
``filled``       out    Per bank, both written bits of every entry are set
``read_bank``    in     Bank tag of the beat at stage 11
``pos``          in     Positions of every lane of the branch, stage 11
``gain``         out    F of every lane of the branch, stage 15
===============  =====  ==========================================================

*************
Table storage
*************

Each bank of each branch holds 65 complex entries of two 18-bit components.
The entries are split by parity into an even array of 33 and an odd array of
32 entries, so that entries i and i + 1 always sit in different arrays and are
read in the same cycle. The storage is in flops, 2 x 65 x 36 bits per branch,
so 56160 bits in the large build and 37440 bits in the small build.

Every read is an AND-OR tree over both banks. The index of a position is
decoded once per branch and lane, and the select of each entry is that decode
qualified by the bank tag. Position i reads even entry (i + 1) / 2 and odd
entry i / 2. The low neighbour F_i is the odd word for odd i and the even word
otherwise, and the high neighbour is the other word, except at i = 64, where
both neighbours are the even entry 32.

``kcf_dpd_lut`` decodes the branch of a write, and each branch decodes the
entry into per-entry enables. Each branch and bank also has one written bit
per entry and component, reset to zero, which is held in the branch, and a
settings word (enable, data delay, envelope delay), reset to zero, which is
held in ``kcf_dpd_lut``. A swap is refused when a branch enabled in the shadow
bank has ``filled`` low for that bank.

A table read over APB is served from a copy of both banks in a
``kcf_ram_1p`` of 18-bit words, written together with the flops. The word of
branch b, entry k and component c of bank n is at address
((n B + b) 65 + k) 2 + c. The copy holds 3120 words in the large build and
2080 in the small build, which synthesis maps to 13 and 9 macros of 256 x 32
bits. A read through the flops would need a multiplexer over all table bits,
which costs more than the RAM.

********
Requests
********

A request is valid for one cycle and its response is valid in the next cycle.
Requests reach the shadow bank only, which is the bank not in force. The
outcome of each operation is given in the table below.

=====================  ============================================================
Operation              Outcome
=====================  ============================================================
``LUT_TABLE_WRITE``    Refused while a swap is pending. Otherwise writes bits 17
                       to 0 of ``wdata`` to the entry and sets its written bit.
``LUT_TABLE_READ``     Returns the entry of the shadow bank, sign-extended to 32
                       bits. Allowed while a swap is pending.
``LUT_SETTING_WRITE``  Refused while a swap is pending. Otherwise writes ENABLE
                       (bit 0), DATA_DELAY (bits 6 to 4) and ENV_DELAY (bits 10
                       to 8) of the shadow bank.
``LUT_SETTING_READ``   Returns the settings of the shadow bank in the same bit
                       positions, other bits zero.
``LUT_SWAP``           Refused while a swap is pending, and refused when an
                       enabled branch of the shadow bank has an entry with a
                       clear written bit in either component. Otherwise
                       accepted.
=====================  ============================================================

A refused request changes nothing. The branch and entry ranges are checked by
``kcf_dpd_regs`` before the request is issued.

The request fields come from registers of ``kcf_dpd_regs`` without reset, and
only the request valid is reset. The bank of a table write and read is taken
from ``write_bank_q``, a copy of the shadow bank without reset that lags by
one cycle. The bank changes only at an accepted swap, and the response cycle
after it carries no request, so the copy equals the shadow bank in every
request cycle. The mirror takes its write enable from the operation. A reset
near a clock edge therefore changes none of the entry, bank, component and
value of a table write, and it can only drop the write. A write refused for a
pending swap can still land in its own entry in that case, because the
pending flag clears with the reset.

***********************
Bank swap and tagging
***********************

An accepted swap in cycle t makes the shadow bank the bank in force from cycle
t + 1, and ``swap_done`` is high in cycle t + 1. ``kcf_dpd_env`` takes the
bank in force as the tag of the beat that enters stage 11 at a step, so every
beat that enters at a step in cycle t + 1 or later carries the new bank and
every earlier beat the old one.

The old bank is in use until the last beat tagged with it leaves stage 23.
That beat entered stage 11 at the latest in cycle t, so it leaves at the 13th
step after cycle t (PEND_STEPS = N - 11). The swap is pending from cycle t + 1
to the cycle of that 13th step inclusive. A counter is loaded with 13 on the
accepted swap and counts down on every step while the swap is pending. The
pending flag clears at the end of the cycle in which the counter steps from
1 to 0, so a write in the next cycle is accepted. While the flag is set,
writes and swaps are refused, which keeps the old bank unchanged for every
beat that still uses it.

The table values of a beat are read with the bank of its tag at the step into
stage 12. Its settings are read with the same tag at the step into stage 15.
The rule above keeps both unchanged from stage 11 to stage 23, so a beat never
mixes two banks. The settings that ``kcf_dpd_env`` receives are those of the
bank in force, which is the bank it writes into the tag at the same step.

***********
Stages
***********

The four steps from ``env_in`` to ``lut_out`` are listed in the table below.
Widths are per branch and lane and per component. The settings register is
in ``kcf_dpd_lut`` and the others are in every ``kcf_dpd_lut_branch``.

=====  ======================  =========================================  ==========
Stage  Register                Content                                    Width
=====  ======================  =========================================  ==========
12     ``low_1_q``             F_i, entry i of the tagged bank            18
12     ``high_1_q``            F_j, entry min(i + 1, 64)                  18
13     ``diff_2_q``            d = F_j - F_i                              19
14     ``product_3_q``         f d, the 19 x 11 multiply                  30
15     ``gain``                F = F_i + floor((f d + 512) / 1024)        18
15     ``out_settings_q``      Settings of the tagged bank                7 a branch
=====  ======================  =========================================  ==========

The fraction and F_i move beside these registers in the branch, and the tags
move in ``kcf_dpd_lut`` (``tag_1_q`` to ``tag_3_q`` and ``out_tag_q``). At stage 15,
floor((f d + 512) / 1024) is formed as f d shifted right by 10 plus bit 9 of
f d. F lies between F_i and F_j, so the sum is formed in 18 bits and no adder
over 24 bits is needed.

************
Verification
************

The unit testbench in ``dv/dpd/unit/lut`` places an envelope tap register in
front of ``kcf_dpd_lut`` that takes the bank in force at each step, as
``kcf_dpd_env`` does, and compares every output, status bit and response in
every cycle with a cycle reference of the tables, the written bits, the swap
and the interpolation formula. The stimulus fills both banks with random,
extreme, smooth and flat tables, swaps, and then mixes random writes, reads,
setting accesses and swaps with positions that include index 64, fractions 0,
512 and 1023 and differences near the full 19-bit range. ``step`` is held low
at random, and reset is asserted under traffic with an access in the first
cycle after it. The results are given in the table below.

==============  ==========  ==========  ======  ==========  ==========  ======
Target          Checks      F compared  Swaps   Refused     Refused     Result
                                                pending     unwritten
==============  ==========  ==========  ======  ==========  ==========  ======
``test_large``  300000      7085226     452     607         1679        pass
``test_small``  300000      2370711     413     539         2273        pass
==============  ==========  ==========  ======  ==========  ==========  ======

The checks count cycles, and F compared counts complex values of a branch and
lane. A value is compared once both of its entries have been written since
the start of the run.

The bank rule is proved with SymbiYosys at two branches, with one and with
two lanes (``dpd_formal``). Two checkers are bound in. ``kcf_dpd_lut_props_fv``
in ``kcf_dpd_lut`` holds the properties of the writes, tags and settings, and
``kcf_dpd_lut_branch_props_fv`` in every ``kcf_dpd_lut_branch`` those of the
entries read and held. The harness drives the tap register in the same way
as the testbench. The proved properties are:

* no table or setting write is accepted while a beat tagged with the shadow
  bank is at any stage from 11 to 23,
* every output carries the tag of its beat and the settings of the tagged bank,
* every table write lands in the shadow bank,
* both entries read at stage 12 come from the tagged bank, and that bank takes
  no write from the read until the beat leaves the unit.

The proof is unbounded, by k-induction at depth 2, with lemmas on the pending
counter, the tags in flight and the entries held in the stages. Each branch
checker follows the bank and presence of the beats in its own stages, and a
lemma of the harness states that they match the beats of the unit checker. The product
and the rounding hold no bank state and are left out of the proof, because
the multiply dominates the solver time. In the unit testbench the branch
checker also compares the product and F with the interpolation formula, and
the entries held at stage 15 with the tagged bank. The register read copy is
cut out of the proof, because no property depends on its data. The results
are given in the table below.

==============  ======================  ==========  ======
Task            Size                    Time        Result
==============  ======================  ==========  ======
``lanes1``      2 branches, 1 lane      34 s        pass
``lanes2``      2 branches, 2 lanes     62 s        pass
``cover``       2 branches, 1 lane      14 s        pass
==============  ======================  ==========  ======

The cover task reaches an output of the old bank while the swap is pending, a
write refused while it is pending and a write in the first cycle after it.

*********
Synthesis
*********

The unit was synthesized alone for ASAP7 at the slow corner with
``make synth-unit-kcf_dpd_lut`` on the large build, with 500 ps of input and
output delay on its ports. The result is given in the table below. The worst
paths run from the request port to the written bits of a branch, and the
worst path inside the unit is the product of the interpolation
(``diff_2_q`` to ``product_3_q``, 735.7 ps of slack).

=======  ========  ===========  ===============  ======================
Build    Cells     Area (um2)   Flop area (um2)  Worst setup slack (ps)
=======  ========  ===========  ===============  ======================
Large    352555    58415.4      24277.5          725.4
=======  ========  ===========  ===============  ======================

The area contains the 13 macros of the register read copy (4471.8 um2). The
run predates the bank copy without reset of table writes, and the small build
was not synthesized after the split into branches.
