Reference DMA
=============

The reference DMA moves the temporal reference frame between DRAM and the
temporal denoiser over ``m_ref``. Its read side prefetches the rows of the
reference frame into a tile cache and hands the denoiser one column of three
reference words per output pixel. Its write side packs the new reference
words into bursts. Frames of two cameras can follow each other in any order.
A frame reads buffer ``stamp.ref_read`` and writes buffer ``stamp.ref_write``
of its own camera, whose bases and stride its context holds. The write side
follows the frame whose beats it receives, and the read side moves on to a
frame only when every write of every earlier frame has its B response. The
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
     - frame size, enable, bases and stride per context, those of the
       context's camera
   * - ``ctrl_ref_valid``, ``ctrl_ref_stamp``
     - in
     - logic, ``stamp_t``
     - one pulse per accepted frame start, with its stamp, in order; the
       unit reads ``camera``, ``ctx``, ``ref_read``, ``ref_write`` and
       ``no_history``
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
     - fallback tiles, read-error bursts, write-error bursts and cache
       failures per cycle

Frame order
-----------

Frame starts from ``ctrl_ref_valid`` wait in a queue of four stamps in
``da_ref_frames``. The read side takes the head of the queue only when it
holds no frame and every frame it took before, of either camera, has had its
``ref_ctrl_frame_done``. For that frame F it then decides whether F uses the
reference, and latches the size of context ``stamp.ctx``, the base
``REF_BASE`` of buffer ``stamp.ref_read`` and the stride. The context holds
the settings of F's camera, so base and stride are that camera's own.

The write side does not wait for the read side. It follows the sof beats that
the denoiser sends, and ``ref_ctrl_frame_done`` pulses for the frames in the
order of their sof beats.

Buffers per context
~~~~~~~~~~~~~~~~~~~

At every accepted frame start the unit stores the two buffer selects of the
stamp in flops of the context that the start filled. The read side takes the
read select of the head's context and the write side the write select of the
sof beat's context. Both are the selects of the frame's own stamp, and the
context index never chooses a buffer. We keep the selects in flops because
the queue head and the sof beat arrive late in their cycle. They still pass
one context multiplexer, as they did before the second camera, and the
buffer multiplexer ahead of it is driven from flops. A context is filled
again only once its frame has ended its writes, since at most two frames are
in flight, so the stored selects hold for the whole frame.

Use of the reference
~~~~~~~~~~~~~~~~~~~~

F uses the reference when ``TNR_CTRL.enable`` is set in its context, its
stamp has ``no_history`` clear, and the write-error flag of its camera
(``stamp.camera``) is clear. Each camera has one flag. At every
``ref_ctrl_frame_done`` the flag of that frame's camera takes whether any B
response of the frame had SLVERR or DECERR, and the flag of the other camera
keeps its value. The read side starts a frame only with no writes pending,
so the frame that ends its writes is always the one it started last, and we
keep that frame's camera from its start. When F starts, the previous accepted
frame of its camera has ended its writes, and its flag is the one F reads.

An abort clears both flags. The first frame of each camera after an abort has
``no_history`` set and reads nothing, so the cleared flags change no
decision. A B response with an error that arrives during an abort counts as
an event and sets no flag.

The table gives the cases with a write error on frame A1 of camera A. Frames
of camera B may come between any two frames of A in each case.

.. list-table::
   :header-rows: 1

   * - Frames
     - Result
   * - A1 (error), B1, A2
     - B1 reads if its own rules allow, because A1 set only A's flag. A2
       does not read, because B1 left A's flag set.
   * - A1 (error), A2, A3
     - A2 does not read but writes its whole frame. Its clean writes clear
       A's flag, so A3 reads.
   * - A1 (error), A2 (error), A3
     - neither A2 nor A3 reads
   * - A1 (error), B1, abort, A2, A3
     - the abort clears both flags, and A2 has ``no_history`` and does not
       read. A3 reads when A2's writes were clean.
   * - abort during A1's writes
     - A1 sets no flag, and every later frame follows the two rules above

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
``REF_BASE`` of the buffer ``stamp.ref_write`` stored for its context, and
``REF_STRIDE`` of its context. For a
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
frame marks it, so that the next frame of the same camera does not use the
reference.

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
during an abort is not checked and counts no fallback. A column that an abort
drops counts no cache failure. The count of a column lags its entry into the
column FIFO by two cycles.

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
* drops frame starts on ``ctrl_ref_valid``, and clears the frame queue, both
  write-error flags, the cache state, the column FIFO, the word buffer, the
  queued burst addresses and the per-frame marks. The buffer selects of the
  contexts stay, and the next accepted start of each context replaces them,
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

Verification
------------

``dv/checkers/da_ref_checker.sv`` is bound into ``da_ref_dma`` and runs in
the unit test and the top-level testbench. Besides the read limit, the cache
port, the column room, the cache failure count and the abort rules, it keeps
a model of every frame accepted since reset or the last abort, with its
camera, context and buffer selects. Write bursts and B responses go to the
frames in order. A frame with the enable set takes height times
ceil(width / 64) bursts, because every row starts at a multiple of 256 bytes.
The previous frame of a camera is the last frame of that camera before it in
the model.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``a_read_after_camera_writes``
     - a read address of frame F rises only after the last B response of the
       previous accepted frame of F's camera
   * - ``a_read_after_all_writes``
     - the same for every earlier accepted frame of either camera
   * - ``a_start_after_camera_writes``, ``a_start_after_all_writes``
     - the same two rules at the read side's frame start
   * - ``a_start_use``
     - the read side's decision equals the use rule, with the write error of
       the camera's previous frame taken from the model's B responses
   * - ``a_read_needs_use``
     - no read address for a frame that does not use the reference
   * - ``a_read_in_buffer``, ``a_write_in_buffer``
     - every read address lies in buffer ``stamp.ref_read``, and every write
       address in buffer ``stamp.ref_write``, of the frame's context
   * - ``a_write_has_frame``, ``a_response_has_frame``
     - no write burst or B response beyond those of the frames whose beats
       arrived
   * - ``a_busy_with_open_frame``
     - ``ref_ctrl_idle`` low from the cycle after a frame's ``ctrl_ref_valid``
       until its ``ref_ctrl_frame_done`` pulse, outside an abort
   * - ``a_reading_from_start``, ``a_reading_to_last_column``,
       ``a_reading_ends``
     - the read flag that ``ref_ctrl_idle`` takes as "being read" is set from
       the cycle after a frame start until the cycle after its last column

The proof task ``ref_frames`` (``dv/formal/ref_frames.sby``) takes
``da_ref_frames`` against a model of the at most two frames whose writes
are pending, with their cameras, contexts and selects. It proves with abc pdr
that the read side starts a frame only when no earlier frame of its camera,
and no earlier frame at all, has writes pending, that its use decision
follows the rule above, that the base, stride and size come from the head's
context and read select, and that the write select of every context in use
is that of its frame's stamp. The environment allows at most two frames in
flight in different contexts, ``no_history`` on the first frame of each
camera after reset or an abort, columns that end only while a frame is read
and writes that end only after the frame's reads started. The task proves
in under 10 s. The tasks ``ref_read_limits`` and ``ref_read_tiles`` on
``da_ref_read`` are unchanged.

The unit testbench (``make test_ref``) runs ``da_ref_dma`` against a memory
model, a random AXI slave and a denoiser model. It checks every column word
against the words that the camera's previous frame wrote, every written word
and its address, the read and write buffer of every burst against the
stamp's selects and the camera's own bases, the use rule per frame and the
event counts. The two cameras have separate bases and strides (camera 1's
stride is 256 bytes larger), and each keeps its own buffer select, which an
abort does not reset and a reset does.

.. list-table::
   :header-rows: 1

   * - Seed
     - Size, frames
     - Cameras
     - Also
   * - 1
     - 256 x 16, 6
     - A
     - read limit reached
   * - 2
     - 64 x 16, 5
     - A
     - read errors, broken words
   * - 3
     - 3840 x 16, 3
     - A
     - read limit, read errors, broken words
   * - 4
     - 112 x 18, 8
     - A
     - disabled frames, column stalls, beat gaps
   * - 9
     - 512 x 16, 6
     - A
     - disabled frames at full column rate
   * - 5
     - 208 x 16, 8
     - A
     - write errors
   * - 6
     - 336 x 20, 5
     - A
     - slave that waits for W before AW, AW and W stalls
   * - 7
     - 256 x 16, 4 per session
     - A
     - 32 sessions ended by aborts, read and write errors
   * - 8
     - 128 x 16, 3 per session
     - A
     - 8 sessions ended by resets
   * - 10
     - 256 x 16, 6
     - A
     - random flips in the cache RAMs
   * - 11
     - 240 x 16, 5
     - A
     - planted cache flips
   * - 12
     - 128 x 16, 8
     - A B A B
     - buffers and bases per camera
   * - 13
     - 192 x 16, 9
     - A A B A
     - read errors, broken words
   * - 14
     - 128 x 16, 10
     - B A B A A
     - write errors on frames 1 and 6, so A1 (error), B1, A2, A3
   * - 15
     - 128 x 16, 12
     - A A A B
     - write errors on frames 4 and 6, so A1 (error), A2, A3 and
       A1 (error), B1, A2, A3
   * - 16
     - 128 x 16, 6 per session
     - random
     - 24 sessions ended by aborts, read and write errors
   * - 17
     - 128 x 16, 6 per session
     - A B
     - 6 sessions ended by resets, disabled frames
   * - 18
     - 192 x 18, 16
     - random
     - write errors

A run with chosen write errors passes only when a frame lost the reference
to its camera's error and a later frame of that camera read again, and, with
two cameras, when a frame read while the other camera's last frame had an
error. A run with two cameras needs frames with reads on both, and a run
with aborts and two cameras needs an abort with frames of both cameras in
flight.
