Line store
==========

The line store is the protected row buffer behind the spatial denoiser and
the demosaic, which use four rows, and the temporal denoiser, which uses two.
For every beat that goes in, the same beat comes out a fixed number
of cycles later together with the same column of the ROWS rows above it. The
stored rows are kept as protected words, so a flip in a RAM is corrected in
the head or hidden by concealment before a filter sees it.

Every pixel leaves the store decoded, as a tap that holds its class, its
wide value W and its linear value L (see "HDR sample" in the interface
specification). Each stored pixel is decoded once per read, by one decoder
per lane and row, and the units behind the store take the decoded taps and
decode nothing themselves.

A beat carries two horizontally adjacent pixels, pixel 0 on the left. Rows
are in raster order. The store has no backpressure and takes at most one
beat per cycle, with gaps of any length between beats.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``ROWS``
     - parameter
     - int
     - rows kept above the current one (4 by default)
   * - ``SIDE_W``
     - parameter
     - int
     - width of ``in_side``
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock and synchronized reset
   * - ``clear``
     - in
     - logic
     - abort: drop every beat in flight and every stored row
   * - ``in_valid``
     - in
     - logic
     - a beat is present
   * - ``in_px``
     - in
     - ``hdr_t [1:0]``
     - the two pixels of the beat
   * - ``in_side``
     - in
     - ``[SIDE_W-1:0]``
     - caller's data, returned with the beat
   * - ``in_sof``
     - in
     - logic
     - first beat of a frame
   * - ``in_eol``
     - in
     - logic
     - last beat of a row
   * - ``in_store``
     - in
     - logic
     - keep this row (low for the rows a unit generates after the frame)
   * - ``in_frame``
     - in
     - ``frame_cfg_t``
     - configuration of the beat's frame, of which the store reads the width,
       ``pattern`` and ``phase``
   * - ``out_valid``
     - out
     - logic
     - a beat is present
   * - ``out_tap``
     - out
     - ``tap_t [ROWS:0][1:0]``
     - ``[0]`` is the input beat, decoded, ``[i]`` the same beat position
       i rows above, corrected or concealed
   * - ``out_row_valid``
     - out
     - ``[ROWS:0]``
     - ``[i]`` is set when row i above is a stored row of this frame, and
       ``[0]`` is always set
   * - ``out_side``
     - out
     - ``[SIDE_W-1:0]``
     - ``in_side`` of the beat
   * - ``out_events``
     - out
     - ``store_events_t``
     - increments of the corrected, concealed and invalid counts

Rows and frames
---------------

A row ends with the beat that has ``in_eol`` set, and the next beat starts
the next row. The beat with ``in_sof`` set starts a frame, and from then on
no row before it counts as a row of the frame. A unit that must emit its last
rows after the frame sends further rows with ``in_store`` low. Those rows
come out like any other, with the stored rows above them, but are not kept.
They still take their place in the order of rows, so in the row after one of
them the row directly above is not valid while the rows above that are.

``out_row_valid[i]`` is therefore set when the row i rows above the current
one exists in this frame and was sent with ``in_store`` high. Where it is
clear, ``out_tap[i]`` is zero and the row counts no events.

A tap (``tap_t`` in ``da_pkg``) has three fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Type
     - Meaning
   * - ``cls``
     - ``px_class_e``
     - class of the pixel
   * - ``wide``
     - ``wide_t``
     - W, u20.14
   * - ``lin``
     - ``lin_t``
     - L = (W + 128) >> 8, u20.6

The input beat's taps (``out_tap[0]``) are the decoded input pixels with
their classes as they came in.

The caller must keep these rules, which the bound checker asserts:

* every row has an even number of beats, from 4 to 1920,
* every row of a frame has ``in_frame.width / 2`` beats, flushed rows
  included,
* ``in_store`` is the same on every beat of a row.

The store needs the row length two beats before the row ends (see Storage),
and takes it from the width, not from ``in_eol``.

Storage
-------

Each of the ROWS rows is held in its own single-port RAM of 960 words of 96
bits. Rows rotate through the RAMs in order, starting with RAM 0 after reset
or ``clear``, and a new row is written to the RAM that held the oldest one.
A word holds beats 2p and 2p + 1 of a row as four protected words, encoded as
in "Protected word" of the interface specification.

.. list-table::
   :header-rows: 1

   * - Word bits
     - Content
   * - 23 to 0
     - beat 2p, pixel 0
   * - 47 to 24
     - beat 2p, pixel 1
   * - 71 to 48
     - beat 2p + 1, pixel 0
   * - 95 to 72
     - beat 2p + 1, pixel 1

No RAM is read and written in the same cycle. Beat b of a row accesses the
RAMs as follows:

* an even beat b = 2p reads word p + 1 of every RAM, which holds the pixels
  two beats ahead of it and of the odd beat after it (no read when p + 1 is
  960),
* the even beat before the last one of a row reads word 0 of every RAM but
  the one of its own row, in place of word p + 1, for the first two beats of
  the next row,
* an odd beat b = 2p + 1 writes word p into the RAM of its row, if the row is
  stored.

The RAM of the row being written is not read for the next row. Its word 0
is taken from a copy kept in flops when beat 1 wrote it, which the
second-last beat must find complete, so rows must be at least four beats
long. A flip in word 0 of the row directly above therefore first shows in
the row after next, while a flip in any other word shows from the next read
of that word.

The seen bits of the Events section are kept in one more single-port RAM of
960 words. Seen word p holds beats 2p and 2p + 1 of the rows in all ROWS
RAMs as two SEC-DED codewords of 4 x ROWS data bits each, bit-interleaved as
``da_ecc_pair_enc`` does. Codeword a holds beat 2p and codeword b beat
2p + 1. Data bit 4r + 2l of either is the corrected bit and data bit
4r + 2l + 1 the lost bit of lane l of the row in RAM r. The word is 44 bits
wide with four rows and 26 bits with two.

The RAM wrapper builds the seen RAM from 256 x 32 macros, two columns of four
with four rows and one column of four with two. With four rows the last 20
bits of the second column hold nothing. Adjacent bits of the seen word always
belong to different codewords, so an adjacent double flip, also one that
spans both columns, is one flip in each codeword.

The seen RAM follows the same schedule of even reads and odd writes:

* an even beat b = 2p reads seen word p,
* in stage 3 that beat sets the corrected bit of each pixel that its reads
  of word p found good with a corrected head and the lost bit of each pixel
  they found not good, clears both bits of the RAM that its own row
  overwrites and of every RAM whose row is not valid, and queues the new
  word,
* an odd beat writes the oldest queued word.

At most two words wait in the queue. The newest one is also forwarded to the
next even beat when it reads the same word, which can happen in short rows
sent without gaps, where a word is read again before its new value is
written. A seen
word in which either codeword is uncorrectable reads as all clear.

Correction and concealment
--------------------------

Every stored pixel is decoded with the protected-word decoder. A pixel is
good when neither ``head_fail`` nor ``mantissa_fail`` is set, and a corrected
head still counts as good. A good pixel comes out with its head corrected,
its class as it was stored, and the W and L of its exponent and mantissa.

A pixel that is not good is concealed from its neighbours of the same colour
in the same stored row, at x - 2 and x + 2. These are the same pixel of the
previous and of the next beat. A neighbour serves when it is good and its
stored class is valid, saturated or concealed. A stored invalid pixel holds
no value (W = 0) and never serves. A saturated neighbour serves with its
clipped value and a concealed one with the value it was given, because both
are the best estimate the row holds. In the first beat of a row, x - 2 is replaced
by x + 2, and in the last beat, x + 2 by x - 2.

In 4x4 RGB-IR frames the neighbours of an R or B pixel are at x - 4 and
x + 4 (the same lane two beats before and after), because x +- 2 holds the
other of R and B. A neighbour outside the row is replaced by the one on the
other side: in the first two beats of a row x - 4 by x + 4, and in the last
two beats x + 4 by x - 4. G and IR pixels keep x +- 2. The channel comes
from the row number, the column and the frame's ``PATTERN`` through
``site_channel``, and the pattern from the frame's context (``stamp.ctx``).

The store counts rows from the beat with ``in_sof``, which is row 0, and
takes the channel of a stored pixel from that count minus its distance, mod
4, and from column 2b + l mod 4 for beat b and lane l. Generated rows are
counted too, so the count stays right while a unit flushes. The pattern and
phase come from ``in_frame``, which the window takes from the frame's
context. Bayer and 2x2 RGB-IR frames keep x - 2 and x + 2 for every pixel.

The concealed value is formed in W and is not rounded to a sample:

.. list-table::
   :header-rows: 1

   * - Serving neighbours
     - W of the output
     - Class
   * - both
     - (W(left) + W(right)) >> 1
     - concealed
   * - one
     - W of that neighbour
     - concealed
   * - none
     - 0
     - invalid

L of a concealed or invalid pixel is (W + 128) >> 8 of the W in the table.
A pixel at a row end whose mirrored neighbours coincide takes that
neighbour's value. The neighbours' own classes do not pass to the output.

Events
------

Every stored pixel is read once by each of the rows below it that the
store serves, at distances 1 to ROWS. Each read corrects and conceals as the
section above says. A read finds a pixel clean when the decoder reports
neither a corrected head nor a failure.

Each stored pixel counts at most once per frame as corrected and at most
once as lost, concealed or invalid, at the first of its reads that finds it
so. A read that finds the pixel good with a corrected head counts it as
corrected unless it already counted as corrected. A read that finds it not
good counts it as concealed or invalid, by its neighbours at that read,
unless it already counted as lost. A flip that lands in a RAM word after
some reads of it is therefore counted at the next read that sees it, and a
pixel counted as corrected that a later flip makes unreadable counts again
as concealed or invalid, which sets ``PIXEL_LOST``.

.. list-table::
   :header-rows: 1

   * - Count
     - Pixel at the counting read
   * - corrected
     - good, with the head corrected
   * - concealed
     - not good, at least one serving neighbour
   * - invalid
     - not good, no serving neighbour

The store keeps two seen bits per stored pixel for this, a corrected bit and
a lost bit. The seen bits are
held in a RAM of their own under bit-interleaved SEC-DED pairs, so a single
or adjacent double flip there is corrected and changes no count. Corrections
of seen bits are not counted anywhere. A seen word that is uncorrectable is
taken as all clear, so its pixels may count again.

Nothing counts where ``out_row_valid[i]`` is clear, so the rows after a row
sent with ``in_store`` low read nothing, and the last stored rows of a frame
are read, and counted, only by the rows that follow them in that frame.

A beat counts at most ROWS of each kind per lane. Its counts appear in
``out_events`` in the cycle after its ``out_valid``, and are zero in every
other cycle.

Latency and abort
-----------------

A beat comes out exactly ``LINE_STORE_LAT`` cycles after the cycle in which
``in_valid`` is high, whatever the gaps around it. The constant is kept in
``da_pkg`` for the callers and equals SAMPLE_DEC_LAT + 5, which is 8 cycles
with the present decoder.

Each row has one ``da_sample_dec`` per lane, and so does the input beat. In
every beat the decoder of a stored row takes the pixel two beats ahead, and
in the last two beats of a row it takes pixels 0 and 1 of the next row,
which no neighbour rule of those beats reads. A delay line of four beats
behind the decoder then holds the next pixel, the pixel itself, the previous
one and the one two beats back, and the decoder output is the pixel two
beats ahead. A pixel takes its neighbours at x - 2 and x + 2 from the delay
line's next and previous entries, and those at x - 4 and x + 4 from the
decoder output and the oldest entry, so the latency is the same for both.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - input registered, RAM and seen RAM read or write, encode
   * - 2
     - RAM read data
   * - 3
     - read data registered, decode into a one-word window per RAM, pick the
       pixel two beats ahead, and the seen word decoded, updated and queued
   * - 4
     - picked pixels and input pixels registered, and whether each picked
       pixel can serve as a neighbour
   * - 5 to 7
     - wide and linear values (``da_sample_dec``, SAMPLE_DEC_LAT stages),
       then in stage 7 the delay line, concealment in W and the event counts
   * - 8
     - output registered

While ``clear`` is high the store takes no beat. Every beat that has not
come out by the cycle in which ``clear`` is first high is dropped, the
rotation returns to RAM 0 and no stored row is valid any more. Seen words
waiting for their write are dropped too, because every bit they hold belongs
to a row that is no longer valid. The next beat must start a frame.
