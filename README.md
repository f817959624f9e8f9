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
  and minus 0.45 Fs), a parabolic height estimate between detection samples,
  and a programmable guard window of 4 to 64 detection samples.
- Merging of peaks within one guard window, lowest-free generator allocation
  with reservations and bank holds, and dropped peaks counted.
- Correction c = x(1 - T/|x|) by a pipelined reciprocal square root (table
  seed and two Newton steps), within 2^-15 of full scale.
- Generator banks streaming a 255-tap composite pulse in two fractional
  phases from even and odd pulse memories, two pulse banks per generator.
- Composite pulse synthesis from per-carrier prototypes and an NCO into the
  free bank, with the carrier table, the controls and the new bank taking
  effect together at a window start.
- Weight normalization to unit center gain.
- APB4 registers with shadowed controls and carrier table, a prototype memory
  window with write protection, and per-window statistics.

The per-window fairness loop (EVM estimate and weight controller) is listed
under known issues while it is being completed.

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

`.ci/run` runs exactly this. It needs Verilator 5, slang, Yosys with
read_slang, GNU make and g++.

## Measured results

## Known issues
