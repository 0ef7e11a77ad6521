Reference DMA
=============

The reference DMA moves the temporal reference frame between DRAM and the
temporal denoiser over ``m_ref``. Its read side prefetches the rows of the
reference frame into a tile cache and hands the denoiser one column of three
reference words per output pixel. Its write side packs the new reference
words into bursts. The two sides switch buffers separately: the write side
follows the frame whose beats it receives, and the read side moves on to a
frame only when every write of the frame before has its B response. The
DRAM layout, the burst rules and the rules for using a reference are in
"Reference frames" of the interface specification.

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
     - abort: issue nothing new, retire every transaction, return to idle
   * - ``ref_ctrl_idle``
     - out
     - logic
     - no frame held and no transaction outstanding
   * - ``regs_all_frame``, ``regs_tnr_cfg``
     - in
     - ``frame_cfg_t [1:0]``, ``tnr_cfg_t [1:0]``
     - frame size, enable, bases and stride per context
   * - ``ctrl_ref_valid``, ``ctrl_ref_stamp``
     - in
     - logic, ``stamp_t``
     - one pulse per accepted frame start, with its stamp, in order
   * - ``ref_tnr_valid``, ``ref_tnr_col``, ``tnr_ref_col_ready``
     - out, out, in
     - ``ref_col_t``
     - reference columns in raster order of the output beats
   * - ``tnr_ref_valid``, ``tnr_ref_beat``, ``ref_tnr_ready``
     - in, in, out
     - ``ref_beat_t``
     - new reference words
   * - ``m_ref_*``
     - both
     - AXI4
     - reference master, as in the interface specification
   * - ``ref_ctrl_frame_done``
     - out
     - logic
     - one pulse per frame, in order, when its reference writes are done
   * - ``ref_regs_events``
     - out
     - ``ref_dma_events_t``
     - fallback tiles, read-error bursts and write-error bursts per cycle

Frame order
-----------

Frame starts from ``ctrl_ref_valid`` wait in a queue of four stamps. The read
side takes the head of the queue only when it holds no frame and every frame
it took before has had its ``ref_ctrl_frame_done``. For that frame F it then
decides, as the interface specification states, whether F uses the
reference, and latches the size of context ``stamp.ctx``, the base
``REF_BASE`` of buffer ``!stamp.ctx`` and the stride. A write error of the
frame before F is known at this point, because its last B response has
arrived.

The write side does not wait for the read side. It follows the sof beats that
the denoiser sends, and ``ref_ctrl_frame_done`` pulses for the frames in the
order of their sof beats.

Read side
---------

A frame that uses the reference is read row by row, and each row tile by tile
in address order. A tile is 16 pixels, one read burst of 4 beats at a 64-byte
aligned address. Up to 16 bursts are in flight, counted from the cycle in
which ``arvalid`` rises to the ``rlast`` beat. With one ID the data returns in
request order, so the position of every beat follows from the count of beats
received.

The tile cache holds four rows. Each row slot is a 960 x 156 single-port RAM
behind the RAM wrapper, four cache codewords a RAM word, and row r is stored
in slot r mod 4. Slot r mod 4 last held row r - 4, which output row r - 3
reads, so the fetch of row r starts only after every column of output row
r - 3 has been read from the cache. Rows 0 to 3 can be fetched at once. The
fill therefore never writes a slot that a column reads, and each RAM sees
either one write or one read in a cycle.

We check every beat in the cycle after it arrives. The four words of the beat
are decoded with the reference-word decoder. A tile falls back when any beat
of its burst has ``rresp`` SLVERR or DECERR, or any of its 16 words is
broken (its head is uncorrectable). A flagged word, whose mantissa-and-history
code is uncorrectable, costs only its own pixel. Every double flip that the
fault model draws is adjacent, and no two adjacent bits of a word both belong
to the head, so a broken head takes two separate upsets in one word. We take
that as a sign that the burst met more than the fault model, and drop the
tile. A flagged word is what an adjacent double flip leaves in the mantissa
and history, and its neighbours are no more suspect than any other word.
With the release 1.0 word, where one adjacent double flip could break a
word, dropping its tile raised the Y error of the every-unit resilience
scene, while with the present word no tile falls back under that fault
model (temporal denoiser chapter, "Fallback and recovery under faults"). The
words go into the cache as they arrived, and one fallback flag per tile and
slot is kept in flops. A row counts as complete when the flag of its last
tile is written.

Tile cache code
---------------

The cache has a code of its own. Each reference word is stored as a (39,32)
SEC-DED codeword of the common encoder, computed over the 32 bits as they
arrived from DRAM. The read engine encodes the four words of an R beat ahead
of its beat register, so the macro data pins are driven from flops. Word k
of a beat takes RAM word bits 39k to 39k + 38, in the bit order of the
common encoder. The codes of the reference word
therefore see a DRAM flip
exactly as before, and a cache flip never adds to it. Without the cache code,
a DRAM flip and a cache flip in one mantissa parity group pass the parity
and change the mantissa silently.

A column read takes two cycles. The RAM output of the three slots is
registered, and in the next cycle the common decoder checks and corrects the
twelve codewords ahead of the column FIFO:

* a clean word or a word with a single flip leaves as it arrived,
* a word that the cache code cannot correct leaves as ``FLAGGED_WORD``
  (``0x00C00000``) with its ``usable`` bit clear. Its head is clean and both
  mantissa parity rows fail, so it also decodes as flagged. That pixel loses
  its temporal weight and restarts its history.

A cache codeword keeps its flips until its slot is refilled, so a word that
the cache code cannot correct at one read fails at every later read of the
same fill. We count such a word once, at its last read: as the top row of
output row y + 1 for rows 0 to H - 2, and as the centre row of output row
H - 1 for row H - 1. It counts in ``CNT_REF_FLAGGED`` with cause
``PIXEL_LOST`` when its tile did not fall back. A word that first fails
after its read as the centre tap is therefore counted as well. The
denoiser counts no word whose entry is not usable, so no word counts twice.

The RAM wrapper builds each slot from 256 x 32 macros, five columns of four
rows, so most codewords are split over two macro columns. A double flip over
two macros is still two flips in one codeword and is detected. Keeping each
codeword in one macro would take ``WHOLE_WORD``, which selects 256 x 256
macros at about 15 % more macro footprint, so we do not set it. The flip
injection of the RAM models also handles macro words of at most 64 bits.

Columns
-------

For output row y the column of output beat b holds, for rows y - 1, y and
y + 1, the reference words of pixels 2b and 2b + 1 and their ``usable`` bits.
Row -1 is read as row 1 and row H as row H - 2. A word is usable when the
frame uses the reference, its tile did not fall back and the cache code could
read it. For a frame that does
not use the reference, no row is read, every ``usable`` bit is clear and every
word is zero.

The column of a frame's first output beat has ``mark.sof`` set, the last
column of a row ``mark.eol``, and the last column of the frame ``mark.eof``.

A column is started when the rows it needs are complete (rows 0 and 1 for
output row 0, rows up to y + 1 otherwise, and row H - 1 for the last row) and
the five-entry column FIFO has room for it and for the columns in the RAM and
check stages.
One RAM read serves two output beats, the even one from the RAM output and the
odd one from a copy. With ``tnr_ref_col_ready`` high and the rows in the
cache, one column leaves per cycle, so a frame without reference runs at one
column per clock.

Write side
----------

Reference beats arrive from the denoiser in raster order, two words each, with
the stamp on the sof beat. The sof beat takes ``TNR_CTRL.enable``, the width,
``REF_BASE`` of buffer ``stamp.ctx`` and ``REF_STRIDE`` of its context. For a
frame with the enable set pixel (x, y) goes to
``REF_BASE + y * REF_STRIDE + 4 * x``. For a frame with the enable clear the
beats are taken and nothing is written. Beats that arrive outside a frame,
before a sof beat, are taken and dropped.

Beats enter through a two-entry skid register, and two beats form one
16-byte word in a 32-word buffer. A burst starts with the word at a 256-byte
boundary and has 16 beats, or fewer at the end of a row (the words left in
the row). Its address is queued when its first word is
whole and issued as soon as ``awvalid`` is free and fewer than 16 write bursts
are outstanding. Its W beats follow in order, with all strobes set, as their
words arrive and without waiting for ``awready``. ``ref_tnr_ready`` is low
while the word buffer, the queue of eight burst addresses or the queue of two
frame ends is full.

The buffered words are not protected by a code of their own. A flip there is
caught by the head, history and mantissa codes of the word when the next frame
reads it.

A frame is done once its eof beat has been taken and every burst created up
to that beat has its B response. B responses come in issue order, so every
response before that point belongs to the oldest frame not yet done.
``ref_ctrl_frame_done`` then pulses, and a SLVERR or DECERR response of the
frame marks it, so that the next frame does not use the reference.

Events
------

``ref_regs_events`` carries one-cycle pulses and one count.

Cache corrections change no value and are counted nowhere. A word that the
cache code cannot correct counts in ``CNT_REF_FLAGGED`` once, at its last
read, as the tile cache section says.

.. list-table::
   :header-rows: 1

   * - Field
     - Pulses
     - Counter and cause
   * - ``cache_flagged``
     - the number of words at their last read that the cache code could
       not correct, outside fallback tiles (0 to 4)
     - ``CNT_REF_FLAGGED``, ``PIXEL_LOST``
   * - ``fallback``
     - once per tile that falls back, when its last beat is checked
     - ``CNT_REF_FALLBACK``
   * - ``read_error``
     - once per read burst with an SLVERR or DECERR beat, after its ``rlast``
     - ``CNT_REF_READ_ERROR``, ``REF_READ``
   * - ``write_error``
     - once per SLVERR or DECERR write response
     - ``CNT_REF_WRITE_ERROR``, ``REF_WRITE``

Read and write errors count during an abort too. A tile whose beats arrive
during an abort is not checked and counts no fallback.

Abort
-----

While ``ctrl_all_abort`` is high the unit:

* issues no new address, and keeps an address whose ``valid`` is high, with
  its payload, until ``ready``,
* keeps a W beat that is already presented until ``wready``, and sends every
  other remaining beat of each issued write burst with ``wstrb`` and
  ``wdata`` zero,
* collects every R and B response, writes no R beat into the cache and raises
  no ``ref_ctrl_frame_done`` after its first cycle. A frame whose last
  response came just before the abort pulses in that first cycle, and the
  sequencer drops the pulse,
* drops frame starts on ``ctrl_ref_valid``, and clears the frame queue, the
  cache state, the column FIFO, the word buffer, the queued burst addresses
  and the per-frame marks,
* takes every reference beat and drops it, so ``ref_tnr_ready`` is high.

``ref_ctrl_idle`` is high when no frame is queued or being read, no column or
word is held, no beat of an open frame is expected and no transaction is
outstanding or presented. The abort must last until it is high, because
responses that arrive after the abort would be taken for the next frame.

Timing
------

At a read latency of 256 cycles the 16 outstanding bursts bring 64 beats per
256 cycles. A 3840-wide row of 240 tiles therefore takes about 3,840 cycles
to fetch, and the columns follow at that rate. The unit test measures 3,941
cycles per output row on its 3840-wide frames, with R beats delayed by up to
16 cycles at random.

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - last beat of a row's last tile to its row complete
     - 2
   * - column start to ``ref_tnr_valid``, FIFO empty
     - 3
   * - handshake of the second beat of a burst's first word to ``awvalid``,
       idle channel
     - 3
