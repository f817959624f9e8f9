..
   ============================================================================
   synthesis.rst
   Synthesis and static timing in ASAP7
   ============================================================================

###############################
Kohima-CFR Synthesis and Timing
###############################

.. sectnum::

****
Flow
****

The block is synthesized with Yosys and timed with OpenSTA in the ASAP7 PDK,
at the slow corner and before placement. ``make synth`` runs both steps on the
large build with ``kcf_top`` as the top module. The target fails if either tool
fails or if the report lacks one of its sections. It is not part of CI.

Yosys reads the file list of the build through its slang frontend with
``SYNTHESIS`` defined, so the assertions are left out. The two RAM wrappers are
replaced by their macro views in ``syn/``, and the macros enter as black boxes
from their liberty files. The design is flattened, multipliers are Booth
encoded, carry chains are built as Kogge-Stone prefix trees and the flops are
mapped to the sequential library. A run with ``SYN_CARRY=ripple`` builds every
carry chain as a ripple chain instead (``syn/kcf_carry_ripple.v``), which shows
whether the design also meets timing with the slowest adders. ABC then maps the logic with a delay target
of 1900 ps, which leaves room for the clock-to-output and setup time of a flop,
and buffers and sizes the nets it sees. The run stops if a memory with a write
port and more than 4,096 bits would be built from flops. Constant tables have
no write port and are built from logic.

OpenSTA reads the same libraries, the netlist and ``syn/kcf.sdc``. Its report
gives the run time and memory of the synthesis, the setup summary, the ten
worst endpoints, the worst stages and the cell count and area by cell type. A
stage groups the endpoints of one register of one unit, with the indices of
iterations, generators and bits folded. Every failing stage is listed, and at
least the ten worst. Each stage shows its worst slack, its failing endpoints,
its start register and the cells and largest fanout on its worst path.

Every flop is named after the signal it holds with the suffix ``_reg``. A flop
that drives several named nets takes the name of one of them, which can be a
net of another unit.

Targets
=======

The make targets of the flow are listed in the table below.

=========================  ====================================================
Target                     Run
=========================  ====================================================
``synth``                  The build ``SYN_BUILD`` with the top ``SYN_TOP``,
                           written to ``SYN_OUT``
``synth-units``            ``kcf_detect``, ``kcf_alloc``, ``kcf_excess``,
                           ``kcf_cpg``, ``kcf_cancel``, ``kcf_ctrl`` and
                           ``kcf_regs`` each as the top
``synth-unit-<unit>``      One of these units, written to
                           ``SYN_UNIT_OUT/<unit>``
=========================  ====================================================

The runs take the variables in the table below.

================  =============================  ===============================
Variable          Default                        Meaning
================  =============================  ===============================
``SYN_BUILD``     ``large``                      Build to synthesize
``SYN_TOP``       ``kcf_top``                    Top module of ``synth``
``SYN_OUT``       ``build/syn``                  Output directory of ``synth``
``SYN_UNIT_OUT``  ``build/syn/units/<build>``    Parent directory of unit runs
``SYN_CARRY``     ``kogge-stone``                ``kogge-stone`` or ``ripple``
================  =============================  ===============================

A unit run uses the same constraints as the block, so the ports of the unit get
the input and output delays of the block ports. Its port paths are therefore
only an estimate of the paths that the unit has inside the block.

Outputs
=======

Every run writes the files in the table below to its output directory.

=================  ============================================================
File               Contents
=================  ============================================================
``<top>.v``        Netlist of standard cells and macros
``<top>.stat``     Cell statistics from Yosys
``yosys.log``      Synthesis log, with every memory and constant table found
``yosys.time``     Wall time and peak memory of the synthesis
``report.txt``     Timing and area report
``paths.txt``      The ten worst paths and the worst path of every listed stage
``sta.log``        OpenSTA log
=================  ============================================================

The liberty files are expanded from the PDK into ``build/syn/lib`` when they
are first needed.

*********************
Libraries and Corner
*********************

The standard cells are the RVT libraries of the slow corner (SS, 0.63 V,
100 C, NLDM): AO, INVBUF, OA, SIMPLE and SEQ. Cells with ``x1p`` or ``xp`` in
their names, scan flops and clock gates are not used. Flops with an
asynchronous reset or set map to ``DFFASRHQNx1`` and the others to
``DFFHQx4``. The macro liberty files have one corner (TT, 0.7 V, 25 C) with
fixed delays, so a macro has the same timing in every analysis.

********
Memories
********

Each macro view tiles the depth and width of its wrapper with one macro type
and selects the read row with the registered row address. The memories of both
builds map as given in the table below.

================  ===========  ===============  ==================  =====  =====
Memory            Unit         Words x bits     Macro               Large  Small
================  ===========  ===============  ==================  =====  =====
Pulse memories    kcf_cpg_gen  256 x 32         fakeram7_256x32     96     48
Prototype memory  kcf_synth    2048 or 1024     fakeram7_256x32     8      4
                               x 32
Delay lines       kcf_delay    128 x 64         fakeregfile_128x64  6      2
================  ===========  ===============  ==================  =====  =====

The large build thus has 104 one-port macros and 6 register files, and the
small build 52 and 2. The input delay of the injected-energy measurement adds
4 register files to the large build and 2 to the small. It is not in the
netlists that these figures come from. Eight 256 x 32 macros hold the prototype memory of the
large build in 2,752 um2, against 3,354 um2 for one 2048 x 39 macro. The only
arrays left in flops are the two 156-bit accumulators of the pulse synthesis
datapath.

Read data hold
==============

A wrapper holds its read data while the port is idle, but the macro liberty
files do not state what the macro output does then. Each macro view therefore
registers whether the last cycle was a read, keeps the last read word in a
register, and returns that word after any cycle that was not a read. This
costs one register of the wrapper width per instance. These registers have no
reset because the wrapper has none. They are defined after the first clock
edge, because the enables that load them come from reset state.

Note that the Verilog models of the platform do not fit a gate-level
simulation of this netlist. The ``fakeram7`` models OR the write data into the
stored word and drive X while ``ce_in`` is low, and ``fakeregfile_128x64.v``
has the pins of a one-port memory while its liberty file has separate read and
write ports. Such a simulation needs its own macro models.

***********
Constraints
***********

All times are in picoseconds and loads in femtofarads. The constraints of
``syn/kcf.sdc`` are given in the table below.

=====================  ===========================  ===========================
Constraint             Objects                      Value
=====================  ===========================  ===========================
Clock                  ``clk``                      Period 2034 (491.52 MHz)
Input delay, max       Every input except ``clk``   500
Input delay, min       Every input except ``clk``   50
Output delay, max      Every output                 500
Output delay, min      Every output                 -20
Driving cell           Every input except ``clk``   ``BUFx2_ASAP7_75t_R``
Load                   Every output                 2.0
=====================  ===========================  ===========================

The minimum output delay of -20 ps stands for a 20 ps hold time at the
receiving flop. The clock is ideal, because there is no clock tree before
placement.

Exceptions
==========

The exceptions of the table below all apply to the reset. The reset tree is not
buffered before placement, so its delays would be meaningless, and only data
pins are timed here.

====================================================  =========================
Exception                                             Paths removed
====================================================  =========================
``set_false_path -from`` the port ``rst_n``           From the reset port
``set_false_path -to`` the pins ``RESETN``, ``SETN``  Recovery and removal
                                                      checks
``set_false_path -through`` the nets on those pins    Data paths through the
                                                      reset net (stream ready)
====================================================  =========================

*******
Results
*******

The numbers in this section were measured with the flow as described, on the
RTL at the time of each run. Every new run writes its own numbers to
``report.txt`` in its output directory.

Block
=====

The results of ``make synth SYN_BUILD=small SYN_OUT=build/syn-small`` are given
in the table below. The run was made on the RTL with one pulse write register
per generator and the split counters, which differs from the current RTL only
in the port types of its units. It shared a heavily loaded machine, so its wall
time is longer than on an idle one.

====================================  ==========================================
Quantity                              Value
====================================  ==========================================
Synthesis wall time                   1 h 51 min
Synthesis peak memory                 2.06 GB
Cells                                 445,064
Area                                  79,384 um2
Macro area                            18,438 um2 (52 + 2 macros)
Flop area                             18,048 um2
Worst setup slack                     477.6 ps
Total negative slack                  0 ps
Failing endpoints                     0
Worst hold slack, ideal clock         58.5 ps
====================================  ==========================================

The worst stage is the squaring stage of the logarithm in ``kcf_fair``, and
the pulse memory writes are not among the ten worst stages. Almost all of the
synthesis time is spent in ABC.

The large build has not been synthesized to the end with the current RTL.
Before each generator had its own write register, ``make synth`` gave
1,043,380 cells, 177,275 um2 and a worst setup slack of -1170.7 ps. Every one
of the 3,072 failing endpoints was a write data pin of a pulse memory, because
synthesis merged the three per-iteration write registers into one flop that
drove all 96 pulse memories. Every path with logic met timing, with at least
428.5 ps of slack.

Units
=====

The results of ``make synth-units`` are given in the table below. The rows of
``kcf_cpg``, ``kcf_ctrl`` and ``kcf_regs`` were measured on the RTL with one
pulse write register per generator and the split counters. The other rows come
from the run before these changes, which altered only the port types of those
units. The wall times of the new rows were measured on a shared, heavily
loaded machine and are not comparable with the others.

=============  =========  ===========  ======  ==============  ==========
Unit           Cells      Area (um2)   Macros  Worst slack     Wall time
=============  =========  ===========  ======  ==============  ==========
kcf_detect     122,899    17,185       0       333.7 ps        5 min 26 s
kcf_alloc      4,084      625          0       762.3 ps        3 s
kcf_excess     64,998     8,683        0       583.2 ps        6 min 24 s
kcf_cpg        121,206    26,777       32      492.4 ps        46 min 45 s
kcf_cancel     4,157      1,183        2       775.2 ps        4 s
kcf_ctrl       68,293     11,553       8       78.6 ps         8 min 56 s
kcf_regs       18,722     2,583        0       601.1 ps        1 min 9 s
=============  =========  ===========  ======  ==============  ==========

Every iteration holds one ``kcf_detect``, ``kcf_alloc``, ``kcf_excess``,
``kcf_cpg`` and ``kcf_cancel``, so these units appear three times in the large
build. The worst paths of ``kcf_ctrl`` and ``kcf_regs`` start at input ports,
so they carry the block input delay of 500 ps. In ``kcf_cpg`` every generator
keeps its own 43 write flops, and no write path is among the ten worst
stages.

Ripple carries
==============

The results of ``make synth-unit-kcf_regs synth-unit-kcf_ctrl SYN_CARRY=ripple
SYN_UNIT_OUT=build/syn/units-ripple/large`` are given in the table below.

=============  =========  ===========  ==============  ==================
Unit           Cells      Area (um2)   Worst slack     Failing endpoints
=============  =========  ===========  ==============  ==================
kcf_ctrl       66,109     11,333       -172.6 ps       96
kcf_regs       17,589     2,484        558.0 ps        0
=============  =========  ===========  ==============  ==================

Every failing endpoint of ``kcf_ctrl`` is a bit of the 48-bit accumulator
``sum_q`` of ``kcf_fair``, whose carry chain of 43 cells arrives at 2173 ps.
The next stage has 32.9 ps of slack and starts at an input port. The split
counters and accumulators of ``kcf_stats`` and ``kcf_synth_dp`` meet timing
with ripple carries.

****************
What Was Not Run
****************

No placement, clock tree synthesis, routing or parasitic extraction was run,
so every wire has zero load and the clock is ideal. Hold was checked with the
ideal clock only, and the fast corner was not analyzed. The reset exceptions
hold only for this analysis before placement. The netlist was not simulated.
The units of the small build were not synthesized one by one, and the units
``kcf_detect``, ``kcf_alloc``, ``kcf_excess`` and ``kcf_cancel`` were not
synthesized again after the changes to the pulse writes and the counters.
Only ``kcf_ctrl`` and ``kcf_regs`` were synthesized with ripple carries.
