# Darmstadt-ISP

Darmstadt-ISP is a camera pipeline for automotive front cameras. It takes
three line-interleaved RAW exposures over AXI4-Stream, merges them into one
HDR frame, filters it and writes 10-bit YUV 4:2:0 to DRAM. It is sized for
3840 x 2160 at 30 frames per second, moves two pixels per clock and runs on
one 600 MHz clock. Every stored pixel carries a code that corrects or flags a
bit flip, and every frame either completes or aborts cleanly with an
interrupt.

```
 s_axis (32 bit, 3 exposures)                      apb ──> regs + ctrl (watchdog) ──> irq
   │
 align ─ fe ─ merge ─ tnr ─ sdn ─ demosaic ─ ccm ─ tone ─── out ──> m_out (AXI4 128 bit)
 stagger  DPC  HDR     3x3   5x5    5x5       3x3   local     YUV 4:2:0, Y and UV
 pool     LSC  sample  temp. denoise                gain,     writers, CRC-32
                        │                           curve
                        │                             │
                        │                           stats: AE histogram, AWB zones,
                        │                                  zone gains for the next frame
                      ref_dma: tile cache, reference reads and writes ──> m_ref (AXI4 128 bit)
 bus watchers on m_out and m_ref: timeouts on every channel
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
- Local tone mapping: a per-pixel gain interpolated bilinearly between the
  zone centres of a grid of up to 16 x 16 zones (32 to 256 pixels a side),
  built from the previous frame's statistics as a target over the zone mean,
  clamped to programmable limits. The grid is unity after reset, enable and
  abort and across a change of frame size or zone layout, so output timing
  never decides which statistics a frame uses.
- AE and AWB statistics on the linear RGB entering tone: a 256-bin
  logarithmic luminance histogram that takes both pixels of a beat every
  clock, and per zone the R, G and B sums and count over pixels below the AWB
  level, the luminance sum and the pixel count. Results of the last completed
  frame are read over APB from two result banks under interleaved SEC-DED.
- RGB to YUV, 4:2:0 with a protected chroma row, and Y and UV writers with
  burst buffers under interleaved SEC-DED, up to 16 bursts outstanding and no
  burst across 4 KB. A CRC-32 per plane per frame is readable at frame done.
- APB4 registers with a shadow set, two contexts, double-banked tables
  switched only when written, event counters, an error log and one interrupt.
- Clean abort and restart at the next frame start without reset. A frame
  watchdog, a timeout on every channel of both AXI masters (4,096 cycles
  after reset) and a sticky bus-hang status when an abort cannot retire its
  transactions.

## Build and test

The CI command is

```
make -j$(nproc) lint elab formal test
make mutants
```

It needs Verilator 5.052, slang, SymbiYosys with eqy, g++, ccache and the
synthesis tool. On an eight-core machine `.ci/run` took 29 minutes on a
clean clone of this release, 18.5 of them in `make mutants` (46 rows, 42
killed or proved, 4 skipped) and 10 in lint, elaboration, proofs and 198
top-level tests.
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
with coverage counters and took 44 minutes at `-j4` on a shared machine two
releases ago, for a design half the present size. It now also runs the
temporal denoiser, reference DMA and statistics unit tests.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput, 3840 x 64 strip, D2 = 16, D1 = 0, 8, 16, 25 % W backpressure, temporal denoiser off | TREADY never low | 0 low cycles in each | `make test` (`throughput_d1_*`) |
| Throughput, 3840 x 64 strips back to back, temporal denoiser on with history, 256-cycle reads on `m_ref`, 25 % W backpressure on both masters, D2 = 0 and 16 | TREADY never low | 0 low cycles in each | `make test` (`temporal_throughput_d2_*`) |
| Interrupt after a stream fault (every kind) or an output write error | within 5,760 cycles | 1 cycle, 2 for a beat gap | `make test` (`recovery_*`, `recovery_latency_*`) |
| Interrupt after a reference read or write error | within 5,760 cycles | 2 and 1 cycles | `make test` (`recovery_latency_ref_read`, `recovery_latency_ref_write`, `temporal_read_error_*`, `temporal_write_error_*`) |
| Interrupt after a watchdog expiry, input stopped mid-frame | within 5,760 cycles | 2 cycles after the limit, one or two frames in flight | `make test` (`recovery_latency_watchdog`, `watchdog_*`) |
| Interrupt after a hung slave (AWREADY, WREADY or B on `m_out`; AWREADY, WREADY, B, ARREADY or R on `m_ref`), reset bus timeout | within 5,760 cycles | 4,096 cycles from the first cycle of the stall, every channel | `make test` (`bus_timeout_out_*`, `bus_timeout_ref_*`) |
| Bus timeouts in normal traffic, 256-cycle reads, 25 % backpressure | none | none; longest waits AW 5, W 8, B 70, AR 6, R 257 cycles | `make test` (`bus_timeout_quiet_traffic`) |
| First frame after the next clean start | bit exact | bit exact in every recovery, watchdog and bus-timeout test, CRCs and result frame included | `make test` (`recovery_*`, `bus_timeout_*`, `watchdog_*`) |
| Statistics, zone gains and CRCs of every completed frame, with content, zone layout, target, limits, AWB level and frame size changing and frames aborted in between | bit exact | bit exact over 14 frames, 3 aborted | `make test` (`tone_stats_sequence`) |
| Local tone mapping, dark and bright zones, six grid settings, 25 % W backpressure, a 50,000-cycle AWREADY stall, a frame-size change | bit exact | bit exact | `make test` (`tone_ltm_*`) |
| Merged values, MRED on unsaturated pixels | at most 0.05 % | 0.009 % to 0.034 % | `make test` (`accuracy_*`) |
| Merged values, MaxRED on unsaturated pixels | at most 0.1 % | 0.025 % to 0.093 %; 0.094 % across every exponent-0 segment edge, 0.091 % on the dark level-1 case | `make test` (`accuracy_*`, `sample_edges`, `sample_dark`) |
| 10-bit YUV output PSNR per plane | at least 48 dB | 70.2 dB or more | `make test` (`accuracy_*`) |
| The same with the temporal denoiser on, six frames with motion | at least 48 dB | Y 71.3, U 76.9, V 77.1 dB | `make test` (`temporal_accuracy`) |
| The same with local tone mapping on, gains at both limits | at least 48 dB | Y 69.0, U 72.3, V 72.3 dB | `make test` (`tone_ltm_psnr`) |
| Output MRED per plane against the fault-free output, RAM flips at F1 = 4 %, F2 = 0.08 % per stored word and frame, 256 x 64, temporal denoiser off | at most 0.5 % | Y 0.108 %, UV 0.0055 %, no sample changed silently, no frame aborted | `make test` (`resilience_4pct`) |
| The same at F1 = 1 %, F2 = 0.02 % | at most 0.5 % | Y 0.053 %, UV 0.0032 %, no frame aborted | `make test` (`resilience_1pct`) |
| Output MRED over Y, U and V, seven frames with the temporal denoiser on and history, flips in every RAM model and every DRAM reference word, F1 = 4 % / 1 % | at most 0.5 % | 0.057 % / 0.015 %, no frame aborted | `make test` (`temporal_resilience_4pct`, `temporal_resilience_1pct`) |
| Reference fallback: read errors on tiles, broken and flagged words in one frame | bit exact | bit exact, fallback tiles included | `make test` (`temporal_faults_one_frame`, `temporal_flagged_edge_*`) |
| Clock, slow ASAP7 corner, synthesis estimate | 600 MHz | missed by 6 ps (see known issues), 710,375 cells, 149,738 registers, worst path in the output colour conversion | `make synth` |

Nine further seeds of `resilience_4pct` and `resilience_1pct`, run by hand,
gave Y 0.071 % to 0.17 % and 0.014 % to 0.053 %, with no frame aborted.

Coverage (`make coverage`) was started on this release's tree and stopped
after 45 minutes, still inside the build of the instrumented top-level
testbench, to leave the machine to the CI run, so this release has no
coverage figures. The last ones (100.0 % of lines, 99.7 % of branches) were
measured before the temporal denoiser, the reference DMA, the sample codec
and the statistics unit were added, so they do not apply to this design. Layout (`make pnr`), the equivalence check of a routed
netlist and the gate-level test were not run either.

## Known issues

- `POOL_OVERFLOW` cannot be provoked from the ports by a stream that passes
  the other checks, so it is covered by the aligner's unit test only.
- The reference model does not run the watchdog, the bus timeouts or the bus
  hang. The top-level tests of those check `ERR_STATUS`, `ERR_CAUSE`,
  `ERR_LINE` and `STATUS.bus_hang` against the interface specification
  directly, and let the model abort its frames through another fatal cause.
- Two bus timers of one master cannot be made to expire in the same cycle
  from the ports, because the writer raises W a cycle after AW. The order of
  faults that expire together is covered by `common_axi_timeout` only.
- Synthesis misses 600 MHz by 6 ps on this release (`make synth`, a timing
  estimate at the slow ASAP7 corner), on the colour-conversion product in
  the output unit, a 16 x 13 multiply alone in its stage. The previous
  release's 38 ps path (the merge blend product) is gone: the blend now
  multiplies four 9-bit pieces of the value, and the ratio products three
  10-bit pieces with one settings register per lane. Between those runs the
  worst path moved to a merge ratio product (82 ps short) and to the spatial
  denoiser's tap select (14 ps short, on the tree before the new units). A
  pixel register per matrix row in front of the colour conversion did not
  help, because synthesis merged the copies, so it was taken out again. Per
  the rule of two attempts the miss is listed. Paths move by 10 ps to 80 ps
  from run to run, and layout was not run.
- The design grew from 329,204 to about 710,000 cells. Most of the growth is
  the sample decoders and encoders: each four-row line store holds 16
  decoders and 8 encoders for concealment, and sdn and demosaic decode 18
  window positions each. Decoding each column once in the window would
  remove about 20 decoders per unit. The temporal denoiser adds about
  106,000 cells, the reference DMA about 32,000 and the statistics unit
  about 57,000, most of it the histogram's 256 counters in flops.
- Front-end window words (72 bits) and line-store words (96 bits) sit on
  32-bit RAM macros, so one pixel's codeword can span two macros. Two single
  flips, one in each macro, at the same read then make that pixel
  uncorrectable (lost in the window, concealed in a line store), where the
  lens-shading table now keeps each word whole in one macro.
- A line store counts a bad pixel once, at the read of the row directly
  below it. A flip that lands after that read, or one in word 0 of the row,
  which that read takes from a flop copy, is acted on but never counted.
- The ghost, SDN, tone and noise tables (two banks each), the control
  registers, the skid registers between units, the output writers' burst
  descriptors, the live histogram, the zone-row sums and both zone-gain
  grids are flops without a code. The statistics flops are rebuilt every
  frame, so a flip there lasts one frame of statistics or gains. The resilience tests flip bits in RAM
  macros and DRAM reference words only, so none of these takes a flip there.
- `resilience_*` keep the temporal denoiser off so that every counter and
  sample can be compared with the model under the same flips, and
  `temporal_resilience_*` run with the reset settings (LSC, DPC, sdn and
  tone off) and report one MRED over Y, U and V. No test combines flips in
  every store with every unit on.
- The per-frame random flip drawing has no statistical rate check of its
  own. The live drawing, which uses the same per-stored-word draw, is checked
  by `ram_flip_rate`.
- The reference base and stride registers ignore their low 8 bits, so
  software that programs a base or stride that is not a multiple of 256 gets
  the address rounded down rather than an error.
- CI takes about 29 minutes. Lint, elaboration, proofs and tests take about
  10 of them, at the aim of ten; the mutants take 18.5, because each row
  builds and runs one unit test, and two reference DMA rows end only on the
  unit test's cycle watchdog.
- Coverage is not part of CI, although every unit now runs at the top
  level, and its 90 % line and branch target was not measured on this
  release (see Measured results).

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | the design, one folder per unit, file list `rtl/da_top.f` |
| `dv/` | testbenches, bound checkers, reference model, RAM models, proofs, mutants |
| `doc/` | specification, architecture and review |
| `sw/` | register header |
| `syn/` | timing constraints |
| `tools/` | commands of the synthesis, simulation, layout and equivalence tools |
