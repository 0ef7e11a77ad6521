Output writer
=============

The output writer turns display RGB into 10-bit YUV 4:2:0 and writes the Y and
UV planes to memory through the AXI4 write master. Every pixel is converted
by a programmable matrix. Chroma is then averaged over 2 x 2 pixels with the
help of one row buffer, and two writers pack Y rows and UV rows into bursts.
In frames of an RGB-IR pattern a third writer packs the IR samples that the
tone unit passes beside the pixels into an IR plane. The memory layout is the
one of "Output frames" in the interface specification.

The unit takes ``disp_beat_t`` beats, two pixels per beat. The frame's
context is taken from ``stamp.ctx`` of the start-of-frame beat and holds for
the whole frame. The frame size is not read from the registers, because the
beat marks give every row and frame end.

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
     - abort, see below
   * - ``out_ctrl_idle``
     - out
     - logic
     - no beat held and no write outstanding
   * - ``regs_all_frame``
     - in
     - ``frame_cfg_t [1:0]``
     - frame settings per context (not read)
   * - ``regs_out_cfg``
     - in
     - ``out_cfg_t [1:0]``
     - matrix, offsets, bases and strides per context
   * - ``tone_out_valid``, ``tone_out_beat``, ``out_tone_ready``
     - in, in, out
     - ``disp_beat_t``
     - input beats, with the IR sample in ``ir``
   * - ``m_out_aw*``, ``m_out_w*``, ``m_out_b*``
     - out/in
     - AXI4
     - write master, fields as in the interface specification
   * - ``out_ctrl_sof_passed``
     - out
     - logic
     - pulse in the cycle after a start-of-frame beat is taken from tone
   * - ``out_ctrl_frame_done``
     - out
     - logic
     - pulse when every write of the oldest open frame has its response
   * - ``out_ctrl_crc``
     - out
     - ``plane_crc_t``
     - the Y, UV and IR CRCs of the frame of ``out_ctrl_frame_done``, valid
       with the pulse
   * - ``out_ctrl_fault``
     - out
     - ``fault_t``
     - ``OUT_WRITE`` fault, one cycle per error response
   * - ``out_regs_chroma_corrected``, ``out_regs_chroma_uncorrectable``
     - out
     - ``event_count_t``
     - chroma row buffer events of this cycle
   * - ``out_regs_buffer``
     - out
     - ``buffer_events_t``
     - burst-buffer codewords corrected in this cycle, and an uncorrectable
       word

Colour conversion
-----------------

For every pixel with display values R, G and B (12 bits each) the unit forms,
for each output component i (0 Y, 1 U, 2 V),

.. code-block:: text

   acc[i] = c[i][0] * R + c[i][1] * G + c[i][2] * B
   q[i]   = o[i] + ((acc[i] + 16384) >> 15)
   out[i] = min(max(q[i], 0), 1023)

where c are the signed s2.13 coefficients of ``YUV_0`` to ``YUV_4``, o are
the 10-bit offsets of ``YUV_OFF_0`` and ``YUV_OFF_1``, the products and sums
are exact signed integers, and ``>>`` is an arithmetic shift (floor), so the
matrix product is rounded to nearest with ties up. The shift of 15 rather than
13 takes the 12-bit display range to the 10-bit output range, so a coefficient
of 0x2000 (1.0) maps a 12-bit level to the same level in 10 bits.

The matrix takes four stages. Each product of a 12-bit sample and a 16-bit
coefficient is built from two partial products of the sample's upper and
lower 6 bits, which are added one stage later. The three products of a
component and its offset with the rounding half are summed in the third
stage, and the fourth shifts and clamps.

The reset values give BT.709 full range, each coefficient rounded to the
nearest 1/8192:

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Reset
     - Fields
   * - 26
     - ``YUV_0``
     - 0x16E306CE
     - c[0][0] = 1742, c[0][1] = 5859
   * - 27
     - ``YUV_1``
     - 0xFC55024F
     - c[0][2] = 591, c[1][0] = -939
   * - 28
     - ``YUV_2``
     - 0x1000F3AB
     - c[1][1] = -3157, c[1][2] = 4096
   * - 29
     - ``YUV_3``
     - 0xF1781000
     - c[2][0] = 4096, c[2][1] = -3720
   * - 30
     - ``YUV_4``
     - 0x0000FE88
     - c[2][2] = -376
   * - 31
     - ``YUV_OFF_0``
     - 0x02000000
     - Y offset 0, U offset 512
   * - 32
     - ``YUV_OFF_1``
     - 0x00000200
     - V offset 512

Each row sums to 8192 for Y and to 0 for U and V, so grey input gives U and V
of exactly 512. White (4095) gives Y = 1023 after the clamp.

Chroma subsampling
------------------

Rows are taken in pairs 2r and 2r + 1, and the beat k of a row holds pixels
2k and 2k + 1. For every beat the unit forms the horizontal sums

.. code-block:: text

   hu = U(2k) + U(2k + 1)
   hv = V(2k) + V(2k + 1)

of 11 bits. In an even row (2r) they are stored in the chroma row buffer. In
the odd row (2r + 1) the stored sums of the same beat are read back and

.. code-block:: text

   U = (hu_even + hu_odd + 2) >> 2
   V = (hv_even + hv_odd + 2) >> 2

give UV pair k of UV row r, the mean of the 2 x 2 block rounded half up. The
frame height is even, so the last UV row is complete with the frame's last
beat.

The row buffer is a single-port RAM of 960 words of 64 bits. Word j holds
beats 2j (bits [31:0]) and 2j + 1 (bits [63:32]), and each beat's 32 bits are
a pair of (16,11) SEC-DED codewords in the bit-interleaved layout of "RAW pool
and window word", with A = hu and B = hv. Even rows write a word on every odd
beat, odd rows read a word on every even beat, so the single port never has a
read and a write in one cycle.

A stored sum that decodes with a corrected error is used corrected. A stored
sum that is uncorrectable is replaced by the odd row's own sum, so the
component becomes ``(2 * hu_odd + 2) >> 2``, the mean of the odd row's two
pixels. Each of the four codewords of a word read in an odd row counts once,
in the cycle after the word is decoded, as corrected
(``CNT_CHROMA_CORRECTED``) or uncorrectable (``CNT_CHROMA_UNCORRECTABLE``).
A flip is therefore counted where the word is read, whether or not the beat
that uses it is later dropped by an abort.

Writers
-------

The Y writer takes two Y samples per beat and the UV writer one (U, V) pair
per odd-row beat. Each packs eight samples into a 16-byte word in the order of
the memory layout, so a Y word holds Y(x) to Y(x + 7) and a UV word holds
pairs x to x + 3 as U, V, U, V. Row y of the Y plane starts at
``Y_BASE + y * STRIDE.y`` and UV row r at ``UV_BASE + r * STRIDE.uv``.

A row is split into bursts that end at the row end or at the next 256-byte
boundary, whichever comes first. A burst therefore has 1 to 16 beats of
16 bytes and never crosses a 4 KB boundary. Every burst uses ID 0, size 4
(16 bytes), INCR, lock 0, cache 0b0011, prot 0 and qos 0.

A writer holds up to 32 words. Its address goes out only once the whole burst
is in its buffer, so the W beats of a burst follow each other without waiting
for input. Within a plane bursts go out in address order. At most 16 bursts
are outstanding, from the cycle their ``awvalid`` rises to their B response.

The first W beat of a burst is presented no earlier than the cycle after its
``awvalid`` rises, and W beats never wait for ``awready``. ``bready`` is high
from the first cycle after reset.

IR writer
~~~~~~~~~

Frames whose stamp has ``ir_plane`` set also have an IR writer. It takes the
beat's IR sample on every beat with ``ir.valid`` set, in raster order, so the
k-th sample of a row with IR sites is IR plane sample x' = k of IR row r,
where r counts the rows with IR sites from 0. It packs eight samples into a
16-byte word, holds up to 32 words like the other writers and splits row r,
which starts at ``IR_BASE + r * IR_PLANE.stride``, into bursts by the same
rules. IR samples of a frame without ``ir_plane`` are dropped, and such a
frame has no IR burst. The unit reads ``ir_plane`` and ``ctx`` from the
stamp of the start-of-frame beat only.

The IR writer is the Y and UV writer (``da_out_writer``) with items of one
sample instead of two. Its line for a write fault is 2r + 1, as for UV. The
IR rows are either the even or the odd rows of the frame, and the writer is
fed straight from the input stage, five cycles ahead of the Y writer:

* The first IR sample of a frame starts the IR plane, even when the frame's
  first row has no IR sites.
* An odd IR row carries the frame's end when it is the last row, so its last
  burst goes out at once with the right final flag.
* After an even IR row the frame can only end with the next row, which has
  no IR samples. The writer holds the last burst of an even IR row until the
  next row end (or the next IR sample) and then releases it, marked final if
  that row end was the frame's end. The burst's words stay in the buffer
  meanwhile, which costs nothing because no IR sample arrives in that row.

Arbitration
~~~~~~~~~~~

The three writers share the address channel by whole bursts in round-robin
order (Y, UV, IR) among those with a burst ready, starting after the plane
that was granted last. An address can go out in every cycle in which
``awvalid`` is low or ``awready`` is high, so no cycle is lost between bursts
of different planes. The W beats follow the order of the addresses and never
interleave, and the next burst's first beat follows the last beat of the one
before without a gap when its words are present. The 16 outstanding bursts
are shared by the three planes.

Burst buffers
-------------

Every word in a writer's buffer is stored as a pair of (47,40) SEC-DED
codewords in the bit-interleaved layout of "RAW pool and window word", with
A = samples 0 to 3 and B = samples 4 to 7 of the word, sample 0 in the lowest
10 bits. A word is encoded as it enters the buffer and decoded when it is
loaded into the W register, which takes the decoded samples. A single flip or
an adjacent double flip in a stored word therefore leaves the written bytes
as they were packed.

* Each codeword of a loaded word that decodes with a corrected error counts
  once in ``out_regs_buffer.corrected``, in the cycle after the load. The
  register file adds it to ``CNT_BUFFER_CORRECTED`` and sets
  ``PIXEL_CORRECTED``.
* A loaded word with an uncorrectable codeword goes out as its beat with
  ``wstrb`` zero and ``wdata`` zero, so no bad sample reaches memory. It sets
  ``out_regs_buffer.uncorrectable`` for one cycle after the load, which the
  register file logs as a ``BUFFER_UNCORRECTABLE`` fault with line and
  exposure zero, like the fault of any other protected buffer. The fault is
  fatal, so the abort that follows ends the frame with a frame-abort event.

Words that an abort clears from the buffers are never decoded, so they count
nothing.

Signatures
----------

Each writer runs a CRC-32 (IEEE 802.3, reflected, initial value 0xFFFFFFFF,
final XOR 0xFFFFFFFF) over the bytes of its plane in address order, as they
enter its burst buffer: the Y writer four bytes per beat (Y(2k) low byte,
high byte, then Y(2k + 1)), the UV writer four bytes per odd-row beat (U low,
U high, V low, V high), the IR writer two bytes per IR sample. A frame
without an IR plane has an IR CRC of 0x00000000, the CRC of no bytes. A
sample s is the little-endian container s << 6. The CRC restarts at the
start-of-frame beat. When the frame's last beat has entered, the three CRCs
are queued for the frame and leave with that frame's ``out_ctrl_frame_done``
pulse on ``out_ctrl_crc``. An abort clears the queues.

We compute the CRC where the writer takes its item, so every item advances
it in one cycle, bit 0 of the little-endian item first. A Y or UV item is
four bytes and an IR item two. The IR CRC sees every beat of the frame,
because its start and end marks need not fall on beats with an IR sample,
and it advances only on those that carry one.
The register holds the CRC before the final XOR. A beat that later goes out
with ``wstrb`` zero because its burst-buffer word is uncorrectable has
already been counted as packed, as the interface specification requires.

Each plane has a queue of two CRCs. Two are enough, because at most two
frames are in flight and a frame's entry leaves with its frame-done pulse.
``out_ctrl_crc`` shows the oldest entry of the three queues in every cycle and is
meaningful only with ``out_ctrl_frame_done``. A frame whose last beat has
entered, but whose last response has not arrived before an abort, loses its
entry with the abort, so the next frame-done after the abort carries the
next frame's CRCs.

Responses and frame events
--------------------------

Responses return in address order, because every burst uses ID 0.

* A response of SLVERR or DECERR raises one ``OUT_WRITE`` fault in the next
  cycle, with exposure 0 and line y for a burst of Y row y, or line 2r + 1
  for a burst of UV row r or IR row r. It is raised during an abort too. It comes on
  ``out_ctrl_fault``, apart from ``BUFFER_UNCORRECTABLE``, so the two can meet in one
  cycle.
* ``out_ctrl_frame_done`` pulses once the last Y burst, the last UV burst
  and, in a frame with an IR plane, the last IR burst of the frame have
  their responses, whatever the response codes. Frames complete in order.
  The master learns whether a frame has an IR plane from a queue of two
  entries, which takes the stamp's ``ir_plane`` when the frame's last beat
  leaves the input stage.
* ``out_ctrl_sof_passed`` pulses in the cycle after a start-of-frame beat is
  taken from the tone unit outside an abort.

Abort
-----

While ``ctrl_all_abort`` is high the unit:

* takes no beat, clears its skid buffer, pipeline, chroma state, the three
  writers' buffers (a held IR burst included), the three CRC queues and the
  frame queue, and issues no new address,
* keeps an address whose ``awvalid`` is high, with its payload, until
  ``awready``,
* keeps a W beat that is already presented until ``wready``, and sends every
  other remaining beat of each issued burst with ``wstrb`` zero and
  ``wdata`` zero,
* collects every response and raises no ``out_ctrl_frame_done`` after the
  first cycle of the abort. A frame whose last response arrived in the cycle
  before the abort pulses in that first cycle, and the sequencer drops the
  pulse, so the frame ends aborted with the others.

``out_ctrl_idle`` is high when the unit holds no beat or word and no burst is
outstanding.

Timing
------

The pipeline does not stall. A beat is taken from the input skid buffer only
while every writer has room for it and every beat in flight. Each beat holds
one of the 128 item places of the Y writer, an odd-row beat one of the UV
writer and a beat with an IR sample in a frame with an IR plane one of the
256 places of the IR writer, until its word has left on W.

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - input handshake to Y writer
     - 6
   * - input handshake to UV writer
     - 11
   * - input handshake to IR writer
     - 1
   * - last sample of a burst into its writer to ``awvalid``, idle channel
     - 3

At one beat per cycle on a 3840-wide frame the Y plane needs 0.25 W beats
per cycle and the UV plane 0.25 in odd rows. An IR plane adds 0.125 in its
rows, so with IR on the odd rows the peak is 0.625 beats per cycle. The
results below were measured with ``wready`` low in 25 % of the cycles (0.75
beats per cycle available), ``awready`` low in 40 % and B responses delayed
at random and returned in order, on a strip of 3840 x 64.

.. list-table::
   :header-rows: 1

   * - Planes
     - B delay up to
     - Input
   * - Y and UV
     - 400 cycles
     - never stalls
   * - Y and UV
     - 800 cycles
     - stalls at times
   * - Y, UV and IR on the odd rows
     - 350 cycles
     - never stalls
   * - Y, UV and IR on the odd rows
     - 400 cycles
     - stalls for 3 to 14 cycles per strip (seeds 5 to 7)

The stalls come from the outstanding limit. The responses return in order,
so a burst keeps its place until every earlier response is back, and with
three planes at their peak 16 bursts are then outstanding for long enough
that the UV writer fills. In the stalls we traced, W was idle only while all
16 places were taken.

Bus timeout watcher
-------------------

``da_axi_timeout`` watches the handshakes of one AXI4 master and runs the
timers of "Bus timeouts" in the interface specification. The top level places
one on ``m_out`` and one on ``m_ref``. The watcher only observes the bus.

.. list-table::
   :header-rows: 1

   * - Parameter or port
     - Direction
     - Type
     - Meaning
   * - ``MASTER``
     - parameter
     - ``logic [1:0]``
     - exposure field of the fault (``MASTER_OUT`` 0, ``MASTER_REF`` 1)
   * - ``HAS_READ``
     - parameter
     - ``bit``
     - AR and R timers present (set on ``m_ref``)
   * - ``COUNT_W``
     - parameter
     - ``int unsigned``
     - width of the burst counts, 5 by default
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock and synchronized reset
   * - ``regs_timeout``
     - in
     - ``timeout_t``
     - ``BUS_TIMEOUT`` limit in cycles, zero disables
   * - ``axi_awvalid``, ``axi_awready``
     - in
     - logic
     - write address handshake
   * - ``axi_wvalid``, ``axi_wready``, ``axi_wlast``
     - in
     - logic
     - write data handshake
   * - ``axi_bvalid``, ``axi_bready``
     - in
     - logic
     - write response handshake
   * - ``axi_arvalid``, ``axi_arready``
     - in
     - logic
     - read address handshake, tied low without ``HAS_READ``
   * - ``axi_rvalid``, ``axi_rready``, ``axi_rlast``
     - in
     - logic
     - read data handshake, tied low without ``HAS_READ``
   * - ``timeout_fault``
     - out
     - ``fault_t``
     - one cycle per expiry, cause ``BUS_TIMEOUT``, exposure ``MASTER``,
       line the channel code

The B condition needs the number of bursts whose address and last W beat are
both transferred and whose response is not. We keep two counts, addresses
and last W beats, each less the responses, and the condition holds while both
are above zero. A last W beat transferred before its address therefore
starts nothing until the address is transferred. The R condition uses the
count of read addresses less last R beats. A handshake is counted at the end
of its cycle, so B and R can wait from the cycle after the handshake that
completes the burst or address. The counts saturate instead of wrapping,
which never happens with at most 16 bursts outstanding per master.

A timer counts the waiting cycles of its channel, the present one included,
and compares the count with ``regs_timeout`` in every cycle. The fault leaves
a register, so a condition that holds from cycle s on with limit L gives
``timeout_fault`` in cycle s + L. With limit 1 that is the cycle after the
first waiting cycle. A limit written below a running count expires the timer
in the cycle it is seen.

* A timer that has expired raises nothing more until its condition has been
  false for a cycle.
* When several timers expire in one cycle, their faults leave one per cycle
  in the order of the channel codes, lowest first. The others wait in a
  register of five bits.
* A channel that expires again while its earlier fault still waits there is
  merged with it. This can happen only with a limit of a few cycles and
  several channels expiring close together.
* Writing zero to ``BUS_TIMEOUT`` drops the faults that still wait.
