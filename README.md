# Darmstadt-ISP

Darmstadt-ISP is a camera pipeline for automotive front cameras. It takes
three or four line-interleaved RAW exposures over AXI4-Stream from a Bayer or
an RGB-IR sensor, merges them into one HDR frame, filters it and writes
10-bit YUV 4:2:0 to DRAM, and for an RGB-IR sensor an IR plane too. Two cameras can
share it one whole frame at a time, in any order, and every frame runs on
its own camera's settings, tables, reference frames and zone gains. It is sized for
3840 x 2160 at 30 frames per second, moves two pixels per clock and runs on
one 600 MHz clock. Every stored pixel carries a code that corrects or flags a
bit flip, and every frame either completes or aborts cleanly with an
interrupt.

```
 s_axis (32 bit, 3 or 4 exposures,                apb ──> regs + ctrl (watchdog) ──> irq
   │     camera index per frame)                          settings, tables, commit, busy,
   │                                                      buffer selects per camera
 align ─ fe ─ merge ─ tnr ─ sdn ─ demosaic ─ ccm ─ tone ─── out ──> m_out (AXI4 128 bit)
 stagger  DPC  HDR     3x3   5x5    5x5       3x4   local     YUV 4:2:0 and IR plane,
 pool     LSC  sample  temp. denoise  Bayer or  RGB  gain,     Y, UV and IR writers,
          pattern-aware taps          RGB-IR  +IR  curve,     CRC-32 each
                        │                           IR curve
                        │                             │
                        │                           stats: AE histogram, AWB zones,
                        │                                  zone gains for the camera's next frame,
                        │                                  result banks per camera
                      ref_dma: tile cache, reference reads and writes ──> m_ref (AXI4 128 bit)
                               two buffers per camera, rest scrub of the other
                               camera's reference
 bus watchers on m_out and m_ref: timeouts on every channel
```

This is release 1.4. It adds RGB-IR sensors to the four-exposure frames of
release 1.3, the two cameras time-multiplexed frame by frame of release 1.2,
and the features and targets of release 1.1. Each camera chooses three or four exposures with
a commit, and frames of both modes follow each other in any order. A
camera's reference that rests while the other camera streams is swept and
repaired in DRAM, and the lens-shading table is scrubbed by a pipelined
scrubber. A camera chooses a Bayer pattern, a 2x2 RGB-IR pattern in any of
its eight arrangements or a 4x4 RGB-IR pattern in any of its 16 phases, and
an RGB-IR frame leaves with an IR plane beside Y and UV. The known issues are
listed at the end, and none of them is a silent data corruption or a hang.

## Features

- AXI4-Stream input of two 12-bit pixels per beat, three or four exposures
  staggered by up to 16 lines, with every stream rule checked at the beat
  that breaks it (line length, line order, exposure index, frame start, beat
  gap, pool overflow). `EXPOSURES` in a camera's settings chooses the mode,
  and exposure index 3 is legal in four-exposure frames only.
- Stagger pool of 57 line slots under interleaved SEC-DED, sized so that the
  input never stalls at D2 = 16 with three exposures or D3 = 16 with four.
  Four slots are read per clock in four-exposure frames and three in
  three-exposure frames, and a frame of either mode can follow a frame of
  the other with lines of the first still in the pool.
- Black level, white level, 5x5 defective-pixel correction and a bilinear
  lens-shading grid shared by the exposures, four front-end lanes in
  lockstep of which the fourth is idle in three-exposure frames, each table word held whole
  in one RAM macro. A pipelined scrubber reads both table RAMs in every cycle
  that the fetch and the register port leave free and writes back only
  corrected words, 1,224 free cycles for the four banks. A register write to a
  word that the scrubber holds cancels that word's write-back.
- HDR merge of three or four exposures with exposure-ratio normalization,
  cascaded weights that sum to a power of two, and ghost fallback against a
  noise table, into a 17-bit HDR sample. Three-exposure frames give the
  same samples as before the fourth exposure was added. Exponent 0 has a linear part from 0 to 1 and 80 segments from 1 to
  32, so rounding costs at most 0.094 % of a value from 1 up. One encoder and
  one decoder block serve every unit.
- Protected line stores: exponent and class under SEC-DED, mantissa under two
  interleaved parity bits. Each stored pixel is decoded once on its way out,
  by one decoder per lane and row, and leaves as a decoded tap. A pixel that
  cannot be read is concealed in the wide value from its same-colour
  neighbours that hold a value (valid, saturated or concealed). A stored
  pixel counts at most once per frame as corrected and once as lost
  (concealed or invalid), at the first read that finds it so, with two seen
  bits per pixel kept in a protected RAM.
- One window block, with the row count as a parameter, behind the spatial
  denoiser, the demosaic and both windows of the temporal denoiser. The units
  take decoded taps and hold no sample decoder of their own.
- Temporal denoiser: a motion-adaptive recursive filter over 3x3 windows of
  the current and the reference frame, with a noise-scaled motion measure, a
  per-pixel 3-bit count of the frames that the reference word holds, and a
  blend weight capped by that count. A pixel whose history restarts is
  written with a count of one, so the next still frame blends it again.
- Reference word: the protected word plus the history and five check bits,
  which with the mantissa's two parity bits form one SEC-DED code over
  mantissa and history. A single flip anywhere in a reference word is
  corrected, and a double flip is corrected or flagged.
- Reference DMA on `m_ref`: two reference buffers per camera in DRAM, a four-row tile
  cache filled by 64-byte reads with up to 16 in flight, 256-byte writes, and
  reads of a frame that wait for the last write response of every earlier frame.
  Each word sits in the tile cache under a (39,32) SEC-DED code of its own, so
  a flip in the cache is corrected and cannot cancel a flip that the word
  brought from DRAM. A tile with a bus error or a word whose head cannot be
  corrected falls back to spatial filtering, and a flagged word, or one that
  the cache code cannot correct, loses its temporal weight at its own pixel
  only and is counted once.
- One elastic output buffer for the front end, merge, temporal denoise,
  denoise, demosaic, colour matrix and tone units, with every stored beat
  under bit-interleaved SEC-DED pairs: a single or adjacent double flip is
  corrected and counted, and an uncorrectable word aborts the frame with
  `BUFFER_UNCORRECTABLE`.
- 5x5 Bayer edge-preserving denoise, gradient-corrected demosaic for all four
  CFA orders, 3x3 colour matrix, log-indexed global tone curve.
- RGB-IR patterns, chosen per camera with `PATTERN` and taken with a commit:
  2x2 (one R, G, B and IR pixel per cell, eight arrangements) and 4x4 (Bayer's
  green checkerboard with IR on every second row and column, 16 phases). The
  mosaic stays as it is through merge and the denoisers, which take
  same-channel taps from the pattern: black level and lens-shading grid by
  channel, DPC and the spatial denoiser on the four diagonals at R and B sites
  of 4x4 frames, line-store concealment from x +- 4 there, and in 4x4 frames
  taps outside the frame taken through the centre so that they keep their
  channel. The demosaic gives R, G, B and an IR estimate at every pixel from
  the nearest ring of each channel's sites, the colour matrix removes the IR
  leak with a fourth column, and the IR sites leave through an IR curve as a
  W/2 x H/2 plane with its own writer, burst buffer under interleaved SEC-DED
  and CRC-32 (`CRC_IR`). A change of pattern, phase or CFA order gives the
  next frame no history. Bayer frames are bit exact with release 1.3, except
  that a change of the CFA order alone now restarts history.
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
  frame of each camera are read over APB from that camera's two result banks
  under interleaved SEC-DED.
- RGB to YUV, 4:2:0 with a protected chroma row, and Y, UV and IR writers
  with burst buffers under interleaved SEC-DED, sharing `m_out` by whole
  bursts in round-robin order, up to 16 bursts outstanding and no burst
  across 4 KB. A CRC-32 per plane per frame is readable at frame done.
- APB4 registers with a shadow set per camera, two contexts, double-banked
  tables per camera switched only when written, event counters, an error log
  and one interrupt.
- Two cameras time-multiplexed one whole frame at a time, in any order. The
  camera index on `s_axis_tuser[3]` names the frame's camera, and a beat
  whose index differs from its frame start's is the fatal fault
  `CAMERA_INDEX`. Camera c has its own register window at c * 0x10000 with
  its shadow and active set, commit and busy, two banks of every table, and
  its results (statistics, `RESULT_FRAME`, both CRCs). It has its own two
  reference buffers with a select that toggles at its own accepted frame
  starts, its own no-history flag, reference write-error flag and zone-gain
  grid, each taken from its own previous frame. The two pipeline contexts
  hold the at most two frames in flight, of one camera or both, and the
  stamp of each frame start carries its camera, banks and buffer selects.
  The reads of a frame wait for the last write response of every earlier
  frame. An abort ends every frame in flight, and both cameras then restart
  without history and with unity grids.
- Rest scrub. From the second consecutive frame of one camera on, each frame
  sweeps the resting camera's reference once, in address order, while that
  camera has the temporal denoiser on, a reference with history and no
  commit pending. A B A B sweeps nothing. Sweep reads are 256-byte bursts on
  the frame's ARID, up to eight in flight beside the frame's 16, steered by
  an owner queue, and only bursts with a corrected word are written back,
  with strobes on the corrected words alone. Frame and scrub write bursts are
  ordered whole at AW, and W beats follow AW order. The sweeping frame's
  done and the reads of every later frame wait for the sweep. Per camera,
  `STATUS.scrubbing` and counters of corrected words, sweeps, and scrub read
  and write errors.
- Clean abort and restart at the next frame start without reset. A frame
  watchdog, a timeout on every channel of both AXI masters (4,096 cycles
  after reset) and a sticky bus-hang status when an abort cannot retire its
  transactions. The controller alone decides that no frame ends done during
  an abort.

## Build and test

The CI command is `.ci/run`, which calls

```
make -j$(nproc) -k COVERAGE=1 lint elab formal coverage
make mutants
```

The first call runs the unit tests and the top-level tests once, from
testbenches built with coverage counters, and takes both the test results and
the coverage data from those runs. It needs Verilator 5.052, slang, Verible's
formatter, SymbiYosys with eqy and ABC, g++, ccache and the synthesis tool.
`tools/README.rst` lists the tools, their versions and which one runs each
step.

On the eight-core machine, on a clean clone of this tree with an empty HOME
and no other load, the first call of `.ci/run` took 1,958 s (lint,
elaboration, 26 proofs, the unit tests, 341 top-level tests of which the
three listed known failures fail, and the coverage report). Its mutant step
failed on M93, whose proof then ran with one PDR engine and reached its
30-minute limit, so that run ended after 69 min 59 s. With the four PDR
engines of each proof, `make mutants` then ran again on the same clone in
1,340 s (1,062 s for the 87 rows: 78 killed, 7 proved equivalent, 2 waived,
the rest for the unmodified unit runs it repeated). A whole `.ci/run` of the
final tree was not run. The test stage records the seconds of every unit
test that passes, and the mutant step takes its unmodified runs from those
records instead of running each unit test again. Mutant copies are built
without coverage counters. The coverage build compiles the model at `-O2` and
its start-up code at `-O0`, split into up to 64 files.

| Target | What it does |
|---|---|
| `make lint` | every RTL file as the formatter writes it, then Verilator `-Wall` and slang on the whole design |
| `make elab` | synthesis-tool read of the design: no latch, loop, undriven or multiply driven net |
| `make formal` | proofs of the storage codes and of the control blocks (`dv/formal/README.rst`) |
| `make test` | unit tests and the top-level C++ testbench against the reference model |
| `make coverage` | `make test` with coverage counters, then line, branch and cover-point figures (`dv/coverage.rst`) |
| `make test-sim` | the same tests in the second simulator |
| `make model-resilience`, `make model-resilience-rgbir` | flips through the bit-accurate model alone, Bayer and RGB-IR scenes, outside CI |
| `make seeds` | top-level tests `SEED_TESTS` once per seed of `SEEDS` (1 to 10 unless set), outside CI |
| `make mutants` | planted RTL faults run against their tests (`dv/mutants/README.rst`) |
| `make synth` | synthesis and timing estimate of the whole design at the slow ASAP7 corner |
| `make pnr` | synthesis, layout and equivalence check of each unit, outside CI |
| `make gls` | the synthesized netlist from X in the simulator, and a Bayer frame and two frames of each RGB-IR pattern in the C++ testbench, outside CI |

The specification is `doc/interface.rst` with the unit chapters in
`doc/units/`. `doc/architecture.rst` describes the design, and
`doc/design_review.rst` lists the cases found in review and what covers them.
Software uses `sw/da_isp_regs.h`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput, 3840 x 64 strip, D2 = 16, D1 = 0, 8, 16, 25 % W backpressure, temporal denoiser off | TREADY never low | 0 low cycles in each | `make test` (`throughput_d1_*`) |
| Throughput, 3840 x 64 strips back to back, temporal denoiser on with history, 256-cycle reads on `m_ref`, 25 % W backpressure on both masters, D2 = 0 and 16 | TREADY never low | 0 low cycles in each | `make test` (`temporal_throughput_d2_*`) |
| Interrupt after a stream fault (every kind) or an output write error | within 5,760 cycles | 1 cycle, 2 for a beat gap | `make test` (`recovery_*`, `recovery_latency_*`) |
| Interrupt after a reference read or write error | within 5,760 cycles | 3 and 1 cycles | `make test` (`recovery_latency_ref_read`, `recovery_latency_ref_write`) |
| Interrupt after a watchdog expiry, input stopped mid-frame | within 5,760 cycles | 2 cycles after the limit | `make test` (`recovery_latency_watchdog`, `watchdog_*`) |
| Interrupt after a hung slave on any channel of either master, reset bus timeout | within 5,760 cycles | 4,096 cycles from the first cycle of the stall | `make test` (`bus_timeout_out_*`, `bus_timeout_ref_*`) |
| First frame after the next clean start | bit exact | bit exact in every recovery, watchdog and bus-timeout test, CRCs and result frame included | `make test` (`recovery_*`, `bus_timeout_*`, `watchdog_*`, `corner_abort_no_history`) |
| Merged values, MRED on unsaturated pixels, settings drawn within the merge accuracy rules of the interface specification | at most 0.05 % | 0.0088 % to 0.034 % | `make test` (`accuracy_mixed`, `_dark`, `_bright`, `_ghost`) |
| Merged values, MaxRED on unsaturated pixels, the same settings | at most 0.1 % | 0.025 % to 0.093 %; 0.094 % from 1 up across every exponent-0 segment edge | `make test` (`accuracy_mixed`, `_dark`, `_bright`, `_ghost`, `sample_edges`, `sample_dark`) |
| Merged values with legal settings outside the merge accuracy rules: LSC gains of 0.85 to 1.25 with the merge at reset; every merge setting over its register range; `MERGE_KNEE0` 64 with slope 0xFFFF | MRED at most 0.05 %, MaxRED at most 0.1 % | missed (known issues): MaxRED 0.40 %, 0.52 % and 20 %, MRED 0.027 %, 0.025 % and 0.64 % at the default seeds; design and model agree bit for bit | `make test` (`accuracy_shading_below_unity`, `accuracy_register_range`, `accuracy_steep_slope`) |
| 10-bit YUV output PSNR per plane, the same settings | at least 48 dB | 70.25 dB or more | `make test` (`accuracy_mixed`, `_dark`, `_bright`, `_ghost`) |
| The same with the temporal denoiser on, six frames with motion | at least 48 dB | Y 71.3, U 77.5, V 77.9 dB | `make test` (`temporal_accuracy`) |
| The same with local tone mapping on, gains at both limits | at least 48 dB | 69.0 dB or more | `make test` (`tone_ltm_psnr`) |
| Output MRED against the fault-free output, every unit on (LSC, DPC, ghost, temporal denoiser with history, sdn, CCM, local tone mapping, curve), eight frames with motion, flips in every RAM and every DRAM reference word at F1 = 4 %, F2 = 0.08 % | at most 0.5 % per plane | Y 0.056 %, U 0.0094 %, V 0.0056 %; seeds 1 to 10: Y 0.058 % to 0.10 %, U 0.0072 % to 0.013 %, V 0.0056 % to 0.011 %. No frame aborted, output equal to the model under the same flips, every changed word traced to a counted event | `make test` (`resilience_all_units_4pct`) |
| The same at F1 = 1 %, F2 = 0.02 % | at most 0.5 % per plane | Y 0.033 %, U 0.0027 %, V 0.0021 %; seeds 1 to 10: Y 0.0085 % to 0.061 % | `make test` (`resilience_all_units_1pct`); `make seeds SEED_TESTS="resilience_all_units_4pct resilience_all_units_1pct"` |
| The same with the reset settings and the temporal denoiser on, seven frames, F1 = 4 % / 1 % | at most 0.5 % per plane | Y 0.051 / 0.017 %, U 0.0095 / 0.0031 %, V 0.0085 / 0.0039 % | `make test` (`temporal_resilience_4pct`, `temporal_resilience_1pct`) |
| The same with the temporal denoiser off, eight frames, F1 = 4 % / 1 % | at most 0.5 % per plane | Y 0.11 / 0.034 %, U 0.0077 / 0.0022 %, V 0.0034 / 0.0011 %; seeds 1 to 10: Y 0.073 % to 0.12 % / 0.012 % to 0.042 % | `make test` (`resilience_4pct`, `resilience_1pct`); `make seeds SEED_TESTS="resilience_4pct resilience_1pct"` |
| Throughput, two cameras, 3840 x 64 strips back to back in alternating and irregular order (A B A A A B B A, three sweeping frames), temporal denoiser on with history for both, 256-cycle reads on `m_ref`, 25 % W backpressure on both masters | TREADY never low | 0 low cycles in every frame | `make test` (`cameras_throughput_alternating`, `cameras_throughput_irregular`) |
| Interrupt after `CAMERA_INDEX` mid-frame, then the first frame of each camera after the next clean start | within 5,760 cycles, then bit exact without history | 1 cycle; bit exact without history | `make test` (`cameras_fault_camera_index`, `cameras_fault_camera_and_exposure_index`) |
| Output MRED per camera and plane, two cameras in A B A B with every unit on, flips in every RAM at F1 = 4 %, each frame period's DRAM flips landed in every resting reference between frames | at most 0.5 % | A: Y 0.21 %, U 0.023 %, V 0.022 %; B: Y 0.13 %, U 0.010 %, V 0.0084 %; no sweep, no abort; seeds 1 to 20: A Y 0.19 % to 0.40 %, B Y 0.079 % to 0.41 %, U and V at most 0.052 %, no abort | `make test` (`cameras_resilience_abab_4pct`); `make seeds SEED_TESTS=cameras_resilience_abab_4pct` with `SEEDS` 1 to 20 |
| The same at F1 = 1 % | at most 0.5 % | A: Y 0.062 %, U 0.0031 %, V 0.0043 %; B: Y 0.0061 %, U 0.0010 %, V 0.00080 %; seeds 1 to 20: Y at most 0.12 %, no abort | `make test` (`cameras_resilience_abab_1pct`); `make seeds SEED_TESTS=cameras_resilience_abab_1pct` with `SEEDS` 1 to 20 |
| The same in A A A B at F1 = 4 %, B's reference swept in the second and third A | at most 0.5 % | A: Y 0.19 %, U 0.019 %, V 0.014 %; B: Y 0.45 %, U 0.037 %, V 0.021 %; B's sweeps wrote back 1,109 words, as the model; seeds 1 to 20: A Y 0.066 % to 0.21 %, B Y 0.081 % to 0.41 %, U and V at most 0.078 %, no abort | `make test` (`cameras_resilience_aaab_4pct`); `make seeds SEED_TESTS=cameras_resilience_aaab_4pct` with `SEEDS` 1 to 20 |
| The same in A A A B at F1 = 1 % | at most 0.5 % | A: Y 0.047 %, U 0.0031 %, V 0.0059 %; B: Y 0.023 %, U 0.0014 %, V 0.0023 %; seeds 1 to 20: Y at most 0.10 %, no abort | `make test` (`cameras_resilience_aaab_1pct`); `make seeds SEED_TESTS=cameras_resilience_aaab_1pct` with `SEEDS` 1 to 20 |
| The same with seven frames of A before each B at F1 = 4 %, six sweeps of B's reference per rest | at most 0.5 % | A: Y 0.19 %, U 0.020 %, V 0.020 %; B: Y 0.19 %, U 0.0096 %, V 0.014 %; seeds 1 to 20: A Y 0.067 % to 0.16 %, B Y 0.066 % to 0.27 %, U and V at most 0.047 %, no abort | `make test` (`cameras_resilience_long_rest_4pct`); `make seeds SEED_TESTS=cameras_resilience_long_rest_4pct` with `SEEDS` 1 to 20 |
| Rest scrub: flips landed in a resting reference corrected and counted, one complete sweep per sweeping frame (A A A B, seven A then B, B A A A), none in A B A B, scrub and frame bursts interleaved under 25 % backpressure on every `m_ref` channel | DRAM and counters as the model, W beats in AW order | as the model, both cameras' references compared after every frame; no W beat before its AW | `make test` (`cameras_scrub_*`) |
| Rest scrub: read and write errors, an abort mid-sweep, a commit to the resting camera, a resting frame of six times the streaming frame's pixels | outcome as specified, first frame after the next clean start bit exact | as specified; bit exact | `make test` (`cameras_scrub_read_error`, `_write_error`, `_abort`, `_commit_stops`, `_size_limit`) |
| Throughput, four exposures, 3840 x 64 strips, D3 = 16 and (D1, D2) = (0, 0), (0, 8), (8, 16), (16, 16), one strip with the temporal denoiser off, then two with it on (the second with history), 256-cycle reads on `m_ref`, 25 % W backpressure on both masters | TREADY never low | 0 low cycles in every strip | `make test` (`exposures_throughput_d0_0`, `_d0_8`, `_d8_16`, `_d16_16`) |
| The same with three- and four-exposure strips back to back (3 4 3 4, each commit written while the strip before streams), and with two cameras in A B A A B, A in four exposures and B in three, temporal denoiser on | TREADY never low | 0 low cycles in every strip | `make test` (`exposures_throughput_mode_switch`, `exposures_throughput_two_cameras`) |
| Four exposures, merged values on unsaturated pixels against the double-precision model, settings drawn within the merge accuracy rules (ratios, knees and slopes of exposures 0 to 2, ghost on and off, D1 <= D2 <= D3 <= 16), dark, bright, mixed and ghost scenes | MRED at most 0.05 %, MaxRED at most 0.1 % | MRED 0.0088 % to 0.038 %, MaxRED 0.025 % to 0.094 %, no valid value between 0 and 1; 96 ghost fallbacks in the ghost scene | `make test` (`exposures_accuracy_*`) |
| Four exposures, 10-bit YUV output PSNR per plane | at least 48 dB | 70.3 dB or more | `make test` (`exposures_accuracy_*`) |
| Four exposures, output MRED against the fault-free output, every unit on, eight frames with motion, flips in every RAM (the 57 pool slots and the fourth front-end lane included) and every DRAM reference word at F1 = 4 %, F2 = 0.08 % | at most 0.5 % per plane | Y 0.12 %, U 0.012 %, V 0.012 %, no frame aborted; seeds 1 to 10: Y 0.063 % to 0.19 %, U 0.0071 % to 0.019 %, V 0.0087 % to 0.019 %, no frame aborted | `make test` (`exposures_resilience_4pct`); `make seeds SEED_TESTS=exposures_resilience_4pct` |
| The same at F1 = 1 %, F2 = 0.02 % | at most 0.5 % per plane | Y 0.017 %, U 0.0022 %, V 0.0033 %, no frame aborted; seeds 1 to 10: Y 0.0075 % to 0.037 %, U 0.0013 % to 0.0056 %, V 0.00094 % to 0.0052 %, no frame aborted | `make test` (`exposures_resilience_1pct`); `make seeds SEED_TESTS=exposures_resilience_1pct` |
| Four exposures, corner cases: exposure 0 saturated while exposure 3 reads zero, a ghost across row D3, exposure 3 beyond the stagger depth, the pool at its peak (D1 = D2 = 0, D3 = 16) with the output held | as the model; a fault within 5,760 cycles where one is due | bit exact; 5,214 pixels merged to a valid zero; ghost pixels on both sides of row D3; no fault at the pool peak; `LINE_ORDER` on exposure 3 line 0 after 1 cycle, then bit exact | `make test` (`exposures_corner_*`) |
| Interrupt after every stream fault on an exposure-3 line and after exposure index 3 in a three-exposure frame, then the first frame after the next clean start | within 5,760 cycles, then bit exact | 1 cycle, 2 for a beat gap; bit exact | `make test` (`exposures_recovery_*`) |
| A commit that switches `EXPOSURES` with the temporal denoiser on, three to four and back | history kept | every pixel of the next frame blended with its reference, bit exact | `make test` (`exposures_history_across_switch`) |
| Pool peak, four exposures, D1 = D2 = 0, D3 = 16 | 57 slots hold it | 54 lines, 55 slots with the reserved one; a 7,600-cycle output stall there without TREADY low | `make test` (`test_align`) |
| RGB-IR frames bit exact against the model: every 2x2 arrangement and every 4x4 phase, at heights that end on both tile-row parities and phases that put odd tile rows and columns at the top and left; flagged R and B pixels at all four edges of a 4x4 frame; 2x2 with IR at ten times G and DPC on; 4x4 hot pixels on R and B sites at the edges | as the model | bit exact, DRAM planes, IR plane and CRCs; no G replaced in the bright-IR frames (`CNT_DPC_REPLACED` 0) | `make test` (`rgbir_arrangements_2x2`, `rgbir_phases_4x4`, `rgbir_edge_flags_4x4`, `rgbir_dpc_bright_ir_2x2`, `rgbir_hot_pixels_4x4`) |
| A change of 4x4 phase and a change of the CFA order in Bayer with the temporal denoiser on; RGB-IR to Bayer with the IR plane left enabled | no history on the next frame; the Bayer frame completes without an IR plane | no history, bit exact; no IR write, `CRC_IR` 0 | `make test` (`rgbir_phase_change_history`, `rgbir_cfa_change_history`, `rgbir_to_bayer_ir_enabled`) |
| Two cameras with 2x2 and 4x4 patterns in irregular order; RGB-IR with four exposures | as the model, IR CRC per camera | bit exact | `make test` (`rgbir_two_cameras`, `rgbir_four_exposures`) |
| Throughput, 3840 x 64 strips of 2x2 and of 4x4 with the IR plane written, temporal denoiser on with history, 256-cycle reads on `m_ref`, 25 % W backpressure on both masters; the same mixed with Bayer frames, two cameras and four exposures | TREADY never low | 0 low cycles in every strip | `make test` (`rgbir_throughput_2x2`, `rgbir_throughput_4x4`, `rgbir_throughput_mixed`) |
| RGB-IR, merged values on unsaturated pixels against the double-precision model, at the tests' fixed settings (LSC off, ratios 8 and 64, knees 1000 with slope 0x200, ghost detection off) | MRED at most 0.05 %, MaxRED at most 0.1 % | 2x2: MRED 0.018 %, MaxRED 0.090 %; 4x4: 0.018 %, 0.090 % | `make test` (`rgbir_accuracy_2x2`, `rgbir_accuracy_4x4`) |
| RGB-IR, 10-bit PSNR of Y, U, V and the IR plane against the double-precision model | at least 48 dB | 71.3 dB or more | `make test` (`rgbir_accuracy_2x2`, `rgbir_accuracy_4x4`) |
| RGB-IR, output MRED against the fault-free output, every unit on, flips in every RAM and DRAM reference word, 2x2 at F1 = 4 %, F2 = 0.08 % and 4x4 at F1 = 1 %, F2 = 0.02 % | at most 0.5 % per plane, the IR plane included | seeds 1 to 10, 2x2 at 4 %: Y 0.111 % at most (mean 0.073 %), U 0.024 %, V 0.019 %, IR 0.189 % at most (mean 0.097 %); 4x4 at 1 %: Y 0.030 %, U 0.019 %, V 0.005 %, IR 0.030 % at most; no frame aborted | `make test` (`rgbir_resilience_4pct`, `rgbir_resilience_1pct`); `make seeds SEED_TESTS="rgbir_resilience_4pct rgbir_resilience_1pct"` |
| The IR plane's output MRED in the model alone, 2x2 and 4x4 at 4 % and 1 %, seeds 1 to 10 | at most 0.5 % | at most 0.095 % | `make model-resilience-rgbir` |
| Faults on IR bursts: SLVERR, a hung slave; an abort and a reset with IR writes outstanding | interrupt within 5,760 cycles, then the first frame after the next clean start bit exact | 1 cycle after SLVERR, 4,096 cycles into the stall; bit exact after each | `make test` (`rgbir_ir_write_slverr`, `rgbir_ir_bus_timeout`, `rgbir_abort_ir_outstanding`, `rgbir_reset_ir_outstanding`) |
| An uncorrectable IR burst-buffer word | fatal `BUFFER_UNCORRECTABLE`, zero strobes | as specified, in the unit test only (known issues) | `make test` (`test_out`) |
| Interrupt after a hung slave on a scrub read or a scrub write | within 5,760 cycles | 4,096 cycles from the first cycle of the stall, then bit exact | `make test` (`cameras_scrub_hang_read`, `cameras_scrub_hang_write`) |
| LSC table word written over APB while the scrubber holds it, then committed | the new gain at the output | as the model in `make test` (`table_scrub_write_race`); the cancel cover point hit 9 times at the default seed in `make coverage` | `make test`, `make coverage` |
| LSC scrubber sweep of the four banks | about as many cycles as a RAM has words | 1,224 cycles idle, 2,346 in the busiest sweep measured under fetch load | `make test` (`test_fe`) |
| Line-store event counts, flips between reads, in word 0, in the seen RAM, a loss after a correction, stored invalid, saturated and concealed neighbours | each stored pixel at most once as corrected and once as lost | as the model in every `store_*` test | `make test` (`store_*`, `store_*_corrected_then_lost`, `store_serving_neighbours`) |
| Reference fallback, flips in DRAM and the tile cache of one word | bit exact | bit exact | `make test` (`temporal_faults_one_frame`, `temporal_cache_code`, `corner_flagged_tile_edges`) |
| Line and branch coverage of the RTL | at least 90 % | 99.3 % of 5,256 lines, 99.1 % of 2,222 branches, after 9 listed exclusions | `make coverage` |
| Cover points of the test plan | every point hit | 131 of 132 points hit, each pattern, each odd tile row or column at each 4x4 edge, an IR write error, an IR bus timeout and a Bayer frame with the IR plane enabled among them; the uncorrectable IR buffer word is excluded at the top level with its reason (known issues) | `make coverage` |
| Proofs | complete or with a stated depth | 26 tasks pass, 18 complete and 8 bounded (depths 11 to 24), the output master's with three writers: whole bursts, nothing lost or duplicated, each plane's bursts in order | `make formal` |
| Mutants | every row killed, proved or waived | 87 rows: 78 killed, 7 proved equivalent, 2 waived | `make mutants` |
| Clock, slow ASAP7 corner, whole design | 600 MHz | met with 41 ps to spare, 840,105 cells, 181,460 registers, worst path in the RGB-IR demosaic's pair choice | `make synth` |
| Layout of every unit at 600 MHz, WC and BC | every net routed, no DRC, no negative slack | met by every unit (table below) | `make pnr` |
| Routed netlist of every unit equal to its RTL | proved | proved for all 14 units, every x of the RTL free and no read past an array's end | `make pnr` |
| Synthesized netlist of this tree (840,105 cells), one 64 x 16 Bayer frame at the reset settings | bit exact at the ports | bit exact, Y and UV planes and CRCs, result registers, 3,996 cycles; the temporal denoiser is off at reset, so this frame writes no reference | `make gls` (`gls_frame_64x16_rggb`) |
| The same netlist, two 64 x 16 frames of a 2x2 and of a 4x4 RGB-IR pattern with shading on 4 x 2 cells, the IR table and column, the IR plane and the temporal denoiser on | bit exact at the ports | bit exact, Y, UV and IR planes, the three CRCs, result registers and the reference written by each frame; the second frame reads the first's reference over `m_ref` and blends all 1,024 pixels; 20,570 and 20,504 cycles | `make gls` (`gls_frame_64x16_rgbir_2x2`, `gls_frame_64x16_rgbir_4x4`) |
| The same netlist from X, control outputs after reset | every one known | known on all 200 cycles after reset | `make gls` (`gls-reset`) |

Against release 1.1 (589,287 cells, 126,531 registers, met with 88 ps), the
second camera brought the design to 642,462 cells and 139,208 registers, met
with 101 ps. The rest scrub and the pipelined table scrubber bring it to
657,652 cells and 142,759 registers, met with 92 ps. Four exposures bring it
to 693,897 cells and 149,808 registers, met with 114 ps. RGB-IR brings it to
840,105 cells and 181,460 registers, met with 41 ps, with the latest path in
the RGB-IR demosaic's pair choice (`make synth`). The
two-camera growth is mostly in the register file, which holds the settings
of both cameras, in the tone unit, which keeps the next zone-gain grid of
each camera, and in the reference DMA with its scrub engine, write arbiter
and scrub buffer. The four-exposure growth is in the aligner's 17 more pool
RAMs and their selects, the front end's fourth lane and the merge's fourth
lane and cascade stage. The RGB-IR growth is in the demosaic's
interpolation, the register file's IR table, the output unit's third writer
and burst buffer, the front end's row-pair fetch and the tone unit's IR
curve (layout table below).

Synthesis aims at 95 % of the period, so the slack above leaves room for
layout. The per-instance lines that `make synth` also prints come from a
timer that models wires by fan-out without buffering, and they show negative
slack on wide nets (line-store registers, macro pins) that layout buffers.
They rank paths and are not used as figures. The worst slack of each unit is
taken from its layout.

Layout runs unit by unit from one configuration (`syn/unit_config.mk`) and one
SDC (`syn/unit.sdc`), because the design is far past 40,000 cells. Every unit
instanced in `da_top` is laid out whole, at full size. Port delays are 550 ps
maximum and 50 ps minimum against the clock at the unit's own registers.
Hold is repaired with a margin of 10 ps, and of 20 ps for the front end and
the temporal denoiser, whose hold repair at 10 ps fell short in earlier
layouts. Setup is repaired with a margin of 20 ps in the front end, because
the hold buffers on its LSC fetch address (the cell size at the unit's port
to `fetch_even_base`) take setup time that the repair must win back. These
margins were not tried at other values on this tree. Cells are counted after layout without fill, tap
and end cells, slacks are in ps, and DRC is the router's count.

| Unit | Cells | Macros | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Routed | Equivalent |
|---|---|---|---|---|---|---|---|---|---|---|
| regs with the controller | 158,838 | 0 | 21,892 | 32.9 | 25.0 | 345.4 | 5.4 | 0 | yes | yes |
| align | 31,930 | 57 | 197,118 | 148.8 | 30.7 | 533.4 | 8.8 | 0 | yes | yes |
| fe | 114,681 | 194 | 88,719 | 51.9 | 17.6 | 340.8 | 13.8 | 0 | yes | yes |
| merge | 77,265 | 0 | 9,868 | 82.1 | 32.4 | 414.1 | 3.8 | 0 | yes | yes |
| tnr | 135,036 | 28 | 26,767 | 94.0 | 39.6 | 587.9 | 11.7 | 0 | yes | yes |
| ref_dma | 72,194 | 93 | 37,866 | 84.6 | 24.2 | 355.4 | 6.0 | 0 | yes | yes |
| sdn | 71,614 | 56 | 28,749 | 113.3 | 33.8 | 619.5 | 5.7 | 0 | yes | yes |
| demosaic | 165,573 | 56 | 41,074 | 70.4 | 13.0 | 611.1 | 4.6 | 0 | yes | yes |
| ccm | 63,235 | 0 | 8,246 | 64.9 | 38.0 | 671.3 | 8.0 | 0 | yes | yes |
| tone | 123,201 | 0 | 15,500 | 81.8 | 17.4 | 364.4 | 2.9 | 0 | yes | yes |
| stats | 74,221 | 58 | 30,437 | 72.7 | 21.0 | 444.1 | 5.8 | 0 | yes | yes |
| out | 87,380 | 8 | 14,395 | 74.0 | 30.6 | 591.8 | 7.7 | 0 | yes | yes |
| bus watcher, `m_out` | 444 | 0 | 62 | 263.9 | 41.6 | 735.2 | 9.5 | 0 | yes | yes |
| bus watcher, `m_ref` | 725 | 0 | 99 | 362.7 | 28.0 | 716.0 | 10.1 | 0 | yes | yes |

The equivalence check is strict. Every x of the RTL is a free value that the
netlist must match, and a read past the end of an array, an undriven net, a z
or a case without a match fails the unit before the proof. Every unit was
laid out on this tree, in two jobs of three cores each that ran side by side
(`make pnr UNITS="regs fe tnr out_timeout ref_timeout sdn demosaic"`,
1,028 s of wall time, and `make pnr UNITS="align merge ref_dma tone stats
out ccm"`, 883 s). The register file is laid out at 28 % utilization
(`syn/unit_config.mk`), because its 20,386 pins, the IR table's 6,144
outputs among them, need an edge of 979 um against the 799 um that 45 %
gives. The register file has
the least setup slack at WC, 32.9 ps, and the tone unit the least hold
slack at BC, 2.9 ps. The demosaic grew from 82,845 to 165,573 cells with
the RGB-IR interpolation beside the Bayer filters, and the front end holds
about 2,000 more registers for the row-pair fetch of the 4x4 lens-shading
grids.

## Known issues

- The merged accuracy target (MRED at most 0.05 %, MaxRED at most 0.1 % on
  unsaturated pixels) is met only while software keeps the merge accuracy
  rules of the interface specification (LSC entries and ratios of 1.0 and
  more, ratio times the largest gain at most 256, and either every slope 0
  with ghost detection off or ghost detection on with `GHOST` entries 0 and
  12 at most 3 and entry 13 at most 7). The register map allows every other
  value too, and then valid merged values between 0 and 1 occur. The 24-bit
  word gives them a step of 2^-7, and even an ideal spacing of its 2,048
  exponent-0 codes holds 0.1 % only down to about 0.53, so the target is
  missed there. Three top-level tests measure it and are listed known failures
  (`dv/tests/known_failures.txt`): `accuracy_shading_below_unity` (reset merge
  settings, LSC gains of 0.85 to 1.25, a dark frame) MRED 0.026 % to 0.027 %,
  MaxRED 0.33 % to 0.40 % over seeds 1 to 10; `accuracy_register_range`
  (every merge setting over its register range) MRED 0.022 % to 0.032 %,
  MaxRED 0.43 % to 1.7 % over seeds 1 to 20; `accuracy_steep_slope`
  (`MERGE_KNEE0` 64 with slope 0xFFFF, ghost detection off) MRED 0.64 %,
  MaxRED 20 %. Design and model agree bit for bit in each. By reasoning, not
  by a test, gains below about 0.28 can also take values of 1 and more past
  0.1 %, through the rounding of the interpolated gain.
- The reference model does not run the watchdog, the bus timeouts or the bus
  hang. The top-level tests of those check `ERR_STATUS`, `ERR_CAUSE`,
  `ERR_LINE` and `STATUS.bus_hang` against the interface specification
  directly, and let the model abort its frames through another fatal cause.
- Two bus timers of one master cannot be made to expire in the same cycle
  from the ports, because the writer raises W a cycle after AW. The order of
  faults that expire together is covered by `common_axi_timeout` only.
- Front-end window words (72 bits), line-store words (96 bits), tile-cache
  words (156 bits) and the seen words of the four-row line stores (44 bits)
  sit on 32-bit RAM macros, and the scrub buffer's words (264 bits) on 21-bit
  macros, so one codeword can span two macros. Two single flips, one in each
  macro, at the same read make that word uncorrectable. The pixel is then
  lost in the front-end window, concealed in a line store or flagged as a
  reference word, and counted, so nothing changes silently.
- The scrub buffer holds the corrected reference words under the reference
  word's own code, and their corrected flags, which set the strobes, under
  none. A flip in a word that is written back reaches DRAM as one more flip,
  which the next read or sweep corrects or flags. A flip of a flag writes a
  word back as read, or leaves a flip in DRAM unrepaired until the next
  sweep. The camera resilience tests flip the buffer and bound
  `CNT_SCRUB_CORRECTED` against the model by the number of buffer flips, not
  exactly. They draw its flips on 33-bit parts of each 264-bit word, so an
  adjacent double flip can straddle two reference words.
- The ghost, SDN, tone and noise tables (two banks per camera), the control
  registers, the skid registers between units, the output writers' burst
  descriptors, the live histogram, the zone-row sums, the zone-gain grids and
  the one seen word that a line store forwards in flops in short rows
  carry no code. The fault model and the resilience tests cover RAM and DRAM
  words only, so none of these takes a flip in the tests.
- The per-frame random flip drawing has no statistical rate check of its
  own. The live drawing, which uses the same per-stored-word draw, is checked
  by `ram_flip_rate`.
- The reference base and stride registers ignore their low 8 bits, so
  software that programs a base or stride that is not a multiple of 256 gets
  the address rounded down rather than an error.
- Eight proofs are bounded (`dv/formal/README.rst`): `align_pool` at depth
  14, `out_axi_beats` 11, `out_axi_order` 11, `out_axi_frames` 13,
  `out_axi_limits` 24, `ref_read_limits` 24, `ref_read_tiles` 14 and
  `ref_warb` 12, the last with
  bursts of at most 4 beats. The AR side of the rest scrub (owner queue,
  frame reads first) is checked in simulation only. At depth 11,
  `out_axi_beats` and `out_axi_order` see only bursts cut short, not a full
  16-beat burst, and the output writer's proofs run on buffers of two
  words and two bursts. The
  elastic-buffer proof takes one codeword pair and no flips, the reference
  read proof frames of at most 64 x 8 pixels, the bus-watcher proof limits of
  5 and up, and the sequencer proof frame starts at least three cycles apart.
  `align_pool` runs on the full 57-slot pool with four exposure queues, and
  its 14 cycles from reset reach far fewer line starts than a full pool.
- The four-exposure pool peak is 54 lines, 55 slots with the reserved one,
  one line above the 53 that the pool was sized for with four spare slots
  (`test_align`). Two slots are spare at that peak, as at the three-exposure
  peak, and a 7,600-cycle stall of the front end there costs no cycle of
  `tready`, but the margin is half the planned one.
- `accuracy_ghost` (three exposures) takes no ghost fallback at its default
  seed: its moving object sits where one exposure holds the whole weight, and
  `CNT_GHOST` reads 0. The merged accuracy of ghost pixels is measured in
  four-exposure frames only (`exposures_accuracy_ghost`, 96 fallbacks), and
  the three-exposure fallback is checked bit exact against the model in
  `corner_ghost_across_stagger` and `temporal_ghost_stagger`.
- The cover points for a ghost across the stagger boundary and for the short
  exposure beyond the stagger depth are loose: the first is hit by any frame
  with ghost fallbacks on both sides of row D2, the second by any line-order
  fault that expected exposure 2. The named tests `corner_*` check these
  cases directly.
- The window block's checker is bound in the unit tests only. At the top level
  the temporal denoiser's checker keeps the row-tail and gap assertions.
- Only two top-level tests (`store_tnr_history`, `store_dms_many_concealed`)
  see a change of concealment from the unrounded mean to a rounded one. The
  line store's unit test checks the unrounded value directly.
- The decoding rework and the tile-cache code were built before their
  chapters were written, and the code was checked against the chapters
  afterwards, not the other way round.
- No flip pattern of the fault model breaks the head of a reference word,
  because no two adjacent bits of a word both belong to the head. The tile
  fallback on a broken word is therefore reached only by the directed tests
  (`corner_flagged_tile_edges`, `temporal_faults_one_frame`, `test_tnr`,
  `test_ref`), and none of the resilience runs falls back.
- A tile-cache word that the cache code cannot correct is counted at its
  last read, on the grounds that its flips stay until the slot is refilled.
  A third flip in one cache codeword between two reads of it, beyond the
  fault model, could make the code miscorrect the word, and a failure seen
  only at an earlier read would then go uncounted.
- The temporal denoiser's checker takes the blend's own flags for a trusted
  reference word and a still pixel, so a fault in those flags is caught by
  the testbenches (`test_tnr` and the top-level tests against the model),
  not by the weight-zero and history assertions.
- `store_serving_neighbours` places the stored invalid, saturated and
  concealed neighbours in the spatial denoiser's store only. The four-row
  and two-row stores share one line-store block, and `common_line_store`
  checks every class of neighbour at both sizes.
- The model-only split of the output error by source (temporal denoiser
  chapter) draws its own flips at the rates and landing rule of
  `resilience_all_units_4pct`, not that test's exact flips.
- The strict equivalence check of `make pnr` proves every x of the RTL as
  any value the netlist must match, but keeps the checker's replace mode
  with coarse cells, which the checker lists as relaxations.
- Layout covers each unit on its own. The top level is not laid out as a
  whole, so the balance of clock delay between units that the port timing
  assumes is not checked, the reset synchronizer is not laid out, and no GDS
  was merged or checked with KLayout's DRC and LVS.
- The gate-level frame tests are checked at the ports only, because the
  bench's taps and bound checkers need RTL nets that the flat netlist lacks.
  Each ran at one seed on three-exposure frames of one camera, so no
  four-exposure frame, no second camera and no rest scrub ran at gate level,
  and no gate-level frame takes a fault.
- The rest scrub swept 6.35 bytes a cycle in the unit test on a 3840 x 8
  buffer at 256 cycles of read latency (`test_ref`), below the 8 bytes a cycle
  on which the specification's size limit of 2.5 rests. At that rate a
  sweep ends within a three-exposure frame of the streaming camera while the
  resting frame has at most about 2.4 times its pixels. Beyond it the frame's
  done waits for the sweep, as specified, and `cameras_scrub_size_limit`
  checks that case bit exact.
- `table_scrub_write_race` checks the new gains at the output and hits the
  cancelled write-back by construction. That the cancel happened is shown by
  its cover point in `make coverage` only, not by the test itself.
- The IR writer's burst buffer is built in flops, which the top-level bench
  cannot flip, so an uncorrectable IR buffer word is checked in `test_out`
  only, and its cover point is excluded at the top level with that reason
  (`dv/coverage_exclusions.txt`).
- In 4x4 frames a channel whose candidates and their partners through the
  centre all lie outside the frame has no tap left and is 0, as the
  specification says. This happens at the frame corners, for example the R
  or B estimate of an IR site in a corner, so a few corner pixels of every
  4x4 frame carry a wrong colour. The model and the design agree on it.
- With all three planes at their peak rate, 25 % W backpressure and B
  responses delayed by 400 cycles, the output unit's own run stalls its
  input for 3 to 14 cycles per 3840 x 64 strip, because the 16 outstanding
  bursts are shared by the three planes. Up to 350 cycles of delay it never
  stalls (`test_out`). The top-level throughput tests do not delay B
  responses that far and see no stall.
- The top-level RGB-IR resilience tests run 2x2 frames at F1 = 4 % and 4x4
  frames at F1 = 1 %. The other two pairings ran in the model alone
  (`make model-resilience-rgbir`), which flips the line stores, the tile
  cache and the DRAM reference words but not the RAM words whose codes
  correct every single and adjacent double flip.
- The time of one PDR run on the same mutant harness varies from about a
  minute to past the 30-minute limit from run to run (M93 ran into the limit
  in the `.ci/run` of this tree). Each harness proof (`dv/mutants/protocol/`)
  therefore runs four PDR engines with different SAT seeds side by side, and
  the first to finish decides. M93 was then proved in 143 s alone and in
  384 s inside `make mutants`. How often all four engines run long was not
  measured, so a run of `.ci/run` can still fail on such a row, and a proof
  past its limit still fails the run.
- `.ci/run` is above the 30 minutes that it aims at: the first call took
  1,958 s and the mutant step 1,340 s on this tree, about 55 minutes
  together, in two runs (see Build and test). Where the time of the
  top-level tests goes was not profiled.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | the design, one folder per unit, file list `rtl/da_top.f` |
| `dv/` | testbenches, bound checkers, reference model, RAM models, proofs, mutants |
| `doc/` | specification, architecture and review |
| `sw/` | register header |
| `syn/` | timing constraints, layout configuration and the layout summary |
| `tools/` | commands of the synthesis, simulation, layout and equivalence tools |
