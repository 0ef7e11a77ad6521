# Darmstadt-ISP

Darmstadt-ISP is a camera pipeline for automotive front cameras. It takes
three line-interleaved RAW exposures over AXI4-Stream, merges them into one
HDR frame, filters it and writes 10-bit YUV 4:2:0 to DRAM. It is sized for
3840 x 2160 at 30 frames per second, moves two pixels per clock and runs on
one 600 MHz clock. Every stored pixel carries a code that corrects or flags a
bit flip, and every frame either completes or aborts cleanly with an
interrupt.

```
 s_axis (32 bit, 3 exposures)                              apb ──> regs + ctrl ──> irq
   │
 align ─ fe ─ merge ─ tnr ─ sdn ─ demosaic ─ ccm ─ tone ─ out ──> m_out (AXI4 128 bit)
 stagger  DPC  HDR     3x3   5x5    5x5       3x3   global  YUV 4:2:0
 pool     LSC  sample  temp. denoise                curve   Y and UV writers
                        │
                      ref_dma: tile cache, reference reads and writes ──> m_ref (AXI4 128 bit)
```

## Features

- AXI4-Stream input of two 12-bit pixels per beat, three exposures staggered
  by up to 16 lines, with every stream rule checked at the beat that breaks it
  (line length, line order, exposure index, frame start, beat gap, pool
  overflow).
- Stagger pool of 40 line slots under interleaved SEC-DED, sized so that the
  input never stalls at D2 = 16.
- Black level, white level, 5x5 defective-pixel correction and a bilinear
  lens-shading grid shared by the three exposures, each table word held whole
  in one RAM macro.
- HDR merge with exposure-ratio normalization, cascaded weights that sum to a
  power of two, and ghost fallback against a noise table, into a 17-bit HDR
  sample. Exponent 0 has a linear part from 0 to 1 and 80 segments from 1 to
  32, so rounding costs at most 0.093 % of a value from 1 up. One encoder and
  one decoder block serve every unit.
- Temporal denoiser: a motion-adaptive recursive filter over 3x3 windows of
  the current and the reference frame, with a noise-scaled motion measure, a
  per-pixel history count of still frames under its own SEC-DED code, and a
  blend weight capped by the history.
- Reference DMA on `m_ref`: two reference buffers in DRAM, a four-row tile
  cache filled by 64-byte reads with up to 16 in flight, 256-byte writes, and
  reads of a frame that wait for the last write response of the frame before.
  A tile with a bus error or a broken word falls back to spatial filtering,
  and a flagged word loses its temporal weight at its own pixel only.
- Protected line stores: exponent and class under SEC-DED, mantissa under two
  interleaved parity bits, concealment from same-colour neighbours, and every
  lost pixel counted once.
- One elastic output buffer for the front end, merge, temporal denoise,
  denoise, demosaic, colour matrix and tone units, with every stored beat
  under bit-interleaved SEC-DED pairs: a single or adjacent double flip is
  corrected and counted, and an uncorrectable word aborts the frame with
  `BUFFER_UNCORRECTABLE`.
- 5x5 Bayer edge-preserving denoise, gradient-corrected demosaic for all four
  CFA orders, 3x3 colour matrix, log-indexed global tone curve.
- RGB to YUV, 4:2:0 with a protected chroma row, and Y and UV writers with
  burst buffers under interleaved SEC-DED, up to 16 bursts outstanding and no
  burst across 4 KB.
- APB4 registers with a shadow set, two contexts, double-banked tables
  switched only when written, event counters, an error log and one interrupt.
- Clean abort and restart at the next frame start without reset.

Local tone mapping, AE and AWB statistics, the frame watchdog, bus timeouts
and the CRC signatures are not part of this release.

## Build and test

The CI command is

```
make -j$(nproc) lint elab formal test
make mutants
```

It needs Verilator 5.052, slang, SymbiYosys with eqy, g++, ccache and the
synthesis tool. On an eight-core machine that a coverage build shared,
`.ci/run` took 20 minutes, 11 of them in `make mutants`.
`tools/README.rst` lists the tools, their versions and which one runs each
step. Further targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make elab` | synthesis-tool read of the design: no latch, loop, undriven or multiply driven net |
| `make formal` | exhaustive proofs of the storage codes under single and adjacent double flips |
| `make test` | unit tests and the top-level C++ testbench against the reference model |
| `make test-sim` | the same tests in the second simulator |
| `make synth` | synthesis and timing estimate at the slow ASAP7 corner |
| `make mutants` | planted RTL faults run against their tests |
| `make coverage` | line and branch coverage of the RTL over the unit and top-level tests (`dv/coverage.rst`) |

The specification is `doc/interface.rst` with the unit chapters in
`doc/units/`. `doc/architecture.rst` describes the design, and
`doc/design_review.rst` lists the cases found in review and what covers them.
Software uses `sw/da_isp_regs.h`.

`make coverage` is not part of CI, because it builds every testbench again
with coverage counters and took 44 minutes at `-j4` on a shared machine. The
coverage figures below come from one full run on this release. Eight
exclusions had moved with the last RTL changes and two constant functions
were new, so the list was corrected and the report step alone was run again
on the same data.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput, 3840 x 64 strip, D2 = 16, D1 = 0, 8, 16, 25 % W backpressure | TREADY never low | 0 low cycles in each | `make test` (`throughput_d1_*`) |
| Interrupt after a stream or output bus fault | within 5,760 cycles | 1 to 2 cycles | `make test` (`recovery_*`) |
| First frame after the next clean start | bit exact | bit exact in every recovery test | `make test` (`recovery_*`) |
| Merged values, MRED on unsaturated pixels | at most 0.05 % | 0.009 % to 0.040 % | `make test` (`accuracy_*`) |
| Merged values, MaxRED on unsaturated pixels | at most 0.1 % | 0.66 % to 0.75 % (missed, see known issues); 0.097 % or less on values of 8 and above | `make test` (`accuracy_*`) |
| 10-bit YUV output PSNR per plane | at least 48 dB | 70.3 dB or more | `make test` (`accuracy_*`) |
| Output MRED per plane against the fault-free output, RAM flips at F1 = 4 %, F2 = 0.08 % per stored word and frame, 256 x 64, nine seeds | at most 0.5 % | Y 0.021 % to 0.20 %, UV 0.0009 % to 0.0077 %, no sample changed silently; 4 of 72 frames aborted by `TABLE_FATAL` (see known issues) | `make test` (`resilience_4pct`) |
| The same at F1 = 1 %, F2 = 0.02 % | at most 0.5 % | Y 0.004 % to 0.030 %, UV 0.0002 % to 0.005 %, no sample changed silently; 1 of 72 frames aborted by `TABLE_FATAL` | `make test` (`resilience_1pct`) |
| Line coverage of the RTL, 12 exclusions listed in `dv/coverage_exclusions.txt` | at least 90 % | 100.0 % (2,766 of 2,766 lines) | `make coverage` |
| Branch coverage of the RTL, same exclusions | at least 90 % | 99.7 % (1,155 of 1,158 arms) | `make coverage` |
| Clock, slow ASAP7 corner, synthesis estimate | 600 MHz | met with 26 ps to spare, 329,204 cells, 70,198 registers, worst path in merge | `make synth` |

Layout (`make pnr`), the equivalence check of a routed netlist and the
gate-level test were not run for this release. Functional cover points are not
collected, so coverage is measured for lines and branches only.

## Known issues

- MaxRED of merged values misses its 0.1 % target on dark pixels (figures
  above). Below a value of 8 the exponent-0 step of 2^-6 is more than 0.2 % of
  the value, so rounding alone can exceed 0.1 %. The three `accuracy_*` tests
  fail for this reason and are listed in `dv/tests/known_failures.txt`.
- `POOL_OVERFLOW` cannot be provoked from the ports by a stream that passes
  the other checks, so it is covered by the aligner's unit test only.
- Under RAM flips at the required rates an LSC table word can still take two
  flips in one codeword within one scrub sweep of 4,624 cycles or more. The word
  is then uncorrectable, `TABLE_FATAL` aborts the frame, and every later frame
  aborts until software rewrites the table. This aborted 4 of 72 frames in
  `resilience_4pct` and 1 of 72 in `resilience_1pct` (`make test`). In each
  of these aborts both flips landed at the same read, one in each of the two
  RAM macros that the word spans. The frames of 256 x 64 last about 30,600
  cycles, so a sweep is about a sixth of a frame there, and several hundred
  sweeps fit in a 3840 x 2160 frame. Output MRED under flips covers the
  completed frames only.
- The ghost, SDN and tone tables (two banks each, 4.4 Kbit in all), the
  control registers, the skid registers between units and the output
  writers' burst descriptors are flops without a code. The resilience tests
  flip bits in RAM macros only, so none of these takes a flip there.
- Corrected words of the elastic output buffers set `PIXEL_CORRECTED` but
  have no event counter.
- The line stores count an event on every read of a bad pixel, so one bad
  pixel counts up to four times.
- Synthesis meets the clock by an estimate only, with 26 ps to spare.
- CI takes about 20 minutes against an aim of ten, most of it the mutants,
  which build and run one unit test per row.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | the design, one folder per unit, file list `rtl/da_top.f` |
| `dv/` | testbenches, bound checkers, reference model, RAM models, proofs, mutants |
| `doc/` | specification, architecture and review |
| `sw/` | register header |
| `syn/` | timing constraints |
| `tools/` | commands of the synthesis, simulation, layout and equivalence tools |
