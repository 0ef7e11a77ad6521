Darmstadt-ISP architecture
==========================

Darmstadt-ISP sits between a CSI-2 receiver and DRAM in an ADAS domain
controller. It takes three or four RAW exposures of a 3840 x 2160 front camera at 30
frames per second, merges them into one HDR frame, filters it and writes 10-bit
YUV 4:2:0 to memory. One 600 MHz clock runs the whole block, and the datapath
moves two horizontally adjacent pixels per clock.

A stuck frame or a silently corrupted frame is a safety event, while a dropped
frame with an interrupt is not. Two rules follow from that and shape every
unit. Every stored pixel carries a code that corrects or flags a flip, and
every frame start ends in exactly one frame-done or frame-abort event.

Pipeline
--------

.. code-block:: text

   s_axis (3 or 4 exposures, line interleaved)
     |
   align ------ stream checks, 57-slot stagger pool, merged line readout
     |
   fe --------- black level, DPC 5x5, lens shading (one gain for all lanes)
     |
   merge ------ ratio normalization, weights, ghost fallback, HDR sample
     |
   tnr -------- 3x3 motion-adaptive recursive filter    [line store, 2 rows]
     |   ^
     |   ref_dma -- tile cache, reference reads and writes <-> m_ref (AXI4)
     |
   sdn -------- 5x5 Bayer edge-preserving filter        [line store, 4 rows]
     |
   demosaic --- 5x5 gradient-corrected bilinear         [line store, 4 rows]
     |
   ccm -------- 3x3 colour matrix with offsets
     |
   tone ------- local gain from a zone grid, global tone curve
     |   \
     |    stats -- AE histogram, AWB zone sums, zone gains for the next frame
     |
   out -------- RGB to YUV, 4:2:0, Y and UV writers, CRC-32 -> m_out (AXI4)

   regs + ctrl: APB4, shadow set, two contexts, tables, counters,
                error log, frame watchdog, abort, irq
   bus watchers on m_out and m_ref: timeouts on every channel

Every unit after the aligner sees one frame in raster order. A beat carries
start-of-frame, end-of-line and end-of-frame markers, so no unit counts lines
to find an edge. The start-of-frame beat also carries the frame's stamp: its
context index, the active bank of every table and a no-history flag. A unit
takes its settings from the stamp and toggles nothing by counting frames.
Windowed units mirror at all four edges and emit their last rows after the
end-of-frame beat without further input.

Units
-----

* **align** checks the stream against the exact line sequence that height,
  D1 and D2 imply, so a missing, repeated or swapped line fails at the next
  line start. It stores every line in one of 57 slots, each its own
  single-port RAM, and reads merged line n once every exposure of that
  line is in. Reads of three or four slots and the write of another never
  meet on one RAM. With three exposures the pool holds 2 * D2 - D1 + 4 lines at
  peak, 36 at D1 = 0 and D2 = 16, so 32 slots would not do. Four exposures
  need 57 (see Four exposures).
* **fe** runs three exposures in lockstep, or four (see Four exposures).
  DPC replaces outliers and pixels that the pool could not correct. Lens shading interpolates one gain per
  pixel from a grid table and applies it to every exposure. The level
  before the gain goes on to merge for weights and saturation.
* **merge** brings the shorter exposures to exposure 0's scale, blends them
  with weights that sum to a power of two, falls back to one exposure where
  they disagree beyond the noise model, and rounds to the HDR sample.
* **tnr** blends each pixel with the reference frame that the previous frame
  left in DRAM. The weight falls with the mean difference over a 3x3 window,
  scaled by a noise table, and is capped by a per-pixel history count of
  the frames that the reference word holds. A bad reference tap never
  enters a motion measure, and a bad centre tap gives weight zero and
  restarts the history at one, so the next still frame blends again.
* **ref_dma** prefetches reference rows as 64-byte tiles into a four-row
  cache with up to 16 reads in flight, and writes the new reference in
  bursts of up to 256 bytes. Its read side moves to a frame only when every
  reference write of the frame before has its B response. A tile with a bus
  error or a broken word falls back to spatial filtering.
* **line store** is the protected row buffer that tnr, sdn and demosaic share. It
  encodes the protected word, corrects the head and conceals a pixel whose
  mantissa or head is lost from its same-colour neighbours. It hands out
  every pixel decoded to its wide and linear values.
* **sdn** averages along the direction of least gradient and blends toward
  the centre by a strength from a noise table.
* **demosaic** interpolates full RGB, and **ccm** applies the colour matrix.
* **tone** multiplies each pixel by a gain interpolated bilinearly between
  the zone centres of a 16 x 16 grid, then maps linear RGB to 12-bit display
  values through a piecewise-linear curve indexed by the logarithm of the
  value. Frame N uses the zone gains built from frame N - 1, or unity when
  frame N - 1 was aborted or had another size or zone layout.
* **stats** watches every beat that tone takes. It counts a 256-bin
  logarithmic luminance histogram (two updates per clock, in flops), sums R,
  G and B over the pixels below the AWB level and the luminance per zone,
  builds each zone's gain as the target over the zone mean with a reciprocal
  table as soon as the zone is complete, and at the end of frame copies the
  results into the hidden one of two result banks. The banks swap at the
  frame's frame-done event, so software always reads a completed frame.
* **out** converts to YUV, averages chroma over 2 x 2, and writes Y and UV
  rows in bursts of up to 256 bytes that never cross 4 KB. A CRC-32 of each
  plane's bytes goes to the register file with the frame's last response.
* **regs and ctrl** hold the shadow set, the two contexts and the tables, run
  the frame sequencer, the frame watchdog and the abort, keep the error log
  and drive ``irq``. A frame is done when its output and reference writes
  have their responses and its statistics are stored.
* **bus watchers** time every VALID that waits for READY and every
  outstanding response on both masters, so a hung slave raises ``irq`` within
  one input line time.

HDR sample
----------

The sample has a 4-bit exponent, an 11-bit mantissa with a hidden one and a
2-bit class. Binades 1 to 15 cover 32 to 2^20 with 12 significant bits.
Exponent 0 spends 128 codes on 0 to 1 in steps of 2^-7 and the other 1,920
on 80 segments of 24 codes from 1 to 32, each about a sixteenth of an octave
wide, so that rounding costs at most 0.093 % of a value from 1 up. A constant
table holds each segment's base and step, the decode is a base plus a
product, and one encoder and one decoder block serve every unit. In storage the
head (exponent and class) sits under a 5-bit SEC-DED code and the mantissa
under two interleaved parity bits, placed so that no two adjacent bits share
a code. An adjacent double flip therefore always ends corrected or flagged.

The reference word in DRAM adds a 3-bit history count and five check bits to
the protected word. With the two mantissa parity bits as two of its rows,
they form one SEC-DED code over the mantissa and the history, so a single
flip anywhere in a reference word is corrected. Before this code, at 4 %
single flips about 1.6 % of reference words were flagged every frame, and
each flag cost the pixel its temporal filtering for two frames. Now only a
double flip flags a word, and the line stores still hold the protected word
unchanged.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Organization
     - Protection
   * - stagger pool
     - 57 single-port RAMs, 1920 x 36
     - two (18,12) SEC-DED codewords per word, bit interleaved
   * - fe window
     - 3 x 4 rows, single-port RAMs, 960 x 72
     - as the pool
   * - tnr, sdn and demosaic line stores
     - 2 + 4 + 4 rows, single-port RAMs, 960 x 96
     - protected word
   * - seen bits of the line stores
     - one single-port RAM per store, 960 x 26 (tnr) and 960 x 44
     - two SEC-DED codewords per word, bit interleaved
   * - tile cache
     - 4 reference rows, single-port RAMs, 960 x 156
     - (39,32) SEC-DED per reference word over the reference word, which is
       checked on arrival and again on use; a word the cache code cannot
       correct is counted at its last read
   * - DRAM reference
     - two frame buffers of one 32-bit word per pixel
     - reference word
   * - chroma row
     - one row of U and V sums, single-port RAM
     - two SEC-DED codewords per word, interleaved
   * - output burst buffers
     - 2 x 32 words of eight samples, flops
     - two (47,40) SEC-DED codewords per word, interleaved
   * - LSC grid
     - two banks, single-port RAM
     - two SEC-DED codewords per word, scrubbed without pause
   * - unit output buffers (fe, merge, tnr, sdn, demosaic, ccm, tone)
     - one FIFO per unit (two in tnr, pixels and reference words), 12 to 40
       beats as each unit chapter gives, flops
     - pairs of SEC-DED codewords per word, bit interleaved
   * - reference write buffer
     - 32 reference words, flops
     - reference word
   * - ghost, sdn, tone and noise tables
     - two banks each, flops
     - none
   * - live histogram, zone-row sums, zone gain grids
     - flops
     - none (rebuilt every frame)
   * - live zone records and two result banks (histogram, zones)
     - single-port RAMs, one 32-bit value per word
     - two (22,16) SEC-DED codewords per word, interleaved

Every RAM goes through ``da_ram_sp``, which maps an array of more than 4,096
bits onto ASAP7 fakeram macros and a smaller one onto flops. A line buffer
packs two beats into a word and alternates reads with writes, so one
single-port RAM sustains one beat per clock and never sees a read and a write
in the same cycle. RAM tables are read every frame but never rewritten by the
pipeline, so flips would pile up. The scrubber sweeps every bank over and
over, starting each sweep as the last one ends. It is pipelined: it reads
both LSC RAMs in every cycle that the fetch and the register port leave
free, checks the words a few cycles later and writes back only corrected
ones, so a sweep of the four banks takes 1,224 free cycles. A register write
to a word that the scrubber holds between read and write-back cancels that
write-back, so a scrub never restores an old value over a new one. A flip is
repaired within one sweep, which is far shorter than a frame, so a second
flip seldom meets it in the same codeword. An uncorrectable word
is fatal only in a bank that a frame in flight uses, because a bank that no
frame uses is written whole before its next use.

Flow control and rates
----------------------

Units pass beats on valid and ready through registered skid buffers, so no
ready path crosses a unit. Inside a unit the pipeline does not stall. A unit
takes a beat only while its output FIFO has room for every beat in flight, so
a line-buffer read is never held.

.. list-table::
   :header-rows: 1

   * - Point
     - Load at full input rate
     - Capacity
   * - input
     - 1 beat per clock during a line
     - 1 beat per clock
   * - after align
     - 1 merged beat per 3 clocks on average, bursts at 1 per clock
     - 1 beat per clock
   * - reference read
     - 960 beats per input line time
     - 16 bursts of 4 beats per 256-cycle latency, about 1.5 times the load
   * - reference write
     - 960 beats per input line time
     - 128-bit W channel
   * - output write
     - 720 beats per input line time (5,760 clocks)
     - 128-bit W channel at 75 % availability

The input never stalls while the pool's four spare slots cover every delay in
starting a readout and the stall behind it. With the temporal denoiser on,
the reference read of a frame starts only after the last reference write of
the frame before has its B response, and rows 0 and 1 must be fetched before
tnr can emit its first row. The merged rows that wait meanwhile are absorbed
by the pool and the 3x rate margin behind the aligner.

Elastic output buffer
~~~~~~~~~~~~~~~~~~~~~

The front end, merge, tnr, sdn, demosaic, ccm and tone units end in the same
block, ``da_elastic``. It holds a credit counter, a FIFO of protected words
and a two-entry skid buffer:

* The unit reserves a credit for every beat that it admits into its
  pipeline, and admits a beat only while ``room`` shows a free credit, that
  is while fewer credits are reserved than the FIFO has entries. A credit
  comes back when its word moves from the FIFO into the skid buffer. Every
  beat in the pipeline therefore has a free FIFO entry waiting for it, and
  the pipeline never meets a full FIFO.
* Each beat is cut into equal codewords of at most 57 data bits, taken in
  pairs. Each pair is stored as one word of two bit-interleaved SEC-DED
  codewords, so that no two adjacent stored bits share a codeword. A single
  flip or an adjacent double flip anywhere in a stored beat is therefore
  corrected, and any two flips in one codeword are flagged.
* The encoders sit between the unit's last pipeline register and the FIFO.
  The decoders sit between the FIFO read multiplexer and the skid registers,
  so the corrected beat leaves the unit from a register.
* ``idle`` is high when no credit is reserved and the skid buffer is empty.
  A clear (``ctrl_all_abort``) empties the FIFO and the skid buffer and
  returns every credit, so the block is idle in the next cycle.

.. list-table::
   :header-rows: 1

   * - Unit
     - Beat bits
     - Codeword pairs
     - Stored bits per beat
     - Depth
   * - fe
     - 361
     - 4 of (53,46)
     - 424
     - 12
   * - merge, sdn
     - 51
     - 1 of (32,26)
     - 64
     - 32, 40
   * - tnr pixels
     - 48
     - 1 of (30,24)
     - 60
     - 64
   * - tnr reference beat, pixel 0 with marks and stamp
     - 46
     - 1 of (29,23)
     - 58
     - 64
   * - tnr reference beat, pixel 1
     - 32
     - 1 of (22,16)
     - 44
     - 64
   * - demosaic, ccm
     - 170
     - 2 of (50,43)
     - 200
     - 32, 12
   * - tone
     - 86
     - 1 of (50,43)
     - 100
     - 32

Data bits beyond the beat are stored as zero and decoded like the rest. The
block reports, one cycle after a word moves into the skid buffer, whether
any codeword of it was corrected and whether any was uncorrectable. Every
unit and the output writers pass both to the register file on one common
report port, which feeds ``CNT_BUFFER_CORRECTED``. A corrected word sets
``PIXEL_CORRECTED``. An uncorrectable word sets ``BUFFER_UNCORRECTABLE``,
which is fatal and runs the normal abort. The word itself still leaves the
unit with its data as decoded. ``ctrl_all_abort`` rises two cycles after the
word was read, and the frame ends with a frame-abort event.

Configuration
-------------

Software writes a shadow set and the shadow banks of the tables and then
requests a commit. The next accepted frame start fills the next of two
contexts from the shadow set and switches the banks of the tables written
since the last commit. A frame without a commit copies the previous context,
so frame N keeps its settings while frame N + 1 starts. The shadow set stays
locked from the commit request until the frame that took it has passed the
last unit, and an abort unlocks it only if the request was already taken. At
most two frames are in flight, because a third would need a third context.

Two cameras
-----------

Two cameras can share the pipeline one whole frame at a time. The receiver
merges them frame by frame, so frames arrive in any camera order, and the
camera index on ``s_axis_tuser[3]`` names the camera of each frame. The data
path, line stores, tile cache, pool and DMAs do not change. What a frame
inherits from an earlier frame (reference frame, no-history, zone gains,
results) comes from the previous accepted frame of its own camera.

Each camera has its own shadow set, active set, commit request, busy status
and two banks of every table. The two pipeline contexts stay, and hold the
settings of the at most two frames in flight, whatever their cameras. At an
accepted frame start of camera c the register file fills the next context
from c's shadow set if c has a commit pending, or from c's active set if not.
Flop tables are held as four banks, bank 2 * camera + b, and the units index
them with ``table_bank(stamp, table)``. The LSC RAMs and the statistics
result RAMs hold the four banks in the same order.

The interfaces between units change as follows. Everything else stays.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Change
   * - ``stamp_t``
     - every beat's stamp
     - gains ``camera``, ``ref_read`` and ``ref_write``
   * - ``ctrl_align_stamp``
     - ctrl to aligner
     - ``stamp_t [CAMERAS-1:0]``, the stamp that an accepted start of each
       camera takes; the aligner keeps the entry of its start beat's camera
   * - ``align_ctrl_frame_camera``
     - aligner to ctrl
     - new, the camera index of the start beat, valid with
       ``align_ctrl_frame_start``
   * - ``regs_merge_ghost``, ``regs_sdn_lut``, ``regs_tone_lut``,
       ``regs_tnr_noise``
     - regs to units
     - ``[TABLE_BANKS-1:0]``, indexed by ``table_bank``
   * - ``ctrl_lsc_bank_in_use``
     - ctrl to front end
     - ``[TABLE_BANKS-1:0]``
   * - ``regs_lsc_req``, ``regs_stats_req``
     - regs to front end, statistics
     - ``table_req_t`` gains ``camera``, the window's camera; the LSC bank
       is 2 * camera + bank
   * - ``fault_t``
     - every fault source to regs
     - gains ``camera``, set by the aligner and the LSC table; the error log
       takes the oldest frame's camera for every other source
   * - ``stats_tone_camera``
     - statistics to tone
     - new, the camera of the frame whose gains are on
       ``stats_tone_gain_*`` and ``stats_tone_built``

The reference DMA keeps a write-error flag per camera and takes its buffers
from ``stamp.ref_read`` and ``stamp.ref_write``. The statistics unit keeps
the visible result bank of each camera, and the tone unit a next grid per
camera. The register file keeps per camera ``RESULT_FRAME``, the CRCs and
``results_valid``, and the sequencer keeps per camera the commit request,
busy, the buffer select and the no-history flag.

A camera's reference rests in DRAM while the other camera streams, and meets
the fault model once for every frame period it rests. From the second
consecutive frame of camera c on, the sequencer marks each accepted start of
c as sweeping the resting camera r, while r has the temporal denoiser on in
its active set, a reference with history and no commit pending, and passes
r's read buffer beside the stamp (``ctrl_ref_scrub``,
``ctrl_ref_scrub_buffer``). The register file hands the reference DMA both
cameras' active sets, from which it takes r's size, base and stride. The
reference DMA's scrub engine reads r's buffer in 256-byte bursts, up to eight
beside the frame's 16 reads, on the frame's ARID, and an owner queue in issue
order steers each R beat to the tile cache or to the scrubber. It decodes
every word and writes back only bursts with a corrected word, with strobes on
the corrected words. A write arbiter orders frame and scrub bursts whole at
AW and sends W beats in AW order. The sweep belongs to its frame, whose done,
and so the reads of every later frame, waits for the last scrub response. In
A B A B nothing is swept, because one rest period is within the reference
code's reach.

Four exposures
--------------

A camera may deliver four exposures in place of three. ``EXPOSURES`` in its
scalar set chooses the mode, and a commit takes it like any other setting,
so the two cameras may differ and a camera may change mode between frames.
Exposure 3 is the shortest and lags exposure 0 by D3 lines, with
D2 <= D3 <= 16. Nothing after merge changes: the HDR sample, the protected
word, the reference word and the DRAM traffic are those of three exposures.

* **align** knows the four-exposure line sequence and checks exposure 3 like
  the others. Store and forward holds 3 * D3 - D1 - D2 + 5 lines at peak, 53
  at D1 = D2 = 0 and D3 = 16, so the pool has 57 slots, the same four spares
  as before. Readout reads four slots per clock while the writer fills a
  fifth. A frame of either mode can follow a frame of the other, and the
  free list is the only state they share.
* **fe** has a fourth lane in lockstep with its own black and white levels
  and DPC rows. The lens-shading gain is still computed once. In a
  three-exposure frame the fourth lane sees no beat.
* **merge** scales exposure 3 by its own ratio. The weight cascade gains a
  stage with a knee and slope for exposure 2, and the weights still sum to
  4096. The ghost check takes every exposure with a weight. In
  three-exposure frames the fourth lane has no weight and the output is bit
  exact with the three-exposure result.

A four-exposure 3840 x 2160 frame is 16.6 million input beats, 83 % of the
input's capacity at 30 frames per second. A commit that changes
``EXPOSURES`` keeps the reference history and the zone grid, because the
merged frame is on exposure 0's scale in both modes.

RGB-IR patterns
---------------

A camera may carry an RGB-IR sensor in place of a Bayer sensor. ``PATTERN``
in its scalar set chooses Bayer, a 2x2 pattern (one R, G, B and IR pixel per
cell, G and IR on one diagonal, eight arrangements) or a 4x4 pattern (Bayer's
green checkerboard with IR on every second row and column and R and B
alternating on the rest, 16 phases). In both RGB-IR patterns the IR sites
repeat every two pixels in each direction, so the IR image is W/2 x H/2.

The mosaic stays as it is from merge to the demosaic. No unit, line store or
stage is added, and a Bayer frame passes the same stores as before.

* **fe** indexes black level and the lens-shading grid by channel, which in
  4x4 frames is R, G, B or IR. DPC keeps its eight neighbours at a distance
  of two, which hold the centre's channel everywhere but at R and B sites of
  4x4 frames. Those test and replace from the four diagonals.
* **merge** and **tnr** work pixel by pixel and do not see the pattern.
* **line stores** conceal R and B of 4x4 frames from x - 4 and x + 4, and
  every other pixel from x - 2 and x + 2.
* **sdn** drops the horizontal and vertical directions at R and B sites of
  4x4 frames.
* **demosaic** keeps the Bayer filters for Bayer frames. An RGB-IR pixel
  keeps its own channel, and each other channel comes from the nearest ring
  of its sites in the 5 x 5 window, the pair along the smaller difference
  where there are two. The result is R, G, B and an IR estimate at every
  pixel, and the IR site's own value rides in the beat as the IR plane's
  sample.
* **ccm** gains a fourth column that removes the IR leak, applied in
  RGB-IR frames only.
* **tone** maps the IR sample through an IR curve of the global curve's
  form, with its own table.
* **out** has a third writer for the IR plane beside Y and UV, with its
  own burst buffer and CRC-32, and the three share ``m_out`` by whole
  bursts.

The 4x4 tile repeats every four pixels, so the edge mirror of a 5 x 5
window would land on the other of R and B. In 4x4 frames a tap outside the
frame therefore takes its partner through the centre, and the demosaic
leaves out a candidate whose partner is not one. A commit that changes the
pattern, its phase or the CFA order gives the next frame no history, because
the reference's channels no longer line up. The controller stamps a frame
with an IR plane only when the pattern is RGB-IR and the plane is enabled,
so a Bayer frame never waits for IR writes.

Faults and abort
----------------

Stream faults, output write errors, uncorrectable words in a table in use and
uncorrectable words in an elastic buffer or an output burst buffer are
fatal. Reference read and write errors are not: a read error makes its tile
fall back to spatial filtering, and a write error makes the next frame skip
the reference. The frame watchdog, a bus timeout on either master and a bus
hang are fatal too. A fatal fault raises ``irq`` within a few cycles and
starts an abort. Units drop their data, the writers finish every burst whose address
was issued with empty strobes and collect every response, and then every frame
in flight ends with a frame-abort event. The aligner resumes at the next clean
frame start, without a reset.

The watchdog bounds each frame from its start to its frame-done, and must be
longer than a frame, so it alone would find a hung slave a frame late. Each
master therefore has its own watcher with a limit of a few thousand cycles on
every VALID waiting for READY and on the oldest outstanding response. When an
abort cannot retire a transaction within a second limit, the block sets a
sticky bus-hang status, keeps the abort running and takes no new frame until
reset.

On both AXI masters an address counts as issued from the cycle its valid
rises, and valid and payload stay until ready, through an abort too. Write
data may go with or after its address but never waits for the address
handshake, because AXI lets a slave wait for write data before it accepts the
address.

Timing rules
------------

The target is 600 MHz at the slow ASAP7 corner. Every multiply has its own
stage, no adder follows a multiplier in the same stage, and a multiply wider
than 16 x 16 is split across stages. No divide operator is used on signals.
RAM outputs are registered before deep logic. The output writers read a
burst-buffer word through the FIFO mux and decode it in one cycle, which ends
in the W register.
