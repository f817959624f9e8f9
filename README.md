# Kohima-CFR

Kohima-CFR is a multi-carrier peak-cancellation crest-factor reduction engine
in SystemVerilog. It sits between the carrier combiner and the DPD of a
neutral-host DAS remote unit, and it removes the peaks of a composite signal
of up to eight NR carriers by subtracting scaled copies of one composite
cancellation pulse. The pulse is the weighted sum of per-carrier band-limited
prototypes, so the clipping noise falls inside the carriers, and the weights
set each carrier's share of that noise.

The repository also holds the Kohima DPD actuator, a generalized
memory-polynomial predistorter with observation capture and alignment that
follows the CFR block in the transmit chain. Each block builds and tests
alone, and the two share only the RAM, reset and stream-slice wrappers. The
DPD actuator is described in its own section below.

The CFR block is at release 1.0. Every feature that the requirements give the
CFR block is built, two of them in a form that differs from their wording,
and every target is listed below beside its measured figure and the make
target that measured it. The targets that are missed, the sign-off runs that
did not finish and the companion blocks that are not built are listed under
Known issues. None of them is data corruption or a hang.

## Block diagram

```text
 s_axis --> [slice] --> iteration 0 --> ... --> iteration n --> [slice] --> m_axis
               |          |   ^                   |   ^            |
               |          v   |                   v   |            |
               |  +-----------------------------------------------+ |
  s_pwr  ----- | >| kcf_ctrl: window control, kcf_synth, kcf_fair | |
               |  +-----------------------------------------------+ |
               |                           ^                        |
               +--> kcf_fair_tap (input delay, difference) <--------+
                           |               |
                           +--> kcf_fair_band (spectrum, band sums)

  APB    <-->  kcf_regs (registers, carrier bands, statistics)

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
  difference of the delay-matched input and the output, a short-time spectrum
  of that difference (tapered 256-point blocks per lane, joined into 512 bins
  in the large build) that gives each carrier's share of it by the carrier's
  band, per-carrier EVM estimates from the share and the power sideband, a
  min-max controller on log weights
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
| rtl/    | RTL and the file lists of the two builds of each block (`kcf_*.f`, `kcf_dpd_*.f`) |
| dv/     | Models, top-level and unit testbenches, formal, gate-level; the DPD block's in `dv/dpd/` |
| doc/    | Interface specification, design, verification plan, review; the DPD block's in `doc/dpd/` |
| syn/    | ASAP7 synthesis, timing and layout scripts                       |
| sw/     | C register headers (`kcf_regs.h`, `kcf_dpd_regs.h`)              |
| scripts/| Constant-table generators, mutant script, layout report reader   |

## Test command

```sh
make lint elab test
```

`make lint` and `make elab` check both builds of both blocks. `make test`
runs the models' own tests, the unit tests and the top-level tests of both
builds of both blocks (the DPD block's alone: `make dpd_test`). `.ci/run` runs
the same checks together with `make formal`, `make dpd_formal`,
`make coverage`, `make dpd-coverage`, `make mutants` and `make mutants-eqy`,
all side by side. The proofs and equivalence runs start at once, the proofs at
normal priority because their runs have time-outs. The unit and model tests
run beside the testbench builds, and the top-level tests follow the builds.
The mutant copies start once the testbenches are built, so that ccache serves
them every object that their change does not reach. Job counts follow
`nproc`. The script installs GNU make, g++, Python 3, ccache and the other
Debian packages that it calls with apt-get when they are missing. It needs
Verilator 5.052, slang 11, Yosys 0.69 with read_slang, SymbiYosys, eqy,
Yices 2.7 and Bitwuzla 0.8 on the path, and a missing one fails the run.
Python with SciPy is needed only to regenerate the committed prototype files
(`dv/tests/cases/gen_prototypes.py`).

The targets below run outside CI. Those of synthesis, layout and gate-level
simulation need the OpenROAD flow's ASAP7 platform in `$FLOW_HOME`, and the
gate-level targets need Icarus Verilog 13.

| Target | What it runs |
|---|---|
| `make synth`, `make synth SYN_BUILD=small` | Yosys and OpenSTA on the whole CFR and the whole DPD actuator, slow corner, before placement; fails on a negative setup slack |
| `make synth-cfr` | The same on the CFR alone |
| `make synth-unit-<unit>` | The same on one unit |
| `make pnr`, `make pnr-unit-<run>`, `make pnr-report` | The OpenROAD flow on every layout run of both blocks, two at a time, and the table of its results; fails if any run fails or is missing |
| `make gate-x`, `make gate-x-large` | The netlist from unknown state in Icarus, small or large build |
| `make gate-sim` | A shortened smoke test on the small netlist in Icarus, against the reference model |
| `make papr_seeds` | PAPR of the model alone on 16 held-out seeds, both builds |
| `make sweep` | 23 top-level tests on ten further seeds in both builds |
| `make papr_study` | Causes of the PAPR residual, model alone |
| `make evm_study`, `make evm_loop` | Per-carrier EVM estimators against the measured EVM, and the band estimate driving the weight loop, model alone |
| `make evm_seeds` | fairness and fair_estimate on eight further seeds, both builds |
| `make pnr-latency-<run>` | Clock insertion delay and clock-to-output of a routed layout run |
| `make synth-dpd`, `make synth-dpd SYN_BUILD=small` | Yosys and OpenSTA on the whole DPD actuator, slow corner, before placement |
| `make synth-unit-kcf_dpd_<unit>` | The same on one DPD unit |
| `make dpd_loop_seeds` | DPD closed-loop and alignment tests on four held-out seeds, both builds |
| `make gate-dpd-x-small`, `make gate-dpd-x-large` | The DPD netlist from unknown state in Icarus |
| `make gate-dpd-sim-small`, `make gate-dpd-sim-large` | A shortened DPD smoke test (table swap, capture, alignment) on the netlist in Icarus, against the DPD model |
| `make gate-dpd-sim-rtl-small`, `make gate-dpd-sim-rtl-large` | The same smoke test on the RTL elaborated by Yosys, which proves the link |

## Measured results

Every figure below was measured on this repository by the make target named
beside it. The targets of the datapath and the weight loop use OFDM carriers
with random 256QAM symbols and SciPy-designed prototypes, with the threshold
7 dB above the input RMS. Each test runs on its own fixed seed, and the
figures of `make papr_seeds` and `make sweep` come from further seeds.

| Measure (target) | Large | Small | Make target and test |
|---|---|---|---|
| Output PAPR at 1e-4, 4x-interpolated, three carriers over 530 MHz (large) or one 100 MHz carrier (small), DP_GUARD 32 (large) or 24 (small), no drop (within 0.3 dB of 7 dB) | 7.09 dB | 7.02 dB | `make test`, papr |
| Same, carriers of 100 MHz filling plus and minus 0.45 Fs, DP_GUARD 40 (large) or 64 (small) | 7.11 dB | 7.20 dB | `make test`, papr_full |
| Same, channels of 20 to 100 MHz filling the band, DP_GUARD 40 (large) or 64 (small) | 7.13 dB | 7.38 dB, one drop | `make test`, papr_mixed (known issue, small) |
| Same, two 100 MHz channels at the band edges, DP_GUARD 40 (large) or 64 (small) | 7.13 dB | 7.48 dB | `make test`, papr_edges (known issue, small) |
| Band-filling PAPR on 16 held-out seeds, DP_GUARD 40 (large) or 64 (small), mean of the runs without a drop, and runs without a drop | 7.09 dB, 16 of 16 | 7.22 dB, 13 of 16 | `make papr_seeds`, papr_full |
| Output error against the double-precision model (at least 70 dB below signal) | 78.1 dB | 78.5 dB | `make test`, accuracy |
| Correction error, whole input range (below 2^-15 of full scale) | 0.36 x 2^-15 | 0.36 x 2^-15 | `make test`, unit_excess |
| Largest over smallest EVM/budget after 16 windows of 16,384 beats (one OFDM symbol at 30 kHz subcarrier spacing), four carriers over 10 dB and budgets over 2:1 (at most 1.15) | 1.009 | 1.011 | `make test`, fairness |
| Same ratio in every window after a swap that moves a carrier and changes a budget (at most 1.15) | 1.026 to 1.081 | 1.026 to 1.059 | `make test`, fair_swap |
| Same, worst window after the swap on each of ten further seeds | 1.056 to 1.115 | 1.039 to 1.079 | `make sweep SWEEP_TESTS=fair_swap` |
| EVM estimate against the measured EVM, four carriers over 10 dB and budgets over 2:1 (within 0.5 dB) | 0.12 dB | 0.14 dB | `make test`, fairness |
| Same, eight further seeds | 0.20 dB | 0.21 dB | `make evm_seeds`, fairness |
| EVM estimate against the measured EVM, band-filling set, single 60 MHz and 20 MHz carriers, windows after a swap (within 0.5 dB) | 0.11 dB | 0.11 dB | `make test`, fair_estimate |
| Same, eight further seeds | 0.16 dB | 0.18 dB | `make evm_seeds`, fair_estimate |
| Pulse center after every swap (1.0 within one LSB) | exactly 1.0 | exactly 1.0 | `make test`, fair_corners, fairness |
| Latency never changes, under backpressure, swaps and resets | every test | every test | `make test`, latency, latency_all |
| No pulse mixes two banks | every test, and proved for the generators | every test, and proved for the generators | `make test`, swap_in_flight; `make formal` |
| Bit-exact output against the reference model | every test | every test | `make test` |

The peak rule, the iteration levels and the secondary starts were tuned on
the model alone over one set of seeds and measured on the held-out seeds of
`make papr_seeds` (Verification Plan, section PAPR residual study). The
default seed of papr_full is one of the tuning seeds.

Synthesis in ASAP7 (RVT, slow corner, before placement, 2.034 ns) is
summarized in the table below. The flow and every run are described in the
document Kohima-CFR Synthesis, Timing and Layout, section Results. A unit run
gives the unit's ports the block's input and output delays, so the worst paths
of kcf_ctrl and kcf_regs, which start at input ports, carry 500 ps of input
delay.

| Run | Cells | Area | Worst setup slack | Make target |
|---|---|---|---|---|
| Large build, whole block | 1,150,103 | 195,259 um2 | +365.5 ps | `make synth` (synth-cfr) |
| Small build, whole block | 493,749 | 87,702 um2 | +344.9 ps | `make synth SYN_BUILD=small` |
| kcf_detect, large | 123,534 | 17,238 um2 | +334.2 ps | `make synth-unit-kcf_detect` |
| kcf_alloc, large | 4,704 | 707 um2 | +738.9 ps | `make synth-unit-kcf_alloc` |
| kcf_excess, large | 62,613 | 8,339 um2 | +553.3 ps | `make synth-unit-kcf_excess` |
| kcf_cpg, large | 121,206 | 26,777 um2 | +492.4 ps | `make synth-unit-kcf_cpg` |
| kcf_cancel, large | 4,157 | 1,183 um2 | +775.2 ps | `make synth-unit-kcf_cancel` |
| kcf_ctrl, large | 62,373 | 10,954 um2 | +33.0 ps | `make synth-unit-kcf_ctrl` |
| kcf_regs, large | 25,484 | 3,390 um2 | +571.6 ps | `make synth-unit-kcf_regs` |
| kcf_fair_band, large | 109,521 | 16,978 um2 | +497.8 ps | `make synth-unit-kcf_fair_band` |
| kcf_fair_band, small | 51,427 | 8,056 um2 | +529.8 ps | `make synth-unit-kcf_fair_band SYN_BUILD=small` |

The small build was synthesized whole from the RTL of commit 7e4d792, before
the weight update gave its remainders back and before the prototype port took
its write fields from flops without reset, which changed kcf_fair_loop_dp,
kcf_synth and kcf_regs, and with an exception on every path through the reset
net, which the synthesis constraints no longer hold. The large build was
synthesized whole from the RTL of this commit with the present constraints,
in 1 h 35 min and 5.3 GB, and its ten worst paths end at the product
registers of the pulse generators. The units kcf_ctrl
(which holds kcf_synth and the weight loop) and kcf_regs were synthesized from
the RTL of this commit, and the other unit rows come from earlier commits
whose RTL of that unit is the same. The worst path of kcf_ctrl starts at the
input port table_active with the 500 ps input delay. Every path meets the clock
with no failing endpoint.

Both blocks are laid out unit by unit with the OpenROAD flow (`make pnr`),
from one config and one SDC, at corners WC and BC. `make pnr` takes every run
through the flow two at a time, goes on after a failure, and then prints the
table of results and fails if any run failed in the flow, is missing, or has
an unrouted net, a DRC violation or a negative setup or hold slack at either
corner. A unit over 40,000 cells is laid out as its submodules and as shell
runs of its own logic. The interpolator of kcf_detect and the fractional delay
filter of kcf_dpd_obs run at the size of the small build, which holds one of
their two lanes. Every other module of both blocks has a run, either itself
or as a copy with the same parameters. The die of a run is sized for its pins
where 40% utilization would leave too short an edge. A shell run drops the
ports that only pass a net between two submodules, because they hold no logic.
The runs, their scopes and what no run covers are given in Kohima-CFR
Synthesis, Timing and Layout, section Layout. Hold across a unit boundary is
split 25 ps after the clock edge at the flops, with the minimum input delay
referred to the run's earliest flop and the minimum output delay to its
latest, so every run is timed on its own clock tree (same document, section
Constraints). The table below holds every run laid out on the present layout
flow, as printed by `make pnr-report`, with slack in ps and the smallest and
largest clock insertion delay of the run's flops at the BC corner.

| Run | Unit | Scope | Build | Commit | Cells | Area | Utilization | WC setup | WC hold | BC setup | BC hold | DRC | BC tree |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| kcf_alloc | kcf_alloc | whole | large | 62ce8df | 5,866 | 803 um2 | 46% | 626.8 | 34.7 | 848.4 | 26.7 | 0 | 71.1-83.8 |
| kcf_cancel | kcf_cancel | whole | large | 62ce8df | 14,678 | 2,435 um2 | 42% | 262.4 | 49.9 | 964.5 | 12.7 | 0 | 84.1-123.6 |
| kcf_fair_shell | kcf_fair | shell | large | 9fb509b | 14,202 | 1,688 um2 | 22% | 771.4 | 36.5 | 910.3 | 23.2 | 0 | 95.6-128.3 |
| kcf_detect_halfband | kcf_detect | reduced | small | 414ee3a | 40,498 | 5,298 um2 | 42% | 379.4 | 40.9 | 1158.9 | 25.6 | 0 | 120.2-144.2 |
| kcf_detect_front | kcf_detect | shell | large | b28a734 | 37,062 | 4,457 um2 | 41% | 22.5 | 47.2 | 811.8 | 30.6 | 0 | 100.6-118.7 |
| kcf_fair_band_fold0 | kcf_fair_band | submodule | large | b28a734 | 9,646 | 1,735 um2 | 41% | 440.2 | 59.3 | 1234.3 | 9.9 | 0 | 74.7-93.7 |
| kcf_fair_band_fold1 | kcf_fair_band | submodule | large | b28a734 | 9,692 | 1,747 um2 | 41% | 398.6 | 51.4 | 1208.0 | 9.2 | 0 | 74.8-90.1 |
| kcf_fair_band_fft_first | kcf_fair_band | submodule | large | b28a734 | 12,085 | 2,080 um2 | 41% | 180.2 | 62.9 | 943.5 | 9.3 | 0 | 79.6-96.9 |
| kcf_fair_band_fft | kcf_fair_band | submodule | large | 621276a | 29,284 | 4,101 um2 | 41% | 295.3 | 31.2 | 903.9 | 28.1 | 0 | 99.0-123.4 |
| kcf_fair_band_join | kcf_fair_band | submodule | large | b28a734 | 9,296 | 1,225 um2 | 42% | 274.0 | 24.2 | 948.0 | 21.4 | 0 | 62.6-76.8 |
| kcf_fair_band_sum | kcf_fair_band | submodule | large | b28a734 | 19,312 | 2,437 um2 | 43% | 232.6 | 37.7 | 948.0 | 23.8 | 0 | 79.0-102.2 |
| kcf_fair_band_shell | kcf_fair_band | shell | large | b28a734 | 9,006 | 1,203 um2 | 49% | 368.4 | 35.1 | 707.8 | 24.1 | 0 | 65.5-81.5 |
| kcf_alloc_next | kcf_alloc | whole | large | 18682bf | 6,501 | 854 um2 | 47% | 616.8 | 23.1 | 845.7 | 19.8 | 0 | 45.4-80.7 |
| kcf_cancel_mid | kcf_cancel | whole | large | 18682bf | 5,249 | 1,300 um2 | 43% | 1017.9 | 21.0 | 1300.0 | 12.4 | 0 | 73.2-93.0 |
| kcf_cpg_shell | kcf_cpg | shell | large | 18682bf | 822 | 168 um2 | 54% | 1251.3 | 30.0 | 1398.3 | 27.7 | 0 | 62.0-70.4 |
| kcf_excess_mul_root | kcf_excess | submodule | large | 18682bf | 4,269 | 544 um2 | 41% | 279.7 | 93.2 | 959.4 | 31.9 | 0 | 47.4-56.2 |
| kcf_excess_mul_thr | kcf_excess | submodule | large | 18682bf | 2,661 | 337 um2 | 42% | 333.8 | 97.5 | 995.2 | 32.5 | 0 | 38.6-43.7 |
| kcf_ctrl_shell | kcf_ctrl | shell | large | 18682bf | 22 | 5 um2 | 4% | 899.8 | 40.3 | 972.4 | 31.1 | 0 | 31.2-31.9 |
| kcf_top_shell | kcf_top | shell | large | 18682bf | 1,920 | 250 um2 | 48% | 943.4 | 27.4 | 992.8 | 23.7 | 0 | 57.8-66.2 |
| kcf_dpd_lut_shell | kcf_dpd_lut | shell | large | b28a734 | 4,005 | 5,014 um2 | 41% | 534.5 | 39.9 | 815.3 | 21.7 | 0 | 96.5-146.2 |
| kcf_dpd_act_shell | kcf_dpd_act | shell | large | b28a734 | 26,690 | 3,700 um2 | 45% | 786.2 | 28.8 | 1201.1 | 27.5 | 0 | 98.9-121.0 |
| kcf_dpd_obs_shell | kcf_dpd_obs | shell | large | 62ce8df | 13,683 | 13,900 um2 | 42% | 115.4 | 12.5 | 751.3 | 19.3 | 0 | 142.0-301.1 |
| kcf_dpd_align_corr_back | kcf_dpd_align | submodule | large | 62ce8df | 13,001 | 1,553 um2 | 43% | 630.5 | 23.0 | 1135.0 | 24.6 | 0 | 81.8-95.0 |
| kcf_dpd_align_shell | kcf_dpd_align | shell | large | 18682bf | 9,546 | 1,173 um2 | 45% | 468.2 | 25.1 | 976.2 | 21.1 | 0 | 62.5-84.6 |
| kcf_dpd_regs | kcf_dpd_regs | whole | large | 18682bf | 3,493 | 446 um2 | 48% | 548.7 | 32.9 | 813.8 | 27.3 | 0 | 65.0-75.7 |
| kcf_dpd_top_shell | kcf_dpd_top | shell | large | 18682bf | 2,408 | 316 um2 | 47% | 832.9 | 29.5 | 944.3 | 25.2 | 0 | 60.5-70.3 |
| kcf_cpg_gen | kcf_cpg | submodule | large | 414ee3a | 19,587 | 3,892 um2 | 41% | 225.7 | 58.9 | 1189.9 | 15.1 | 0 | 94.7-117.2 |

Every run in the table passes, with every net routed, no DRC violation and
positive setup and hold slack at both corners. The runs read commits 414ee3a
to 62ce8df, and the RTL of each run's unit is that of this commit. The row of
kcf_cpg_gen comes from the report printed when its run finished, because its
files were later deleted. Twenty-one runs were not laid out on the present
flow, so `make pnr` as a whole has not passed in one run. They are listed
under Known issues and in the same document, section Results.

A release also runs the netlist checks of the requirements, which `make pnr`
does not run: `make synth SYN_BUILD=small`, then `make gate-x`,
`make gate-sim`, `make gate-x-large`, `make gate-dpd-x-small`,
`make gate-dpd-x-large` and `make gate-dpd-sim-small`.

Verification figures, each from the make target named:

| Check | Result | Make target |
|---|---|---|
| Lint, Verilator -Wall and slang, both builds | no warning, every waiver with a reason | `make lint` |
| Elaboration in Yosys, both builds | no latch, loop, undriven or multiply driven net | `make elab` |
| Model tests | 97 cases pass, among them the cases that the design review cites | `make test` |
| Top-level tests, both builds | 32 tests per build: all 32 pass in the large build, and 30 pass in the small with 2 known failures | `make test` |
| Unit tests (detection, correction, control cluster, weight loop, band FFT, band sums) | all pass in both builds | `make test` |
| Seed sweep, 23 tests on ten further seeds, both builds | 460 of 460 runs pass on commit 867fae8, before the weight update gave its remainders back and the prototype port changed. On the present RTL fair_swap, fair_drift and fair_mean pass 60 of 60 runs | `make sweep`, `make sweep SWEEP_TESTS="fair_swap fair_mean fair_drift"` |
| Line and branch coverage, merged over both builds | 99.4% of lines, 98.8% of branches, every cover point of the test plan hit | `make coverage` |
| Formal proofs of allocation (first and later iteration) and generator ownership, both builds | 6 proofs complete by k-induction (unbounded), 4 cover runs reach every cover | `make formal` |
| Planted faults (rows 1 to 38 and 55 to 59 of the mutant table) | 32 of 32 active rows killed, 1 proved equivalent by eqy with SymbiYosys in both builds, 1 waived | `make mutants`, `make mutants-eqy` |
| Netlist of the small build from unknown state in Icarus | every control output known for 200 cycles after reset, on the netlist of commit 7e4d792, before the present kcf_fair_loop_dp, kcf_synth and kcf_regs | `make gate-x` |
| Netlist of the large build from unknown state in Icarus | every control output known for 200 cycles after reset, on the netlist of commit 91c512c, before the band estimate path | `make gate-x-large` |
| Top-level test on the netlist of the small build | smoke_short passes, with 1,600 output beats bit-exact with the reference model over 4,053 cycles, on the netlist of commit 7e4d792, before the present kcf_fair_loop_dp, kcf_synth and kcf_regs | `make gate-sim` |

## DPD actuator

The repository also holds the Kohima DPD actuator, the first companion block.
It is usable alone: it needs no unit of the CFR block, only the shared RAM,
reset and slice wrappers, which depend on no block's package. It sits between
the CFR block and the DAC and predistorts the composite signal with a
generalized memory polynomial in look-up-table form,
y(n) = sum over enabled branches b of x(n - l_b) F_b(|x(n - e_b)|). It also
captures the transmitted and the observed PA output signals side by side and
aligns them in delay, gain and phase, so that software can estimate new
tables from the captures. The specification is in `doc/dpd/`, starting with
Kohima DPD Actuator Interface Specification.

### DPD block diagram

```text
                  +-----------------------------------------------------+
 s_axis -> [slice]-> kcf_dpd_env -> kcf_dpd_lut -> kcf_dpd_act -> [slice] -> m_axis
                  |  amplitude,    two banks of    delay line,       |
                  |  envelope tap  tables, swap,   products, sum,    |
                  |  and tags      interpolation   rounding, bypass  |
                  +----------------------------------|---------------+
                                      input or output tap
                                                     v
 s_orx ------------------------------------> kcf_dpd_obs  <-- trigger
                                  delay, fractional filter, gain,
                                  triggers, two capture RAMs
                                                     |
                                              kcf_dpd_align
                                  correlation, lag, gain, write-back
                                                     |
 APB   <-->          kcf_dpd_regs (registers, tables, captures, statistics) --> irq
```

### DPD features

- Transmit I/Q in and out on AXI4-Stream with TUSER passed through, one beat
  per cycle, a fixed latency of 24 beats in both builds, a pipeline that
  stalls as a whole, zero history before the first beat after reset, and
  bypass with the same latency.
- Amplitude of every sample by a pipelined integer square root, exact to
  below one LSB of 16 bits, saturated above full scale.
- Up to 12 branches, each with a data delay and an envelope delay of 0 to 7
  samples and a table of 65 complex Q2.16 entries, linear interpolation
  between two entries read in one cycle, one complex product per branch and
  lane, one rounding and saturation with a count.
- Two banks of tables and branch settings with a bank tag on every beat, a
  pending swap, written bits per entry and a refused swap.
- Capture of 4096 samples of the transmit tap (actuator input or output) and
  of the observation stream, with an integer delay of 0 to 1023 samples, a
  64-phase fractional delay filter, a complex observation gain, one-shot
  arming, four trigger sources and an abort when either stream stops.
- Alignment over up to 512 lags on a 1024-sample segment with four complex
  multipliers, full-length sums at the peak and its neighbours, a lag to
  1/64 sample, the complex gain and a normalized peak metric, and an optional
  write-back that composes the residuals with the settings that the capture
  used.
- APB4 registers with the shadow bank's settings and tables, capture and
  alignment settings and results, a window onto both captures, statistics
  and a maskable interrupt.

### DPD builds

The large build is the default, and the small build defines
`KCF_DPD_BUILD_SMALL` (file lists `rtl/kcf_dpd_large.f` and
`rtl/kcf_dpd_small.f`).

| Parameter                | Large       | Small       |
|--------------------------|-------------|-------------|
| Samples per beat         | 2           | 1           |
| Sample rate              | 983.04 Msps | 491.52 Msps |
| Clock                    | 491.52 MHz  | 491.52 MHz  |
| Branches                 | 12          | 8           |
| Capture length           | 4096 samples per stream | 4096 samples per stream |
| Latency                  | 24 beats    | 24 beats    |

### DPD measured results

Every figure below was measured by the make target named beside it. The
transmit signals are OFDM carriers with random 256QAM symbols. The closed-loop
tests drive a PA model with memory (orders 1 to 7 over the present and three
past samples, 1.5 dB of compression at the 1e-4 peak of the input) and an
observation path with a fractional delay, a gain, a phase and noise 45 dB
below the signal, and adapt the tables as software would (least squares on
the block's own aligned captures, tables written over APB and a swap). Test
seeds are fixed, and the held-out seeds of `make dpd_loop_seeds` (7101, 7202,
7303, 7404) took no part in choosing the PA, the path or the adaptation.

| Measure (target) | Large | Small | Make target and test |
|---|---|---|---|
| Throughput and latency (one beat per cycle, fixed latency) | 1 beat per cycle, every beat N + 2 = 26 cycles after it was accepted | same | `make dpd_test`, throughput; latency checked in every test |
| Output error against the double-precision evaluation of the same tables (at least 70 dB below signal) | 85.0 dB | 85.0 dB | `make dpd_test`, accuracy |
| Bit-exact output, capture words and alignment results against the model | every test | every test | `make dpd_test` |
| Alignment, integer lag exact over delays 0 to 1000, worst fraction error (1/32 sample), gain error (0.05 dB), phase error (0.5 degree), runs per range (2) | exact, 0.0127 sample, 0.0019 dB, 0.002 degree, 2 | exact, 0.0092 sample, 0.0013 dB, 0.003 degree, 2 | `make dpd_test`, align_accuracy |
| Aligned-capture NMSE (-40 dB or lower) | -44.3 dB | -44.0 dB | `make dpd_test`, align_accuracy |
| Closed loop, one 100 MHz carrier, five rounds: ACLR improvement (15 dB) and NMSE (-35 dB) | 34.2 dB, -55.4 dB | 20.9 dB, -54.0 dB | `make dpd_test`, loop_one_carrier |
| Closed loop, two 100 MHz carriers over 200 MHz: ACLR improvement and NMSE | 29.5 dB, -50.5 dB | not in the small build | `make dpd_test`, loop_two_carriers |
| Held-out seeds, worst of four: ACLR improvement one carrier, two carriers; NMSE | 26.4 dB, 23.9 dB; -43.6 dB or lower | 26.5 dB; -43.6 dB or lower | `make dpd_loop_seeds` |
| Held-out seeds, alignment: worst fraction, gain and phase error, aligned NMSE | 0.0138 sample, 0.0020 dB, 0.016 degree, -44.0 dB, every lag exact | same set | `make dpd_loop_seeds`, align_accuracy |
| Alignment run time for 512 lags | 136,286 cycles (0.277 ms) | 140,776 cycles (0.286 ms) | `make dpd_test`, align_run_time |

Synthesis in ASAP7 (RVT, slow corner, before placement, 2.034 ns) gives the
figures of the table below. The large whole-block run reads the RTL of this
commit, with the present constraints, and its worst path lies in the
alignment post-processing. The small whole-block run reads RTL commit a8d50dd,
before the tables and products were split into per-branch modules, before the
write-back took the capture's own settings, and before the disarm command and
the write fields without reset of the capture memories and tables. The large
rows of kcf_dpd_obs and kcf_dpd_regs read the RTL of this commit. The large
rows of kcf_dpd_lut and kcf_dpd_act read commit 34d1689, whose kcf_dpd_act is
that of this commit and whose kcf_dpd_lut still took the bank of a table write
from a reset flop. The other unit rows read commit a8d50dd, whose kcf_dpd_env
and kcf_dpd_align are those of this commit.

| Run | Cells | Area | Worst setup slack | Make target |
|---|---|---|---|---|
| Large build, whole DPD | 664,450 | 111,712 um2 | +448.1 ps | `make synth` (synth-dpd) |
| Small build, whole DPD | 350,238 | 67,419 um2 | +568.1 ps | `make synth-dpd SYN_BUILD=small` |
| kcf_dpd_env, large / small | 14,570 / 7,446 | 1,922 / 932 um2 | +481.2 / +472.9 ps | `make synth-unit-kcf_dpd_env` |
| kcf_dpd_lut, large / small | 352,555 / 185,413 | 58,415 / 32,462 um2 | +725.4 / +761.2 ps | `make synth-unit-kcf_dpd_lut` |
| kcf_dpd_act, large / small | 175,802 / 60,187 | 23,125 / 7,936 um2 | +558.7 / +609.1 ps | `make synth-unit-kcf_dpd_act` |
| kcf_dpd_obs, large / small | 65,396 / 35,449 | 20,646 / 17,796 um2 | +542.3 / +507.9 ps | `make synth-unit-kcf_dpd_obs` |
| kcf_dpd_align, large / small | 54,747 / 59,766 | 7,295 / 7,962 um2 | +509.3 / +513.5 ps | `make synth-unit-kcf_dpd_align` |
| kcf_dpd_regs, large / small | 2,559 / 2,337 | 372 / 340 um2 | +601.4 / +667.3 ps | `make synth-unit-kcf_dpd_regs` |

Verification of the DPD block, each from the make target named:

| Check | Result | Make target |
|---|---|---|
| Lint and elaboration, both builds | no warning, no latch, loop, undriven or multiply driven net | `make lint`, `make elab` |
| Model tests | 46 cases pass | `make test` (`dpd_model_check`) |
| Unit tests (amplitude, tables and interpolation, products and sum, capture, alignment) | all pass in both builds | `make test` (`unit`) |
| Top-level tests, both builds | 45 tests in the large build and 44 in the small pass, none known to fail | `make dpd_test` |
| Formal proof of the bank rule on the table unit and its branches (no output mixes two banks, no shadow write reaches a bank in use), 1 and 2 lanes | 2 proofs complete by k-induction (unbounded), 1 cover run | `make dpd_formal` |
| Line and branch coverage of the DPD RTL, merged over both builds | 99.2% of lines, 98.3% of branches, 8 waivers each with a reason | `make dpd-coverage` |
| DPD netlist of the small build from unknown state in Icarus | all 17,165 flops with a reset known in reset, every control output known for 200 cycles after it, on the netlist of commit a8d50dd | `make gate-dpd-x-small` |
| DPD netlist of the large build from unknown state in Icarus | all 30,955 flops with a reset known in reset, every control output known for 200 cycles after it, on the netlist of the RTL of this commit (3 min 54 s, 7.9 GB) | `make gate-dpd-x-large` |
| Shortened DPD smoke test on the netlist of the small build | gate_smoke passes: a table swap, one capture and one alignment with write-back, 16,029 output beats bit-exact with the model over 20,761 cycles (1 h 45 min), netlist of commit a8d50dd | `make gate-dpd-sim-small` |
| Planted faults in the DPD units (rows 39 to 54 of the mutant table) | 11 of 11 active rows killed, 4 proved equivalent by eqy, 1 waived (the table's second) | `make mutants`, `make mutants-eqy` |

## Known issues

The list below holds every missed target, every sign-off run that did not
finish, every feature that is built differently from the wording of the
requirements and every companion block that is not built, a line and a reason
each. The tests that miss a target still run, and `dv/known_failures.txt`
names them with the targets that they may miss. Such a test fails CI on any
other failure, such as a mismatch against the model, an assertion or a stop.

| Item | Reason |
|---|---|
| PAPR of the small build on mixed widths and at the band edges | With channels of 20 to 100 MHz across the band the 1e-4 point is 7.38 dB with one dropped peak, and with two channels at the band edges 7.48 dB, against 7.3 dB. Over the 16 held-out seeds of `make papr_seeds` the mixed set gives 7.35 to 7.45 dB and the edge pair 7.41 to 7.47 dB. A double-precision run with the exact peak height still gave 7.32 dB for the edge pair, so two iterations of six generators with 2x detection do not reach these sets. The large build meets both. |
| Dropped peaks in the small build | The no-drop condition holds on the test seeds of papr and papr_full, but on the 16 held-out seeds of `make papr_seeds` 3 band-filling runs, 3 mixed-width runs and 1 band-edge run drop a peak, because the small build has six generators per iteration and a guard of 64. |
| Injected-noise estimate built from the port signals | The requirements describe the estimate as the sum of abs(c)^2 w_k^2 E_k. The block measures the energy it injects as the delay-matched difference of input and output, which also counts overlapping pulses and output saturation, and shares it among the carriers by the power spectrum of that difference in each carrier's band, because the share w_k^2 E_k does not follow where the clipping noise lands on carriers of unequal power (Kohima-CFR Verification Plan, section EVM estimate study). Each prototype slot therefore carries the occupied width of its carrier (SLOT_WIDTH). The choice is described in the Design Review, sections Injected-energy estimate and Band estimate of the EVM. |
| Peaks inside one guard window in later iterations | The requirements describe the allocator as merging every peak inside one guard window. The first iteration does so. From the second iteration on, a peak that the guard passes over starts its own pulse while more than three generators are free, and only peaks within four positions of a start are merged, because peaks that the guard left unstarted were one of the two main causes of the PAPR residual on band-filling carriers (Verification Plan, section PAPR residual study). |
| Sum of the log weights with a carrier at a bound | An update without a clamp keeps the sum of the log weights of the carriers in use exactly. When the first clamp holds a carrier at FAIR_FLOOR or FAIR_CEILING, the second clamp takes back that carrier's share of the recentring shift, so the sum moves and the move stays after the carrier leaves the bound (Carrier weights, Controller). With the reset bounds this needs one carrier more than 4 (log2) from the mean of the carriers in use, a weight ratio above 64 with three carriers. A silent carrier then keeps a larger share of the pulse than before, 34.6% instead of 25% in a model case of three carriers in use that needed a ratio of 128 and then equal weights. |
| Layout runs not laid out on the present flow | Ten runs passed under the present boundary constraints with the flow of commits 5336230 and 505b8f7 and were not laid out again: kcf_window, kcf_cpg_sum, kcf_excess_mul, kcf_fair_math, kcf_excess_recip, kcf_excess_back, kcf_detect_guard, kcf_synth, kcf_regs and kcf_fair_loop (WC setup 25.5 ps, the smallest). Four passed only under the earlier hold constraints: kcf_excess_rsqrt, kcf_excess_front, kcf_detect_back and kcf_fair_tap. Seven DPD runs have not been laid out: kcf_dpd_env, kcf_dpd_lut_branch, kcf_dpd_act_branch, kcf_dpd_obs_frac, kcf_dpd_obs_gain, kcf_dpd_align_corr_front and kcf_dpd_align_post. kcf_dpd_lut_branch was stopped at 70% of its first detailed routing iteration at 12 GB, when the machine ran out of memory with four layout runs at once. So `make pnr` as a whole has not passed in one run, and kcf_dpd_env, kcf_dpd_lut, kcf_dpd_act, kcf_dpd_obs and kcf_dpd_align are not laid out in full (Synthesis, Timing and Layout, section Results). |
| Layout coverage | The second lane of the interpolator of kcf_detect and of the fractional delay filter of kcf_dpd_obs in the large build are in no run, because each pair of lanes shares one output port and its tap registers, so the runs are of the small build. The wiring of kcf_top, kcf_iteration and kcf_dpd_top between their units is in no run, and a path that crosses the cut of a shell run is timed only as two estimates with the block's port delays. Hold across a unit boundary holds in the block only if the block's clock tree reaches both units with no more skew than each run's own tree, and that tree is not built. |
| Gate-level simulation | One shortened smoke test (smoke_short) and the reset checks ran on the CFR netlists, and on the DPD netlists the reset checks of both builds and one shortened smoke test (gate_smoke) on the small build. The reset check of the large DPD netlist ran on the present RTL. The CFR netlists that were checked predate the present kcf_fair_loop_dp, kcf_synth, kcf_regs and reset synchronizer, and the small DPD netlist predates the disarm command and the write fields without reset of the capture memories and tables, whose flops without reset only a run from X on the netlist can show to leave every control output known. The large CFR netlist of the present RTL was written by `make synth` but not simulated. The large CFR netlist was last checked before the band estimate path, and gate_smoke has not run on the large DPD netlist, because it needs two to three hours at about 1.5 to 2 cycles per second. No other test, and no simulation with back-annotated delays, ran on a netlist. In Icarus an unwritten table entry of a disabled DPD branch makes the output X, although the branch's sample is zero, so the DPD smoke test writes zeros into those tables first. |
| DPD planted faults run before their table was committed | The first run of DPD rows 39 to 54 started about 14 minutes before the drawn rows were committed. The committed rows are those of the draw without change. |
| DPD alignment phase for carriers far from the centre | The write-back moves the delay in steps of 1/64 sample, so up to 1/128 sample remains after it. For a carrier centred beyond about 87 MHz from the centre of the small build's band, that leaves more than 0.5 degree of phase. The alignment tests use centred carriers. |
| Uplink PIM canceller not built | The requirements name a multi-carrier uplink PIM canceller as a companion block, usable alone. The repository holds no RTL, test or document for it. |
| Receive-path monitor not built | The requirements name a per-carrier power and EVM monitor for the receive path as a companion block, usable alone. The repository holds no RTL, test or document for it. |
