Temporal denoiser
=================

The temporal denoiser sits between the merge and the spatial denoiser. It
blends every pixel of the current frame with the same pixel of the reference
frame that the previous frame left in DRAM, by a weight that falls with the
motion seen in a 3x3 window and grows with the number of still frames the
pixel has already averaged. The result goes on to the spatial denoiser and,
with its new history count, back to the reference DMA as the next reference
frame.

The unit moves two pixels per clock. Its 3x3 window over the current frame
comes from a two-row protected line store, and the matching 3x3 window over
the reference frame comes from the reference DMA as one column of three
reference words per pixel. Both windows are built by the same window block
as those of the spatial denoiser and the demosaic, with three rows. The frame's context is ``stamp.ctx`` and the
noise table bank is the physical bank ``table_bank(stamp, TBL_NOISE)`` of the
sof beat (2 * camera + bank), held in a register from S1 and read into the
S2 register.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``BUFFER_DEPTH``
     - parameter
     - int
     - entries of each elastic output buffer (40 by default)
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock and synchronized reset
   * - ``ctrl_all_abort``
     - in
     - logic
     - drop every beat and return to idle
   * - ``tnr_ctrl_idle``
     - out
     - logic
     - no beat held
   * - ``regs_all_frame``
     - in
     - ``frame_cfg_t [1:0]``
     - frame size per context
   * - ``regs_tnr_cfg``
     - in
     - ``tnr_cfg_t [1:0]``
     - enable, HMAX, T0 and slope per context
   * - ``regs_tnr_noise``
     - in
     - ``noise_lut_t [TABLE_BANKS-1:0]``
     - noise table, all four physical banks
   * - ``merge_tnr_valid``, ``merge_tnr_beat``, ``tnr_merge_ready``
     - in, in, out
     - ``hdr_beat_t``
     - current frame
   * - ``tnr_sdn_valid``, ``tnr_sdn_beat``, ``sdn_tnr_ready``
     - out, out, in
     - ``hdr_beat_t``
     - filtered frame
   * - ``ref_tnr_valid``, ``ref_tnr_col``, ``tnr_ref_col_ready``
     - in, in, out
     - ``ref_col_t``
     - reference columns, one per output beat
   * - ``tnr_ref_valid``, ``tnr_ref_beat``, ``ref_tnr_ready``
     - out, out, in
     - ``ref_beat_t``
     - new reference words, one beat per output beat
   * - ``tnr_regs_store``
     - out
     - ``store_events_t``
     - line-store events per cycle
   * - ``tnr_regs_ref``
     - out
     - ``ref_events_t``
     - corrected and flagged reference words per cycle
   * - ``tnr_regs_buffer``
     - out
     - ``buffer_events_t``
     - corrected beats and the uncorrectable flag of the elastic output buffers

Window
------

Output pixel (x, y) sees the current taps C(dx, dy) and the reference taps
R(dx, dy) at (x + dx, y + dy) for dx, dy in -1, 0, 1. A coordinate outside
the frame is mirrored about the edge pixel: -1 becomes 1 and W becomes
W - 2 (likewise for rows), so a mirrored tap keeps its CFA colour. The
current taps come from the line store, which conceals a stored pixel that it
cannot read, as the line-store chapter describes, and arrive decoded. A
concealed current tap carries a W that is not rounded to a sample. The
reference DMA mirrors rows, and the unit mirrors columns of both windows
alike.

Each reference tap is decoded as a reference word: sample R, history h and
the flags of "Reference word" in the interface specification. The unit
decodes every column once, as it enters the window, with one reference-word
decoder and one sample decoder per row and lane. The decoded taps then shift
across the window like the current ones. A reference
tap is good when its column entry is ``usable`` (the frame uses the
reference, its tile did not fall back and the tile cache could read it), the
word is neither broken nor flagged, and its class is not invalid. A word
whose head, mantissa or history was corrected is used as corrected.

A current tap is invalid when its class is invalid, whether it was stored
so or the line store found no serving neighbour to conceal it from. Column
entries of a frame that does not use the reference are zero and not usable,
so no reference tap of such a frame is good.

Arithmetic
----------

All quantities are unsigned integers unless stated, and every division by a
power of two is a floor. L(s) is the u20.6 value and W(s) the u20.14 value
of sample s (interface specification, "HDR sample"). The centre taps are
C = C(0, 0) and R = R(0, 0). cfg is ``regs_tnr_cfg`` of the frame's context
and NOISE the frame's noise bank.

Motion
~~~~~~

A tap pair takes part in the motion measure when its reference tap is good
and its current tap is not invalid. Over the n pairs that take part:

.. code-block:: text

   SAD = sum of |L(C(dx,dy)) - L(R(dx,dy))|
   Q   = min((SAD * RECIP[n]) >> 20, 65535)         mean difference, quarter units
   k   = position of the leading one of L(C), 0 when L(C) = 0
   M   = min((Q * NOISE[k]) >> 12, 65535)           motion

   RECIP[0 .. 9] = 0, 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192, 7282

A bad reference tap therefore never enters the motion measure of any pixel,
and the mean is taken over the remaining taps. SAD can be held in 24 bits
with saturation, because Q saturates for every n once SAD reaches 2^24.

Weight and history
~~~~~~~~~~~~~~~~~~

The pixel may blend (A set) when all of these hold: ``cfg.enable``, R good,
the class of R is not saturated, and the class of C is valid or concealed.
With H = min(h of R, cfg.hist_max):

.. code-block:: text

   ramp  = (M <= T0) ? 256 : 256 - min(((M - T0) * SLOPE) >> 8, 256)
   cap   = (256 * H) / (H + 1)                      a table of 8 constants
   w     = A ? min(ramp, cap) : 0                   u0.8
   h_new = (A && M <= T0) ? min(H + 1, cfg.hist_max) : min(1, cfg.hist_max)

with T0 = ``cfg.still`` and SLOPE = ``cfg.slope``. The history count is the
number of frames that the new reference word holds. A pixel that does not
blend as still (motion, a bad reference word, a fallback tile, a frame
without reference) holds only its own frame and is written with history 1,
so the next still frame blends it at a cap of 1/2, and no second frame with
weight zero follows a reset. The history saturates at ``cfg.hist_max``
(at most 7), so the weight saturates at HMAX / (HMAX + 1). With HMAX = 0
every history is 0 and the unit passes every pixel unchanged.

Output
~~~~~~

.. code-block:: text

   v   = (W(C) * (256 - w) + W(R) * w + 128) >> 8     u20.14
   out = the sample nearest to v, class of C

With w = 0 the value v is W(C), so ``out`` is C itself, class included, for
every tap that is not concealed, and the rounding of W(C) for a concealed
one. The pipeline takes this path for every pixel and has no separate one for
w = 0.

The new reference word is ``out`` with h_new, encoded by the
reference-word encoder. It is sent for every output pixel, also when w = 0.

The weight is zero and the history restarts at one wherever the reference
word was flagged or broken or its entry is not usable, over every pixel of a
fallback tile, and over every pixel of a frame that does not use the
reference (interface specification, "Reference frames"). Such a frame still
writes its reference frame, so that the next frame can use it.

Events
------

Each reference word is counted once, when it is the centre tap R and its
column entry is ``usable``: a word with a corrected head, mantissa or
history in ``CNT_REF_CORRECTED`` (cause ``PIXEL_CORRECTED``), a broken or
flagged word in ``CNT_REF_FLAGGED`` (cause ``PIXEL_LOST``). A broken or
flagged word is counted as such even when part of it was corrected, so no
word counts in both. ``tnr_regs_ref`` carries at most two of each kind per
cycle. Words of unusable entries, and the rows above and below the centre,
are not counted here. A word that the tile-cache code could not correct
comes with its entry not usable and is counted by the reference DMA.

Line-store events count as in the line-store chapter, in
``CNT_TNR_CORRECTED``, ``CNT_TNR_CONCEALED`` and ``CNT_TNR_INVALID``. The
elastic output buffers report on ``tnr_regs_buffer``. Its corrected count
holds one for a popped pixel beat with a corrected codeword and one for a
popped reference beat with a corrected codeword in either half, so it reaches
two when both pop in the same cycle. The uncorrectable flag is the OR of all
three buffers.

Flow and latency
----------------

The unit emits output row y when input row y + 1 has arrived, and row H - 1
after the end of the frame, from a flushed row of ``FRAME_SIZE.width / 2``
beats that is not stored. The unit takes no input beat while it flushes.
Within a row it takes one beat per cycle, and it leaves one idle cycle after
every end-of-line beat, in which the last output beat of the row leaves.

For every output beat the unit takes one reference column from the
reference DMA, in raster order, and sends one reference beat back. Input row
0 takes no column. From input row 1 on, input beat (y + 1, b) goes in
together with the column of output beat (y, b), and flushed beat b together
with the column of output beat (H - 1, b). An input beat therefore waits
until that column is there. The column travels beside the beat for as long
as the line store holds the beat, less the four cycles of its decode, so the
decoded column and the current taps of the same beat enter the horizontal
window together. The unit holds no column apart from its input skid buffer
and this delay.
Output beat (y, b) is completed by input beat (y + 1, b + 1), and the last
beat of a row by the last beat of row y + 1.

The decode takes one cycle for the reference-word decoders and
``SAMPLE_DEC_LAT`` (3) for the sample decoders. The reference-word decoder
ends at a register, because its syndrome, column compare and correction fill
most of a cycle. The good, trusted and saturated flags and the reference
events are formed from that register in the first cycle of the sample
decoder, beside its table lookup.

The unit takes a beat only while the elastic output buffers of both streams
(pixels and reference words) have a free credit. It reserves one in each for
every beat that will leave the unit, so the pipeline never stalls inside.
The reference stream is held in two buffers that move in lockstep, one with
the mark, stamp and word of pixel 0 and one with the word of pixel 1, which
keeps each of them within the 4,096 bits that synthesis builds as one memory.
A credit comes back LINE_STORE_LAT + 29 cycles after it was taken, 37 with
the present line store. With 40 entries a free output therefore never slows
the input. The unit refuses to elaborate with buffers shallower than the
credit loop, and the unit testbench checks that no credit stall happens with
free outputs. The latency from the cycle in
which an input beat is taken to the cycle in which the output beat it
completes is valid, with the output ready, is LINE_STORE_LAT + 30 cycles, 38
with the present line store.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - input skid buffer
     - 1
   * - issue register
     - 1
   * - line store, with the decode of the current taps
     - 8 (``LINE_STORE_LAT``)
   * - vertical mirror, beside the last cycle of the column decode
     - 1
   * - horizontal window
     - 1
   * - motion, weight and blend
     - 16
   * - sample encode
     - 7 (``SAMPLE_ENC_LAT``)
   * - new reference word
     - 1
   * - output FIFO and skid buffer
     - 2

Both output streams leave the same pipeline stage together, so the pixel
beat and the reference beat of one output position carry the same mark and
stamp. They are handed over independently, and either may run ahead of the
other by up to ``BUFFER_DEPTH`` beats.

The unit runs the same pipeline for a frame with ``cfg.enable`` clear. Every
weight is then zero, every output pixel equals its input and every new
history is min(1, HMAX). Its reference beats are still sent, and the reference DMA
discards them.

While ``ctrl_all_abort`` is high the unit drops every beat, clears its skid
buffers, pipeline, line store and both output buffers, and takes nothing.
``tnr_ctrl_idle`` is high in the cycle after the abort has been high for one
cycle, and otherwise whenever no frame is open and no beat or column is
held. The first beat after an abort must start a frame.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``da_tnr``
     - the window, the reference-word and sample decoders of the columns,
       reference events, the blend, the reference-word encoders and the
       elastic output buffers
   * - ``da_window``
     - input and column skid buffers, issue control and flushed row, the
       two-row line store, column delay, vertical mirror, horizontal window
       with column mirroring (shared with the spatial denoiser and the
       demosaic)
   * - ``da_tnr_blend``
     - motion, ramp, cap, weight and blend for both lanes, and the sample
       encoders
   * - ``da_tnr_pkg``
     - decoded column and window types

Every multiply has its own stage and takes operands of at most 16 bits. SAD
times RECIP is split into two 12 x 16 products on the halves of SAD (n = 1
takes a shift), and each wide value of the blend is split into two 16-bit
parts and a 2-bit part, each multiplied by the 9-bit weight.

Fallback and recovery under faults
----------------------------------

A pixel whose reference word is lost blends with weight zero and restarts
its history at one. This covers a flagged or broken word, a word that the
tile cache could not read and every pixel of a fallback tile. The next
still frame blends it again at a cap of 1/2. A current tap that a line
store conceals passes its error on to the output and, through the motion
measure, to the weight and history of the pixels whose window holds it.

We measured what these responses cost with the model alone, on the scene,
settings, frame count, flip rates and DRAM draws of
``resilience_all_units_4pct`` and ``resilience_all_units_1pct`` (top-level
testbench, "Every unit on"). Every figure below comes from one command:

.. code-block:: text

   make BUILD=<build folder> model-resilience

It runs ``model_resilience --report``. Single cases run with other arguments
in ``MODEL_RESILIENCE_ARGS`` (``--rate 1``, ``--seed N`` or ``--seeds
1-10``, ``--release``, ``--error-tiles``, ``--off`` with a list of sources,
and ``--split``). The program draws the scene and the DRAM flips from the
test's own random sequence, so a seed gives the same frames and DRAM flips
as the test. Every stored word in use of the three line stores and of the
tile cache draws once per frame, a single flip at F1 and an adjacent double
at F2. The flip is armed at a time spread evenly over a frame of H + D2 rows
and lands on the next row written into its word, so every read of that row
sees it, as in the RAM models of the testbench. The pool, front-end window,
chroma row, table and statistics words are left out, because their
interleaved pair codes correct every single and adjacent double flip at
these rates. MRED is taken per plane over the nine frames after the first
injected one, against the model without flips under the same rules. The
release 1.0 rules are the (8,4) history code with mantissa parity only,
history reset to 0, tile-cache failures kept usable and stored invalid
pixels serving as neighbours, with HMAX 4 in both.

.. list-table::
   :header-rows: 1

   * - Rules
     - F1, F2
     - Seed
     - Y
     - U
     - V
   * - specification
     - 4 %, 0.08 %
     - default (829183652)
     - 0.156 %
     - 0.012 %
     - 0.014 %
   * - specification
     - 4 %, 0.08 %
     - 1 to 10
     - 0.053 % to 0.112 %
     - 0.007 % to 0.016 %
     - 0.005 % to 0.014 %
   * - specification
     - 1 %, 0.02 %
     - default (4171340049)
     - 0.020 %
     - 0.004 %
     - 0.002 %
   * - specification
     - 1 %, 0.02 %
     - 1 to 10
     - 0.009 % to 0.037 %
     - 0.001 % to 0.008 %
     - 0.001 % to 0.004 %
   * - release 1.0
     - 4 %, 0.08 %
     - default (829183652)
     - 1.034 %
     - 0.086 %
     - 0.089 %
   * - release 1.0
     - 4 %, 0.08 %
     - 1 to 10
     - 0.837 % to 1.066 %
     - 0.078 % to 0.097 %
     - 0.077 % to 0.095 %
   * - release 1.0
     - 1 %, 0.02 %
     - default (4171340049)
     - 0.289 %
     - 0.030 %
     - 0.027 %
   * - release 1.0
     - 1 %, 0.02 %
     - 1 to 10
     - 0.241 % to 0.401 %
     - 0.026 % to 0.033 %
     - 0.022 % to 0.033 %

The release 1.0 rows lie close to what the testbench measured on the design
of that release, which checks the program. With the rules of the
specification, Y, U and V stay below the 0.5 % of the requirement at
F1 = 4 % in every seed we ran.

To split the Y MRED at F1 = 4 % by source we removed, in turn, the flips
whose code leaves the source behind, and ran the same draws again. A flagged
word is a DRAM flip that leaves the word flagged or a cache flip that the
cache code cannot correct. A fallback tile is a DRAM flip that breaks the
head. Concealment is a line-store flip that leaves the pixel not good. What
remains when all three are removed are the flips that the codes correct.

.. list-table::
   :header-rows: 1

   * - Flips removed
     - Specification, default seed
     - Specification, seeds 1 to 10, mean
     - Release 1.0, default seed
     - Release 1.0, seeds 1 to 10, mean
   * - none
     - 0.156 %
     - 0.079 %
     - 1.034 %
     - 0.979 %
   * - flagged words
     - 0.135 %
     - 0.061 %
     - 0.315 %
     - 0.203 %
   * - of them, flagged DRAM words
     - 0.137 %
     - 0.064 %
     - 0.317 %
     - 0.207 %
   * - of them, cache failures
     - 0.154 %
     - 0.075 %
     - 1.032 %
     - 0.976 %
   * - fallback tiles
     - 0.156 %
     - 0.079 %
     - 0.918 %
     - 0.879 %
   * - line-store concealment
     - 0.021 %
     - 0.019 %
     - 0.910 %
     - 0.934 %
   * - of them, temporal store
     - 0.051 %
     - 0.058 %
     - 0.935 %
     - 0.966 %
   * - of them, spatial store
     - 0.139 %
     - 0.053 %
     - 1.019 %
     - 0.958 %
   * - of them, demosaic store
     - 0.146 %
     - 0.065 %
     - 1.025 %
     - 0.967 %
   * - all three
     - 0.000 %
     - 0.000 %
     - 0.000 %
     - 0.000 %

Under the release 1.0 rules every mantissa flip flagged its word, and the
flagged words gave most of the error. The code of the specification corrects
every single flip, so only adjacent doubles in the mantissa-and-history code
flag a word (54 counts of ``CNT_REF_FLAGGED`` at the default seed against
2,163). No head breaks under this fault model, so no tile falls back.
Line-store concealment is then the largest source, most of it in the
temporal store at the default seed and spread over the three stores over
seeds 1 to 10. Corrected flips change no output. At the default seed 0.117 %
of the 0.156 % comes from samples whose fault-free Y code is below 64, in
the dark corner of the scene.

The two tile rules give the same MRED under the rules of the specification,
because no word arrives broken. With the release 1.0 word, where an adjacent
double flip in the history code broke a word, letting a broken word cost
only its own pixel lowered the mean Y MRED over seeds 1 to 10 from 0.979 %
to 0.886 % (``--release --error-tiles``).

Verification
------------

``dv/checkers/da_tnr_checker.sv`` is bound into every ``da_tnr``. It asserts
that every handshake holds its beat until taken, that the weight is zero
wherever the centre reference word is flagged, broken or not usable, that a
pixel that does not blend as still leaves with history min(1, HMAX), that no
history exceeds HMAX, that every issued output beat takes exactly one column
whose mark matches it, and that when the unit is idle it has sent as many
pixel beats and as many reference beats as it took columns. It also asserts
that no beat is issued without a credit or in the idle cycle after a row,
and that no column reaches the window while the last beat of a row waits
there.

The unit testbench (``make test_tnr``) checks every pixel beat and every
reference beat against its own reference of the arithmetic above. The
reference frame of each frame is the one the frame before wrote, so the
history builds up as in the system. The sequence covers a still scene over
18 frames up to the cap of HMAX = 7, a threshold met exactly, moving edges,
HMAX = 0, random settings and noise tables, reference words with one flipped
bit or two (corrected, flagged and broken words), words that the tile cache
could not correct, fallback tiles, every class in both frames, a disabled
frame, a frame without reference, frames whose every tile fell back, an
abort and a reset part way through a frame, and widths 64 to 128. Before the
frames, the testbench checks its own reference codec against the rules of
"Reference word" for every single and double flip of 64 random words, and
each run must draw at least one corrected, one flagged and one broken word.
The reference events are compared with the reference, and no line-store or
buffer event may appear until a last run flips output-buffer words on
purpose, in which every corrected pixel beat and reference beat must count
once.

.. list-table::
   :header-rows: 1

   * - Run
     - Input gaps
     - Column gaps
     - Pixel stalls
     - Reference stalls
     - Also
   * - ``plain``
     - 0 %
     - 0 %
     - 0 %
     - 0 %
     - no credit stall allowed
   * - ``gaps``
     - 30 %
     - 40 %
     - 40 %
     - 50 %
     -
   * - ``wide``
     - 5 %
     - 5 %
     - 10 %
     - 10 %
     - three frames 3840 pixels wide

Noise table defaults
--------------------

The default table, written by the init engine into both banks, models a read
noise of 4 and a shot noise of one linear unit per unit:
entry k is round(16384 / sqrt(16 + 2^(k - 6))), clamped to 65535. With the
reset values T0 = 32 and SLOPE = 0x0800, a pixel is still while the mean
difference of its window stays below two sigma, and the weight falls to zero
at four sigma.
