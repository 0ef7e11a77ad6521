Spatial denoise
===============

The spatial denoiser is a 5 x 5 edge-preserving filter in the Bayer domain. It
looks only at the same-colour taps of the window, the centre and its eight
neighbours two rows or two columns away. For every pixel it finds the
direction of least gradient, takes the mean of the two neighbours along that
direction and moves the centre toward that mean by a strength that depends on
the centre's level. Because the taps share one colour, the filter needs no
knowledge of the CFA order. Only in 4x4 RGB-IR frames does it look at the
centre's channel and at the frame edges (see "Window and frame edges" and
"Filter").

The unit takes merged HDR samples and gives HDR samples of the same frame, two
pixels per beat. Marks pass through in place, and the start-of-frame beat
leaves with the stamp it came in with. The frame's context is taken from
``stamp.ctx`` and the physical table bank from ``table_bank(stamp, TBL_SDN)``
of the start-of-frame beat (2 * camera + bank), and both hold for the whole
frame. The bank bits come from the window's registered beat information and
the table from registers, so the four-way bank select settles while the
centre's exponent is still being computed.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock and synchronized reset
   * - ``ctrl_all_abort``
     - in
     - logic
     - drop every beat and return to idle
   * - ``sdn_ctrl_idle``
     - out
     - logic
     - no beat held and no frame open
   * - ``regs_all_frame``
     - in
     - ``frame_cfg_t [1:0]``
     - frame width per context, which sets the length of the generated rows,
       and the colour filter pattern and phase
   * - ``regs_sdn_cfg``
     - in
     - ``sdn_cfg_t [1:0]``
     - ``SDN_CTRL`` per context
   * - ``regs_sdn_lut``
     - in
     - ``sdn_lut_t [TABLE_BANKS-1:0]``
     - strength table, all four physical banks
   * - ``tnr_sdn_valid``, ``tnr_sdn_beat``, ``sdn_tnr_ready``
     - in, in, out
     - ``hdr_beat_t``
     - input beats
   * - ``sdn_dms_valid``, ``sdn_dms_beat``, ``dms_sdn_ready``
     - out, out, in
     - ``hdr_beat_t``
     - output beats
   * - ``sdn_regs_store``
     - out
     - ``store_events_t``
     - line store events, counted in ``CNT_SDN_CORRECTED``,
       ``CNT_SDN_CONCEALED`` and ``CNT_SDN_INVALID``
   * - ``sdn_regs_buffer``
     - out
     - ``ecc_status_t``
     - corrected and uncorrectable words of the elastic output buffer

Window and frame edges
----------------------

We write P(dy, dx) for the sample dy rows below and dx columns right of the
centre at column x and row y of a frame W pixels wide and H rows high. A
coordinate outside the frame is mirrored about the edge pixel, without
repeating it:

* a column x + dx < 0 becomes -(x + dx), and a column x + dx >= W becomes
  2W - 2 - (x + dx),
* rows follow the same rule with H.

Row -1 therefore reads row 1, row -2 reads row 2, row H reads row H - 2 and
row H + 1 reads row H - 3. An offset of two keeps the parity of the
coordinate. A same-colour tap therefore always mirrors to a pixel of the same
colour in Bayer and 2x2 RGB-IR frames.

In 4x4 RGB-IR frames the edge mirror can move a tap to the other of R and B.
There every tap outside the frame takes the tap of its partner through the
centre, P(-dy, -dx). Near a corner, where that partner lies outside the
frame too, the tap takes the one mirrored about the centre in each
coordinate that lies outside, P(-dy, dx) for a row outside and P(dy, -dx)
for a column outside, as in the front end. Every tap pair that
the filter uses is symmetric through the centre and holds one channel, so the
filter sees only taps of the centre's channel.

Every tap reaches the window decoded, as the class, W and L that the line
store hands out (see the line store chapter). Rows taken from the line store
are corrected or concealed there, and a concealed tap carries a W that is not
rounded to a sample. The row of the incoming beat is decoded as it arrived.
The window shifts decoded taps, so every column is decoded once, in the line
store, and the unit holds no sample decoder.

The window block ``da_window`` is shared by this unit, the demosaic and the
temporal denoiser. It holds the input skid buffer, the issue control with the
generated rows after the end of a frame, the line store, the vertical mirror
and the horizontal window. Its parameters are:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Spatial denoiser and demosaic
     - Temporal denoiser
     - Meaning
   * - ``ROWS``
     - 5
     - 3
     - window rows and columns, with ROWS - 1 stored rows
   * - ``COLUMN``
     - 0
     - 1
     - a column of the unit's own (the reference words) goes in with every
       beat that completes an output beat
   * - ``COLUMN_W``
     - 1
     - ``$bits(ref_col_t)``
     - width of that column
   * - ``COLUMN_LEAD``
     - 1
     - 4
     - cycles the unit takes to decode the column
   * - ``PAYLOAD_W``
     - 1
     - ``$bits(ref_decoded_t)``
     - decoded column, per row and lane

With every window the block gives the position of its centre in the frame
(``win_info_t`` in ``da_window_pkg``):

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``odd_row``
     - centre row is odd
   * - ``row_phase``
     - centre row mod 4
   * - ``col_phase``
     - centre column of lane 0 mod 4, so always even. Lane 1 is one more
   * - ``row_outside``
     - bit i is set when row offset dy = i - 2 lies outside the frame
   * - ``col_outside[l]``
     - bit j is set when column offset dx = j - 2 lies outside the frame,
       for the centre of lane l

A 3 x 3 window uses bits 1 to 3 of the outside fields and leaves bits 0 and
4 clear. Rows above the frame are those that the line store reports as not
valid, and rows below it are the generated rows, so the fields agree with
the taps that the vertical mirror replaced. Columns outside the frame are
known from the first and last beat of the row. The bound checker counts the
centre of every window from the marks and checks all five fields against it.

The window hands the raw column to the unit COLUMN_LEAD cycles before the
taps of the same beat leave the vertical mirror, and the unit presents it
decoded in that cycle. The window then shifts it across beside the taps,
with the same column mirroring. The window's output is a register of ROWS rows and
ROWS + 1 columns, in which lane l is centred on column ROWS / 2 + l. Synthesis
keeps only the fields and positions that a unit reads.

Filter
------

Let lin(p) be the linear value L = (W + 128) >> 8 of a tap p in units of
2^-6, as defined in "HDR sample" of the interface specification, and W(p) its
wide value, both as the line store gives them. Let C = P(0, 0), and let w be
the strength described below. Where the rules below need C as a sample (its
exponent, or the output of a bypassed pixel), C is the rounding of W(C) as in
"HDR sample", with the class of C. For every tap that is not concealed this
is the sample that came in, so a bypassed output equals it in all 17 bits.

The filter is bypassed, and the output sample is C, when any of these holds:

* ``SDN_CTRL.enable`` of the frame's context is clear,
* w = 0,
* C has class saturated, because a clipped level says nothing about the true
  level and must stay clipped,
* C has class invalid, because it carries no level to filter.

Otherwise, with c = lin(P(0, 0)), the L of the centre tap as the line store
gives it, each of the eight neighbours P(dy, dx) with dy and
dx in {-2, 0, 2}, not both zero, gives a tap value t(dy, dx). It is
lin(P(dy, dx)), or c if that neighbour has class invalid. Saturated and
concealed neighbours are used at their value.

The four directions and their tap pairs (a, b) are:

.. list-table::
   :header-rows: 1

   * - Order
     - Direction
     - a
     - b
   * - 0
     - horizontal
     - t(0, -2)
     - t(0, 2)
   * - 1
     - vertical
     - t(-2, 0)
     - t(2, 0)
   * - 2
     - diagonal down-right
     - t(-2, -2)
     - t(2, 2)
   * - 3
     - diagonal up-right
     - t(-2, 2)
     - t(2, -2)

In 4x4 RGB-IR frames an R or B centre has no same-channel tap in the
horizontal and vertical directions, so only directions 2 and 3 take part in
the choice for it. Every other centre takes all four.

The unit finds the centre's channel with ``site_channel`` from the window's
``row_phase`` and ``col_phase`` (plus the lane) and the frame's pattern and
phase. A tap outside the frame is found from ``row_outside`` and
``col_outside``, and in 4x4 frames it is swapped for its partner before the
invalid-tap rule is applied. When the partner is outside as well, only the
outside coordinate is mirrored about the centre. The choice among the four
taps of a position depends only on the registered edge flags and the
registered 4x4 flag. Whether a context holds a 4x4 pattern is kept
in a flop per context, because it selects the taps ahead of the first adders
and the settings arrive late at the unit's ports. A context is filled at
the start of its frame, long before the frame's first window reaches the
unit, so the flop is never stale for a window. The choice between the diagonals only is made
in the last compare of the gradient tree, where the least of directions 0
and 1 is passed over, so the tie rule between directions 2 and 3 is kept.

The gradient of a direction is ``g = |a - c| + |b - c|``, an exact integer.
The chosen direction has the smallest g. Among equal gradients the one with
the lower order wins. Let s = a + b of the chosen direction.

The strength w is the entry of the SDN table indexed by the exponent of C
(4 bits, 16 entries), taken from the frame's bank. For a concealed C this is
the exponent of the sample nearest to W(C), ties up, so a W just below a
power of two that rounds up takes the higher entry. The exponent is the log2
binade of the level, so entry 0 covers levels below 32 and entry e covers
2^(e + 4) to 2^(e + 5). An entry is a blend weight in units of 1/128. Entries
above 128 act as 128.

The result in units of 2^-14 is

.. code-block:: text

   v = 256 * c + w * (s - 2 * c)

which is exact. v is a convex combination of 256 * c and 128 * s, so it is
never negative and fits the 34-bit u20.14 range. The output sample is the
rounding of v as in "HDR sample" (nearest W, ties up, clamped to the largest
sample), done by ``da_sample_enc``, and it keeps the class of C, which is
valid or concealed here.

With w = 128 the centre is replaced by the mean of the two neighbours, and
w = 64 gives the [1 2 1] / 4 average along the direction. For exponents 1 and
up, L is exact and a filtered output lies on the same grid as the input. For
exponent 0, L is W rounded to a step of 2^-6, so 256 * c can differ from W(C)
by up to half that step. This is why w = 0 bypasses the filter rather than
returning the rounding of 256 * c, which could move a dark centre to the next
code.

In the pipeline a bypassed pixel takes the same path as a filtered one. Its
weight is forced to 0 and its blend starts from W(C) in place of 256 * c, so
v = W(C) and the encoder returns C. The unit therefore has no separate path
for the unfiltered centre.

Strength table
--------------

The table has 16 entries of 8 bits at ``0xA100``, one per exponent of the
centre. Its reset and init contents are 0 in every entry of every bank, so
enabling the filter has no effect until software loads strengths. A table
suited to the sensor falls with the exponent, because shot noise relative to
the level falls with the level.

Flow and latency
----------------

A frame passes through a four-row line store. The output of row y leaves
once the beats of row y + 2 are in. After the end-of-frame beat the unit
generates two rows of its own, ``FRAME_SIZE.width / 2`` beats each, which
are not stored, to emit rows H - 2 and H - 1. The unit takes no beat while
it generates them, which holds the next frame back for W + 2 cycles.
Within a row the unit takes one beat per cycle. It leaves one idle cycle
after every end-of-line beat, in which the last beat of the row leaves.

The unit takes a beat only while its elastic output buffer has room for every
beat in flight. The window issues a beat only while the buffer shows a free
credit and reserves one for every window that leaves the unit. A credit comes
back LINE_STORE_LAT + 20 cycles after it was taken, 28 with the present line
store, and the FIFO has 32 entries of protected beats. A free output
therefore never slows the input. The unit refuses to elaborate with a buffer
shallower than the credit loop.

The latency from the cycle in which an input beat is taken to the cycle in
which the output beat that it completes is valid, with the output ready, is
LINE_STORE_LAT + 21 cycles, 29 with the present line store. Output beat
(y, b) is completed by input beat (y + 2, b + 1), and the last beat of a row
by the last beat of row y + 2, one cycle later.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - input skid buffer
     - 1
   * - issue register
     - 1
   * - line store, with the tap decode
     - 8 (``LINE_STORE_LAT``)
   * - vertical mirror
     - 1
   * - horizontal window
     - 1
   * - filter
     - 8
   * - rounding
     - 7 (``SAMPLE_ENC_LAT``)
   * - output FIFO and skid buffer
     - 2

While ``ctrl_all_abort`` is high the unit drops every beat, clears its skid
buffers, FIFO, window and line store, and takes nothing. ``sdn_ctrl_idle``
is high in the cycle after the abort has been high for one cycle, and
otherwise whenever no frame is open and no beat is held.

Verification
------------

The unit testbench (``make test_spatial``) checks the denoiser, demosaic and
colour correction against its own reference, at full rate, with gaps and
stalls, and with stalls and line-store flips. For the strength table by
camera, eight frames of random camera run back to back. Each frame's
strengths go into its own physical bank, and the same bank of the other
camera, which no frame in flight uses, is filled with random strengths, so
a frame that ignores the camera differs from the reference.

The RGB-IR frames are four 2x2 frames of random phase and 16 4x4 frames, one
of each phase, whose heights of 16 to 22 rows end in every row of the tile.
In the 4x4 frames the R and B sites within two pixels of an edge take random
classes, so the partner taps meet saturated, concealed and invalid pixels
at all four edges. The reference takes the partner tap and the diagonal rule
from the tile itself, not from ``site_channel``.

Every 4x4 frame has centres within two pixels of two edges, where a diagonal
tap and its partner both lie outside. The reference counts these corner taps
of the denoiser, the demosaic candidates at a corner that take their
partner's tap and those that are left out because the partner is outside
too. The test fails if any of the three counts is zero. A denoiser that
always takes the partner, or a demosaic that keeps a candidate whose partner
is outside, fails the comparison with the reference.
