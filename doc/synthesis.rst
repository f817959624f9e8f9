..
   ============================================================================
   synthesis.rst
   Synthesis, static timing and layout in ASAP7
   ============================================================================

##########################################
Kohima-CFR Synthesis, Timing and Layout
##########################################

.. sectnum::

****
Flow
****

The block is synthesized with Yosys and timed with OpenSTA in the ASAP7 PDK,
at the slow corner and before placement. ``make synth`` runs both steps on
both blocks of the build ``SYN_BUILD``, the CFR with ``kcf_top`` as the top
module (``make synth-cfr``) and the DPD actuator with ``kcf_dpd_top``
(``make synth-dpd``). The target fails if either tool fails, if the report
lacks one of its sections, or if the worst setup slack is negative. It is not
part of CI.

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
``synth``                  ``synth-cfr`` and ``synth-dpd``
``synth-cfr``              The CFR of the build ``SYN_BUILD`` with the top
                           ``SYN_TOP``, written to ``SYN_OUT``
``synth-dpd``              The DPD actuator of the build ``SYN_BUILD``,
                           written to ``SYN_DPD_OUT``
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
``SYN_TOP``       ``kcf_top``                    Top module of ``synth-cfr``
``SYN_OUT``       ``build/syn``                  Output directory of
                                                 ``synth-cfr``
``SYN_DPD_OUT``   ``build/syn-dpd``              Output directory of
                                                 ``synth-dpd``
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

The two exceptions in the table below apply to the reset. The reset tree is
not buffered before placement, so its delays would be meaningless, and the
reset pins are not timed here.

====================================================  =========================
Exception                                             Paths removed
====================================================  =========================
``set_false_path -from`` the port ``rst_n``           From the reset port
``set_false_path -to`` the pins ``RESETN``, ``SETN``  Recovery and removal
                                                      checks
====================================================  =========================

The synchronized reset net drives reset pins only. The ports that are held low
in reset (stream ready and valid, APB ready and the DPD interrupt) and the
observation valid of the DPD capture are gated by a copy of it, which
``kcf_rst_sync`` takes from a flop of its own. These paths are timed as data. The copy flop carries a keep
attribute, because synthesis would otherwise merge it with the second
synchronizer stage and put the data loads back on the reset net.

*******
Results
*******

The numbers in this section were measured with the flow as described, on the
RTL at the time of each run. Every new run writes its own numbers to
``report.txt`` in its output directory.

Block
=====

The results of ``make synth SYN_BUILD=small`` are given in the table below.
The run was made on the RTL of commit 7e4d792, which includes the band
estimate path. Its kcf_fair_loop_dp, kcf_synth and kcf_regs predate the
remainder hand-out of the weight update and the prototype port without reset,
and the unit runs of kcf_ctrl and kcf_regs in the table of unit runs read the
present RTL.

====================================  ==========================================
Quantity                              Value
====================================  ==========================================
Synthesis wall time                   30 min 30 s
Synthesis peak memory                 2.33 GB
Cells                                 493,749
Area                                  87,702 um2
Macro area                            20,089 um2
Flop area                             20,081 um2
Worst setup slack                     344.9 ps
Total negative slack                  0 ps
Failing endpoints                     0
Worst hold slack, ideal clock         47.9 ps
====================================  ==========================================

The worst stage is a product of the sequential exponent and reciprocal engine
of the weight loop (``phase_q`` to ``product_q`` in ``kcf_fair_math``),
followed by a partial product of the threshold multiplier in ``kcf_excess``,
a rotator sum of the band FFT and the product of a correction coefficient and
a pulse tap in the pulse generator. Almost all of the synthesis time is spent
in ABC.

The results of ``make synth-cfr`` for the large build are given in the table
below. They were measured on the RTL of commit 18682bf, which holds the band
estimate path and the copy of the synchronized reset that gates the ports. The
run shared the machine with a layout run and with ``make synth-dpd``.

====================================  ==========================================
Quantity                              Value
====================================  ==========================================
Synthesis wall time                   1 h 35 min
Synthesis peak memory                 5.34 GB
Cells                                 1,150,103
Area                                  195,259 um2
Macro area                            40,728 um2 (104 + 18 macros)
Flop area                             40,493 um2
Worst setup slack                     365.5 ps
Total negative slack                  0 ps
Failing endpoints                     0
Worst hold slack, ideal clock         47.9 ps
====================================  ==========================================

The ten worst paths run from a correction coefficient to a product register
of a pulse generator (``c_i`` or ``c_q`` to ``prod_*``). Before
each generator had its own pulse write register, the same run gave a worst
slack of -1170.7 ps on 3,072 write data pins of the pulse memories, because
synthesis had merged the per-iteration write registers into one flop that
drove all 96 memories. With one register per generator kept apart, no write
path is among the worst.

Units
=====

The results of the unit runs (``make synth-unit-<unit>``) are given in the
table below, and every row has the logic of the current RTL. The rows of
``kcf_detect`` and ``kcf_alloc`` were measured before the units took their
transfer types as parameters, which changed only how their ports are declared.
The row of ``kcf_cancel`` was measured before the pulse write and counter
changes, which did not touch it. The row of ``kcf_fair_band`` was measured on the band estimate path, and the
rows of ``kcf_ctrl`` and ``kcf_regs`` on the present RTL, with the remainder
hand-out of the weight update and the prototype port without reset. The ripple
rows below predate both. The wall times were measured on a shared,
heavily loaded machine and are not comparable with one another.

=============  =========  ===========  ======  ==============  ==========
Unit           Cells      Area (um2)   Macros  Worst slack     Wall time
=============  =========  ===========  ======  ==============  ==========
kcf_detect     123,534    17,238       0       334.2 ps        19 min 25 s
kcf_alloc      4,704      707          0       738.9 ps        10 s
kcf_excess     62,613     8,339        0       553.3 ps        10 min 25 s
kcf_cpg        121,206    26,777       32      492.4 ps        46 min 45 s
kcf_cancel     4,157      1,183        2       775.2 ps        4 s
kcf_ctrl       62,373     10,954       8       33.0 ps         1 min 48 s
kcf_regs       25,484     3,390        0       571.6 ps        20 s
kcf_fair_band  109,521    16,978       8       497.8 ps        3 min 7 s
=============  =========  ===========  ======  ==============  ==========

Every iteration holds one ``kcf_detect``, ``kcf_alloc``, ``kcf_excess``,
``kcf_cpg`` and ``kcf_cancel``, so these units appear three times in the large
build. The worst paths of ``kcf_ctrl`` and ``kcf_regs`` start at input ports,
so they carry the block input delay of 500 ps. In ``kcf_cpg`` every generator
keeps its own 43 write flops, and no write path is among the ten worst
stages. The delay line of the injected-energy measurement sits in
``kcf_fair_tap`` beside the output slice, outside every unit run, and
``kcf_fair_band`` beside it holds the band sums with the eight register files
of its folds and FFTs.

Ripple carries
==============

The result of ``make synth-unit-kcf_ctrl SYN_CARRY=ripple
SYN_UNIT_OUT=build/syn/units-ripple/large`` is given in the table below,
together with the earlier run of ``kcf_regs`` with ripple carries.

=============  =========  ===========  ==============  ==================
Unit           Cells      Area (um2)   Worst slack     Failing endpoints
=============  =========  ===========  ==============  ==================
kcf_ctrl       74,042     12,374       59.9 ps         0
kcf_regs       17,589     2,484        558.0 ps        0
=============  =========  ===========  ==============  ==================

The worst path of ``kcf_ctrl`` with ripple carries runs from the sine register
to the imaginary product of the pulse synthesis datapath. The accumulators of
``kcf_fair``, ``kcf_stats`` and ``kcf_synth_dp`` are kept in parts of at most
24 bits and meet timing with ripple carries.

****************
What Was Not Run
****************

The synthesis runs above have no placement, clock tree or parasitics, so every
wire has zero load and the clock is ideal. Their hold was checked with the
ideal clock only, and the fast corner was not analyzed. The reset exceptions
hold only for this analysis before placement. The large build of both blocks
was synthesized whole with the present constraints. The small-build result
above was measured with a further exception on every path through the reset
net, which has since been removed. The gate-level runs of the small netlist are described in
Verification Plan, section Gate-level simulation. The small build was not
synthesized whole on the current RTL, and its units were not synthesized one
by one. ``kcf_detect`` and ``kcf_alloc`` were not synthesized again after they
took their transfer types as parameters, and ``kcf_cancel`` not after the
pulse write and counter changes, because none of these changes altered their
logic. Only ``kcf_ctrl`` and ``kcf_regs`` were synthesized with ripple
carries.

******
Layout
******

Each unit is placed and routed on its own with the stock OpenROAD flow in the
ASAP7 PDK, because the block is far larger than the flow can route in one run.
``make pnr`` takes every run through the flow, ``PNR_JOBS`` runs at a time
(default 2), and goes on after a run fails. It then prints the table of
results with ``scripts/pnr_report.py`` and fails if any run failed in the
flow, is missing or fails a check of section Sign-off. ``make pnr-unit-<run>``
takes one run through the flow, starting from an empty folder, and
``make pnr-report`` prints the table of every run of ``make pnr``. The flow is
found through ``FLOW_HOME`` and is not part of CI.

Runs
====

Every run uses the same settings, ``syn/pnr/config.mk``, and the same
constraints, ``syn/pnr/kcf.sdc``. A run is named after a file
``syn/pnr/<run>.mk``, which holds what sets the run apart. The settings that a
run file can give are listed in the table below.

==========================  ==============  ===================================
Setting                     Default         Meaning
==========================  ==============  ===================================
``PNR_TOP``                 Run name        Top module
``PNR_BUILD``               ``large``       Build whose file list is read
``PNR_BLOCK``               ``cfr``         Block whose file list is read,
                                            ``cfr`` or ``dpd``
``VERILOG_TOP_PARAMS``      None            Parameters of the top module
``PNR_UNIT``                Run name        Unit that the run belongs to
``PNR_SCOPE``               ``whole``       Part of the unit in the run
``PNR_SHELL_CELLS``         None            Instances cut out of the top
``PNR_SHELL_CUTS``          None            Registers at which the top is cut
``PNR_SHELL_DROP``          None            Ports dropped with the logic that
                                            drives only them
``PNR_UTILIZATION``         40              Core utilization where the pins
                                            allow it
==========================  ==============  ===================================

The scope of a run is one of those in the table below. The table of results
names the unit and scope of every run.

=============  ================================================================
Scope          Contents of the run
=============  ================================================================
``whole``      The unit at the size of the large build
``reduced``    The unit or one of its submodules at the size of the small build
``submodule``  One submodule of the unit, with the parameters of its instance
``shell``      Logic of the unit's own module or a part of it, without its
               submodules
=============  ================================================================

A run of more than about 40,000 cells needs more memory than a shared machine
can give (about 18 GB at 60,000 cells). ``make pnr-unit-<run>`` therefore
stops after synthesis when the flow's netlist holds more than
``PNR_MAX_CELLS`` cells (default 40,000). The flow synthesizes without Booth
encoding, so its cell counts are higher than those of ``make synth-units``.
A unit over this limit is laid out in parts. Each submodule runs with the
parameters of its instance in the large build, or at the small build where it
is still over the limit, and shell runs take the rest of the unit. The runs
of ``make pnr`` are listed in the table below.

========================  =============  =========  ==================  =====  ==========================
Run                       Unit           Scope      Top                 Build  Contents
========================  =============  =========  ==================  =====  ==========================
kcf_alloc                 kcf_alloc      whole      kcf_alloc           Large  Peak allocator
kcf_cancel                kcf_cancel     whole      kcf_cancel          Large  Last cancellation stage
                                                                               with its delay line and
                                                                               residual counter
                                                                               (``IS_LAST`` = 1)
kcf_regs                  kcf_regs       whole      kcf_regs            Large  Registers, carrier tables
                                                                               and statistics
kcf_cpg_gen               kcf_cpg        submodule  kcf_cpg_gen         Large  One pulse generator with
                                                                               its pulse memories
kcf_cpg_sum               kcf_cpg        submodule  kcf_cpg_sum         Large  One lane sum over the
                                                                               eight generators
kcf_synth                 kcf_synth      whole      kcf_synth           Large  Pulse synthesis with its
                                                                               prototype memory
kcf_fair_loop             kcf_fair       submodule  kcf_fair_loop       Large  Weight loop (``D_W`` = 58,
                                                                               ``LEN_W`` = 24)
kcf_fair_math             kcf_fair       submodule  kcf_fair_math       Large  Weight normalization
kcf_fair_shell            kcf_fair       shell      kcf_fair            Large  Injected energy, bank
                                                                               records, power reports
                                                                               and update decision
kcf_excess_mul            kcf_excess     submodule  kcf_excess_mul      Large  Multiplier ``u_q_mul``
                                                                               (``A_W`` = 26,
                                                                               ``B_W`` = 25)
kcf_excess_recip          kcf_excess     submodule  kcf_recip           Large  Reciprocal
kcf_excess_rsqrt          kcf_excess     submodule  kcf_rsqrt           Large  Reciprocal square root
kcf_excess_front          kcf_excess     shell      kcf_excess          Large  Energies, parabola terms,
                                                                               target and normalized
                                                                               ``|a|``
kcf_excess_back           kcf_excess     shell      kcf_excess          Large  Excess, square root
                                                                               polynomial, gain and
                                                                               correction
kcf_detect_halfband       kcf_detect     reduced    kcf_halfband        Small  Interpolator, one lane
                                                                               (``LATENCY`` = 21)
kcf_detect_guard          kcf_detect     submodule  kcf_detect_guard    Large  Guard maximum tree
                                                                               (``EVAL_DELAY`` = 1)
kcf_detect_front          kcf_detect     shell      kcf_detect          Large  Window controls, power,
                                                                               threshold, rise and
                                                                               parabola tests
kcf_detect_back           kcf_detect     shell      kcf_detect          Large  Local maximum line,
                                                                               sample line,
                                                                               qualification and
                                                                               packing
kcf_fair_tap              kcf_top        submodule  kcf_fair_tap        Large  Input delay line and
                                                                               injected energy of each
                                                                               output beat
kcf_window                kcf_ctrl       submodule  kcf_window          Large  Window sequencer
kcf_alloc_next            kcf_alloc      whole      kcf_alloc           Large  Peak allocator of a later
                                                                               iteration (``ITERATION``
                                                                               = 1)
kcf_cancel_mid            kcf_cancel     whole      kcf_cancel          Large  Cancellation stage before
                                                                               the last (``IS_LAST`` = 0)
kcf_cpg_shell             kcf_cpg        shell      kcf_cpg             Large  Registered copies of the
                                                                               pulse write, one per
                                                                               generator
kcf_excess_mul_root       kcf_excess     submodule  kcf_excess_mul      Large  Multipliers ``u_x_mul``
                                                                               and ``u_x2_mul`` (``A_W``
                                                                               = 25, ``B_W`` = 25)
kcf_excess_mul_thr        kcf_excess     submodule  kcf_excess_mul      Large  Multiplier ``u_thr_mul``
                                                                               (``A_W`` = 16,
                                                                               ``B_W`` = 25)
kcf_ctrl_shell            kcf_ctrl       shell      kcf_ctrl            Large  Bank hold register and
                                                                               free bank test
kcf_top_shell             kcf_top        shell      kcf_top             Large  Reset synchronizer, stream
                                                                               slices, enable and fill
                                                                               counter
kcf_fair_band_fold0       kcf_fair_band  submodule  kcf_band_fold       Large  Tapered fold of lane 0
                                                                               (``LANE`` = 0)
kcf_fair_band_fold1       kcf_fair_band  submodule  kcf_band_fold       Large  Tapered fold of lane 1
                                                                               (``LANE`` = 1)
kcf_fair_band_fft_first   kcf_fair_band  submodule  kcf_band_fft_stage  Large  First stage of one FFT
                                                                               lane (``LENGTH`` = 256,
                                                                               ``START`` = 255)
kcf_fair_band_fft         kcf_fair_band  submodule  kcf_band_fft        Large  FFT lane behind its first
                                                                               stage (``TAG_W`` = 4)
kcf_fair_band_join        kcf_fair_band  submodule  kcf_band_join       Large  Join of the lane spectra
                                                                               (``META_W`` = 5)
kcf_fair_band_sum         kcf_fair_band  submodule  kcf_band_sum        Large  Bin powers and band sums
kcf_fair_band_shell       kcf_fair_band  shell      kcf_fair_band       Large  Beat position, window and
                                                                               block records, band
                                                                               limits, done pulses and
                                                                               published sums
kcf_dpd_env               kcf_dpd_env    whole      kcf_dpd_env         Large  Amplitude, table positions
                                                                               and envelope delay line
kcf_dpd_lut_branch        kcf_dpd_lut    submodule  kcf_dpd_lut_branch  Large  Table banks, written bits,
                                                                               reads and interpolation of
                                                                               one branch
kcf_dpd_lut_shell         kcf_dpd_lut    shell      kcf_dpd_lut         Large  Settings, swap control,
                                                                               register read copy and
                                                                               tags
kcf_dpd_act_branch        kcf_dpd_act    submodule  kcf_dpd_act_branch  Large  Data tap and complex
                                                                               product of one branch
kcf_dpd_act_shell         kcf_dpd_act    shell      kcf_dpd_act         Large  Data delay line, adder
                                                                               tree, rounding and bypass
kcf_dpd_obs_frac          kcf_dpd_obs    reduced    kcf_dpd_frac        Small  Fractional delay filter,
                                                                               one lane
kcf_dpd_obs_gain          kcf_dpd_obs    submodule  kcf_dpd_obs_gain    Large  Observation gain
kcf_dpd_obs_shell         kcf_dpd_obs    shell      kcf_dpd_obs         Large  Transmit tap, integer
                                                                               delay line, capture
                                                                               control and capture RAMs
kcf_dpd_align_corr_front  kcf_dpd_align  submodule  kcf_dpd_corr        Large  Correlator up to its
                                                                               product register
                                                                               (``SUM_W`` = 45)
kcf_dpd_align_corr_back   kcf_dpd_align  submodule  kcf_dpd_corr        Large  Correlator sums behind its
                                                                               product register
                                                                               (``SUM_W`` = 45)
kcf_dpd_align_post        kcf_dpd_align  submodule  kcf_dpd_align_post  Large  Fractional lag, gain,
                                                                               metric and write-back
                                                                               (``SUM_W`` = 45)
kcf_dpd_align_shell       kcf_dpd_align  shell      kcf_dpd_align       Large  Lag search and sequencing
kcf_dpd_regs              kcf_dpd_regs   whole      kcf_dpd_regs        Large  Registers, table and
                                                                               capture windows,
                                                                               statistics and interrupts
kcf_dpd_top_shell         kcf_dpd_top    shell      kcf_dpd_top         Large  Reset synchronizer, stream
                                                                               slices, stage 0, marker
                                                                               line, fill counter and
                                                                               capture read port
========================  =============  =========  ==================  =====  ==========================

The units ``kcf_alloc``, ``kcf_cancel``, ``kcf_regs`` and ``kcf_synth`` are
laid out whole, and so is ``kcf_fair_tap``, the injected-energy tap that
``kcf_top`` holds beside the output slice. ``kcf_alloc`` and ``kcf_cancel``
have a second run each, because the first allocator starts no spare peak and
only the last cancellation stage holds the residual counter.
``kcf_alloc_next`` is the allocator of the second iteration. That of the third
differs from it only in the level that it reads from the window context, and
its netlist is otherwise the same. ``kcf_cpg`` is laid out as one generator,
one lane sum and a shell of the registered copies of the pulse write. The other
generators differ from the laid-out one only in the index that a start is
compared with. ``kcf_ctrl`` holds ``kcf_synth``, ``kcf_fair`` and the window
sequencer ``kcf_window``, which have runs of their own, and its shell run
holds the bank hold register. The shell run of ``kcf_top`` holds the reset
synchronizer, the two stream slices, the pipeline enable and the fill counter.
``kcf_iteration`` has no logic of its own besides its five units, so it has no
run. The wiring of ``kcf_top`` and ``kcf_iteration`` between the units is in
no run.

Split units
===========

``kcf_excess`` has no build dependence, and its small build gives 76,641 cells
in the flow. It is laid out as its reciprocal square root, its reciprocal, its
four multipliers in three runs and two shell runs. ``u_x_mul`` and
``u_x2_mul`` have equal widths and share one run. A shell of the whole remaining logic
gives 40,175 cells, so it is cut at the registers of the zero test
(``u_zero_q``) and of the leading zero count (``a_zeros_q``). The front run
holds the logic up to the submodule inputs and these registers, and the back
run the logic from there to the correction output. The two runs share only the
input registers of the center sample and the first stages of the valid line.

``kcf_detect`` is laid out as its interpolator, its guard tree and two shell
runs. The interpolator of the large build gives 73,137 cells in the flow,
because it holds two lanes of the half-band filter. It is therefore laid out
at the small build, which holds one such lane with the same taps and widths.
A shell of the rest gives 49,468 cells, so it is cut at the register of local
maxima (``local_q``), between the parabola test and the line that waits for
the guard test.

``kcf_fair`` gives 63,842 cells in the flow. It is laid out as its weight
loop, its weight normalization and a shell of the rest, which holds the
injected energy, the bank records, the power reports and the update decision.

``kcf_fair_band`` is laid out as the fold of each lane, one FFT lane, the join
of the two lane spectra, the bin powers and sums, and a shell run. Its runs add
up to 138,465 cells in the flow when the second FFT lane is counted. The two
folds differ in the taper entries that they read (``LANE``), so each lane has
a run. The two FFT lanes have the same parameters, and the second is a copy of
the first. One FFT lane gives 41,670 cells, so its first stage
(``g_stage[0].u_stage``, length 256) has a run of its own and is cut out of
the FFT run. That stage holds the register file line, the butterfly, the
rotator and the twiddle tables. The FFT run holds the three later stages, the
input register, the tags and the output position. The shell holds the beat
position, the window and block records, the band limits of each block in
flight, the done pulses and the published sums. The taper and twiddle tables
of the fold, first-stage and join runs are constant memories of up to
512 x 17 bits, so these runs raise the flow's memory check above them.

The cell counts of the flow's synthesis for these runs are given in the table
below. They were measured with the synthesis step of the flow on the RTL of
their units as it is now.

=======================  ======
Run                      Cells
=======================  ======
kcf_excess_mul           4,420
kcf_excess_recip         9,312
kcf_excess_rsqrt         12,525
kcf_excess_front         20,204
kcf_excess_back          20,532
kcf_detect_halfband      38,104
kcf_detect_guard         25,945
kcf_detect_front         36,804
kcf_detect_back          12,717
kcf_fair_loop            34,564
kcf_fair_math            6,536
kcf_fair_shell           25,914
kcf_fair_band_fold0      9,823
kcf_fair_band_fold1      9,867
kcf_fair_band_fft_first  12,233
kcf_fair_band_fft        30,034
kcf_fair_band_join       9,173
kcf_fair_band_sum        17,916
kcf_fair_band_shell      7,152
kcf_excess_mul_root      4,266
kcf_excess_mul_thr       2,655
kcf_alloc_next           5,011
kcf_cancel_mid           4,210
kcf_cpg_shell            361
kcf_ctrl_shell           8
kcf_top_shell            1,431
=======================  ======

A shell run is synthesized with ``syn/pnr/shell.tcl`` as the flow's
canonicalization hook (``SYNTH_CANONICALIZE_TCL``). The script removes each
instance named in ``PNR_SHELL_CELLS`` and turns its pins into ports of the top,
with the direction reversed. The clock pin is not turned into a port. The
registers named in ``PNR_SHELL_CUTS`` drive a new output and are read from a
new input, and the ports named in ``PNR_SHELL_DROP`` are removed together
with the logic that drives only them. A shell run can also name the ports that
stay. Its ``PNR_SHELL_DROP`` then ends in ``%% %n o:* i:* %u %i``, which selects
every other port of the top. The shell runs of ``kcf_top``, ``kcf_ctrl``,
``kcf_cpg`` and ``kcf_dpd_top`` are written this way, because most ports of
these modules only pass nets between submodules (7,945 port bits of
``kcf_top`` and 7,866 of ``kcf_ctrl`` before the drop). A net that several
submodules read leaves such a run once.

Last, the script removes every output bit that is the same net as an input
bit, and every input bit that then reaches no cell (``syn/pnr/shell_ports.py``
lists them). Such a bit passes a net between two submodules with no logic, so
no run needs it. Kept as a port, it would be timed against the run's own clock
tree at both ends, with the hold split of section Constraints at each, and the
pins would make the die larger. The cell counts of the table above were taken
before this step, which removes only the buffers of such bits.

Not covered
-----------

The following is not laid out in any run:

* The second interpolator lane of ``kcf_detect`` in the large build, and the
  part of the input history that only the large build has. Both lanes leave
  through one output port and share their tap registers, so neither a drop nor
  a cut separates them, and the run is of the small build.
* The wiring of ``kcf_top``, ``kcf_iteration`` and ``kcf_dpd_top`` between
  their units, and the clock tree of a whole block.
* Every path that crosses a cut as one path. Each side of a cut sees a port
  with the delays of the block ports, so such a path is timed only as two
  estimates.

DPD actuator runs
=================

The DPD actuator is laid out in the same way from its own file list. Its run
files set ``PNR_BLOCK = dpd``, which makes ``syn/pnr/config.mk`` read
``rtl/kcf_dpd_<build>.f`` and define ``KCF_DPD_BUILD_SMALL`` for the small
build. The runs are listed in ``PNR_DPD_RUNS`` of ``syn/pnr.mk``, and
``make pnr`` takes them with the others. ``kcf_dpd_env`` and ``kcf_dpd_regs``
are laid out whole.

``kcf_dpd_lut`` and ``kcf_dpd_act`` hold one submodule per branch,
``kcf_dpd_lut_branch`` and ``kcf_dpd_act_branch``. Each is laid out as one
branch of the large build, and the other branches are copies of it. A shell
run of each unit takes the rest, with the branches cut out by their instance
names (``g_branch*.u_branch``). Every branch of ``kcf_dpd_act`` reads the same
delay taps, so its shell keeps one copy of the taps as outputs and drops the
settings and table values that only pass through it to the branches.

``kcf_dpd_obs`` gives 81,928 cells in the flow. It is laid out as its
fractional delay filter, its observation gain and a shell run that holds the
transmit tap, the integer delay line, the capture control and the capture
RAMs. The filter of the large build gives 58,295 cells, because it filters two
lanes. It is therefore laid out at the small build, which holds one such lane
with the same taps and widths. Its coefficient table is a constant memory of
64 x 144 bits, which is built from logic, so the run raises the flow's memory
check above it.

``kcf_dpd_align`` is laid out as its correlator, its post-processing and a
shell run of the lag search and sequencing. The correlator alone gives 40,105
cells, so it is cut at its product register (``mul_q``) into two runs. The
front run holds the operand windows and the 16 multipliers, and the back run
the complex sums and the accumulators. The correlator has no submodule, so
these two runs cut out no instance.

The cell counts of the flow's synthesis for the DPD runs are given in the
table below. They were measured on the current RTL with the synthesis step
of ``make pnr-unit-<run>``.

========================  ======
Run                       Cells
========================  ======
kcf_dpd_env               18,802
kcf_dpd_lut_branch        31,736
kcf_dpd_lut_shell         4,132
kcf_dpd_act_branch        19,259
kcf_dpd_act_shell         21,886
kcf_dpd_obs_frac          30,647
kcf_dpd_obs_gain          19,257
kcf_dpd_obs_shell         7,880
kcf_dpd_align_corr_front  32,253
kcf_dpd_align_corr_back   11,062
kcf_dpd_align_post        22,200
kcf_dpd_align_shell       8,746
kcf_dpd_regs              2,518
========================  ======

The second lane of the fractional delay filter of the large build is in no
run, for the reason given for the interpolator lane. The shell run of
``kcf_dpd_top`` holds the reset synchronizer, the two stream slices, stage 0,
the window marker line, the fill counter and the read port of the capture RAMs
that the alignment and the registers share. Section Results names the DPD runs
that have been laid out.

Settings
========

The flow reads the file list of the build through its slang frontend. The RAM
wrappers are replaced by the same macro views as in synthesis, and the macros
enter from the PDK's abstract and liberty files, so the flow's own memory
mapping finds no memory to map. The settings of ``syn/pnr/config.mk`` are
given in the table below.

=========================  ====================================================
Setting                    Value
=========================  ====================================================
Frontend                   slang, with ``SYNTHESIS`` defined
Synthesis arguments        ``-noabc``, the flow's own ABC pass maps the logic
Adder map                  None, carry chains use the generic mapping
Macros                     ``fakeram7_256x32``, ``fakeregfile_128x64``
Macro halo                 2 um on each side
Analysis corners           WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C)
Core utilization           40%, or less where the pins need a longer edge
Placement density          0.55
Setup repair margin        20 ps
Hold repair margin         15 ps
Runs at once               ``PNR_JOBS``, default 2, with runs of more than
                           30,000 cells (``PNR_LARGE_CELLS``) one at a time
Cores per run              ``PNR_CORES``, default the cores of the machine
                           divided by ``PNR_JOBS``
=========================  ====================================================

The die of a run is sized by its cells at 40% utilization, unless its edge
would then be too short for its pins. The pin placer spaces pins two tracks of
M4 or M5 apart (0.096 um) and keeps some positions free at each corner, so
``syn/pnr/utilization.py`` lowers the utilization of such a run until the die
side is 1.25 times the pins' share of the edge plus 2 um. The core is also
never narrower than 10.8 um, two pitches of the M5 and M6 power straps. The
flow's synthesis gives the cell area and the port bits. A run of 40,000 cells
takes about 12 GB in detailed routing, so a run over 30,000 cells holds a lock
(``build/pnr/large.lock``) from floorplan to the end of routing, and two such
runs never overlap.

The repair margins make the flow repair past zero slack, because the final
parasitics are extracted only after the last repair step. They do not change
the clock or the checks.

Constraints
===========

The layout constraints have the clock, the maximum delays, the driving cell
and the load of the synthesis constraints. Their minimum delays differ, and
they are given in the table below. The maximum delays sit on a virtual clock
of the same period (``clk_port``) and stay referred to the ideal edge, as in
synthesis. The clock is propagated after clock tree synthesis. The flow
buffers the reset net, so the recovery and removal checks of the reset are
timed and the layout constraints hold no timing exception. As in synthesis,
the ports of a unit get the delays of the block ports.

=====================  ===========================  ====================================
Constraint             Objects                      Value
=====================  ===========================  ====================================
Input delay, min       Every input except ``clk``   25, from the run's earliest flop
Output delay, min      Every output                 -25, from the run's latest flop
Driving cell, min      Every input except ``clk``   None, input transition 10
Load, min              Every output                 0.5
=====================  ===========================  ====================================

Both sides of a unit boundary sit on one clock tree in the block, while a run
has only its own tree. Hold across a boundary is therefore split at a fixed
time, 25 ps after the clock edge at the flops. The launching side must not
change an output earlier, and the capturing side is timed with inputs that
change that early, so each side assumes that the other has no logic and no
wire. The minimum input delay is referred to the clock pin of the run's
earliest flop and the minimum output delay to that of its latest flop, so the
skew inside a run is charged to the run. The minimum side has no driver delay
and the smallest sink load, so the split is met at the port itself.

25 ps lies below the clock-to-output time of the fastest flop of the library
at the BC corner with the smallest load, so a port driven straight from a flop
needs little or no repair, and the capturing side keeps the rest of that time
against its hold. Where both runs of a boundary pass, the boundary has at least
the sum of their two slacks in the block, as long as the block's tree delivers
the clock to both units with no more skew than each run's own tree. The tree of
the block is not built, and the wiring of ``kcf_top`` and ``kcf_iteration``
between the units is timed by no run.

Before the clock tree exists the edge is ideal, and the minimum delays are
referred to it. After clock tree synthesis ``syn/pnr/boundary_cts.tcl`` finds
the earliest and latest flops of the BC corner, refers the minimum delays to
them with 5 ps of margin, and repairs hold. The sign-off in
``syn/pnr/corners.tcl`` refers them again to the earliest and latest flops of
the routed tree, with no margin, and writes the two flops into its report.

Sign-off
========

A run passes when every net is routed, the detailed router reports no DRC
violation, and the setup and hold slack of every path is positive or zero at
both corners. After the flow finishes, ``syn/pnr/corners.tcl`` loads the
routed design with its extracted parasitics and the project's constraints
``syn/pnr/kcf.sdc``, not the copy that the flow writes, sets the boundary
delays on the routed tree and writes ``reports/asap7/<run>/base/6_corners.rpt``, with the
two boundary flops, the worst setup and hold slack of each corner, the count
of unrouted nets and the worst paths. ``syn/pnr/latency.tcl`` then writes the
clock insertion delay of each corner to ``6_latency.rpt``. The report reader
fails if a run, a report, a section or a value is missing, if a run was not
timed with the boundary delays, if a run fails any of these checks, or if a
run file in ``syn/pnr`` is not among the runs of ``make pnr``. The slack is
written to 1 fs, so a slack of less than 0.05 ps below zero also fails.
``OpenSTA`` includes the recovery and removal checks of the reset in these
paths.

The files of a run are written to ``build/pnr/<run>``. ``run.txt`` holds the
commit, top and build of the run, with a plus sign after the commit if the
RTL, the RAM wrappers or the layout settings in ``syn/pnr`` differed from it.

Results
=======

The runs laid out on the present layout flow are given in the table below, as
printed by ``make pnr-report``. Slack is in ps, the cell count leaves out fill
and tap cells, and the last column gives the smallest and largest clock
insertion delay of the run's flops at the BC corner.

=======================  =============  =========  =====  =======  ======  ======  ====  ========  =======  ========  =======  ========  ===  ===========
Run                      Unit           Scope      Build  Commit   Cells   Area    Util  WC setup  WC hold  BC setup  BC hold  Unrouted  DRC  BC tree
                                                                           (um2)
=======================  =============  =========  =====  =======  ======  ======  ====  ========  =======  ========  =======  ========  ===  ===========
kcf_alloc                kcf_alloc      whole      large  62ce8df  5,866   803     46%   626.8     34.7     848.4     26.7     0         0    71.1-83.8
kcf_cancel               kcf_cancel     whole      large  62ce8df  14,678  2,435   42%   262.4     49.9     964.5     12.7     0         0    84.1-123.6
kcf_fair_shell           kcf_fair       shell      large  9fb509b  14,202  1,688   22%   771.4     36.5     910.3     23.2     0         0    95.6-128.3
kcf_detect_halfband      kcf_detect     reduced    small  414ee3a  40,498  5,298   42%   379.4     40.9     1158.9    25.6     0         0    120.2-144.2
kcf_detect_front         kcf_detect     shell      large  b28a734  37,062  4,457   41%   22.5      47.2     811.8     30.6     0         0    100.6-118.7
kcf_fair_band_fold0      kcf_fair_band  submodule  large  b28a734  9,646   1,735   41%   440.2     59.3     1234.3    9.9      0         0    74.7-93.7
kcf_fair_band_fold1      kcf_fair_band  submodule  large  b28a734  9,692   1,747   41%   398.6     51.4     1208.0    9.2      0         0    74.8-90.1
kcf_fair_band_fft_first  kcf_fair_band  submodule  large  b28a734  12,085  2,080   41%   180.2     62.9     943.5     9.3      0         0    79.6-96.9
kcf_fair_band_fft        kcf_fair_band  submodule  large  621276a  29,284  4,101   41%   295.3     31.2     903.9     28.1     0         0    99.0-123.4
kcf_fair_band_join       kcf_fair_band  submodule  large  b28a734  9,296   1,225   42%   274.0     24.2     948.0     21.4     0         0    62.6-76.8
kcf_fair_band_sum        kcf_fair_band  submodule  large  b28a734  19,312  2,437   43%   232.6     37.7     948.0     23.8     0         0    79.0-102.2
kcf_fair_band_shell      kcf_fair_band  shell      large  b28a734  9,006   1,203   49%   368.4     35.1     707.8     24.1     0         0    65.5-81.5
kcf_alloc_next           kcf_alloc      whole      large  18682bf  6,501   854     47%   616.8     23.1     845.7     19.8     0         0    45.4-80.7
kcf_cancel_mid           kcf_cancel     whole      large  18682bf  5,249   1,300   43%   1017.9    21.0     1300.0    12.4     0         0    73.2-93.0
kcf_cpg_shell            kcf_cpg        shell      large  18682bf  822     168     54%   1251.3    30.0     1398.3    27.7     0         0    62.0-70.4
kcf_excess_mul_root      kcf_excess     submodule  large  18682bf  4,269   544     41%   279.7     93.2     959.4     31.9     0         0    47.4-56.2
kcf_excess_mul_thr       kcf_excess     submodule  large  18682bf  2,661   337     42%   333.8     97.5     995.2     32.5     0         0    38.6-43.7
kcf_ctrl_shell           kcf_ctrl       shell      large  18682bf  22      5       4%    899.8     40.3     972.4     31.1     0         0    31.2-31.9
kcf_top_shell            kcf_top        shell      large  18682bf  1,920   250     48%   943.4     27.4     992.8     23.7     0         0    57.8-66.2
kcf_dpd_lut_shell        kcf_dpd_lut    shell      large  b28a734  4,005   5,014   41%   534.5     39.9     815.3     21.7     0         0    96.5-146.2
kcf_dpd_act_shell        kcf_dpd_act    shell      large  b28a734  26,690  3,700   45%   786.2     28.8     1201.1    27.5     0         0    98.9-121.0
kcf_dpd_obs_shell        kcf_dpd_obs    shell      large  62ce8df  13,683  13,900  42%   115.4     12.5     751.3     19.3     0         0    142.0-301.1
kcf_dpd_align_corr_back  kcf_dpd_align  submodule  large  62ce8df  13,001  1,553   43%   630.5     23.0     1135.0    24.6     0         0    81.8-95.0
kcf_dpd_align_shell      kcf_dpd_align  shell      large  18682bf  9,546   1,173   45%   468.2     25.1     976.2     21.1     0         0    62.5-84.6
kcf_dpd_regs             kcf_dpd_regs   whole      large  18682bf  3,493   446     48%   548.7     32.9     813.8     27.3     0         0    65.0-75.7
kcf_dpd_top_shell        kcf_dpd_top    shell      large  18682bf  2,408   316     47%   832.9     29.5     944.3     25.2     0         0    60.5-70.3
kcf_cpg_gen              kcf_cpg        submodule  large  414ee3a  19,587  3,892   41%   225.7     58.9     1189.9    15.1     0         0    94.7-117.2
=======================  =============  =========  =====  =======  ======  ======  ====  ========  =======  ========  =======  ========  ===  ===========

Every run in the table passes, with every net routed, no DRC violation and
positive setup and hold slack at both corners with the boundary delays set on
the routed tree. The runs read commits 414ee3a to 62ce8df, and the RTL of each
run's unit in its commit is that of the present RTL. The flow changed between
them as follows. ``kcf_cpg_gen`` and ``kcf_detect_halfband`` ran before the
die was sized for the pins, which gives them the same 40% utilization. Their
sign-off already read the project's constraints. ``kcf_fair_band_fft`` ran
before shell runs dropped their pass-through ports, so its run kept such ports
and their buffers. The files of ``kcf_cpg_gen`` were deleted when a later start
of the same run was stopped, so its row comes from the report printed when it
finished. The worst setup slack of ``kcf_detect_front`` at WC (22.5 ps) lies on
a path to an output port that carries the 500 ps output delay of the port
constraints.

``kcf_dpd_obs_shell`` first stopped in the hold repair after clock tree
synthesis, because the repair reached its default limit of buffers (20% of the
instances) with a worst hold slack of -74.5 ps. The clock tree of its 36
capture RAM macros spans the die (BC insertion delay 142.0 to 301.1 ps), and
the boundary delays are referred to its earliest and latest sinks. Its run file
raises that repair limit to 60% (``PNR_HOLD_BUFFER_PERCENT``), and the run then
passed. The limit bounds only the repair effort, and the sign-off checks are
those of every run.

The runs of the table below were not laid out on the present flow. The first
ten passed under the same boundary constraints with the flow of commits
5336230 and 505b8f7, whose RTL of each unit is that of the present RTL, with
the figures given. ``kcf_excess_rsqrt``, ``kcf_excess_front``,
``kcf_detect_back`` and ``kcf_fair_tap`` passed only under earlier hold
constraints. The seven DPD runs have not been laid out.

=========================  ====================================================
Run                        State
=========================  ====================================================
kcf_window                 5336230: WC 692.4 / 37.6, BC 881.1 / 31.0 ps
kcf_cpg_sum                5336230: WC 1078.5 / 35.4, BC 1325.7 / 28.6 ps
kcf_excess_mul             5336230: WC 331.3 / 91.6, BC 984.9 / 30.4 ps
kcf_fair_math              5336230: WC 314.3 / 33.0, BC 1232.7 / 22.8 ps
kcf_excess_recip           5336230: WC 509.3 / 64.5, BC 1243.0 / 27.8 ps
kcf_excess_back            5336230: WC 448.9 / 24.6, BC 1206.4 / 22.3 ps
kcf_detect_guard           5336230: WC 435.9 / 46.3, BC 1000.7 / 27.6 ps
kcf_synth                  505b8f7: WC 419.6 / 44.0, BC 817.1 / 18.8 ps
kcf_regs                   505b8f7: WC 531.3 / 49.0, BC 804.1 / 24.4 ps.
                           A start on the present flow was stopped in routing.
kcf_fair_loop              505b8f7: WC 25.5 / 37.7, BC 528.8 / 26.4 ps
kcf_excess_rsqrt           Earlier constraints only (ee55851)
kcf_excess_front           Earlier constraints only (ab725fe)
kcf_detect_back            Earlier constraints only (ab725fe)
kcf_fair_tap               Earlier constraints only (bdce009), before it gained
                           the difference output
kcf_dpd_lut_branch         Stopped at 70% of the first detailed routing
                           iteration, when the machine ran out of memory with
                           four layout runs at once, at 12 GB for this run
kcf_dpd_env                Not started
kcf_dpd_act_branch         Not started
kcf_dpd_obs_frac           Not started
kcf_dpd_obs_gain           Started, stopped in placement
kcf_dpd_align_corr_front   Not started
kcf_dpd_align_post         Not started
=========================  ====================================================

The slack pairs give setup and hold. ``make pnr`` as a whole has not passed in
one run, because these runs were not laid out on the present flow. No run of
the present flow has failed its sign-off.
