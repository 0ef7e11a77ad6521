Exposure aligner
================

The aligner is the first unit. It takes the three or four line-interleaved
exposures from the input stream, checks every beat against the line sequence
that the frame's height and stagger imply, stores every line in a pool of 57
line slots, and reads merged line n once every exposure of the frame has
completed its line n. A merged beat carries the same two pixel positions of
every exposure, and every unit after the aligner sees one frame in raster
order.

The stream checker works on the input port itself and raises a fault in the
cycle after the offending beat. The pool is store and forward. Four slots are
read per clock in four-exposure frames, and three in three-exposure frames,
while the writer fills another. No slot RAM is ever read and written in the
same cycle.

Each frame carries its own mode, taken from ``EXPOSURES`` of the context
that its frame start filled. Frames of the two modes may follow each other
in any order, also while lines of the earlier frame are still in the pool.
Three-exposure frames give the same beats, faults, counts and ``tready`` as
before four-exposure frames were added, except that the pool overflows at
its 58th line instead of its 41st.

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
   * - ``s_axis_tdata``, ``s_axis_tuser``, ``s_axis_tlast``
     - in
     - 32, 4, 1 bits
     - input beat, as in the interface specification, section Ports
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - logic
     - input handshake, ``tready`` from a register
   * - ``regs_all_frame``, ``regs_align_cfg``
     - in
     - ``frame_cfg_t [1:0]``, ``align_cfg_t [1:0]``
     - width, height, mode, D1, D2, D3 and ``GAP_LIMIT`` per context
   * - ``ctrl_align_stamp``
     - in
     - ``stamp_t [CAMERAS-1:0]``
     - stamp of the next accepted frame start of each camera
   * - ``ctrl_align_enable``
     - in
     - logic
     - block enabled, init done and no abort running
   * - ``ctrl_align_hold_start``
     - in
     - logic
     - two frames in flight
   * - ``ctrl_all_abort``
     - in
     - logic
     - drop every beat, free every slot and return to idle
   * - ``align_ctrl_frame_start``, ``align_ctrl_frame_accept``
     - out
     - logic
     - a frame-start beat was seen, and whether it started a frame
   * - ``align_ctrl_frame_camera``
     - out
     - logic
     - camera index of that frame-start beat, high only with
       ``align_ctrl_frame_start``
   * - ``align_ctrl_fault``
     - out
     - ``fault_t``
     - stream fault, valid for one cycle
   * - ``align_ctrl_idle``
     - out
     - logic
     - no line held, no read in progress and no beat buffered
   * - ``align_fe_valid``, ``align_fe_beat``, ``fe_align_ready``
     - out, out, in
     - ``raw_beat_t``
     - merged beats
   * - ``align_regs_corrected``, ``align_regs_uncorrectable``
     - out
     - ``event_count_t``
     - pool pixels corrected or passed on flagged, per cycle (0 to 8)

Line sequence
-------------

We track the stream with a line period t and a count of lines begun per
exposure. The line of exposure e that may come next is the count of that
exposure, and it exists in period t when t is at least the exposure's lag
(0, D1, D2 or D3) and the count is below the height. Exposure 3 exists only
in four-exposure frames. At every line start the aligner looks for the next
line, first among the later exposures of the same period and then among the
exposures of period t + 1. The candidates are evaluated in the fourth cycle
after the line start and the first one is picked in the fifth, which is well
inside the 32 beats of the shortest line. When no line is left, the line in
progress is the frame's last, and its last beat ends the frame.

The stream carries exposure indices but no line numbers. A dropped or repeated
line is therefore seen at the first line start whose exposure differs from
the expected one. Where several lines of one exposure follow each other (the
first D1 periods, or the end of a frame with D1 below D2), that can be a few
lines later than the error itself.

Stagger pool
------------

The pool has 57 slots. Each slot is its own single-port RAM of 1920 words of
36 bits. Word b of a slot holds beat b of its line as two (18,12) SEC-DED
codewords, pixel 0 in codeword A and pixel 1 in codeword B, in the layout of
the interface specification, section RAW pool and window word.

Slots are handed out as follows.

* A 57-bit free mask holds the free slots. One slot is reserved ahead for
  the next line start, and a line start never searches the mask. After reset
  and after an abort, slot 0 is reserved and the other 56 are free.
  Once the reserved slot is taken, the lowest-numbered free slot is reserved
  in the following cycle.
* A line start takes the reserved slot and pushes it onto the queue of its
  exposure. Each of the four exposures has a queue of up to 57 slot numbers
  in line order.
* A line counts as complete from the third cycle after its last beat is
  taken. Each exposure counts its complete lines that have not been read.

The reader tells the pool the mode of the frame it reads next, from that
frame's context. A merged line is ready when the counts of every exposure of
that mode are above zero. The reader then pops those queue heads, reads the
three or four slots at one word per clock from word 0 to word width / 2 - 1,
and returns them to the free mask in the cycle of the last read. It starts
the next merged line at the earliest one cycle later. Every slot is written
in full before it is read again, and a flipped bit never outlives its line.

The queue heads of the exposures of the frame being read are always lines of
the same number. The exposure 3 queue is left alone by three-exposure
readouts, so it holds lines of a four-exposure frame only. Lines of a frame
of either mode that follows a frame of the other queue up behind the earlier
frame's lines and are read once that frame is done.

Merged beats
------------

Beat b of merged line n carries, for every exposure e of the frame and lane
l, ``px[e][l]`` with the decoded pixel 2b + l of line n of exposure e. In
three-exposure frames ``px[3]`` is zero with ``flag`` clear. The exposure 3
read select is then empty, and the zero word decodes to a clean zero. A single
error in a codeword is corrected. An uncorrectable codeword gives its data
bits as read, with ``flag`` set. The marks are ``sof`` on beat 0 of merged
line 0, ``eol`` on the last beat of every merged line, and ``eof`` on the last
beat of merged line height - 1. Every beat of a frame carries the frame's
stamp.

``align_regs_corrected`` and ``align_regs_uncorrectable`` count the pixels of
one beat over every exposure of the frame, 0 to 6 in three-exposure frames
and 0 to 8 in four-exposure frames, four cycles after its words are read. This is a cycle
before the beat can first reach the output. Note that the few beats an abort
drops from the output buffer have been counted.

The reader issues a read only while the output buffer has room for it and
for every read still in the pipeline. The buffer holds 8 beats and feeds a
registered skid buffer, and ``fe_align_ready`` reaches no other path.

Frame starts and settings
-------------------------

A frame starts at a beat with the frame-start flag that arrives after reset,
after ``ctrl_align_enable`` rises, after an abort, or after the last beat of
the previous frame. Until such a beat, beats are discarded without a check.
The frame-start beat is checked as the first beat of exposure 0 line 0. A
flagged beat of exposure 1, 2 or 3 is therefore a misplaced frame start and
raises ``FRAME_START``, both between frames and inside a frame.

``align_ctrl_frame_start`` is high for one cycle, the cycle after the
handshake of every beat with the frame-start flag that is taken while
``ctrl_align_enable`` or ``ctrl_all_abort`` is high. ``align_ctrl_frame_accept``
is high with it when the beat started a frame cleanly. A frame-start beat
that raises a fault, arrives inside a frame, or arrives while the aligner is
halted or aborting is reported with accept low.

The stamp is taken from the entry of ``ctrl_align_stamp`` that belongs to
the camera of the frame-start beat, in the cycle of the accept pulse. The
camera is held in a register from the cycle before, so the pick adds a 2:1
multiplexer to the stamp path and nothing to the checker. The stamp's
``ctx`` bit selects the context, which is read from the following
cycle on. The checker uses its own copy of width, height, mode, D1, D2, D3
and ``GAP_LIMIT`` from the second cycle after the pulse. Until then it treats
beats 0 to 2 of the first line as not last, which holds for every legal
width. Idle cycles are counted from the frame-start beat on, and a run that
begins before the copy is still caught. The reader reads width and height
from the frame's context at the start of every merged line, and the mode
whenever the frame is the oldest one held. The context must
therefore stay as it is until the frame's last merged beat has left, which
the interface specification guarantees in its section Configuration.

The aligner keeps a record of at most two frames between their accept and
their last merged line.

Cameras
-------

Bit 3 of ``s_axis_tuser`` is the camera index. The index of the frame-start
beat names the frame's camera, which is held from that beat until the
frame's last beat. Every other beat of the frame must carry the same index.
Frames of the two cameras may follow each other in any order, and nothing in
the pool or the readout depends on the camera. The camera reaches the later
units only through ``stamp.camera``.

``align_ctrl_frame_camera`` carries the index of every beat that raises
``align_ctrl_frame_start``, accepted or not, and is low in every other cycle.

A frame is being received from its frame-start beat until its last beat.
Every fault raised in that time carries the frame's camera in
``fault_t.camera``. A fault raised where a frame must start (before the
first frame, after the last beat of a frame, or at a frame-start beat)
carries the camera index of its own beat.

Input ready
-----------

``s_axis_tready`` is a register. It is high in a cycle when, in the cycle
before,

* ``ctrl_align_enable`` was low or ``ctrl_all_abort`` was high, or
* the aligner was halted after a fault, or
* the next beat continues a line, or
* a beat without the frame-start flag was waiting where a frame must start.

Otherwise the next beat starts a line or a frame, and ``tready`` is high only
when a slot is reserved or the pool is settled. Where the next beat must start
a frame, ``ctrl_align_hold_start`` must also be low and fewer than two frame
records held.

Where a frame must start, only a beat with the frame-start flag waits for a
slot or a frame record. A beat without the flag meets ``tready`` low for at
most one cycle and is then taken. After the last beat of a frame it raises
``FRAME_START`` in the following cycle, also while two frames are in flight.
While the aligner waits for its first frame after reset, enable or an abort,
it is discarded.

A readout is running from the cycle that pops the queue heads to the cycle of
its last read. A readout is ready when every exposure of the frame read next
has a complete line at the head of its queue. A line end is on its way into
the pool from the handshake of the last beat of a line until the line is
complete. The pool is settled when no slot is free or reserved, no readout is
running, and the complete lines together with the line ends on their way
leave at least one exposure of the frame read next without a line. No
readout can then ever start.

A line start that waits for a slot keeps waiting while a readout is running
or ready, or will be ready once the line ends on their way are complete. When
the pool is settled instead, ``tready`` rises and the waiting beat raises
``POOL_OVERFLOW``. A line end counts from its handshake, so ``tready`` stays
high after the last beat of the line before the overflowing one.

Stream faults
-------------

Every fault is raised in the cycle after the handshake of the offending beat.
The fault records the exposure and line that the aligner expected at that
beat: the line in progress for a beat inside a line, the expected next line
for the first beat of a line, and exposure 0 line 0 where a frame must start.

.. list-table::
   :header-rows: 1

   * - Cause
     - Raised at
   * - ``FRAME_START``
     - a beat with the frame-start flag that is not the first beat of
       exposure 0 line 0 of a new frame, inside a frame or between frames,
       or a beat without the flag after the last beat of a frame
   * - ``EXPOSURE_INDEX``
     - the first beat of a line with exposure index 3 in a three-exposure
       frame, or a later beat whose index differs from that of its line
   * - ``LINE_ORDER``
     - the first beat of a line whose exposure is not the expected one
   * - ``LINE_LENGTH``
     - ``tlast`` on a beat before beat width / 2 - 1 of its line, or no
       ``tlast`` on that beat
   * - ``POOL_OVERFLOW``
     - the first beat of a line, taken with no slot reserved after the pool
       settled
   * - ``CAMERA_INDEX``
     - a beat of a frame, after its frame-start beat, whose camera index
       differs from that of the frame-start beat
   * - ``BEAT_GAP``
     - more than ``GAP_LIMIT`` consecutive idle cycles inside a frame

A beat that breaks several rules raises the first cause in the order of the
table. A flagged beat of exposure 1, 2 or 3 where a frame must start therefore
raises ``FRAME_START`` and not ``LINE_ORDER``, and in a three-exposure frame a
flagged exposure 3 beat raises ``FRAME_START`` and not ``EXPOSURE_INDEX``. In
a four-exposure frame, a line of exposure 3 where another exposure is
expected raises ``LINE_ORDER``. A beat with a wrong camera index
raises ``CAMERA_INDEX`` only when it breaks no other rule, and a frame-start
flag inside a frame raises ``FRAME_START`` whatever its camera index.

An idle cycle has ``tready`` high and ``tvalid`` low. Any other cycle
ends the idle run, and a run of exactly ``GAP_LIMIT`` cycles is legal. Idle
cycles count from the cycle after the frame-start beat until the frame's last
beat. ``BEAT_GAP`` is raised in the second cycle after the idle cycle that
exceeds the limit. If a beat arrives in that same cycle, the gap fault is
reported and the beat is dropped.

After a fault the aligner is halted. It keeps ``tready`` high, discards every
beat and raises no further fault until ``ctrl_all_abort`` rises.

Abort, disable and restart
--------------------------

While ``ctrl_all_abort`` is high, the aligner discards every beat, empties
the queues, the read pipeline, the output buffer and the skid buffer, and
returns every slot to the free mask with slot 0 reserved. ``tready`` is high
from the second cycle of the abort and ``align_ctrl_idle`` from the third.
While ``ctrl_align_enable`` is low without an abort, beats are discarded and
nothing is reported, but the pool is left as it is. The control unit follows
every loss of enable inside a frame with an abort. In both cases the aligner
then waits for the next frame-start beat.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - handshake of an offending beat
     - ``align_ctrl_fault``
     - 1
   * - idle cycle that exceeds ``GAP_LIMIT``
     - ``align_ctrl_fault``
     - 2
   * - handshake of a frame-start beat
     - ``align_ctrl_frame_start`` and ``align_ctrl_frame_accept``
     - 1
   * - accept pulse
     - the checker's copy of the settings in use
     - 2
   * - handshake of the last beat of the last exposure line n
     - first beat of merged line n valid at the output, with nothing else
       being read and the output ready
     - 9
   * - read of a pool word
     - its events on ``align_regs_*``
     - 4
   * - first cycle of ``ctrl_all_abort``
     - ``align_ctrl_idle`` high
     - 2

Slot budget
-----------

At full rate a line takes B = width / 2 cycles. Let L be the lag of the
frame's last exposure (D2 in three-exposure frames, D3 in four-exposure
frames) and E the number of exposures, so a period takes E * B cycles.
Merged line m is ready when the last exposure's line m ends, at the end of
period m + L. Its read starts four cycles later and lasts B cycles, so it
overlaps the exposure 0 line of the next period.

We count the lines held at the line starts of period t, with merged line
t - 1 - L being read and every earlier one freed. Exposure e then holds the
lines from t - 1 - L up to the last one begun.

* At the exposure 0 line start there are L + 2 lines of exposure 0, L - D1 + 1
  of exposure 1 and, in four-exposure frames, D3 - D2 + 1 of exposure 2,
  with one of the last exposure. This gives 2 * D2 - D1 + 4 in
  three-exposure frames and 3 * D3 - D1 - D2 + 5 in four-exposure frames,
  which is the figure for a read that ends within the exposure 0 line.
* The read ends a few cycles after the exposure 1 line has started. That line
  needs one slot more, 2 * D2 - D1 + 5 or 3 * D3 - D1 - D2 + 6.
* One more slot is reserved for the next line start.

.. list-table::
   :header-rows: 1

   * - Mode
     - D1
     - D2
     - D3
     - Lines held at peak
     - With the reserved slot
   * - three
     - 0
     - 16
     - 
     - 37
     - 38
   * - three
     - 8
     - 16
     - 
     - 29
     - 30
   * - three
     - 16
     - 16
     - 
     - 21
     - 22
   * - four
     - 0
     - 0
     - 16
     - 54
     - 55
   * - four
     - 8
     - 8
     - 16
     - 38
     - 39
   * - four
     - 16
     - 16
     - 16
     - 22
     - 23

The measured peaks match the second figure in both modes, and the
``four_stagger`` and ``four_peak`` runs check it. At D1 = D2 = 0 and D3 = 16
the peak is 54 lines, one above the 53 that the first figure gives and that
the pool was sized for with four spare slots. The 57 slots leave two spare
slots at that peak, as the 40 slots do at the three-exposure peak.

The slots left over absorb a downstream stall. At 3840 pixels wide, a stall
of ``fe_align_ready`` that starts with the first beat of a merged line, the
worst point, may last 7,600 cycles without a cycle of ``tready`` low, both at
D1 = 0, D2 = 16 in three-exposure frames and at D1 = D2 = 0, D3 = 16 in
four-exposure frames. A stall of 7,700 cycles costs 22 cycles in either mode.

Where the last exposure lags more than 16 lines, the pool can fill with lines
that wait for it, and no merged line can be read. The line start that needs
the 58th slot then raises ``POOL_OVERFLOW``.

Verification
------------

The unit testbench drives the aligner alone. Its expected merged beats are the
three or four exposure images it generated, put together per merged line,
with zero in exposure 3 of three-exposure frames. Its expected faults come
from its own walk of the fault table over the stream it sent. The bound
checkers assert that no slot RAM is read and written in one cycle, that the
output beat holds until taken, that every slot is free, reserved, queued or
being read exactly once, that a readout takes three or four queue heads as
its mode says, and that the input source holds each beat until ``tready``.
The pool proof follows one slot through its owners with four exposure queues
and a free mode between readouts, bounded at depth 14 over the full 57 slots.

.. list-table::
   :header-rows: 1

   * - Run
     - What it covers
     - Result
   * - ``stagger``
     - every D2 from 0 to 16 with D1 at 0, D2 / 2 and D2, widths 64 to 96,
       full rate, 48 frames
     - all beats match, ``tready`` never low
   * - ``stagger_random``
     - the same with random idle cycles and 70 % output ready
     - all beats match
   * - ``throughput``
     - 3840 wide, D2 = 16, D1 at 0, 8 and 16, two frames each, full rate
     - 1,382,400 beats in as many cycles, ``tready`` never low
   * - ``backpressure``
     - output held low for 6,000 cycles, then 20 % ready
     - ``tready`` low while the pool is full, all beats match, no fault
   * - ``stall``
     - a 7,600-cycle output stall at full rate, 3840 wide
     - ``tready`` never low
   * - ``hold``
     - a third frame start while two frames are in flight, then a line
       without the frame-start flag in its place
     - the frame start taken only after the first frame is done, the line
       taken within two cycles of the last frame beat with ``FRAME_START`` at
       latency 1
   * - ``faults``
     - every cause on every exposure, idle runs of exactly the limit, faults
       in the first line, flagged beats of exposure 1, 2 and 3 before the
       first frame and after the last beat of a frame
     - cause, exposure and line as expected, latency 1, or 2 for
       ``BEAT_GAP``
   * - ``deep_stagger``
     - D2 of 30 and 31, the overflow on exposures 0 and 1, and a full pool
       whose last line completes a merged line (D2 = 27)
     - overflow at the 58th line, latency 1, ``tready`` never low before it,
       no overflow in the last case
   * - ``flips``
     - single and adjacent double flips in pool words, and two flips in one
       codeword, in frames of both modes
     - corrected and counted, or flagged with the data as read, flagged
       pixels of exposure 3 seen
   * - ``abort``
     - abort in mid-frame, frame starts during an abort, a disabled stream
     - idle after the abort, starts reported and never accepted, clean
       restart
   * - ``cameras``
     - frames of camera 1 first after reset, then of cameras 0, 1, 0, 0, 1
       and 1 back to back with the two stamp entries differing in every
       field, then a wrong camera index on a beat inside a line, on the last
       and on the first beat of a line and on the second beat of a frame, on
       every exposure of both cameras, together with a short line, an
       exposure change or a frame-start flag, a short line and a gap in
       frames of both cameras, misplaced frame starts of each camera before
       the first frame and after a frame of the other camera
     - every frame carries the stamp entry of its camera, the frame camera
       equals the start beat's index at every ``align_ctrl_frame_start`` and
       is low otherwise, ``CAMERA_INDEX`` only where no other rule is
       broken, fault camera as above, latency 1, or 2 for ``BEAT_GAP``
   * - ``four_stagger``
     - four-exposure frames, every even D3 from 0 to 16 with D1 and D2 at 0,
       D3 / 4 and D3 / 2, D3 / 2, and D3, full rate, 33 frames
     - all beats match, ``tready`` never low, peak at most
       3 * D3 - D1 - D2 + 6
   * - ``four_peak``
     - D1 = D2 = 0, D3 = 16 at full rate, then with the output held low for
       6,000 cycles and at 20 % ready
     - ``tready`` never low at full rate, low while the pool is full, no
       overflow, all beats match, peak at most 54 lines
   * - ``four_switch``
     - nine frames of both modes and both cameras back to back at 45 %
       ready, then an abort inside a four-exposure frame and a clean frame
       of each mode
     - six mode switches, each with lines of the earlier frame held, all
       beats match, idle after the abort
   * - ``four_faults``
     - every cause on an exposure 3 line, index 3 at the start and inside a
       line of the other exposures, index 3 in a three-exposure frame after
       a four-exposure one, a frame-start flag on exposure 3, and D3 = 18
       with D1 = D2 = 0
     - cause, exposure and line as expected, latency 1, or 2 for
       ``BEAT_GAP``, overflow at exposure 3 line 0, the 58th line
   * - ``four_stall``
     - a 7,600-cycle output stall at the four-exposure peak, 3840 wide
     - ``tready`` never low
