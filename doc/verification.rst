..
   ============================================================================
   verification.rst
   Verification plan, cover points and sign-off status
   ============================================================================

#################
Verification Plan
#################

.. sectnum::

********
Approach
********

The block has one transaction-level reference model in C++ (``dv/model``). It
was written from this specification alone, without reading the RTL, and it
predicts every output beat, every peak decision, every generator start with its
correction and every published statistic bit for bit. A double-precision model
takes the peak, allocation, bank and weight decisions of the fixed-point model
and recomputes the values without rounding. It bounds the arithmetic error of
the block.

The top-level testbench (``dv/tb``) is a C++ Verilator harness. It drives both
sample streams with random gaps and backpressure, the APB port and the power
sideband, starts from random initial state with assertions enabled, and checks
the output against the model beat by beat. Stimulus is built from OFDM carriers
with random 256QAM symbols at 30 kHz subcarrier spacing, and the carrier
prototypes are designed with SciPy (``dv/tests/cases``).

Four units have testbenches of their own because their arithmetic or their
timing is the hardest to reach from the top. The detection testbench checks
the peak rule against an independent implementation, and the correction
testbench checks the correction against double precision over the whole input
range. The control-cluster testbench checks builds, commits and weight updates
cycle by cycle, and the weight-loop testbench checks the estimator and the
controller against a model of the documented recipe.

*********
Test list
*********

The tests are listed in the table below. Each runs in both builds on a fixed
seed, and each can be run alone with ``make test_large TESTS=name`` or
``make test_small TESTS=name``.

=================  ==============================================================
Test               Purpose
=================  ==============================================================
unit_detect        Peak rule, interpolator, guard, positions across lanes and beats
unit_excess        Correction against the exact formula over the input range
unit_synth         Control cluster: commits, updates, pulse taps, reset mid-pass
unit_fair          Weight loop: estimates, controller, reports, flags, timing
smoke              One carrier, one commit, bit-exact output
random             Several carriers, backpressure, gaps, statistics per window
full_scale         Full-scale input on both components, saturation
burst              Generator exhaustion, drops counted exactly
reset_mid          Reset in mid-traffic, then every port in the first cycle after
latency            Latency constant across stalls, resets and swaps
window_enable      Enable toggled at window boundaries
swap_in_flight     Table swap with pulses in flight and long backpressure
regs               Reset values, access types and every error response
recommit           A second commit write while a complete pulse waits
papr               Output PAPR at the 1e-4 point on the 4x-interpolated output
fairness           EVM-to-budget spread and EVM estimate against measured EVM
papr_full          PAPR target on carriers filling the band, with no drop
accuracy           Error against the double model on carriers filling the band
burst_all          Generator exhaustion in every iteration, drops per window
straddle           Peaks closer than the guard across lane and beat edges
reuse_stall        Generator reuse across a bank swap, build under backpressure
proto_reads        PROTO_DATA reads through a pass, build timing to the cycle
latency_all        Latency across resets, swaps, an overrun, stalls and gaps
empty_commit       Commit of a table with no enabled carrier, then a later one
stats_windows      Statistics of consecutive windows with peaks at their ends
edge_cycles        Register visibility of window starts, publications and clears
fair_backpressure  Weights, estimates and output unchanged by a stall after a start
fair_swap          EVM-to-budget spread per window after a move and a budget change
fair_corners       Quiet window, zero power, missing report, new and single carriers
fair_drift         Mean log weight of the carriers in use through power steps
proto_release      Prototype slot released once a moved carrier's table is in force
=================  ==============================================================

************
Cover points
************

The cover points are listed in the table below. A cover point is reached when
a test of the list above produces the event and the model checks its effect.

===================================================  =============================
Cover point                                          Test
===================================================  =============================
Qualified peak in each detection position            unit_detect, random
Peak qualified only by the parabolic height          unit_detect
Two peaks closer than the guard across a lane edge   unit_detect
Two peaks closer than the guard across a beat edge   unit_detect
Merged peak                                          random, burst
Dropped peak with every generator busy               burst
Generator reused on the first free beat              burst
Start in each lane and phase                         random
Saturation in cancellation                           full_scale
Window start with a complete pulse                   smoke, swap_in_flight
Window start with a build in progress                swap_in_flight
Commit with no enabled carrier                       regs
Marker inside the minimum window                     regs
Shadow write while a commit is pending               regs
Prototype write to a slot in use                     regs
Backpressure for more than one pulse length          swap_in_flight
Reset with pulses running and a build in progress    reset_mid
===================================================  =============================

*******************************
Test conditions and open points
*******************************

The target tests run under the conditions below, which the specification
leaves to the test.

* The fairness tests use windows of one OFDM symbol, 16384 beats in both
  builds, so that every window's EVM is measured on whole symbols. The other
  weight-loop tests use the minimum window of 8192 beats.
* PAPR is the 1e-4 point of the CCDF of the instantaneous power of the
  4x-interpolated output over its mean power, and it is compared with the
  threshold, which is set 7 dB above the RMS of the input. Cancellation lowers
  the output power by about 0.07 dB with carriers that fill the band.
* The specification does not give the pipeline step of an assignment relative
  to the beat of its peak, so the model knows the first cycle of a pass that
  waits for a free bank only to within four beats. Tests keep window starts
  away from such a completion, and the model flags any start that comes near
  one.
* A commit request and a window start that takes a complete pulse of a weight
  update can meet in one cycle. The order is free there, so the model flags
  the case and no test depends on it.

**************
Planted faults
**************

The planted faults are deliberate test bugs. Each is a one-line change to one
RTL line, and ``scripts/mutants.py`` applies it to a copy of the tree under
``build/mutants``, never to the design itself, and runs the copy against the
test named in its row of ``dv/mutants/mutants.tsv``. A fault is killed when
that test fails, and a stop by the cycle watchdog of the testbench counts as a
failure. A build error or a wall-clock time-out is not a kill.

The lines were drawn once with ``shuf`` on a fixed random source, half from
control logic and half from datapath logic, and each fault was taken from a
fixed list of operators. The table was committed before the first run. A row
leaves the table only when its fault does not build or its line is gone, and
later draws append rows on lines not yet drawn
(``python3 scripts/mutants.py draw --add N --kind data``). Rows that leave are
kept with the status ``no-build`` or ``line-gone``.

Outcome
=======

The outcome of the table is given below.

======================  =====  =======================================
Rows                    Count  Ids
======================  =====  =======================================
Drawn                   35     1 to 35
Did not build           5      21, 24, 26, 27, 31
Killed                  27     All others
Proved equivalent       2      17, 19
Waived                  1      13
Survived                0
======================  =====  =======================================

The four rows that did not build in the first run (21, 24, 26 and 27) were
datapath rows. Three stop Verilator with a width or range warning, which the
unit test makefiles treat as fatal, and one trips the elaboration check on the
interpolator latency. Rows 31 to 34 were drawn in their place. Row 31 did not
build either and row 35 was drawn for it.

Reassigned tests
================

Four rows survived the test first named for their unit. Each is killed by the
test given in the table below.

===  =================================================  ==============  =============
Row  Fault                                              First test      Killed by
===  =================================================  ==============  =============
1    Reset of the slots-in-use register inverted, so    smoke           regs
     prototype write protection never acts
6    Commit applied on any complete pulse, so a weight  swap_in_flight  fair_corners
     update pulse applies a phantom commit
11   Bank hold of the previous pulse dropped            burst           reuse_stall
12   Slot of the last build kept write-protected after  smoke           proto_release
     no table or build uses it
===  =================================================  ==============  =============

Row 12 survived every existing test, so ``proto_release`` was written for it
from the prototype memory rules of the register map. Its stimulus was chosen
after reading the mutated line, while its expected values come from the
register map and the reference model. Note that a carrier move
alone does not expose the fault, because the next build already uses the new
slot. The test therefore ends with a commit of a table with no enabled carrier,
which needs no build, and then expects writes to both slots to succeed.

Equivalent rows
===============

Rows 17 and 19 cannot change any output and are proved equivalent to the RTL
with eqy. Each proof reads the module alone with ``read_slang``, the RTL as
gold and the mutated copy as gate, and runs in both builds. The proofs are
listed in the table below.

===  ===============  ==============================================  ========
Row  Module           Fault                                           Proof
===  ===============  ==============================================  ========
17   kcf_synth_dp     Arithmetic shift of the tap offset made         m17.eqy
                      logical, on a sum cut to 8 bits
19   kcf_alloc        Cast of a 2-bit peak position narrowed to       m19.eqy
                      DIST_W - 1 bits, still wider than the field
===  ===============  ==============================================  ========

``make mutants-eqy`` runs both proofs in both builds in about 5 minutes. Both
pass. As a check of the setup, the same eqy script run against row 11, which
a test kills, reports the designs as different.

Waiver
======

Row 13 sets the reset value of the stage 1 marker flop of kcf_cancel to 1. It
is waived because the flop is shifted out ahead of the first input beat while
the outputs are still masked, so no port can show it. It is the only waiver.

Run
===

``make mutants`` runs every active row, three copies at a time, and prints the
outcome of each row and then ``N passed, M failed`` for killed and surviving
rows. It exits non-zero when an active row survives or does not build. The
equivalent, waived and no-build rows are listed but not run. The last full run
killed 27 of 27 active rows in 7.6 minutes of wall-clock time.

*********************
Gate-level simulation
*********************

The netlist that ``make synth`` writes is simulated with the standard-cell
models of the PDK (the RVT files and ``empty.v`` of
``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and with macro models written
for the block in ``dv/gate``. The cell models are functional and the runs have
zero delay, so they check the logic of synthesis and the reset, not timing.
The targets are run by hand, outside CI. Each fails when its netlist, a cell
model or a tool is missing.

Targets
=======

The targets and their inputs are given in the table below.

================  ============================================  =========
Target            Run                                           Simulator
================  ============================================  =========
``gate-sim``      The top-level test ``GATE_TEST`` (default     Verilator
                  ``smoke``) on the small netlist
                  ``GATE_NETLIST_SMALL``
``gate-x``        Reset from X on the small netlist             Icarus
``gate-x-large``  Reset from X on the large netlist             Icarus
                  ``GATE_NETLIST_LARGE``
================  ============================================  =========

The small netlist defaults to ``build/syn-small/kcf_top.v``, as written by
``make synth SYN_BUILD=small SYN_OUT=build/syn-small``, and the large one to
``build/syn/kcf_top.v``.

``gate-sim`` builds the top-level testbench of ``dv/tb`` around the netlist in
place of the RTL and runs one test. The testbench drives and samples only the
top-level ports, so it runs unchanged. The bound formal properties are left
out, because the netlist has no units to bind them to. Expected values come
from the reference model, as in every RTL run.

Macro models
============

The models of the PDK do not fit this netlist (see Kohima-CFR Synthesis and
Timing, section Read data hold). ``fakeram7_256x32`` and
``fakeregfile_128x64`` are therefore modelled behind the pins of their liberty
views. The macros keep the
ASAP7 names, so the netlist binds to them unchanged. The models give a known
value only where the macro data sheet gives one. Their behaviour at a rising
clock edge is given in the table below.

=====================================  ====================  =================
Cycle                                  Stored word           Read data
=====================================  ====================  =================
Read                                   Unchanged             Word at the
                                                             address
No read                                Unchanged             X
Write                                  Write data, under     X (one-port)
                                       the mask in the
                                       register file
Read and write of one word on one      Write data            X
edge (register file)
Possible write, enable unknown         X at the address      X (one-port)
Possible write, address unknown        Every word X          X (one-port)
=====================================  ====================  =================

A word that has never been written reads X. In Verilator an X becomes a random
value, seeded from the test seed like every other initial state. The register
file reports the first read and write of one word on one edge.

Reset from X
============

The Icarus testbench ``dv/gate/kcf_gate_x_tb.sv`` starts the netlist with every
flop and macro word at X. All inputs are held idle and ``m_axis_tready`` is
high. Reset is asserted for 8 cycles and released, and the testbench then runs
200 cycles. The outputs are sampled at every falling clock edge against the
rules below. The test passes when no sample breaks a rule.

* While reset is asserted and until two rising edges after its release,
  ``s_axis_tready``, ``m_axis_tvalid``, ``s_pwr_tready`` and ``pready`` are 0.
* From the first cycle after that, ``s_axis_tready``, ``m_axis_tvalid``,
  ``s_pwr_tready``, ``pready`` and ``pslverr`` are all 0 or 1, never X or Z.
* In the same cycles ``s_axis_tready`` and ``s_pwr_tready`` are 1 and
  ``m_axis_tvalid`` is 0, because no beat has been sent.

The check needs Icarus Verilog 13 or later, and the target stops with an error
on an older version. Icarus 12 never clocks the flop models of the PDK, so it
reports every control output as X even while reset is asserted.

Results
=======

The runs below used the small netlist written by ``make synth SYN_BUILD=small``
from RTL commit ``05555286672d5e386481449538ac9e13540a4589``. It has 444,036
cells, among them 52 ``fakeram7_256x32`` and 2 ``fakeregfile_128x64`` macros,
and no other macro type. The tools were Icarus Verilog 13.0 and Verilator
5.052. The results are given in the table below.

=================  ===================================  ===========================
Run                Result                               Wall time, peak memory
=================  ===================================  ===========================
``gate-x``         Pass. Every control output known,    3 min 50 s, of which 83 s
                   and the ports open, in all 200       to compile. 5.4 GB to
                   cycles after the release             compile, 2.1 GB to run
``gate-sim``       Not run. The Verilator build of      Stopped after 32 min in
                   the netlist did not finish           module inlining, 4.8 GB
``gate-x-large``   Not run. The large netlist has       About 12 GB to compile,
                   about 2.3 times the cells of the     by the small run
                   small one, too many for the memory
                   free on the build machine
=================  ===================================  ===========================

As a check of the testbench itself, a stand-in top level with one output left
at X failed ``gate-x`` in every cycle after the release.

The Verilator build of the small netlist was stopped after 32 minutes, still in
the module inlining pass. That pass counts the instances of a cell type once
for every instance, so its run time grows with the square of the instance
count. Keeping the cells as separate modules skips the count, but the C++ of
such a build of a 11,282-cell unit netlist had not compiled after 15 minutes
on one core, against 69 s on two cores with the cells inlined. ``gate-sim``
therefore still needs one uninterrupted build of the small netlist, which is
expected to take well over an hour.

What was not run
================

No test other than the reset check ran on a netlist. There was no simulation
with back-annotated delays, and the large netlist was not simulated.
