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
frame only when every write of every earlier frame has its B response. While
one camera streams, a rest scrub sweeps the other camera's resting reference
and writes back the words it corrects. The DRAM layout, the burst rules and
the rules for using and sweeping a reference are in "Reference frames" of the
interface specification.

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
     - no frame held, no sweep running or queued and no transaction
       outstanding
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
   * - ``ctrl_ref_scrub``, ``ctrl_ref_scrub_buffer``
     - in
     - logic, logic
     - with ``ctrl_ref_valid``: the controller's part of the sweep rule holds
       for the other camera r, and r's read buffer
   * - ``regs_ref_active_frame``, ``regs_ref_active_tnr``
     - in
     - ``frame_cfg_t [1:0]``, ``tnr_cfg_t [1:0]``
     - active set per camera, taken for a sweep at ``ctrl_ref_valid``
   * - ``ref_regs_scrubbing``
     - out
     - ``logic [1:0]``
     - per camera: a sweep of its reference runs or waits, or an abort met
       one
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
     - one pulse per frame, in order, when its reference writes are done and
       its sweep, if any, has ended
   * - ``ref_regs_events``
     - out
     - ``ref_dma_events_t``
     - fallback tiles, read-error bursts, write-error bursts, cache
       failures and the scrub events per cycle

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
the denoiser sends. A frame is done once the write side has ended its writes
and the sweep that the frame started, if any, has ended. Both end in frame
order, so ``da_ref_frames`` keeps one flag per accepted frame (does it
sweep) and two counts of ended writes and ended sweeps, and raises
``ref_ctrl_frame_done`` for the oldest frame when both parts are in. The read
side waits for these done pulses, so the reads of every later frame also
wait for the sweep. The pulse comes two cycles after the write side's end.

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
A scrub write with an error response also sets the flag of the swept camera
(see Rest scrub), so the camera's next frame does not use the reference and
no later sweep of it starts until one of its frames writes cleanly.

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

Rest scrub
----------

The scrub engine ``da_ref_scrub`` sweeps the read buffer of the resting
camera r, the buffer that r's next frame will read. The controller decides
its part of the sweep rule at every accepted frame start and raises
``ctrl_ref_scrub`` with ``ctrl_ref_valid``. The unit adds the last condition:
r's write-error flag in ``da_ref_frames`` must be clear. It then takes r's
width, height, ``REF_BASE`` of ``ctrl_ref_scrub_buffer`` and ``REF_STRIDE``
from ``regs_ref_active_frame[r]`` and ``regs_ref_active_tnr[r]`` into a
request register. ``ref_regs_scrubbing[r]`` is set from the next cycle.

Sweeps run one at a time in the order of their frames. A request starts as
soon as no sweep runs, one cycle after it was taken at the earliest. At most
one request waits. A frame start that sweeps finds at most one other frame
in flight, so only that frame's sweep can run. A third sweeping frame is
accepted only after the first frame is done, and that frame's done waits for
its sweep, so by then the waiting request has started. A waiting request
whose camera's flag was set meanwhile (by a scrub write error of the
running sweep) is dropped at its start, ends without a ``sweep_done``
pulse, and its frame's done does not wait for it.

Reads
~~~~~

A sweep reads the buffer row by row, each row from its start, in bursts of
16 beats. The last burst of a row holds the beats left, a multiple of 4
because a row is a multiple of 64 bytes. Bases and strides are multiples of
256, so no burst crosses a 256-byte boundary. Every scrub read carries
ARID 0, as the frame's reads do.

A scrub address is raised only in a cycle in which the read engine neither
presents an address nor issues one, and it is then held with its payload
until ``arready``. The read engine in turn issues only when neither address
is waiting. Frame reads therefore win, and the two ``arvalid`` flops are never
high together, so ``m_ref_ar*`` is a two-way multiplexer behind flops.

Each scrub read takes one of eight buffer slots from its address until its
data has left, so the buffer has room for every R beat and ``rready`` stays
high. At most eight scrub reads are in flight beside the frame's 16.

Owner queue
~~~~~~~~~~~

Both engines share ARID 0, so R beats return in issue order. The owner
queue (24 entries, ``da_fifo``) takes one bit per address handshake, set for
a scrub read, and drops it at the burst's ``rlast``. The head bit steers each
beat to the read engine or the scrub engine. Both engines see a beat only at
its handshake, with ``rvalid`` and ``rready`` high, as the queue does. The two
read limits keep the queue from filling.

Decode and buffer
~~~~~~~~~~~~~~~~~

A scrub beat is registered before the four reference-word decoders
(``da_ref_dec``), their outputs are registered, and four encoders
(``da_ref_enc``) rebuild each corrected word from its corrected sample and
history in the next stage. A word is corrected when either code corrected a
flip and neither is uncorrectable. Every other word keeps the value as read.
Two beats form one buffer word of 264 bits (two times 128 data bits and four
corrected flags). The buffer ``u_buffer`` is a 64 x 264 single-port RAM behind
the RAM wrapper, eight slots of eight words. A buffer word is written at most
every second cycle, and the write-back reads take the cycles between. Enable,
write enable, address and write data reach the RAM from flops.

The buffer has no code of its own. A flip in a stored word reaches DRAM as
one flip in a written word, which the next read corrects or flags, as a flip
in the write side's word buffer does. A flip in a corrected flag either
drops one write-back or writes back a word that is not corrected. That word
is stored as read, so DRAM takes the value it already holds.

A slot is marked once its last beat is decoded. It is written back when it
holds a corrected word and none of its beats had SLVERR or DECERR. A slot
with an error beat pulses ``scrub.read_error`` after its ``rlast`` and is
not written back. Slots leave in issue order. A slot without a write leaves
at once. A slot with a write asks the write arbiter for its address and, in
parallel, reads its words into a four-word prefetch queue. It leaves when
the address was granted and every word was read. The address therefore rises
only when the whole burst is corrected and buffered, and its W beats follow
within a few cycles.

Write arbiter
~~~~~~~~~~~~~

``da_ref_warb`` owns the AW, W and B channels. Frame and scrub bursts are
arbitrated whole at AW, and a frame burst wins. The write side queues a
burst at most once per 16 denoiser beats, so scrub bursts still find free
cycles. Each granted burst enters two queues of 24 entries in address
order, one with its owner and length for the W beats, and one with its owner
for the B responses. Both are written in the cycle after the grant, which
keeps ``awready`` off their data pins, and both are read no earlier than
the first W beat or B response of the burst could need them. The W sequencer takes the beats of the head burst from
its owner only (the frame's word buffer, or the scrub prefetch queue with the
strobes of the corrected words), so the beats of one burst are never split by
another burst. The first beat of a burst is loaded no earlier than the cycle
after its address was raised, and no beat waits for ``awready``. The frame
keeps its limit of 16 bursts outstanding, the scrub engine its limit of 8.

B responses return in issue order. The head of the B queue routes each one to
the write side (frame done counting and the frame's write errors) or to the
scrub engine, which pulses ``scrub.write_error`` on SLVERR or DECERR and sets
the swept camera's write-error flag.

Sweep end and counting
~~~~~~~~~~~~~~~~~~~~~~

A sweep ends when every address is issued, no scrub read is outstanding,
every slot has left and every scrub write has its B response. In the cycle
after these counts reach zero (two cycles after a last B response) the engine
pulses ``scrub.sweep_done``, ends the frame's sweep for ``da_ref_frames`` and
clears ``ref_regs_scrubbing`` of the camera. ``scrub.corrected`` counts the
strobed words of each scrub W beat one cycle after its handshake.
``scrub.camera`` holds the camera of a sweep from its start until the next
sweep starts. Sweeps run one after the other and every event of a sweep comes
before its end, so every event carries the camera of its own sweep.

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
     - once per SLVERR or DECERR write response of a frame
     - ``CNT_REF_WRITE_ERROR``, ``REF_WRITE``
   * - ``scrub.corrected``
     - the strobed words of a scrub W beat (0 to 4), outside an abort
     - ``CNT_SCRUB_CORRECTED`` of ``scrub.camera``
   * - ``scrub.sweep_done``
     - once per completed sweep, outside an abort
     - ``CNT_SCRUB_SWEEPS``
   * - ``scrub.read_error``
     - once per scrub read burst with an SLVERR or DECERR beat, after its
       ``rlast``
     - ``CNT_SCRUB_READ_ERROR``, ``SCRUB_READ``
   * - ``scrub.write_error``
     - once per SLVERR or DECERR response of a scrub write
     - ``CNT_SCRUB_WRITE_ERROR``, ``SCRUB_WRITE``

Read and write errors of frames and sweeps count during an abort too. A tile whose beats arrive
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
* takes every reference beat and drops it, so ``ref_tnr_ready`` is high,
* issues no scrub address, clears the running sweep, the waiting request, the
  slots, the decode stages and the prefetch queue, and counts no corrected
  word and no completed sweep. A scrub burst whose address was already
  granted completes like a frame burst, its remaining beats with ``wstrb``
  and ``wdata`` zero, because the prefetch queue is cleared.
  ``ref_regs_scrubbing`` of the camera stays set until the abort ends.

``ref_ctrl_idle`` is high when no frame is queued, being read or waiting for
its done, no column or word is held, no beat of an open frame is expected,
no sweep runs or waits and no transaction is outstanding or presented. The abort must last until it is high, because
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
   * - ``ctrl_ref_valid`` of a sweeping frame to ``ref_regs_scrubbing``
     - 1
   * - ``ctrl_ref_valid`` to the first scrub ``arvalid``, no sweep running
     - 3
   * - ``rlast`` of a scrub burst to its ``awvalid``, idle channels
     - 4
   * - ``awvalid`` of a scrub burst to its first ``wvalid``, idle channels
     - 3
   * - last response of a sweep to ``scrub.sweep_done``
     - 2
   * - write side's frame end to ``ref_ctrl_frame_done``, sweep ended
     - 2

At a read latency of 256 cycles the eight scrub reads bring at most 8 x 256
bytes per round trip, about 7.5 bytes per cycle. The unit test measures 6.35
bytes per cycle on a 3840 x 8 buffer (R beats delayed by up to 16 cycles,
10 % address stalls, frame reads of the other camera beside it) and about
4.8 bytes per cycle on 128 x 16 buffers, where the first and last round
trips weigh more.

The paths that the scrub adds are short. The R beat is registered before the
decoders, decoders and encoders sit in separate stages, the AR multiplexer
and the AW arbiter follow flops and take two request bits each, and the W
sequencer selects between two sources by the owner bit of its queue head.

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

The frame model sees only the frame's own traffic: the read engine's
addresses and beats, write addresses whose owner is the frame and the B
responses routed to the write side. Its use rule also takes a scrub write
error of the camera after the frame's previous frame ended its writes.
``da_ref_scrub_checker``, bound into ``da_ref_dma`` as well, checks the
shared channels and the sweep against its own queues of address owners and
swept buffers.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``a_scrub_ar_yields``
     - a scrub read address is never presented beside a frame read address
   * - ``a_ar_stable``, ``a_aw_stable``, ``a_w_stable``
     - an address or W beat that waits for ``ready`` keeps its valid and
       payload
   * - ``a_owner_no_overflow``, ``a_owner_no_underflow``, ``a_owner_in_order``
     - the owner queue has room at every address handshake, holds an entry
       for every R beat, and its head is the owner of the oldest read
   * - ``a_scrub_read_limit``, ``a_write_limits``
     - at most 8 scrub reads, 8 scrub writes and 16 frame writes outstanding
   * - ``a_write_queues_room``
     - the W and B order queues have room for every write address
   * - ``a_w_after_aw``, ``a_w_in_aw_order``
     - every W beat belongs to a presented address, and the beats follow the
       addresses in order with ``wlast`` on each burst's last beat
   * - ``a_scrub_write_in_buffer``
     - a scrub write lies in a row of the running sweep's buffer, as taken
       from the active set at its frame start
   * - ``a_frame_strobes``, ``a_scrub_word_strobes``
     - frame beats carry all strobes or none, and scrub beats strobe whole
       words. The unit test checks that only corrected words are strobed,
       because flips injected into the buffer RAM legally reach DRAM
   * - ``a_one_queued_sweep``
     - a sweep request never meets another waiting request
   * - ``a_frame_read_after_scrub``, ``a_frame_reads_without_scrub``
     - no scrub transaction of a camera is outstanding when a frame of that
       camera starts or raises a read address
   * - ``a_no_scrub_read_in_abort``, ``a_no_scrub_write_in_abort``,
       ``a_idle_without_scrub``
     - no scrub address rises during an abort, and the unit is idle only
       with no scrub transaction outstanding

The proof task ``ref_frames`` (``dv/formal/ref_frames.sby``) takes
``da_ref_frames`` against a model of the at most two frames not yet done,
with their cameras, contexts, selects and sweeps. It proves with abc pdr that
the read side starts a frame only when no earlier frame of its camera, and no
earlier frame at all, has writes pending or a sweep running, that a frame is
done only once its writes and its sweep have ended, that its use decision
follows the rule above with scrub write errors, that the base, stride and
size come from the head's context and read select, and that the write select
of every context in use is that of its frame's stamp. The environment allows
at most two frames in flight in different contexts, ``no_history`` on the
first frame of each camera after reset or an abort, columns that end only
while a frame is read, writes that end only after the frame's reads started,
and sweeps that end in frame order. The task proves in under 10 s. The tasks
``ref_read_limits`` and ``ref_read_tiles`` on ``da_ref_read`` take the
scrub address as never raised. The task ``ref_warb`` runs ``da_ref_warb``
with free frame and scrub requests, bursts of up to four beats and a legal
slave, and proves to depth 12 (abc bmc3) that addresses are granted one at a
time with the frame first and none during an abort, that every W beat
belongs to the oldest burst without its last beat and comes from that
burst's owner with ``wlast`` in place, that B responses reach the owner of
the oldest burst without one, and that waiting addresses and beats keep their
payload. The AR side (scrub address yields, owner queue) is checked in
simulation only.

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
   * - 19
     - 128 x 16, 8
     - A B A B
     - sweep decisions on every start, no sweep
   * - 20
     - 208 x 16, 12
     - A A A B
     - sweeps, planted flips, rows that end in a 4-beat burst
   * - 21
     - 192 x 16, 12
     - A A A A A B
     - longer rest, planted flips, broken words
   * - 22
     - 128 x 16, 16
     - A A A B
     - scrub read and write errors, planted flips, slave that waits for W
       before AW
   * - 23
     - 128 x 16, 8 per session
     - A A A B B B
     - 24 sessions ended by aborts, some during sweeps, scrub read and write
       errors
   * - 24
     - 512 x 16, 8
     - A A A B
     - camera A without TNR at full column rate and 2,000-cycle reads, so
       the sweeps outlast the frames that start them
   * - 25
     - 240 x 18, 12
     - A A A B
     - 25 % stalls on AR, AW, W, R, columns and beats, rows that end in a
       12-beat burst
   * - 26
     - 3840 x 8, 8
     - A A A B
     - sweep rate at the widest frame

In the runs with sweeps the testbench gives every frame start the
controller's part of the sweep rule and keeps its own model of the sweeps.
Its slave takes W beats strictly in the order of the write addresses and
fails a W beat whose address was never presented. The expected write-back of
every scrub read burst is computed from the words the slave returned, with
the testbench's own decoder of the reference-word codes. Every scrub write is
compared with it word by word (address, length, strobes and data), and at
each sweep end every word of the swept buffer must decode clean or
uncorrectable, outside bursts with a read error. Flips are planted in the
resting buffer before a sweep starts, single or adjacent double. Frame reads
of a swept buffer are compared with the written-back words. Both cameras use
one frame size in the unit test, so a resting frame larger than the size
limit is stood in for by slow sweeps beside fast frames (seed 24), which
makes the frames' done pulses and the next frames wait for the sweeps.

A run with chosen write errors passes only when a frame lost the reference
to its camera's error and a later frame of that camera read again, and, with
two cameras, when a frame read while the other camera's last frame had an
error. A run with two cameras needs frames with reads on both, and a run
with aborts and two cameras needs an abort with frames of both cameras in
flight. A run with sweeps needs a completed sweep, with planted flips a word
written back, with scrub write errors a frame that lost the reference to
one, and with aborts an abort during a sweep. The scrub event counts must
match the injected errors and the strobed words sent.
