Statistics and zone gains
=========================

The statistics unit watches the linear RGB beats that the tone unit takes
from the colour matrix. For every frame it builds a 256-bin luminance
histogram for auto exposure and, on a grid of zones, R, G and B sums over the
pixels below the AWB level for auto white balance, a luminance sum, a pixel
count and the zone gain that the tone unit uses for the next frame. At the
frame's end of frame the sets are stored in result RAM, which software reads
for the last completed frame of each camera. The beat's IR sample of an
RGB-IR frame plays no part, so the statistics see the corrected colours only.

The unit takes its settings (``TONE_GRID``, ``LTM_TARGET``, ``LTM_LIMIT``,
``STATS_AWB`` and ``FRAME_SIZE``) from the context in ``stamp.ctx`` of the
frame's start-of-frame beat, and they hold for the whole frame. The frame's
camera is taken from ``stamp.camera`` of the same beat.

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
     - drop the frames not yet done and return to idle
   * - ``stats_ctrl_idle``
     - out
     - logic
     - nothing collected, built or copied
   * - ``regs_all_frame``, ``regs_tone_cfg``
     - in
     - ``frame_cfg_t [1:0]``, ``tone_cfg_t [1:0]``
     - settings per context
   * - ``tone_stats_valid``, ``tone_stats_beat``
     - in
     - logic, ``rgb_beat_t``
     - a beat taken by the tone unit in this cycle
   * - ``stats_tone_ready``
     - out
     - logic
     - the tone unit may take a beat in this cycle
   * - ``stats_tone_gain_valid``, ``stats_tone_gain_zone``,
       ``stats_tone_gain``
     - out
     - logic, ``zone_t``, ``gain_t``
     - one zone gain of the frame being collected
   * - ``stats_tone_built``
     - out
     - logic
     - pulse after the last zone gain of a frame
   * - ``stats_tone_camera``
     - out
     - logic
     - camera of the frame whose gains are on ``stats_tone_gain_*`` and
       whose ``stats_tone_built`` pulses
   * - ``stats_ctrl_frame_done``
     - out
     - logic
     - pulse when a frame's statistics are stored, once per frame, in order
   * - ``ctrl_stats_frame_done``
     - in
     - logic
     - pulse at the frame-done event of the oldest frame in flight
   * - ``regs_stats_req``, ``stats_regs_rsp``
     - in, out
     - ``table_req_t``, ``result_rsp_t``
     - APB reads of the statistics windows of camera
       ``regs_stats_req.camera`` (index 0 to 255 histogram, 256 + 8z + k
       zones)
   * - ``stats_regs_buffer``
     - out
     - ``buffer_events_t``
     - codewords corrected by the copy or a read

``stats_tone_ready`` is a flop output. It is low while a zone row is written
and built, while a frame's statistics wait for an earlier frame or are
copied, and during an abort. The tone unit takes a beat only in a cycle in
which it is high. The hold times are given under Timing.

Per pixel
---------

Let R, G and B be the 26-bit u20.6 channel values of a pixel and (x, y) its
position, counted from the frame's start-of-frame beat and ``eol`` marks
(lane 0 of beat k of a row is x = 2k, lane 1 is x = 2k + 1).

.. code-block:: text

   l   = (R + 2G + B) >> 8                  luminance, integer linear units, 20 bits
   ly  = min(l, 65535)                      luminance for the zone sum
   r   = R >> 6,  g = G >> 6,  b = B >> 6   integer parts, 20 bits each
   awb = r < S and g < S and b < S          S = STATS_AWB[15:0]

The histogram bin of a pixel is

.. code-block:: text

   l < 32:   bin = l >> 1
   l >= 32:  p = position of the leading one of l (5 to 19)
             bin = 16 * (p - 4) + ((l >> (p - 4)) & 15)

so bins 0 to 15 cover 0 to 31 units in steps of 2, and each octave from 32 up
has 16 bins. Every pixel of the frame counts once in its bin, and both pixels
of a beat can land in one bin.

Zones
-----

With the codes cw and ch of ``TONE_GRID`` a zone is Wz = 32 << cw pixels wide
and Hz = 32 << ch lines high, and the grid has

.. code-block:: text

   NX = min(ceil(width / Wz), 16)     NY = min(ceil(height / Hz), 16)

zones. The statistics unit and the tone unit take NX and NY from one
function of the common package, so the two grids always agree. Pixel (x, y)
belongs to zone zx = min(x >> (5 + cw), 15),
zy = min(y >> (5 + ch), 15), which is zone z = 16 zy + zx. Software chooses a
zone size that gives at most 16 zones in each direction. Otherwise the last
zone column or row takes the rest of the frame and its sums can wrap.

For each zone the unit accumulates, modulo 2^32 for sums and 2^17 for counts:

.. list-table::
   :header-rows: 1

   * - Value
     - Sum over
   * - ``RSUM``, ``GSUM``, ``BSUM``
     - r, g and b of the pixels with awb set
   * - ``AWB_COUNT``
     - 1 for each pixel with awb set
   * - ``YSUM``
     - ly of every pixel
   * - ``PIXELS``
     - 1 for each pixel

With S at most 65535 and zones of at most 256 x 256 pixels none of them
wraps.

Zone gain
---------

When a zone's last pixel has been summed, its gain (u4.8, 12 bits, 256 is
1.0) is built from ``YSUM`` (Y), ``PIXELS`` (N), the target
T = ``LTM_TARGET[11:0]`` and the limits gmin = ``LTM_LIMIT[11:0]`` and
gmax = ``LTM_LIMIT[27:16]``. The gain is the target over the zone mean,
T * N / Y, with the reciprocal of Y taken from a table, so no divide is
needed:

.. code-block:: text

   Y = 0:   gain = gmax
   Y > 0:   p    = position of the leading one of Y (0 to 31)
            f    = the 7 bits of Y below its leading one, (Y << 7 >> p) & 127
            rcp  = RCP[f]
            q    = T * min(N, 65535)                    28 bits
            raw  = (q * rcp + 2^(p + 6)) >> (p + 7)
            gain = min(max(raw, gmin), gmax)

   RCP[f] = floor(2^22 / (128 + f) + 1/2),   f = 0 .. 127   (32768 down to 16448)

where ``Y << 7 >> p`` is computed without loss on a value wide enough to hold
``Y << 7``. RCP is a constant table of the unit. Since 1/Y is about
RCP[f] * 2^-(p + 15), raw is about 256 T N / Y. The comparison with gmin and
gmax is done on the full value of raw. Software must keep gmin <= gmax.

Zones outside the grid (zx >= NX or zy >= NY) get no gain and their stored
values, gain included, are zero.

The gains of frame N are sent to the tone unit as they are built, one zone per
cycle, and the tone unit uses them for frame N + 1 (see the tone chapter).
The unit raises ``stats_tone_built`` once the last gain of a frame has been
sent, in the cycle after it. ``stats_tone_gain_valid`` is high only while a
zone row is being built, and never for a zone outside the grid.

Storage
-------

The live histogram is held in flops, 256 counters of 23 bits, because both
pixels of a beat need a read-modify-write in the same cycle. The zone sums of
the zone row being collected are held in flops too, 16 sets. When a zone row
ends (at the last row of the frame, or when the next row has another zy) the
unit holds its input while it writes the row's 16 zone records into the live
zone RAM and builds their gains, one zone per cycle.

At the end of frame the live histogram and the live zone records are copied
into the hidden one of the two result banks of the frame's camera, one entry
of each per cycle, and the live histogram is cleared. The copy of frame N starts only when every earlier
frame has ended (frame-done or abort), so at most one frame's results wait
for their frame-done, and the first beat of frame N + 1 waits until the copy
and the gain build are complete. When the copy is complete the unit pulses
``stats_ctrl_frame_done``. At the frame-done event of that frame the
controller pulses ``ctrl_stats_frame_done`` and the hidden bank of the
frame's camera becomes that camera's visible one.

Every stored word of the live zone RAM and the result RAMs holds one 32-bit
value as two (22,16) SEC-DED codewords, bit-interleaved as in "RAW pool and
window word" of the interface specification, with A = value[15:0] and
B = value[31:16]. The copy decodes and encodes again, so a single error in
the live RAM is corrected on the way. Each codeword corrected by the copy or
by an APB read counts once on the unit's buffer report
(``CNT_BUFFER_CORRECTED``, ``PIXEL_CORRECTED``). A read counts only the
codewords of the value it returns, although the RAM word read holds the whole
zone record. A value with an
uncorrectable codeword is copied as read and read over APB with ``pslverr``.
The unit's buffer report never raises ``BUFFER_UNCORRECTABLE``, because a
statistics word feeds no pixel.

We hold the RAMs as follows. Each is a single-port RAM of 256 entries behind
the project's RAM wrapper, and the histogram counts and the counts of a zone
record are zero-extended to 32 bits before they are encoded. Bank 2c + b is
bank b of camera c, so each camera has two histogram banks and two zone banks
of its own.

.. list-table::
   :header-rows: 1

   * - RAM
     - Entry
     - Word
   * - live zone RAM
     - zone z
     - the seven values ``RSUM`` to ``GAIN`` of zone z, value k at word
       bits [44k + 43 : 44k]
   * - histogram bank 0 to 3
     - bin i
     - the count of bin i
   * - zone bank 0 to 3
     - zone z
     - as the live zone RAM

A zone row writes the records of all 16 zone columns, those outside the grid
included, and the copy writes every entry of the hidden bank. For a zone
outside the grid the copy writes zero words (which are valid codewords) and
counts no correction, whatever the live RAM holds. "Copied as read" applies
to the whole value: if either codeword of a value is uncorrectable, the
44-bit word of that value goes to the result bank unchanged, and the other
values of the record are re-encoded as usual.

The copy can correct up to 14 codewords in one cycle, more than one report
carries. The unit keeps the count and hands it on at most seven per cycle,
so every correction is reported, a few cycles late at worst.

Timing
------

Let the beat that ends a zone row be taken in cycle t. Its sums are complete
at the end of cycle t + 3, the 16 zone columns enter the gain pipeline in
cycles t + 5 to t + 20, and the gain of zone column c leaves on
``stats_tone_gain_valid`` in cycle t + 13 + c. The last record is written in
cycle t + 30, and ``stats_tone_ready`` is low from cycle t + 1 to t + 31,
so the next beat can be taken in cycle t + 32. For the last zone row of a
frame ``stats_tone_built`` pulses in cycle t + 29.

At the end of frame the copy follows. If no earlier frame is waiting for its
frame-done, the copy reads entry i in cycle t + 33 + i and writes it in cycle
t + 37 + i. ``stats_ctrl_frame_done`` pulses in cycle t + 294, and
``stats_tone_ready`` is high again in the same cycle, so the input is held
for 293 cycles. A frame-done of the earlier frame that comes in cycle
u >= t + 31 delays the copy to start in cycle u + 2 instead, and every later
step by the same amount.

Window reads
------------

The register file holds ``regs_stats_req.valid`` high from the cycle after the
APB setup cycle until the cycle in which ``stats_regs_rsp.ready`` is high,
which is the fourth cycle of the request. The index is decoded as follows:

.. list-table::
   :header-rows: 1

   * - Index
     - Word
   * - 0 to 255
     - histogram bin i
   * - 256 + 8z + k, k < 7
     - value k of zone z, in the order of the ``ZONES`` window
   * - 256 + 8z + 7
     - zero
   * - 2304 and above
     - zero

``regs_stats_req.camera`` picks the camera, and a read returns that camera's
bank that was visible in the cycle before its first request cycle, that is
its APB setup cycle. A ``ctrl_stats_frame_done`` in that cycle makes the
other bank visible only for later reads. The RAM is read
in the first request cycle, and since a copy never starts before the cycle
after the frame-done that precedes it and writes its first entry four cycles
after its start, a read and a copy never meet on one RAM. Until the first
frame-done of a camera after reset every read of that camera returns zero
without reading a RAM. A
write request completes in the same number of cycles with zero data and no
error, and changes nothing. Neither abort nor ``bank`` of the request affects
a read.

Two cameras
-----------

Frames of the two cameras pass the unit one after the other, in any order,
and share the live histogram, the zone-row sums, the gain pipeline and the
live zone RAM. Only the result banks and what is visible belong to a camera.

* The camera of a frame is latched with its settings at the start-of-frame
  beat, and ``stats_tone_camera`` carries it while the frame's gains are
  sent and ``stats_tone_built`` pulses.
* Each camera keeps its visible bank (0 after reset) and a flag that one of
  its frames has completed. Both change only at the frame-done event of a
  frame of that camera.
* The copy writes bank 2c + b, where c is the frame's camera and b the bank
  of c that is not visible. The camera is kept with the frame while it waits
  for its frame-done, so the next frame may already stream.
* The copy of a frame still starts only when every earlier frame has ended,
  whatever the cameras. At most one frame waits for its frame-done, so one
  camera register is enough.
* A read of camera c at a frame-done event of the other camera returns c's
  results, which that event does not change.

The window read picks one of four banks, so the bank multiplexer behind the
RAM outputs has one more level. The select is the registered bank of the
request, known a cycle before the RAM data, and the word is registered right
after the multiplexer as before.

Abort
-----

While ``ctrl_all_abort`` is high the unit takes no beat, clears its live
histogram, zone sums, any gain build and any copy in progress, and forgets
the frames that had not reached frame-done. The visible banks of both cameras
and what software reads from them do not change. ``stats_ctrl_idle`` is high when no
frame is being collected, built or copied.

The abort takes effect at the edge that ends its first cycle. From the next
cycle on, no gain is sent, the unit is idle and ``stats_tone_ready`` stays
low until the cycle after the abort ends. ``stats_tone_built`` is low in
every cycle in which ``ctrl_all_abort`` is high, so a pulse that falls in the
abort's first cycle is dropped. ``stats_ctrl_frame_done`` can still pulse in
that first cycle for a copy that ended just before, and the sequencer drops
it.
A frame whose statistics were stored but whose frame-done had not come is
forgotten, so its results never become visible, and the next frame's copy
does not wait for it. A window read in progress completes normally.

Verification
------------

The unit testbench drives beats with a reference of this chapter's
arithmetic, plays the controller's frame-done events at random delays, and
reads the windows at random throughout. Every beat carries a random IR
sample, which the reference ignores. A read is checked against the frame
that was visible for its camera in its setup cycle, or zero before the
camera's first frame. In every cycle it also checks each camera's visible
bank and results flag against the number of frame-done events of that
camera. The bound checker asserts that the copy never writes a visible bank,
writes at most one bank at a time, and never meets a read on one RAM, and
that the gains carry the camera of the frame that started last.

.. list-table::
   :header-rows: 1

   * - Run
     - What it covers
     - Result
   * - ``plain``
     - 24 frames of camera 0 back to back, with random reads
     - every gain and read as the reference
   * - ``late``
     - gaps of 30 %, frame-done events up to 3,000 cycles late
     - as ``plain``, the copy waits for the late event
   * - ``aborts``
     - aborts in a frame, a build, a copy, a wait and by reset
     - visible results unchanged by an abort, clean restart
   * - ``flips``
     - single and double flips in the live RAM and the visible bank
     - corrected and counted once, or read with ``pslverr``
   * - ``cameras``
     - 24 frames in camera order A B A B, reads of both cameras, half of
       them set up within two cycles of a frame-done event, mostly of the
       other camera
     - each camera reads its own last frame, zero before its first, and its
       bank flips at its own events only
   * - ``cameras_aab``
     - order A A B with aborts and resets
     - as ``cameras`` and ``aborts``
   * - ``cameras_flips``
     - flips in the visible bank of either camera
     - as ``flips``
