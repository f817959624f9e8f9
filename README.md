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
| dv/     | Reference models, top-level testbench, unit testbenches, formal  |
| doc/    | Interface specification, design, verification plan, review      |
| syn/    | ASAP7 synthesis and timing scripts                               |
| sw/     | C register header                                                |
| scripts/| Constant-table generators and the mutant script                  |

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
SymbiYosys, eqy and Yices come with the machine image, and a missing one
fails the run. Python with SciPy is needed only to regenerate the
committed prototype files (`dv/tests/cases/gen_prototypes.py`). `make synth`
runs the ASAP7 synthesis outside CI and needs OpenSTA and the OpenROAD flow's
ASAP7 platform in `$FLOW_HOME`.

## Measured results

Every figure below was measured on this repository by the make target named
beside it. The targets of the datapath and the weight loop use OFDM carriers
with random 256QAM symbols and SciPy-designed prototypes, with the threshold
7 dB above the input RMS.

| Measure (target) | Large | Small | Make target and test |
|---|---|---|---|
| Output PAPR at 1e-4, 4x-interpolated, three carriers over 530 MHz (large) or one 100 MHz carrier (small), no drop (within 0.3 dB of 7 dB) | 7.27 dB | 7.06 dB | `make test`, papr |
| Output PAPR at 1e-4, carriers filling plus and minus 0.45 Fs, no drop (within 0.3 dB of 7 dB) | 7.54 dB | 7.69 dB | `make test`, papr_full (known issue) |
| Output error against the double-precision model (at least 70 dB below signal) | 77.7 dB | 79.0 dB | `make test`, accuracy |
| Correction error, whole input range (below 2^-15 of full scale) | 0.36 x 2^-15 | 0.36 x 2^-15 | `make test`, unit_excess |
| Largest over smallest EVM/budget after 16 windows, four carriers over 10 dB and budgets over 2:1 (at most 1.15) | 1.076 | 1.045 | `make test`, fairness |
| Same ratio in every window after a swap that moves a carrier and changes a budget (at most 1.15) | 1.063 to 1.133 | 1.024 to 1.091 | `make test`, fair_swap |
| EVM estimate against the measured EVM (within 0.5 dB) | 1.16 dB | 0.63 dB | `make test`, fairness (known issue) |
| Pulse center after every swap (1.0 within one LSB) | exactly 1.0 | exactly 1.0 | `make test`, fair_corners |
| Bit-exact output against the reference model | every test | every test | `make test` |


Synthesis of the large build in ASAP7 (RVT, slow corner, before placement,
`make synth`) gives 1,043,380 cells and 177,275 um2, of which 37,426 um2 are
104 one-port 256x32 macros and six 128x64 register files. Every logic path
meets 2.034 ns with 428.5 ps to spare, and the pulse-memory write broadcast is
listed under known issues. The unit runs (`make synth-units`) give the worst
setup slack of each unit alone in the table below.

| Unit | Worst setup slack |
|---|---|
| kcf_detect | +333.7 ps |
| kcf_alloc | +762.3 ps |
| kcf_excess | +583.2 ps |
| kcf_cpg | +512.4 ps |
| kcf_cancel | +775.2 ps |
| kcf_ctrl | +101.6 ps |
| kcf_regs | +197.3 ps |

Verification figures, each from the make target named:

| Check | Result | Make target |
|---|---|---|
| Lint, Verilator -Wall and slang, both builds | no warning, every waiver with a reason | `make lint` |
| Elaboration in Yosys, both builds | no latch, loop, undriven or multiply driven net | `make elab` |
| Top-level tests, both builds | 25 pass in each, 2 known failures in each | `make test` |
| Unit tests (detection, correction, control cluster, weight loop) | all pass in both builds | `make test` |
| Line and branch coverage, merged over both builds | 99.0% of lines, 98.8% of branches, every cover point hit | `make coverage` |
| Formal proofs of allocation and generator ownership, both builds | 4 proofs complete by k-induction (unbounded), 3 cover runs reach every cover | `make formal` |
| Planted faults | 27 of 27 active rows killed, 2 proved equivalent, 1 waived | `make mutants`, `make mutants-eqy` |

## Known issues

| Item | Reason |
|---|---|
| PAPR target with carriers filling the band | With carriers across plus and minus 0.45 Fs and no dropped peak, the 1e-4 point is 7.54 dB (large) and 7.69 dB (small) for a 7 dB threshold, against a limit of 7.3 dB. Guards from 4 to 64 and sets of eight, five and four carriers were tried, and the model alone gives the same figures. Regrowth between samples after the last iteration and the guard needed to avoid drops leave the residual. The test papr_full runs and is listed in `dv/known_failures.txt`. |
| EVM estimate accuracy | The estimate lies 1.16 dB (large) and 0.63 dB (small) from the EVM measured by the harness, against a target of 0.5 dB. Corrections of one peak in successive iterations add partly in phase, so the injected noise exceeds the sum of the squared corrections that the estimator uses. The test fairness runs and is listed in `dv/known_failures.txt`; its spread target is met. |
| Layout | `make pnr` (the OpenROAD flow to routed layout at both corners) and the gate-level simulation from X in Icarus have not been run. |
| Synthesis timing of the pulse-memory write broadcast | Before placement the full large build has a worst setup slack of -1170.7 ps at 491.52 MHz, on the 3,072 write-data pins of the 96 pulse memories. Synthesis merges the per-iteration write registers into one flop that drives every pulse macro through one small inverter, and nothing buffers that net before placement. Every path with logic meets timing (worst +428.5 ps). The fix in the RTL (one write register per generator that synthesis keeps apart) has not been made yet. |
| Weight-loop accumulator | The 48-bit correction-energy accumulator of kcf_fair adds and saturates in one stage. It meets timing with parallel-prefix adders (+428.5 ps is the worst logic path) but failed by 161.8 ps with ripple carry chains, and it does not follow the rule that an adder over 24 bits has a stage of its own. |
| Full synthesis time | `make synth` of the full large build takes 68 minutes and 4.7 GB, beyond the 40 minutes the flow aims at, so the units are also synthesized one by one (`make synth-units`). The small build has been synthesized unit by unit only. |

