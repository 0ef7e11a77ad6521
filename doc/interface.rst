Darmstadt-ISP interface specification
=====================================

Darmstadt-ISP takes three line-interleaved RAW exposures on an AXI4-Stream
port and writes 10-bit YUV 4:2:0 frames to DRAM through an AXI4 write master.
A second AXI4 master reads and writes the temporal reference frame. Software
programs the block through APB4 and is told of faults by one level interrupt.
Two cameras can share the block one whole frame at a time. Each frame names
its camera on the input stream and runs on that camera's settings, tables,
reference frames and zone gains, with no software action between frames.

This document is what a verifier needs. It covers the ports, the word and
beat formats, the register map, the commit, abort and reset rules, and the
outcome wherever two requests meet on one resource. The pixel arithmetic of
each unit is specified bit for bit in the unit chapters listed at the end,
which are part of this specification.

Clock and reset
---------------

Everything runs on ``clk`` (600 MHz). ``rst_n`` is an active-low
asynchronous reset. Its release is synchronized inside the block, so the
first cycle after reset is the first rising edge of ``clk`` at which the
synchronized reset is high. There is one clock domain, so a reset of the
domain is a reset of the whole block.

* While ``rst_n`` is low, and until its synchronized release, no port accepts
  a transfer. ``s_axis_tready``, ``apb_pready``, every AXI ``*valid`` output
  and ``irq`` are low.
* The AXI and AXI4-Stream peers must be reset with the block, as those
  protocols require, so no transaction is orphaned. To reset the block alone,
  software first clears ``CTRL.enable`` and waits for ``STATUS.idle``.
* Register accesses work from the first cycle after reset. Table-window
  accesses are held with ``apb_pready`` low until ``STATUS.init_done`` is set,
  then complete normally.
* Every control register and counter takes its reset value. Tables are
  written with their defaults by the init engine, which takes at most 4,096
  cycles.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axis_tdata``
     - in
     - 32
     - pixel 0 (left) in [11:0], pixel 1 in [27:16]; [15:12] and [31:28]
       are ignored
   * - ``s_axis_tuser``
     - in
     - 4
     - [0] frame start, [2:1] exposure index (0 longest, 2 or 3
       shortest), [3] camera index
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a line
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - handshake
   * - ``m_out_aw*``
     - out/in
     - see below
     - AXI4 write address: ``awid`` 4, ``awaddr`` 40, ``awlen`` 8,
       ``awsize`` 3, ``awburst`` 2, ``awlock`` 1, ``awcache`` 4,
       ``awprot`` 3, ``awqos`` 4, ``awvalid``, ``awready``
   * - ``m_out_w*``
     - out/in
     - see below
     - ``wdata`` 128, ``wstrb`` 16, ``wlast``, ``wvalid``, ``wready``
   * - ``m_out_b*``
     - in/out
     - see below
     - ``bid`` 4, ``bresp`` 2, ``bvalid``, ``bready``
   * - ``m_ref_*``
     - both
     - as ``m_out_*`` plus AR and R
     - AXI4 read/write master for the reference frame: ``arid`` 4,
       ``araddr`` 40, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2, ``arlock``,
       ``arcache`` 4, ``arprot`` 3, ``arqos`` 4, ``arvalid``, ``arready``,
       ``rid`` 4, ``rdata`` 128, ``rresp`` 2, ``rlast``, ``rvalid``,
       ``rready``
   * - ``apb_paddr``
     - in
     - 17
     - byte address, bits [1:0] ignored, bit 16 the camera window
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 32, 4, 3
     - write data; ``pstrb`` and ``pprot`` are ignored, every write is a
       whole word
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - 32, 1, 1
     - read data, wait state, error
   * - ``irq``
     - out
     - 1
     - level interrupt, ``ERR_STATUS & IRQ_ENABLE`` not zero

Both AXI masters use ID 0 on every channel, ``awsize``/``arsize`` 4
(16 bytes), ``burst`` INCR, ``lock`` 0, ``cache`` 4'b0011, ``prot`` 0 and
``qos`` 0. Bursts are at most 16 beats and never cross a 4 KB boundary.

Input stream
------------

A frame is ``FRAME_SIZE.width`` pixels wide (a multiple of 16 from 64 to
3840) and ``FRAME_SIZE.height`` lines high (even, 16 to 2160). Each line is
``width / 2`` beats with ``tlast`` on the last one. A frame carries three
or four exposures, as ``EXPOSURES`` of the frame's settings says. The stagger
registers give D1 (exposure 1's lag in lines), D2 (exposure 2's lag) and, in
four-exposure frames, D3 (exposure 3's lag), with 0 <= D1 <= D2 <= 16, and
D2 <= D3 <= 16 where D3 is used. Software keeps the stagger within these
bounds. A deeper stagger can fill the line pool before any merged line can be
read, and the line start that then finds no free slot raises
``POOL_OVERFLOW``. Let L be D3 in four-exposure frames and D2 in
three-exposure frames.

The lines of a frame arrive in line periods t = 0 to height - 1 + L. Line
period t carries, in this order and each only where the line exists:

#. exposure 0 line t,
#. exposure 1 line t - D1,
#. exposure 2 line t - D2,
#. in four-exposure frames, exposure 3 line t - D3.

The frame-start flag is set on the first beat of exposure 0 line 0 and on no
other beat. Every line of the frame precedes the next frame start. Beats may
have gaps of any length, and ``tvalid`` need not stay high within a line.

The camera index of the frame-start beat names the frame's camera (0 or 1),
and every other beat of the frame carries the same index. Frames of the two
cameras arrive in any order (A B A B, A A B, B first after reset, ...). With
one camera the index is always 0. Frames of three and of four exposures may
follow each other in any order, of one camera or of both.

A four-exposure 3840 x 2160 frame is 16.6 million beats. The input carries
one beat per cycle during a line, so the frames of both cameras together
must keep within 746 Mpix/s for three-exposure frames and 995 Mpix/s for
four-exposure frames (for example one 3840 x 2160 camera at 30 frames per
second in either mode), or ``tready`` will drop.

The aligner holds the settings of the frame being received, which are those
of the context that its frame start filled (see Configuration). It checks
every beat and raises a fatal stream fault as soon as a beat breaks a rule:

.. list-table::
   :header-rows: 1

   * - Cause
     - Raised at
   * - ``LINE_LENGTH``
     - a beat with ``tlast`` before the last beat of its line (short line),
       or the last beat of a line without ``tlast`` (long line)
   * - ``LINE_ORDER``
     - the first beat of a line whose exposure index is not the one the
       sequence above expects next (a missing, repeated or swapped line)
   * - ``EXPOSURE_INDEX``
     - a beat with exposure index 3 in a three-exposure frame, also at the
       first beat of a line, where it raises this cause and not
       ``LINE_ORDER``, or a beat whose exposure index differs from the first
       beat of its line
   * - ``CAMERA_INDEX``
     - a beat of a frame whose camera index differs from that of the
       frame's frame-start beat; a beat that also breaks another rule raises
       only the other fault
   * - ``FRAME_START``
     - a frame-start flag on any beat other than the first beat of
       exposure 0 line 0 of a new frame, or a beat without the flag where a
       new frame must start (after the last line of a frame)
   * - ``BEAT_GAP``
     - ``GAP_LIMIT`` not zero and more than ``GAP_LIMIT`` consecutive idle
       cycles inside a frame; an idle cycle has ``tready`` high and
       ``tvalid`` low, and inside a frame means from the frame-start beat to
       the last beat of the frame
   * - ``POOL_OVERFLOW``
     - the first beat of a line arrives, no line slot is free, and no
       readout is running or ready to start

The fault records the exposure and line number that the aligner expected at
that beat, and the camera of the frame being received (of the beat itself
when no frame is being received). ``irq`` rises within 8 cycles of the faulting beat when the cause
is enabled. A frame-start beat that raises a fault is not accepted and takes
no commit.

``tready`` is high whenever the block can take a beat. It is low in reset,
while no line slot is free and a readout is running or ready, and while a
new frame start is waiting because two frames are already in flight (see
Frames in flight). While ``CTRL.enable`` is clear, and while an abort runs,
``tready`` is high and every beat is discarded.

After reset, after ``CTRL.enable`` is set and after an abort, the aligner
discards beats until the next frame-start beat.

Colour filter patterns
----------------------

Each camera has a Bayer sensor or an RGB-IR sensor, as ``PATTERN`` of the
frame's settings says. The pattern gives the channel (R, G, B or IR) of
pixel (x, y) from x mod 4 and y mod 4, and the block works on the mosaic as
it came from merge to the demosaic. A Bayer frame's channels follow
``STAGGER.cfa`` as before. For RGB-IR frames ``STAGGER.cfa`` plays no part
in the channels, but it still selects the lens-shading grids of a 2x2 frame
(see the front-end chapter).

The 2x2 pattern has one R, G, B and IR pixel per 2x2 cell, with G and IR on
one diagonal. With cs = ``PATTERN.phase[0]``, rs = ``PATTERN.phase[1]`` and
the cell

.. code-block:: text

   G  R
   B  IR

the channel of (x, y) is the cell's entry in row (y + rs) mod 2 and column
(x + cs) mod 2, with R and B exchanged when ``PATTERN.phase[2]`` is set. The
eight settings give the eight arrangements. ``PATTERN.phase[3]`` is ignored.

The 4x4 pattern keeps Bayer's green checkerboard and splits the other sites
into IR on every second row and column and R and B on the rest. With
cs = ``PATTERN.phase[1:0]``, rs = ``PATTERN.phase[3:2]`` and the tile

.. code-block:: text

   B  G  R  G
   G  IR G  IR
   R  G  B  G
   G  IR G  IR

the channel of (x, y) is the tile's entry in row (y + rs) mod 4 and column
(x + cs) mod 4. The 16 settings give the 16 phases, R and B exchanged
included.

In both RGB-IR patterns the IR sites have a period of two in each direction,
so the IR pixels form a W/2 x H/2 image. The front end, the spatial
denoiser, the line stores and the demosaic take same-channel taps from the
pattern, and their chapters give the taps and the frame-edge rules. Merge and
the temporal denoiser's filter work pixel by pixel and do not depend on the
pattern. The temporal denoiser's line store conceals like the others.
The IR plane meets the YUV output's accuracy target, a PSNR of at least
48 dB against the double-precision model.
``da_pkg::site_channel`` gives the channel of a site. The channel codes
(0 R, 1 G, 2 IR, 3 B) also number the black-level slots and LSC grids of a
4x4 frame.

The IR plane has no resilience figure of its own in the top-level tests, so
we measured it in the reference model alone with ``make
model-resilience-rgbir``. The run takes the scene and settings of the
every-unit resilience tests (eight frames with motion, every unit on) in
each RGB-IR pattern, with the IR sites at 0.6 of the scene, ``IR_PLANE``
enabled and an IR column of -0.25, and draws flips into the three line
stores, the tile cache and the DRAM reference words, as the temporal
denoiser chapter describes. The other RAM words, the output writers' burst
buffers included, are left out because their interleaved pair codes correct
every single and adjacent double flip. The table gives the output MRED
against the fault-free output over seeds 1 to 10, as the mean and the
largest run. Every plane stays below the 0.5 % target, the IR plane
included.

.. list-table::
   :header-rows: 1

   * - Pattern
     - F1, F2
     - Y
     - U
     - V
     - IR
   * - 2x2
     - 4 %, 0.08 %
     - 0.063 %, 0.083 %
     - 0.009 %, 0.013 %
     - 0.009 %, 0.011 %
     - 0.054 %, 0.095 %
   * - 2x2
     - 1 %, 0.02 %
     - 0.013 %, 0.023 %
     - 0.002 %, 0.003 %
     - 0.003 %, 0.006 %
     - 0.010 %, 0.020 %
   * - 4x4
     - 4 %, 0.08 %
     - 0.079 %, 0.113 %
     - 0.011 %, 0.025 %
     - 0.009 %, 0.013 %
     - 0.056 %, 0.095 %
   * - 4x4
     - 1 %, 0.02 %
     - 0.021 %, 0.059 %
     - 0.003 %, 0.008 %
     - 0.003 %, 0.005 %
     - 0.009 %, 0.021 %

Output frames
-------------

Samples are 10 bits, placed in the upper bits of a 16-bit little-endian
container (sample << 6). The Y plane has ``height`` rows of ``width``
samples; row r starts at ``Y_BASE + r * STRIDE.y``. The UV plane has
``height / 2`` rows of ``width / 2`` pairs; row r starts at
``UV_BASE + r * STRIDE.uv`` and pair x holds U at byte 4x and V at byte
4x + 2. Bases and strides must be multiples of 16, and a stride must be at
least the row's length in bytes. Bytes between the end of a row and the
next row's start are never written.

Every written beat has all strobes set, except the beats of a burst that an
abort cut short and a beat whose burst-buffer word is uncorrectable, which
have ``wstrb`` zero. The order of bursts, and the split of a row into bursts
within the rules above, is free. Y and UV bursts interleave freely. A burst's first W beat is never presented before that
burst's ``awvalid`` has been asserted. W beats do not wait for ``awready``,
so a slave that waits for ``wvalid`` before ``awready`` does not deadlock.

The address, data and strobes of a burst do not change while their ``valid``
waits for ``ready``, through an abort too. An address counts as issued, and
the burst as outstanding, from the cycle its ``awvalid`` rises. A ``bresp``
of SLVERR or DECERR is a fatal ``OUT_WRITE`` fault, and a word that the
output writer's burst buffer cannot correct is a fatal ``BUFFER_UNCORRECTABLE`` fault.

A frame of an RGB-IR pattern whose ``IR_PLANE.enable`` is set also writes
an IR plane. The frame's stamp carries the decision (``ir_plane``), which is
made at the frame start from the frame's context, so a Bayer frame never
writes one whatever ``IR_PLANE.enable`` holds. The IR plane has
``height / 2`` rows of ``width / 2`` samples in the same containers. Row r
starts at ``IR_BASE + r * IR_PLANE.stride`` and holds, at sample x', the
IR pixel of input row 2r or 2r + 1 and column 2x' or 2x' + 1, whichever is
the IR site. The IR samples are the tone unit's IR output (see the tone
chapter). The base and stride rules above hold, bursts are 256 bytes at
most with none across 4 KB, and the three planes share the outstanding
limit and interleave freely. The IR plane's bursts follow the Y and UV rules
for valid, strobes, aborts and error responses, with the same causes
(``OUT_WRITE``, ``BUFFER_UNCORRECTABLE``, ``BUS_TIMEOUT`` with master
``m_out``).

A frame is done when every write of its Y and UV planes, of its IR plane if
it has one, and of its reference frame has its B response, its statistics are stored (see
Statistics) and the sweep that it started, if any, has completed (see Rest
scrub).

The output writer computes a CRC-32 over the bytes of each plane in address
order, that is the bytes of rows 0, 1, ... of the plane with the bytes of a
row in address order and the bytes between rows left out. The CRC is the one
of IEEE 802.3 (polynomial 0x04C11DB7, reflected input and output, initial
value 0xFFFFFFFF, final XOR 0xFFFFFFFF). At a frame-done event ``CRC_Y``,
``CRC_UV`` and ``CRC_IR`` of the frame's camera take the three CRCs of that
frame. ``CRC_IR`` of a frame without an IR plane is the CRC of no bytes,
0x00000000. They are computed from the samples
the writers pack, so a beat sent with ``wstrb`` zero after an uncorrectable
burst-buffer word does not change them, and such a frame is aborted anyway.

Reference frames
----------------

The temporal denoiser blends each frame with the reference frame that the
previous frame left in DRAM, and writes a new one. The arithmetic is in the
temporal denoiser chapter. Here we give what is seen on ``m_ref``.

A reference frame holds one reference word per pixel. Each camera has two
reference buffers, given by its own ``REF_BASE_0``, ``REF_BASE_1`` and
``REF_STRIDE`` (the frame's context holds them). Pixel (x, y) of buffer b
sits at the 4-byte little-endian word at
``REF_BASE_b + y * REF_STRIDE + 4 * x``. A 128-bit beat therefore holds
pixels x to x + 3, pixel x in bits [31:0]. ``REF_BASE_0``, ``REF_BASE_1``
and ``REF_STRIDE`` are multiples of 256, because their bits [7:0] are
read-only zero. The stride must be at least 4 * width. Bytes between the end
of a row and the next row are never written or read.

Each camera keeps a buffer select, 0 after reset. An accepted frame start
of camera c is stamped with ``ref_write`` equal to c's select and
``ref_read`` its inverse, so the frame reads the buffer that c's previous
accepted frame wrote, and c's select then toggles. The first accepted frame
of each camera after reset writes buffer 0. The reference DMA takes the
buffers from the stamp alone, never from the context index. An abort does not
reset the selects. With one camera the select equals the context index, as in
a single-camera stream.

A frame uses the reference (reads it) when all of these hold:

* ``TNR_CTRL.enable`` is set in its context,
* its stamp has ``no_history`` clear,
* none of the reference writes of its camera's previous accepted frame had
  an error response.

A frame that does not use the reference issues no read. A frame with
``TNR_CTRL.enable`` set writes its whole reference frame, whether or not it
used one. A frame with ``TNR_CTRL.enable`` clear neither reads nor writes.

Reads are bursts of 4 beats (one tile of 16 pixels, 64 bytes, aligned to
64 bytes). At most 16 read bursts are outstanding. The reads of a frame
start when that frame has been accepted and every reference write of every
earlier accepted frame, of either camera, has its B response, so a read
never overtakes a write to the same buffer. The order of the reads is free, but no tile of a frame is read
twice.

Writes are bursts of at most 16 beats (256 bytes) that never cross a
256-byte boundary; the last burst of a row is shorter when the row length is
not a multiple of 256 bytes. Every write beat of a frame has all strobes
set, except the beats of a burst that an abort cut short, which have
``wstrb`` zero. Scrub writes (see Rest scrub) set the strobes of corrected
words only.
The order of the write bursts is free. Each row is written exactly once.

The rules of ``m_out`` apply to ``m_ref`` too: an address counts as issued
from the cycle its ``valid`` rises and is held with its payload until
``ready``, through an abort too; a burst's first W beat is never presented
before its ``awvalid`` and never waits for ``awready``.

An ``rresp`` of SLVERR or DECERR on any beat of a read burst makes its tile
fall back (see the temporal denoiser chapter). It is counted in
``CNT_REF_READ_ERROR`` and sets the non-fatal cause ``REF_READ``. A
``bresp`` of SLVERR or DECERR is counted in ``CNT_REF_WRITE_ERROR`` and sets
the non-fatal cause ``REF_WRITE``, and the next frame of the same camera does
not use the reference. A frame of the other camera is not affected. Neither aborts a frame.

Rest scrub
~~~~~~~~~~

A camera's reference frame rests in DRAM while the other camera streams, and
collects flips for every frame period it rests. The reference DMA therefore
sweeps a resting reference and writes back the words that it corrects.

Let camera c stream while camera r (the other camera) rests. An accepted
frame start of c sweeps r's reference when all of these hold:

* the accepted frame before it, since reset, the last setting of
  ``CTRL.enable`` or the last completed abort, was also of camera c, and an
  accepted frame of r came earlier in that time (the frame is the second or
  a later consecutive frame of c after r's last frame),
* ``TNR_CTRL.enable`` is set in r's active set,
* no commit of r is pending. A commit write of r that completes in the cycle
  of the frame-start beat counts as pending,
* none of the reference writes of r's last accepted frame had an error
  response, and no scrub write of r since then had one.

A B A B therefore sweeps nothing, and A A A B sweeps in the second and third
A frames. The sweep covers r's read buffer, the buffer that r's next frame
will read, with r's ``FRAME_SIZE``, ``REF_BASE_0`` or ``REF_BASE_1`` and
``REF_STRIDE`` from r's active set, taken at the frame start.

A sweep reads every row of that buffer in address order, rows from 0 to
height - 1 and each row from its start. Its reads are bursts of at most 16
beats (256 bytes) that never cross a 256-byte boundary, so the last burst of
a row is shorter when the row is not a multiple of 256 bytes. They carry the
same ARID as the frame's reads, so every R beat returns in issue order. At
most eight scrub read bursts are outstanding beside the frame's 16. A frame
read address that is ready in the same cycle as a scrub read address is
presented first.

Every word of a scrub burst is decoded with the reference-word code. A word is
corrected when the head or the mantissa-and-history code corrected a flip and
neither is uncorrectable. A burst with at least one corrected word and no
SLVERR or DECERR beat is written back to the same address with the same
length. Its W beats carry the corrected words, and ``wstrb`` is set on the
four byte lanes of each corrected word only, so every other word, including
one that the code cannot correct, stays exactly as read. A burst without a
corrected word is not written. The scrub write address is presented only
once the whole burst is corrected and buffered. Write bursts of the frame
and of the sweep are ordered at AW, and the W beats of each burst follow in
the order of their addresses, with no beat of another burst between them.
At most 16 frame write bursts and 8 scrub write bursts are outstanding.

The sweep belongs to the frame that starts it. It starts when that frame is
accepted, or, when the sweep of an earlier frame still runs, as soon as that
sweep ends. It is never cut short except by an abort. The frame's frame-done
event waits until every scrub read has its last R beat and every scrub write
its B response. The reads of every later frame wait for the same, as they
wait for the writes of every earlier frame, so r's next frame reads the
swept buffer.

A sweep of r's buffer takes about half a cycle per pixel of r's frame
(4 bytes a pixel at about 8 bytes a cycle with 256-cycle reads), and a
three-exposure frame of c lasts about 1.5 input cycles per pixel of c's
frame. A sweep therefore ends within the frame that starts it while r's
frame has at most 2.5 times the pixels of c's frame, the size limit. Beyond
it, the frame's done and r's next reads wait for the sweep, and a later frame
start may wait with ``tready`` low while two frames are in flight. In A A A B
with two 3840 x 2160 cameras at 15 frames per second each, two of every four
frame periods sweep a 33 MB reference, which adds about 1.0 GB/s of reads
to the 2.75 GB/s of the frames, plus the writes of every burst that holds a
corrected word (at most the same again). A B A B adds nothing.

The outcome where a sweep meets something else:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - r's frame start accepted while a sweep of r runs
     - the sweep goes on; r's frame's reads wait until the sweeping frame
       is done, so they read the swept buffer
   * - commit of r while a sweep of r runs
     - the running sweep completes; no later frame start sweeps r while the
       commit is pending
   * - abort during a sweep
     - no new scrub address; issued bursts retire as every burst does in an
       abort; the sweep counts nothing more and is not completed
   * - scrub read burst with SLVERR or DECERR
     - not written back, counted in r's ``CNT_SCRUB_READ_ERROR``, sets the
       non-fatal cause ``SCRUB_READ``; the sweep goes on
   * - scrub write response SLVERR or DECERR
     - counted in r's ``CNT_SCRUB_WRITE_ERROR``, sets the non-fatal cause
       ``SCRUB_WRITE``; r's next frame does not use the reference
   * - scrub transaction and a hung slave
     - the bus timeouts of ``m_ref`` count scrub transactions like any other
   * - counter clear in the cycle of a scrub increment
     - the counter holds the increment

``STATUS.scrubbing`` of camera r is set from the second cycle after the
frame-start beat that starts a sweep of r (or waits to start it) until that
sweep's last response, or until an abort completes. Once it reads 0 after a
commit of r, no scrub transaction of r is outstanding and none will be
issued while the commit is pending, so r's buffers may be reused.
When r's write error keeps an announced sweep from starting, the bit reads 1
in that second cycle only. ``CNT_SCRUB_CORRECTED`` counts the words written
back, ``CNT_SCRUB_SWEEPS`` the completed sweeps. Both are per camera, in the
window of the swept camera. A word corrected by a sweep sets no
``PIXEL_CORRECTED`` cause, because no pixel of a frame in flight reads it.

Bus timeouts
------------

Each master watches its own channels with the limit ``BUS_TIMEOUT``
(``BUS_TIMEOUT`` zero disables the watch). A timer counts consecutive cycles
of each of these conditions and restarts at zero when its condition is false:

.. list-table::
   :header-rows: 1

   * - Channel
     - Code
     - Counting while
   * - AW
     - 0
     - ``awvalid`` high and ``awready`` low
   * - W
     - 1
     - ``wvalid`` high and ``wready`` low
   * - B
     - 2
     - some burst has its address and its last W beat transferred and no B
       response yet, and no B response is transferred in the cycle
   * - AR (``m_ref`` only)
     - 3
     - ``arvalid`` high and ``arready`` low
   * - R (``m_ref`` only)
     - 4
     - some read burst has its address transferred and not yet its last R
       beat, and no R beat is transferred in the cycle

When a timer reaches ``BUS_TIMEOUT`` the master raises a fatal
``BUS_TIMEOUT`` fault, logged with the master in the exposure field
(0 ``m_out``, 1 ``m_ref``) and the channel code in the line field. A timer
that has fired raises nothing more until its condition has been false for a
cycle. A write of ``BUS_TIMEOUT`` below the count of a running timer makes
that timer fire at once. When several timers of a master reach the limit in the same cycle,
the master raises one fault per cycle, in the order of the channel codes,
lowest first, so the lowest channel is logged. The timers run during an abort
too. ``bready`` and ``rready`` are high
in every cycle after reset, so the B and R timers count only the slave's
delay. With the reset value of 4,096 cycles a hung slave raises ``irq``
within 4,100 cycles of the stall, which is below one input line time
(5,760 cycles) and far above the latency of a slave with 256-cycle reads and
25 % backpressure.

Word formats
------------

HDR sample
~~~~~~~~~~

A merged sample is 17 bits: class (2), exponent e (4) and mantissa m (11).
Units compute on the exact value of a sample in units of 2^-14 (u20.14, 34
bits), which we call its wide value W.

For e = 1 to 15 the sample is a binary float with a hidden one:

.. code-block:: text

   W = (2048 + m) * 2^(e + 7)          value (2048 + m) * 2^(e - 7)

so values from 32 up keep 12 significant bits, and the largest sample is
4095 * 2^8 (e = 15, m = 2047).

Exponent 0 covers the values below 32 and is not uniform. Its first 128
codes are a linear part from 0 to 1, and the other 1,920 codes form 80
segments of 24 codes, each segment about a sixteenth of an octave wide:

.. code-block:: text

   m < 128:   W = 128 * m                                  step 2^-7
   m >= 128:  j = m - 128,  s = j div 24,  i = j mod 24
              W = B[s] + i * S[s]

   B[0]   = 2^14
   S[s]   = (B[s] * 1944) >> 20                            s = 0 .. 79
   B[s+1] = B[s] + 24 * S[s]

Segment s starts near 2^(s / 16), and its step S[s] is at most 0.1854 % of
B[s] (30 at s = 0, 931 at s = 79). The last exponent-0 code has
W = 523,629, and the next code (e = 1, m = 0) is W = 2^19, a gap of 659.
B[80] is not a code. Seen as an unsigned number {e, m}, the code orders the
values strictly, so comparisons on codes and on values agree. Between two
neighbouring codes from a value of 1 up, half the gap is at most 0.0927 % of
the lower one.

``rtl/common/da_sample_table_pkg.sv`` holds B and S as constants. It is
generated, with the lookup tables of the encoder and the decoder, by
``rtl/common/da_sample_table.py`` from the rule above. The generator checks
the order of the codes, the bound on half a gap and the encoder's rounding
against the nearest code for every value below 2^19, and writes nothing when
a check fails.

.. list-table::
   :header-rows: 1

   * - Class
     - Code
     - Meaning
   * - valid
     - 0
     - ordinary sample
   * - saturated
     - 1
     - clipped at the top of an exposure's range or of the sample's range
   * - concealed
     - 2
     - replaced from neighbours after a storage fault
   * - invalid
     - 3
     - lost, with no usable neighbour

A unit that produces a sample rounds a u20.14 value v (34 bits) in one step:
to the sample whose W is nearest to v, and to the larger of two that are
equally near. A value above the largest sample becomes the largest sample.
Every unit encodes with the one encoder block, ``da_sample_enc``, and
decodes with the one decoder block, ``da_sample_dec``. The encoder keeps the
class it is given, also when it clamps, because the class is the producing
unit's decision.

.. list-table::
   :header-rows: 1

   * - Block
     - Input
     - Output
     - Latency
   * - ``da_sample_dec``
     - ``in_sample`` (``hdr_t``)
     - ``out_wide`` (W, ``wide_t``), ``out_lin`` (L, ``lin_t``)
     - ``SAMPLE_DEC_LAT`` = 3
   * - ``da_sample_enc``
     - ``in_value`` (v, ``wide_t``), ``in_cls``
     - ``out_sample`` (``hdr_t``)
     - ``SAMPLE_ENC_LAT`` = 7

Both blocks move every stage by one step in each cycle in which ``advance``
is high, and hold while it is low. They have no reset.

The units after the temporal denoiser that compute on linear values (spatial
denoise, demosaic, colour matrix, tone) work on the u20.6 value
L = (W + 128) >> 8, 26 bits. For e >= 1 this is exact. The temporal
denoiser and line-store concealment average in W.

SEC-DED codes
~~~~~~~~~~~~~

Every SEC-DED code in the block is built the same way from k data bits. The
codeword has n = k + r + 1 bits, with r the least number such that
2^r >= k + r + 1. Codeword bit 0 is the overall parity. Bits 1 to k + r are
Hamming positions. The check bits sit at the power-of-two positions, and
data bit i sits at the i-th position, counting up, that is not a power of
two. Check bit 2^j is the XOR of the data bits at positions with bit j set.
Bit 0 makes the XOR of the whole codeword zero.

On decode, the syndrome s is the XOR of the positions of every set bit, and
p is the XOR of the whole codeword:

* s = 0 and p = 0: clean.
* p = 1 and s <= k + r: single error at position s (s = 0 is the parity bit
  itself); it is corrected.
* otherwise: uncorrectable; the data bits are passed on as read.

The codes in use are (18,12) for RAW pixels and table entries, (16,11) for
the chroma row sums, (47,40) for the output writer's burst-buffer words,
(11,6) for the head of the protected word and (39,32) for tile-cache words.
The mantissa and history of the reference word have a code of their own,
given under "Reference word".

RAW pool and window word
~~~~~~~~~~~~~~~~~~~~~~~~

A word of 36 bits holds two (18,12) codewords A and B, bit-interleaved:
word bit 2i is A's bit i and word bit 2i + 1 is B's bit i. An adjacent double
flip therefore lands in two codewords and is corrected. A beat is stored as
A = pixel 0 and B = pixel 1. Table RAM words use the same layout.

Protected word
~~~~~~~~~~~~~~

The 24-bit protected word holds a sample. Its head (exponent and class) is an
(11,6) codeword S with data bits d[3:0] = exponent and d[5:4] = class. The
mantissa has two even-parity bits: pe over m[0], m[2], ... m[10] and po over
m[1], m[3], ... m[9], each set so that the XOR of its group is zero. The bits
are placed as follows (word bit: content):

.. list-table::
   :header-rows: 1

   * - Bits
     - Content
   * - 0, 2, 4, ... 20
     - S[0], S[1], ... S[10] (word bit 2i holds S[i])
   * - 1, 5, 9, 13, 17, 21
     - m[0], m[2], m[4], m[6], m[8], m[10]
   * - 3, 7, 11, 15, 19
     - m[1], m[3], m[5], m[7], m[9]
   * - 22
     - po
   * - 23
     - pe

No two adjacent bits belong to S, and two adjacent mantissa-side bits always
belong to different parity groups. Every single or adjacent double flip
therefore decodes as written, corrected (a single flip in S) or flagged. The
decoder reports ``corrected`` (S single error), ``head_fail`` (S
uncorrectable) and ``mantissa_fail`` (either group's parity fails).

Reference word
~~~~~~~~~~~~~~

The 32-bit reference word is the protected word of a sample in bits [23:0],
the 3-bit history count h in bits [26:24] and five check bits c[4:0] in
bits [31:27]. The check bits and the mantissa's two parity bits are the
seven check rows of one SEC-DED code over the 11 mantissa bits and h, so the
protected word in bits [23:0] is exactly the one the line stores hold. Row E
is pe with the even mantissa bits, row O is po with the odd ones, and rows
0 to 4 are c[0] to c[4] with the data bits marked in the table. Each check
bit is the XOR of the data bits marked in its row.

.. list-table::
   :header-rows: 1

   * - Data bit
     - E
     - O
     - 0
     - 1
     - 2
     - 3
     - 4
   * - m[0]
     - x
     -
     - x
     - x
     -
     -
     -
   * - m[1]
     -
     - x
     - x
     -
     -
     - x
     -
   * - m[2]
     - x
     -
     -
     -
     - x
     - x
     -
   * - m[3]
     -
     - x
     -
     - x
     -
     - x
     -
   * - m[4]
     - x
     -
     - x
     -
     -
     -
     - x
   * - m[5]
     -
     - x
     -
     - x
     -
     -
     - x
   * - m[6]
     - x
     -
     -
     - x
     - x
     -
     -
   * - m[7]
     -
     - x
     -
     -
     - x
     -
     - x
   * - m[8]
     - x
     -
     -
     -
     -
     - x
     - x
   * - m[9]
     -
     - x
     -
     - x
     - x
     -
     -
   * - m[10]
     - x
     -
     - x
     -
     - x
     -
     -
   * - h[0]
     -
     -
     - x
     -
     -
     - x
     - x
   * - h[1]
     -
     -
     - x
     -
     - x
     -
     - x
   * - h[2]
     -
     -
     -
     - x
     - x
     - x
     -

Every column, the check bits' own included, has odd weight and no two are
equal. On decode the syndrome is the seven row checks of the word as read.
A zero syndrome is clean. A syndrome equal to a data bit's column corrects
that bit, and one with a single bit set is a flipped check bit, which also
counts as corrected while the data stand as read. Any other
syndrome is uncorrectable, and the mantissa and h are then passed on as
read. The head is decoded as in the protected word.

The decoder reports ``corrected`` (the head or the mantissa-and-history code
corrected a bit), ``broken`` (the head is uncorrectable) and ``flagged``
(the mantissa-and-history code is uncorrectable). A word may be both broken
and flagged. Every single flip in a reference word is corrected. Every
double flip is corrected when its two bits lie one in the head and one in
the mantissa-and-history code, and is otherwise broken or flagged, whether
or not the two bits are adjacent.

Configuration
-------------

Each camera c has its own shadow set of scalar registers, its own active
set, two banks of every table, its own commit request and its own busy
status. All of them sit in camera c's register window (see Register map).
Software writes c's shadow set and the shadow banks of c's tables, then
writes ``CTRL.commit`` in c's window. The request is taken by the next
accepted frame start of camera c whose beat is transferred in the cycle in
which the commit write completes or later. A frame start of the other camera
never takes it. ``CTRL.commit`` reads 0 from a few cycles after the taking
start.

The settings used by the pipeline are held in two contexts, which hold the
settings of the at most two frames in flight, of one camera or of both. Every
accepted frame start alternates the context index, starting with context 0
after reset, and fills that context: from the shadow set of its camera c if c
has a commit pending (which takes the request and makes that shadow set c's
active set), or from c's active set if not. Both active sets and both
contexts hold the reset values after reset, so frames that start before
their camera's first commit run on the reset values.

Every table of camera c has two banks, and bank 0 is c's active bank after
reset. Software writes and reads c's shadow bank of a table, which is the
bank that is not c's active bank. A commit of c switches c's active bank of
exactly those of c's tables that were written since c's previous commit. A
table that is written must be written whole, because the shadow bank keeps
whatever it held before. Physically a table has four banks, bank
2 * camera + b.

The frame-start beat carries a stamp: the frame's camera, the low 4 bits of
the frame number, the context index, the camera's active bank of every
table, the camera's reference read and write buffer selects (see Reference
frames), the no-history flag and the IR-plane flag, which is set when
``IR_PLANE.enable`` of the filled context is set and its ``PATTERN`` is not
Bayer. Units take their settings, tables and
buffers from the stamp alone.

``STATUS.busy`` of camera c is set by c's commit request and stays set until
the frame that took the request has passed the last unit (its first output
row has been handed to the output writer) or, if that frame was aborted,
until the abort has completed. An abort does not clear busy while the
request is still pending. While c's busy is set, writes to c's shadow set
and to c's table windows are refused with ``pslverr`` and change nothing.
The other camera's window is not affected, so software can prepare one
camera while the other streams.

The no-history flag is set in the stamp of a frame of camera c when it is
c's first accepted frame after reset, after ``CTRL.enable`` is set or after
an abort completes, and when its commit changed c's ``FRAME_SIZE``,
``TNR_CTRL.enable``, ``REF_BASE_0``, ``REF_BASE_1``, ``REF_STRIDE``,
``PATTERN`` (pattern or phase, the phase in Bayer settings too, compared
after code 3 is taken as Bayer and phase bit 3 of a 2x2 setting as 0) or
``STAGGER.cfa`` (compared with c's active set). A change of pattern, RGB-IR
phase or CFA order moves the channels, so the reference no longer lines up
with the frame. Such a frame does not use the reference
frame, because no earlier frame of c wrote one that fits it. A frame whose
camera's previous frame had a reference write error does not use the
reference either, although its stamp does not say so (see Reference
frames). A commit that changes only ``EXPOSURES``, D3 or any other merge or
front-end setting keeps the history, because a merged frame is on exposure
0's scale in either mode.

Frames in flight
----------------

A frame is in flight from its accepted frame start until its frame-done or
frame-abort event. At most two frames are in flight. When the first beat of
a frame start arrives while two frames are in flight, ``tready`` stays low
until one of them ends.

Faults, abort and restart
-------------------------

Every fault sets its cause bit in ``ERR_STATUS``. Causes 0 to 12 are fatal.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Source
   * - 0
     - ``LINE_LENGTH``
     - aligner
   * - 1
     - ``LINE_ORDER``
     - aligner
   * - 2
     - ``EXPOSURE_INDEX``
     - aligner
   * - 3
     - ``CAMERA_INDEX``
     - aligner
   * - 4
     - ``FRAME_START``
     - aligner
   * - 5
     - ``BEAT_GAP``
     - aligner
   * - 6
     - ``POOL_OVERFLOW``
     - aligner
   * - 7
     - ``OUT_WRITE``
     - output writer, SLVERR or DECERR response
   * - 8
     - ``TABLE_FATAL``
     - uncorrectable table word in a bank that a frame in flight uses
   * - 9
     - ``BUFFER_UNCORRECTABLE``
     - an uncorrectable word in a unit's elastic buffer or an output burst
       buffer
   * - 10
     - ``WATCHDOG``
     - a frame in flight for ``WATCHDOG`` cycles without its frame-done
   * - 11
     - ``BUS_TIMEOUT``
     - a timer of either master reached ``BUS_TIMEOUT`` (see Bus timeouts)
   * - 12
     - ``BUS_HANG``
     - an abort ran for ``ABORT_LIMIT`` cycles without completing
   * - 13
     - ``PIXEL_CORRECTED``
     - any corrected pixel event (pool, window, line stores, chroma row,
       elastic buffers, burst buffers, reference words)
   * - 14
     - ``PIXEL_LOST``
     - any uncorrectable, concealed or invalid pixel event
   * - 15
     - ``TABLE_CORRECTED``
     - the scrubber corrected a table word
   * - 16
     - ``TABLE_UNUSED_BANK``
     - uncorrectable table word in a bank that no frame in flight uses
   * - 17
     - ``REF_READ``
     - reference read burst with an SLVERR or DECERR beat
   * - 18
     - ``REF_WRITE``
     - reference write burst with an SLVERR or DECERR response
   * - 19
     - ``SCRUB_READ``
     - scrub read burst with an SLVERR or DECERR beat (see Rest scrub)
   * - 20
     - ``SCRUB_WRITE``
     - scrub write burst with an SLVERR or DECERR response

Bits 21 to 31 are reserved and read as zero. Causes 13 to 20 are not
fatal. The fatal causes are contiguous from bit 0, and ``IRQ_ENABLE``
enables all of them after reset.

A fatal fault while no abort runs starts an abort:

#. Every unit drops its data and returns to idle. The aligner frees its
   line slots, keeps ``tready`` high and discards beats.
#. The output writer and the reference DMA issue no new address. An address whose ``awvalid`` is
   already high stays until ``awready``. Every burst whose address was issued
   is completed, its remaining beats with ``wstrb`` zero. Every outstanding
   response is collected.
#. When every unit is idle and no AXI transaction is outstanding, every frame
   in flight ends with one frame-abort event, in order.
#. The aligner then waits for the next frame start. A frame-start beat that
   arrives while the abort runs is dropped and ends with its own frame-abort
   event, after those of the frames that were in flight.

A fault during an abort sets its cause bit but starts nothing new. A write
error response collected during an abort sets ``OUT_WRITE`` (or
``REF_WRITE`` on ``m_ref``). Clearing
``CTRL.enable`` runs the same abort without logging a cause, and setting it
again during that abort takes effect when the abort completes. ``STATUS.idle``
is set when no frame is in flight and no abort runs.

The first fatal fault after ``ERR_STATUS[12:0]`` was last all clear is logged
in ``ERR_CAUSE``, ``ERR_FRAME`` and ``ERR_LINE``. ``ERR_CAUSE.camera`` is the
camera of the faulting frame: for a stream fault the camera of the frame
being received (of the beat when no frame is being received), for a table
fault the camera whose bank holds the word, and for every other cause the
camera of the oldest frame in flight, or 0 when no frame is in flight. ``ERR_FRAME`` is the number
of frame starts accepted since reset at the time of the fault. For a table
fault ``ERR_LINE`` holds the table entry and the exposure field is zero. For
a buffer fault both are zero, because a buffer word carries no line number.
``WATCHDOG`` and ``BUS_HANG`` log exposure and line zero. ``BUS_TIMEOUT``
logs the master and channel as given under Bus timeouts.

Watchdog and bus hang
~~~~~~~~~~~~~~~~~~~~~

The watchdog keeps the age of every frame in flight, counted in cycles from
the cycle after its start was accepted. When an age reaches or passes
``WATCHDOG`` outside an abort, a fatal ``WATCHDOG`` fault is raised in the next cycle and
aborts every frame in flight. ``WATCHDOG`` zero disables it. The limit is read
in every cycle, so a write applies at once to the frames in flight.

An abort that has run ``ABORT_LIMIT`` cycles without completing (some
transaction cannot retire) sets ``STATUS.bus_hang`` and the fatal cause
``BUS_HANG``. ``ABORT_LIMIT`` zero disables this. ``STATUS.bus_hang`` is
cleared only by reset, and while it is set:

* the abort goes on. ``ctrl_all_abort`` stays high, every address whose
  ``valid`` is high is held, and every response that arrives is collected,
* ``s_axis_tready`` is high and every beat is discarded. Frame-start beats
  are not counted and end in no event,
* if the abort later completes, the frames in flight and the dropped starts
  counted before the hang end with frame-abort events as usual, but the block
  takes no new frame, whatever ``CTRL.enable`` holds, until reset.

Frame events
------------

Every frame-start beat that the aligner sees while ``CTRL.enable`` is set
and ``STATUS.bus_hang`` is clear counts in ``CNT_FRAME_START`` and ends in
exactly one frame-done or frame-abort event, counted in ``CNT_FRAME_DONE`` and
``CNT_FRAME_ABORT``, unless a bus hang keeps its abort from completing.
This includes a frame-start beat that raises a fault and one that arrives
during an abort. Frame events come in the order of the frame starts.

Register map
------------

Every register is 32 bits. An access to an address not listed here reads
zero, ignores writes, and completes without error.

The 17-bit address holds two windows of 64 KB. Camera c's window starts at
c * 0x10000, and every offset below is within a window. The registers marked
"per camera" in the tables below, the shadow set, the table windows and the
statistics windows exist once in each window and belong to that window's
camera. Every other register is global and exists in camera 0's window only.
Its offset in camera 1's window is unlisted. With one camera, software uses
camera 0's window alone, as before.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0xDA150002
     - block identifier and revision
   * - 0x0004
     - ``CTRL``
     - RW
     - 0
     - [0] ``enable`` (global, camera 0's window only, reads 0 in camera 1's
       window); [1] ``commit`` of the window's camera, write 1 to request,
       reads 1 while the request is pending
   * - 0x0008
     - ``STATUS``
     - RO
     - 0x1
     - global fields, in camera 0's window only (read 0 in camera 1's):
       [0] ``idle``; [2] ``init_done``; [3] ``aborting``; [5:4] frames in
       flight; [6] ``bus_hang``. Per camera: [1] ``busy``; [7]
       ``results_valid``, a frame of the window's camera has completed
       since reset; [8] ``scrubbing``, a sweep of the window's camera's
       reference runs or waits to run (see Rest scrub)
   * - 0x000C
     - ``IRQ_ENABLE``
     - RW
     - 0x1FFF
     - one bit per cause
   * - 0x0010
     - ``ERR_STATUS``
     - W1C
     - 0
     - sticky cause bits
   * - 0x0014
     - ``ERR_CAUSE``
     - RO
     - 0
     - [3:0] cause, [9:8] exposure, [16] camera, [31] valid
   * - 0x0018
     - ``ERR_FRAME``
     - RO
     - 0
     - frame number of the first fatal fault
   * - 0x001C
     - ``ERR_LINE``
     - RO
     - 0
     - [11:0] line of the first fatal fault
   * - 0x0020
     - ``WATCHDOG``
     - RW
     - 0x02000000
     - frame limit in cycles, 0 disables
   * - 0x0024
     - ``ABORT_LIMIT``
     - RW
     - 0x00010000
     - abort limit in cycles, 0 disables
   * - 0x0028
     - ``BUS_TIMEOUT``
     - RW
     - 4096
     - [15:0] bus timeout in cycles, 0 disables
   * - 0x002C
     - ``RESULT_FRAME``
     - RO
     - 0
     - per camera: frame number of the camera's last completed frame
   * - 0x0030
     - ``CRC_Y``
     - RO
     - 0
     - per camera: Y plane CRC-32 of the camera's last completed frame
   * - 0x0034
     - ``CRC_UV``
     - RO
     - 0
     - per camera: UV plane CRC-32 of the camera's last completed frame
   * - 0x0038
     - ``CRC_IR``
     - RO
     - 0
     - per camera: IR plane CRC-32 of the camera's last completed frame,
       0 when that frame wrote no IR plane

Clearing the last set bit of ``ERR_STATUS[12:0]`` clears ``ERR_CAUSE.valid``
and rearms the first-fault log. ``WATCHDOG``, ``ABORT_LIMIT`` and
``BUS_TIMEOUT`` are not part of the shadow set. They act from the cycle after
the write and are never refused. The reset value of ``WATCHDOG`` is
33,554,432 cycles (56 ms), above the 20 million cycles of a 3840 x 2160 frame
at 30 frames per second.

``RESULT_FRAME``, ``CRC_Y``, ``CRC_UV``, ``CRC_IR``, ``STATUS.results_valid`` and the
statistics windows of the frame's camera change together, at the edge that
ends the cycle of a frame-done event. Those of the other camera do not
change. ``RESULT_FRAME`` is the number of frame starts accepted before that
frame's start, counted over both cameras, as in ``ERR_FRAME``. An aborted
frame changes none of them.

Event counters
~~~~~~~~~~~~~~

Counters are 32 bits, wrap, reset to zero, and are cleared by a write of any
value. A clear in the cycle of an increment leaves the counter at the
increment.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Counts
   * - 0x0040
     - ``CNT_FRAME_START``
     - frame-start beats seen while enabled
   * - 0x0044
     - ``CNT_FRAME_DONE``
     - frame-done events
   * - 0x0048
     - ``CNT_FRAME_ABORT``
     - frame-abort events
   * - 0x004C
     - ``CNT_ALIGN_CORRECTED``
     - pool pixels corrected
   * - 0x0050
     - ``CNT_ALIGN_UNCORRECTABLE``
     - pool pixels passed on flagged
   * - 0x0054
     - ``CNT_FE_CORRECTED``
     - front-end window pixels corrected
   * - 0x0058
     - ``CNT_FE_UNCORRECTABLE``
     - front-end window pixels uncorrectable, including pool pixels that
       arrived flagged
   * - 0x005C
     - ``CNT_DPC_REPLACED``
     - pixels replaced by defective-pixel correction
   * - 0x0060
     - ``CNT_TABLE_CORRECTED``
     - table words corrected by the scrubber
   * - 0x0064
     - ``CNT_GHOST``
     - merged pixels that took the ghost fallback
   * - 0x0068
     - ``CNT_SDN_CORRECTED``
     - spatial-denoise store: corrected
   * - 0x006C
     - ``CNT_SDN_CONCEALED``
     - spatial-denoise store: concealed
   * - 0x0070
     - ``CNT_SDN_INVALID``
     - spatial-denoise store: invalid
   * - 0x0074
     - ``CNT_DMS_CORRECTED``
     - demosaic store: corrected
   * - 0x0078
     - ``CNT_DMS_CONCEALED``
     - demosaic store: concealed
   * - 0x007C
     - ``CNT_DMS_INVALID``
     - demosaic store: invalid
   * - 0x0080
     - ``CNT_CHROMA_CORRECTED``
     - chroma row pixels corrected
   * - 0x0084
     - ``CNT_CHROMA_UNCORRECTABLE``
     - chroma row pixels uncorrectable
   * - 0x0088
     - ``CNT_BUFFER_CORRECTED``
     - beats with a corrected codeword in the elastic output buffers of
       every unit (one per beat), and codewords corrected in the output
       writer's burst buffers (up to two per 16-byte burst-buffer word)
   * - 0x008C
     - ``CNT_TNR_CORRECTED``
     - temporal-denoise store: corrected
   * - 0x0090
     - ``CNT_TNR_CONCEALED``
     - temporal-denoise store: concealed
   * - 0x0094
     - ``CNT_TNR_INVALID``
     - temporal-denoise store: invalid
   * - 0x0098
     - ``CNT_REF_CORRECTED``
     - reference words with a corrected head, mantissa or history, once per
       word
   * - 0x009C
     - ``CNT_REF_FLAGGED``
     - reference words flagged or broken at use, outside fallback tiles,
       and words that the tile-cache code could not correct, once per word
   * - 0x00A0
     - ``CNT_REF_FALLBACK``
     - reference tiles that fell back
   * - 0x00A4
     - ``CNT_REF_READ_ERROR``
     - reference read bursts with an SLVERR or DECERR beat
   * - 0x00A8
     - ``CNT_REF_WRITE_ERROR``
     - reference write bursts with an SLVERR or DECERR response
   * - 0x00B0
     - ``CNT_SCRUB_CORRECTED``
     - per camera: words of the camera's reference written back by sweeps
   * - 0x00B4
     - ``CNT_SCRUB_SWEEPS``
     - per camera: sweeps of the camera's reference completed
   * - 0x00B8
     - ``CNT_SCRUB_READ_ERROR``
     - per camera: scrub read bursts with an SLVERR or DECERR beat
   * - 0x00BC
     - ``CNT_SCRUB_WRITE_ERROR``
     - per camera: scrub write bursts with an SLVERR or DECERR response

The four scrub counters exist once in each camera window and count the sweeps
of that window's camera's reference, whichever camera's frame ran them.

Shadow set
~~~~~~~~~~

Each camera has its own shadow set in its own window. Word i sits at
0x0100 + 4i. Reads return the shadow value. Unlisted bits are
reserved, read as zero and must be written as zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Fields
     - Reset
   * - 0
     - ``FRAME_SIZE``
     - [11:0] width in pixels, [27:16] height in lines
     - 3840, 2160
   * - 1
     - ``STAGGER``
     - [4:0] D1, [12:8] D2, [17:16] CFA order (0 RGGB, 1 GRBG, 2 GBRG,
       3 BGGR; the colours of the top-left 2x2, row by row), [28:24] D3,
       used in four-exposure frames only
     - 0
   * - 2
     - ``GAP_LIMIT``
     - [15:0] idle cycles allowed between beats of a frame, 0 disables
     - 0
   * - 3 to 8
     - ``BLACK_e_01``, ``BLACK_e_23``
     - black level of exposure e = (word - 3) / 2 for CFA phases 0 and 1
       (``_01``) or 2 and 3 (``_23``), in [11:0] and [27:16]; the phase of
       pixel (x, y) is 2 * (y mod 2) + (x mod 2)
     - 0
   * - 9
     - ``WHITE_01``
     - white level of exposure 0 in [11:0], exposure 1 in [27:16]
     - 4095, 4095
   * - 10
     - ``WHITE_2``
     - white level of exposure 2 in [11:0]
     - 4095
   * - 11
     - ``DPC``
     - [11:0] threshold, [31] enable
     - 0
   * - 12
     - ``LSC``
     - [2:0] log2 of the cell width, [10:8] log2 of the cell height, where
       0 stands for 8; [31] enable
     - 0 (cells of 256 x 256, disabled)
   * - 13
     - ``MERGE_RATIO``
     - [15:0] exposure 1 ratio, [31:16] exposure 2 ratio, u8.8; see Merge
       accuracy rules
     - 0x0100, 0x0100
   * - 14, 15
     - ``MERGE_KNEE0``, ``MERGE_KNEE1``
     - for exposure 0 and 1: [11:0] knee level, [31:16] slope; see Merge
       accuracy rules
     - 4095, 0
   * - 16
     - ``MERGE_CTRL``
     - [0] ghost detection enable; see Merge accuracy rules
     - 0
   * - 17
     - ``SDN_CTRL``
     - [0] enable
     - 0
   * - 18 to 22
     - ``CCM_0`` to ``CCM_4``
     - colour matrix coefficients c[0][0], c[0][1], c[0][2], c[1][0], ...
       c[2][2] (row = output R, G, B; column = input R, G, B), two per word,
       the even-numbered one in [15:0]; signed s3.12
     - identity (0x1000 on the diagonal)
   * - 23, 24
     - ``CCM_OFF_0``, ``CCM_OFF_1``
     - signed offsets for R [15:0] and G [31:16], and B [15:0], in integer
       linear units
     - 0
   * - 25
     - ``TONE_CTRL``
     - [0] global curve enable, [1] local tone mapping enable
     - 0
   * - 26 to 30
     - ``YUV_0`` to ``YUV_4``
     - RGB to YUV matrix, same layout as the colour matrix (row = Y, U, V;
       column = R, G, B), signed s2.13
     - see the output chapter
   * - 31, 32
     - ``YUV_OFF_0``, ``YUV_OFF_1``
     - offsets for Y [9:0] and U [25:16], and V [9:0], 10-bit codes
     - 0, 512, 512
   * - 33, 34
     - ``Y_BASE_LO``, ``Y_BASE_HI``
     - Y plane base [31:0] and [39:32]
     - 0
   * - 35, 36
     - ``UV_BASE_LO``, ``UV_BASE_HI``
     - UV plane base [31:0] and [39:32]
     - 0
   * - 37
     - ``STRIDE``
     - [15:0] Y stride, [31:16] UV stride, bytes
     - 7680, 7680
   * - 38
     - ``TNR_CTRL``
     - [0] temporal denoise enable, [10:8] largest history count HMAX
     - 0, 4
   * - 39
     - ``TNR_RAMP``
     - [15:0] still threshold T0, [31:16] ramp slope, u8.8; see the temporal
       denoiser chapter
     - 32, 0x0800
   * - 40, 41
     - ``REF_BASE_0_LO``, ``REF_BASE_0_HI``
     - reference buffer 0 base [31:8] and [39:32], bits [7:0] read as zero
     - 0
   * - 42, 43
     - ``REF_BASE_1_LO``, ``REF_BASE_1_HI``
     - reference buffer 1 base [31:8] and [39:32], bits [7:0] read as zero
     - 0
   * - 44
     - ``REF_STRIDE``
     - [15:0] reference row stride, bytes, bits [7:0] read as zero
     - 15360
   * - 45
     - ``TONE_GRID``
     - [1:0] zone width code cw, [9:8] zone height code ch; a zone is
       32 << cw pixels wide and 32 << ch lines high
     - 3, 3 (256 x 256)
   * - 46
     - ``LTM_TARGET``
     - [11:0] target zone mean T, integer linear units
     - 737
   * - 47
     - ``LTM_LIMIT``
     - [11:0] smallest zone gain, [27:16] largest zone gain, u4.8
     - 64, 1024
   * - 48
     - ``STATS_AWB``
     - [15:0] AWB level S, integer linear units
     - 65535
   * - 49
     - ``EXPOSURES``
     - [2:0] exposures per frame, 3 or 4; any value but 4 runs three
       exposures, and the field reads back as written
     - 3
   * - 50
     - ``MERGE_RATIO3``
     - [15:0] exposure 3 ratio, u8.8; see Merge accuracy rules
     - 0x0100
   * - 51, 52
     - ``BLACK_3_01``, ``BLACK_3_23``
     - black level of exposure 3, laid out as ``BLACK_e_01`` and
       ``BLACK_e_23``
     - 0
   * - 53
     - ``WHITE_3``
     - white level of exposure 3 in [11:0]
     - 4095
   * - 54
     - ``MERGE_KNEE2``
     - for exposure 2: [11:0] knee level, [31:16] slope, used in
       four-exposure frames only; see Merge accuracy rules
     - 4095, 0
   * - 55
     - ``PATTERN``
     - [1:0] pattern (0 Bayer, 1 2x2 RGB-IR, 2 4x4 RGB-IR; 3 runs as Bayer
       and reads back as written), [11:8] phase (see Colour filter
       patterns)
     - 0
   * - 56, 57
     - ``CCM_IR_0``, ``CCM_IR_1``
     - IR column of the colour matrix, c[0][3] in ``CCM_IR_0[15:0]``,
       c[1][3] in ``CCM_IR_0[31:16]`` and c[2][3] in ``CCM_IR_1[15:0]``,
       signed s3.12, applied in RGB-IR frames only
     - 0
   * - 58, 59
     - ``IR_BASE_LO``, ``IR_BASE_HI``
     - IR plane base [31:0] and [39:32]
     - 0
   * - 60
     - ``IR_PLANE``
     - [15:0] IR plane stride, bytes; [31] IR plane enable, used in RGB-IR
       frames only
     - 3840, 0

Exposure 3's black and white levels, ratio and D3 and exposure 2's knee
take effect in four-exposure frames only. Three-exposure frames give the
same output whatever they hold. Likewise ``CCM_IR_0``, ``CCM_IR_1``, the IR
plane's words and the IR table take effect in RGB-IR frames only, and Bayer
frames give the same output whatever they hold. In 4x4 frames the
black-level slots of ``BLACK_e_01`` and ``BLACK_e_23`` are the channels
(slot 0 R, 1 G, 2 IR, 3 B) in place of the CFA phases.

Merge accuracy rules
~~~~~~~~~~~~~~~~~~~~

Every value of the merge registers, the ``LSC`` table and the ``GHOST``
table is legal. The merged values meet the MRED and MaxRED targets (see
Accuracy in the merge chapter) only while software keeps these rules for
each camera:

* With ``LSC.enable`` set, every ``LSC`` table entry is at least 0x400
  (1.0).
* Every ratio in ``MERGE_RATIO``, and in ``MERGE_RATIO3`` for four-exposure
  frames, is at least 0x0100 (1.0). Each ratio times the largest gain is at
  most 256, that is the ratio field times the largest ``LSC`` entry is at
  most 2^26 (the largest gain is 1.0 with ``LSC.enable`` clear).
* Either every slope in ``MERGE_KNEE0``, ``MERGE_KNEE1`` and, for
  four-exposure frames, ``MERGE_KNEE2`` is 0 and ``MERGE_CTRL`` ghost
  detection is off, or ghost detection is on with ``GHOST`` entries 0 and
  12 at most 3 and entry 13 at most 7, with any knees and slopes.

Outside these rules, valid merged values between 0 and 1 occur. The sample
has a step of 2^-7 there, so such a value can be off by up to 2^-8, far
beyond the 0.1 % MaxRED target (see Values below 1.0 in the merge chapter).

Table windows
~~~~~~~~~~~~~

Each camera has its own tables in its own window. Entry i of a table sits at
its base + 4i, in the low bits of the word. Accesses reach the window's
camera's shadow bank. A table access before ``STATUS.init_done``
waits with ``pready`` low.

.. list-table::
   :header-rows: 1

   * - Base
     - Table
     - Entries
     - Entry
     - Default
   * - 0x8000
     - ``LSC``
     - 1156: entry 289c + 17j + i is node (i, j) of CFA channel c (0 R,
       1 Gr, 2 Gb, 3 B); in 4x4 frames of channel c (0 R, 1 G, 2 IR, 3 B)
     - [11:0] gain u2.10; see Merge accuracy rules
     - 0x400 (unity)
   * - 0xA000
     - ``GHOST``
     - 32
     - [15:0] threshold; see Merge accuracy rules
     - see the merge chapter
   * - 0xA100
     - ``SDN``
     - 16
     - [7:0] strength
     - see the spatial-denoise chapter
   * - 0xA200
     - ``TONE``
     - 128
     - [11:0] curve node
     - see the tone chapter
   * - 0xA400
     - ``NOISE``
     - 32
     - [15:0] reciprocal noise sigma
     - see the temporal denoiser chapter
   * - 0xA600
     - ``IR``
     - 128
     - [11:0] IR curve node
     - the ``TONE`` default (see the tone chapter)

Statistics windows
~~~~~~~~~~~~~~~~~~

The statistics of the last completed frame of a camera are read through two
read-only windows in that camera's window. Each camera has its own two result
banks. They are written by no APB access (a write completes without error
and changes nothing) and are not part of the shadow banks, so busy does not
refuse their reads.

.. list-table::
   :header-rows: 1

   * - Base
     - Window
     - Entries
     - Entry
   * - 0xB000
     - ``HIST``
     - 256
     - [22:0] pixels in luminance bin i
   * - 0xC000
     - ``ZONES``
     - 2048
     - word 8z + k of zone z = 16 zy + zx: k = 0 ``RSUM``, 1 ``GSUM``,
       2 ``BSUM``, 3 ``AWB_COUNT`` [16:0], 4 ``YSUM``, 5 ``PIXELS`` [16:0],
       6 ``GAIN`` [11:0]; word 7 reads zero

The values are defined in the statistics chapter. Both windows of camera c
read zero until c's first frame completes after reset. A read waits with ``pready`` low until
the word has been read from the result RAM. It returns the results that were
visible in its setup cycle, so a frame-done event during the wait does not
mix two frames into one word. A single error in either codeword of a stored
word is corrected. A word with an uncorrectable codeword completes with
``pslverr`` high and ``prdata`` as read, and aborts nothing.

Statistics
----------

Statistics are collected on every frame, on the linear RGB that enters the
tone unit, and consist of a 256-bin luminance histogram and a grid of up to
16 x 16 zones with R, G and B sums and a count over pixels below the AWB
level, a luminance sum, a pixel count and the zone gain built from them. The
arithmetic is in the statistics chapter. At the frame's end of frame the
statistics unit stores them, which can take up to about 300 cycles, and
holds the tone unit's input meanwhile. A frame's statistics are stored only
once the frame before it has ended. They become visible to software at the
frame's frame-done event, in the windows of the frame's camera, and an
aborted frame's statistics are discarded.

Each camera has its own grid of zone gains. The zone gains of a frame of
camera c come from c's previous accepted frame, never from a frame of the
other camera in between. They are unity (1.0) for c's first frame after
reset, after ``CTRL.enable`` is set and after an abort, for a frame whose
``FRAME_SIZE`` or ``TONE_GRID`` differs from c's previous frame, for a frame
whose camera's previous frame did not reach the end of its statistics, and
for a frame with ``TONE_CTRL[1]`` clear. The tone chapter gives the exact
rule. A change of ``EXPOSURES`` keeps the grid, because a merged frame is on
exposure 0's scale in either mode.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - commit write completing in the cycle of an accepted frame-start beat
     - that start takes it; a write completing one cycle later waits for the
       next accepted start
   * - shadow or table write while a frame start takes a commit
     - refused with ``pslverr``, because busy is already set
   * - table access during init
     - held with ``pready`` low, then performed (refused if busy)
   * - second commit while one is pending
     - no effect; one request is pending
   * - fault during an abort
     - cause bit set, no new abort, first-fault log unchanged unless empty
   * - ``OUT_WRITE`` and ``BUFFER_UNCORRECTABLE`` in one cycle
     - both cause bits set; with the log empty ``OUT_WRITE`` is logged
   * - frame start during an abort
     - dropped, counted, ends with its own frame-abort event
   * - ``CTRL.enable`` cleared during an abort
     - the running abort completes; the block then stays disabled
   * - ``CTRL.enable`` cleared with no abort
     - an abort without a cause
   * - ``ERR_STATUS`` clear in the cycle a cause is raised
     - the cause stays set
   * - counter clear in the cycle of an increment
     - the counter holds the increment
   * - ``CTRL.enable`` set before ``STATUS.init_done``
     - takes effect when init completes
   * - reference reads of frame N + 1 while writes of frame N are
       outstanding
     - the reads wait until every write of frame N has its B response
   * - reference write error of frame N and reads of the next frame of
       the same camera
     - that frame does not use the reference, whether or not it has
       started
   * - ``REF_READ`` or ``REF_WRITE`` during an abort
     - cause bit and counter set, no other effect
   * - ``WATCHDOG``, ``BUS_TIMEOUT`` or ``BUS_HANG`` during an abort
     - cause bit set, no new abort (``BUS_HANG`` also sets
       ``STATUS.bus_hang``)
   * - two bus timers reaching the limit in one cycle
     - one ``BUS_TIMEOUT`` fault; with the log empty the ``m_out`` timer is
       logged before the ``m_ref`` one, and the lower channel code first
   * - statistics read in the cycle of a frame-done event, or during the
       frame-end store
     - returns the results visible at its setup cycle, those of the frame
       completed before
   * - ``RESULT_FRAME`` or a CRC read in the cycle of a frame-done event
     - the value before the event
   * - write to ``WATCHDOG`` with frames in flight
     - the new limit applies to their ages from the next cycle; a frame whose
       age is already above it faults at once
   * - first beat of a frame at the tone unit while the statistics of the
       frame before are being stored
     - held until they are stored and its zone gains are built
   * - commit write of camera c completing in the cycle of an accepted
       frame-start beat of the other camera
     - that start does not take it; c's request stays pending for c's next
       accepted start
   * - commit written to both windows, back to back
     - two requests, each taken by the next accepted start of its own
       camera; each camera's busy is set from its own write
   * - commit of camera c while a frame of c is in flight
     - pending until c's next accepted start; the frame in flight keeps its
       context, and c's shadow set and tables are refused from the write on
   * - shadow or table write to camera c's window while a frame of the
       other camera streams, or while the other camera is busy
     - performed (refused only while c itself is busy)
   * - statistics, ``RESULT_FRAME`` or CRC read of camera c at the
       frame-done event of a frame of the other camera
     - c's values, unchanged by that event
   * - beat whose camera index differs from its frame's
     - fatal ``CAMERA_INDEX`` at that beat, logged with the frame's camera;
       the abort ends every frame in flight of both cameras
   * - abort with frames of both cameras in flight
     - every frame in flight ends with frame-abort, in order; both cameras'
       next frames have no history and unity zone gains; pending commits of
       either camera survive, taken requests end busy
   * - reference write error of a frame of camera c
     - c's next accepted frame does not use the reference; the other
       camera's frames are not affected
   * - frame of camera c after frames of the other camera only
     - reads the buffer that c's previous accepted frame wrote, with c's
       previous frame's zone gains
   * - LSC table write to a word that the table scrubber has read and
       not yet written back
     - the write's value is stored; the scrubber does not write that word
       back, so a scrub never restores an old value over a new one
   * - frame start of camera c while a commit of the resting camera r is
       pending, or completes in that cycle
     - the frame sweeps nothing; a sweep of r already running completes
   * - frame start of the resting camera r while a sweep of r runs
     - accepted; its reads wait for the sweep (see Rest scrub)
   * - commit of camera c from an RGB-IR pattern to Bayer with
       ``IR_PLANE.enable`` left set
     - the Bayer frame writes no IR plane and completes; ``CRC_IR`` reads 0
       after it
   * - IR, Y and UV bursts ready in one cycle
     - whole bursts, in an order that is free; no burst's W beats interleave
       with another's

Unit chapters
-------------

The pixel arithmetic that decides every output bit is given in:

* ``doc/units/align.rst``: stagger pool, merged line readout
* ``doc/units/fe.rst``: black level, defective pixels, lens shading
* ``doc/units/merge.rst``: normalization, weights, ghost fallback
* ``doc/units/tnr.rst``: temporal denoise
* ``doc/units/ref.rst``: reference DMA and tile cache
* ``doc/units/line_store.rst``: protected row buffer and concealment
* ``doc/units/sdn.rst``: spatial denoise
* ``doc/units/demosaic.rst``: demosaic and colour matrix
* ``doc/units/tone.rst``: local tone mapping and global tone curve
* ``doc/units/stats.rst``: statistics and zone gains
* ``doc/units/out.rst``: YUV conversion, 4:2:0, the output writers and their CRCs
