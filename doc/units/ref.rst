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

Read side
---------

The read side takes the frames announced on ``ctrl_ref_valid`` in order. For
frame F it first waits until every reference write of the frame before has
its B response. It then decides, as the interface specification states,
whether F uses the reference, and reads buffer ``!stamp.ctx`` of F if so.

Rows are read into a cache of four row slots, each a 960 x 128 single-port
RAM (four reference words a word) behind the RAM wrapper. A row is fetched
as tiles of 16 pixels, one read burst of 4 beats each, with up to 16 bursts
in flight. While columns of output row y are produced from rows y - 1, y and
y + 1, the fourth slot fills with the next row that is not yet cached, so a
slot is written only while no column is read from it.

Every beat is checked as it arrives. A tile falls back when any beat of its
burst has ``rresp`` SLVERR or DECERR, or when any of its 16 words is broken
(its head or its history uncorrectable). A fallback tile counts once in
``CNT_REF_FALLBACK``, and a burst with an error beat once in
``CNT_REF_READ_ERROR`` with cause ``REF_READ``. The words are stored as they
arrived, and a fallback flag is kept per tile.

For output row y the column of output beat b holds, for rows y - 1, y and
y + 1 (row -1 read as row 1 and row H as row H - 2), the reference words of
pixels 2b and 2b + 1 and their ``usable`` bits. A word is usable when its
tile did not fall back. A column for a row is produced only after the rows it
needs are complete in the cache. For a frame that does not use the
reference, no row is read, and the read side produces the frame's columns
at full rate with every ``usable`` bit clear and every word zero.

The column of a frame's first output beat has ``mark.sof`` set, and the
marks follow the output beats of the frame.

Write side
----------

Reference beats arrive from the denoiser in raster order, two words each,
with the stamp on the sof beat. For a frame with ``TNR_CTRL.enable`` set the
write side writes pixel (x, y) to buffer ``stamp.ctx`` at
``REF_BASE + y * REF_STRIDE + 4 * x``, in bursts of at most 16 beats that end
at 256-byte boundaries or at the end of the row. For a frame with the enable
clear it takes the beats and writes nothing.

Each burst's address is issued as soon as its first data is available, and
its W beats follow without waiting for ``awready``. At most 16 write bursts
are outstanding. A ``bresp`` of SLVERR or DECERR counts once in
``CNT_REF_WRITE_ERROR`` with cause ``REF_WRITE``, and marks the frame, so
that the next frame does not use the reference.

``ref_ctrl_frame_done`` pulses for a frame once its last beat has been taken
and every write burst of the frame has its B response.

Abort
-----

While ``ctrl_all_abort`` is high the unit issues no new address. An address
whose ``valid`` is high is held until ``ready``. Every write burst whose
address was issued is completed, its remaining beats with ``wstrb`` zero.
Every outstanding R and B response is collected and discarded, and a write
error response collected during an abort still counts and sets
``REF_WRITE``. The cache, the frame queue and the per-frame marks are
cleared. ``ref_ctrl_idle`` rises when nothing is outstanding and no beat is
held.
