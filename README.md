# Kohima-CFR

Kohima-CFR is a multi-carrier peak-cancellation crest-factor reduction engine
in SystemVerilog. It sits between the carrier combiner and the DPD of a
neutral-host DAS remote unit, and it removes the peaks of a composite signal
of up to eight NR carriers by subtracting scaled copies of one composite
cancellation pulse. The pulse is the weighted sum of per-carrier band-limited
prototypes, so the clipping noise falls inside the carriers, and the weights
set each carrier's share of that noise.

## Block diagram

```text
 s_axis --> [slice] --> iteration 0 --> ... --> iteration n --> [slice] --> m_axis
                          |   ^                   |   ^
                          v   |                   v   |
              +-----------------------------------------------+
  s_pwr  -->  | kcf_ctrl: window control, kcf_synth, kcf_fair |
              +-----------------------------------------------+
                                   |
  APB    <-->               kcf_regs (registers, statistics)

 iteration:  kcf_detect -> kcf_alloc -> kcf_excess -> kcf_cpg --+
                 |                                              v
                 +--------------> kcf_cancel (delay line) --> subtract --> out
```

## Features

- Composite 16-bit I/Q in and out on AXI4-Stream, with a window marker in
  TUSER, a fixed latency and a pipeline that stalls as a whole.
- Peak detection on a 2x half-band interpolated path (59 taps, band of plus
  and minus 0.45 Fs), a parabolic height estimate between detection samples
  with its excess doubled, and a programmable guard window of 4 to 64
  detection samples.
- Merging of peaks within one guard window, lowest-free generator allocation
  with reservations and bank holds, and dropped peaks counted. From the
  second iteration on, peaks that the guard passes over start their own
  pulse while more than three generators are free.
- Correction toward a programmable level of the threshold per iteration
  (DP_LEVEL), by a pipelined reciprocal square root (table seed and two
  Newton steps), within 2^-15 of full scale.
- Generator banks streaming a 255-tap composite pulse in two fractional
  phases from even and odd pulse memories, two pulse banks per generator.
- Composite pulse synthesis from per-carrier prototypes and an NCO into the
  free bank, with the carrier table, the controls and the new bank taking
  effect together at a window start.
- A per-window weight loop: the energy injected per window, measured as the
  difference of the delay-matched input and the output, per-carrier EVM
  estimates from it and the power sideband, a min-max controller on log weights
  that keeps their mean, commit-time placement of changed or new carriers,
  and normalization to unit center gain.
- APB4 registers with shadowed controls and carrier table, a prototype memory
  window with write protection, and per-window statistics.

## Builds

There are two builds and no others. The large build is the default, and the
small build defines `KCF_BUILD_SMALL` (file lists `rtl/kcf_large.f` and
`rtl/kcf_small.f`).

| Parameter                | Large       | Small       |
|--------------------------|-------------|-------------|
| Samples per beat         | 2           | 1           |
| Sample rate              | 983.04 Msps | 491.52 Msps |
| Clock                    | 491.52 MHz  | 491.52 MHz  |
| Carriers                 | 8           | 4           |
| Iterations x generators  | 3 x 8       | 2 x 6       |
| Latency                  | 480 beats   | 478 beats   |

## Repository

| Folder  | Content                                                          |
|---------|------------------------------------------------------------------|
| rtl/    | RTL and the file lists of the two builds                         |
| dv/     | Models, top-level and unit testbenches, formal, gate-level       |
| doc/    | Interface specification, design, verification plan, review      |
| syn/    | ASAP7 synthesis, timing and layout scripts                       |
| sw/     | C register header                                                |
| scripts/| Constant-table generators, mutant script, layout report reader   |

## Test command

```sh
make lint elab test
```

`.ci/run` runs the same checks together with `make formal`, `make coverage`,
`make mutants` and `make mutants-eqy`, all side by side. The proofs and
equivalence runs start at once, the proofs at normal priority because their
runs have time-outs. The unit tests run beside the testbench builds, and the
top-level tests follow the builds. The mutant copies start once the
testbenches are built, so that ccache serves them every object that their
change does not reach. Job counts follow `nproc`. The script installs GNU
make, g++, Python 3, ccache and the other Debian packages that it calls with
apt-get when they are missing. Verilator 5, slang, Yosys with read_slang,
SymbiYosys, eqy, Yices and Bitwuzla come with the machine image, and a
missing one fails the run. Python with SciPy is needed only to regenerate the
committed prototype files (`dv/tests/cases/gen_prototypes.py`). Four
targets run outside CI and need the OpenROAD flow's ASAP7 platform in
`$FLOW_HOME`: `make synth` and `make synth-unit-<unit>` (Yosys and OpenSTA),
`make pnr` (the OpenROAD flow unit by unit), `make gate-x` (the small netlist
from unknown state in Icarus 13) and `make gate-sim` (a top-level test on the
small netlist in Verilator).

## Measured results

Every figure below was measured on this repository by the make target named
beside it. The targets of the datapath and the weight loop use OFDM carriers
with random 256QAM symbols and SciPy-designed prototypes, with the threshold
7 dB above the input RMS. Each test runs on its own fixed seed.

| Measure (target) | Large | Small | Make target and test |
|---|---|---|---|
| Output PAPR at 1e-4, 4x-interpolated, three carriers over 530 MHz (large) or one 100 MHz carrier (small), no drop (within 0.3 dB of 7 dB) | 7.09 dB | 7.02 dB | `make test`, papr |
| Same, carriers of 100 MHz filling plus and minus 0.45 Fs | 7.11 dB | 7.20 dB | `make test`, papr_full |
| Same, channels of 20 to 100 MHz filling the band | 7.13 dB | 7.38 dB, one drop | `make test`, papr_mixed (known issue, small) |
| Same, two 100 MHz channels at the band edges | 7.13 dB | 7.48 dB | `make test`, papr_edges (known issue, small) |
| Output error against the double-precision model (at least 70 dB below signal) | 78.1 dB | 78.5 dB | `make test`, accuracy |
| Correction error, whole input range (below 2^-15 of full scale) | 0.36 x 2^-15 | 0.36 x 2^-15 | `make test`, unit_excess |
| Largest over smallest EVM/budget after 16 windows, four carriers over 10 dB and budgets over 2:1 (at most 1.15) | 1.094 | 1.051 | `make test`, fairness |
| Same ratio in every window after a swap that moves a carrier and changes a budget (at most 1.15) | 1.072 to 1.146 | 1.041 to 1.102 | `make test`, fair_swap |
| EVM estimate against the measured EVM, four carriers over 10 dB and budgets over 2:1 (within 0.5 dB) | 0.96 dB | 0.56 dB | `make test`, fairness (known issue) |
| EVM estimate against the measured EVM, band-filling set, single 60 MHz and 20 MHz carriers, windows after a swap (within 0.5 dB) | 0.30 dB | 0.20 dB | `make test`, fair_estimate |
| Pulse center after every swap (1.0 within one LSB) | exactly 1.0 | exactly 1.0 | `make test`, fair_corners, fairness |
| Bit-exact output against the reference model | every test | every test | `make test` |

The peak rule, the iteration levels and the secondary starts were tuned on
the model alone over one set of seeds and measured on another (the
verification plan has both tables, `make papr_study` and the harness's
`+estimate=16`). On 16 held-out seeds the model puts papr_full at 7.09 dB
(large) and 7.22 dB (small) on average over the runs without a drop, and 3 of
the 16 small-build runs drop a peak. The default seed of papr_full is one of
the tuning seeds.

Synthesis in ASAP7 (RVT, slow corner, before placement, 2.034 ns) is
summarized in the table below. The flow and every run are described in the
synthesis document. A unit run gives the unit's ports the block's input and
output delays, so the worst paths of kcf_ctrl and kcf_regs, which start at
input ports, carry 500 ps of input delay.

| Run | RTL | Cells | Area | Worst setup slack | Make target |
|---|---|---|---|---|---|
| Small build, whole block | before the peak rule and estimator changes | 445,064 | 79,384 um2 | +477.6 ps | `make synth SYN_BUILD=small` |
| kcf_detect, large | current | 123,534 | 17,238 um2 | +334.2 ps | `make synth-unit-kcf_detect` |
| kcf_alloc, large | current | 4,704 | 707 um2 | +738.9 ps | `make synth-unit-kcf_alloc` |
| kcf_excess, large | current | 62,613 | 8,339 um2 | +553.3 ps | `make synth-unit-kcf_excess` |
| kcf_cpg, large | current | 121,206 | 26,777 um2 | +492.4 ps | `make synth-unit-kcf_cpg` |
| kcf_ctrl, large | current | 75,148 | 12,515 um2 | +121.5 ps | `make synth-unit-kcf_ctrl` |
| kcf_regs, large | current | 19,243 | 2,659 um2 | +579.1 ps | `make synth-unit-kcf_regs` |
| kcf_ctrl, large, ripple-carry adders | current | 74,042 | 12,374 um2 | +59.9 ps | `make synth-unit-kcf_ctrl SYN_CARRY=ripple` |

Layout with the OpenROAD flow (`make pnr`, unit by unit from one config and
SDC, corners WC and BC, every net routed) has finished for the two units in
the table below. kcf_cpg_sum is unchanged since its run, while kcf_alloc was
laid out before the secondary-peak rules were added to it. Slack is in ps,
and `make pnr-report` prints the table.

| Unit | Build | Cells | Area | Utilization | WC setup | WC hold | BC setup | BC hold | DRC |
|---|---|---|---|---|---|---|---|---|---|
| kcf_alloc | large | 6,536 | 811 um2 | 51% | 608.3 | 13.5 | 831.7 | 24.4 | 0 |
| kcf_cpg_sum | large | 1,995 | 261 um2 | 47% | 1057.1 | 16.7 | 1315.6 | 28.3 | 0 |

Verification figures, each from the make target named:

| Check | Result | Make target |
|---|---|---|
| Lint, Verilator -Wall and slang, both builds | no warning, every waiver with a reason | `make lint` |
| Elaboration in Yosys, both builds | no latch, loop, undriven or multiply driven net | `make elab` |
| Top-level tests, both builds | 30 tests per build: 29 pass in the large build and 27 in the small, with 1 and 3 known failures | `make test` |
| Unit tests (detection, correction, control cluster, weight loop) | all pass in both builds | `make test` |
| Line and branch coverage, merged over both builds | 99.1% of lines, 98.5% of branches, every cover point of the test plan hit | `make coverage` |
| Formal proofs of allocation (first and later iteration) and generator ownership, both builds | 6 proofs complete by k-induction (unbounded), 4 cover runs reach every cover | `make formal` |
| Planted faults | 28 of 28 active rows killed, 1 proved equivalent, 1 waived | `make mutants`, `make mutants-eqy` |
| Netlist of the small build from unknown state in Icarus | every control output known from the first cycle after reset | `make gate-x` |

## Known issues

| Item | Reason |
|---|---|
| EVM estimate with carriers of unequal power | The estimate now starts from the energy injected at the ports, which gets the total right (fair_estimate is within 0.30 dB). In the four-carrier set of the fairness test it still lies 0.96 dB (large) and 0.56 dB (small) from the measured EVM, against 0.5 dB, because the split by w^2 E does not follow where the clipping noise lands on carriers of unequal power. Three definitions of the estimate have been tried. The test fairness runs and is listed in `dv/known_failures.txt`, and its spread target is met. |
| PAPR of the small build on mixed widths and at the band edges | With channels of 20 to 100 MHz across the band the 1e-4 point is 7.38 dB with one dropped peak, and with two channels at the band edges it is 7.48 dB, against 7.3 dB. A double-precision run with the exact peak height still gave 7.32 dB for the edge pair, so two iterations of six generators with 2x detection do not reach these sets. The large build meets both. papr_mixed and papr_edges run and are listed for the small build in `dv/known_failures.txt`. |
| Dropped peaks in the small build | The no-drop condition of the PAPR target holds on the test seeds, but on 16 other seeds of the band-filling set 3 runs dropped a peak (0.19 drops per run), because the small build has six generators per iteration and a guard of 64. |
| Synthesis of the whole block | `make synth` of the large build was not completed on this RTL. A run was stopped by the machine running out of memory after 1 h 49 min. The small build was synthesized whole before the peak-rule and estimator changes, and the changed units were synthesized alone. |
| Layout | `make pnr` has not passed. kcf_cancel and kcf_regs were stopped in detailed routing when the machine ran out of memory, with positive setup and hold slack after global routing. kcf_excess has 76,641 cells even in the small build and must be split into its submodules. kcf_cpg_gen, kcf_detect, kcf_synth and kcf_fair have not finished a run. |
| Gate-level simulation | The small netlist leaves reset with every control output known (`make gate-x`), on a netlist of earlier RTL, before the pulse-write, peak-rule and estimator changes. The top-level test on the netlist (`make gate-sim`) did not finish its Verilator build. The reset check of the large netlist was not run, because no large netlist was completed. |
