Tone mapping
============

The tone unit maps the linear RGB of the colour matrix to 12-bit display RGB.
Each pixel is first multiplied by a local gain, interpolated from a grid of
zone gains that the statistics unit built from the previous frame, and then
goes through one global curve. The curve is a piecewise-linear table of 128 nodes
indexed by a logarithmic segment number, so every octave of the HDR range
above 64 linear units gets eight nodes. Each of the six channel values of a
beat (R, G and B of both pixels) goes through its own lookup in the same
cycle, and the table is held in flops by the register file. The beat's IR
sample, which RGB-IR frames carry on rows with IR sites, takes a seventh
lookup in the IR table and leaves as a 10-bit sample.

The unit takes ``rgb_beat_t`` beats (u20.6 linear values) and gives
``disp_beat_t`` beats of the same frame, two pixels per beat. Marks pass
through in place, and the start-of-frame beat leaves with the stamp it came in
with. The frame's context is taken from ``stamp.ctx``, its camera from
``stamp.camera`` and the table bank from ``table_bank(stamp, TBL_TONE)`` of
the start-of-frame beat, and all three hold for the whole frame.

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
   * - ``tone_ctrl_idle``
     - out
     - logic
     - no beat held
   * - ``regs_tone_cfg``
     - in
     - ``tone_cfg_t [1:0]``
     - ``TONE_CTRL`` per context
   * - ``regs_tone_lut``
     - in
     - ``tone_lut_t [TABLE_BANKS-1:0]``
     - curve nodes, bank 2 * camera + b
   * - ``regs_tone_ir_lut``
     - in
     - ``tone_lut_t [TABLE_BANKS-1:0]``
     - IR curve nodes, bank 2 * camera + b
   * - ``ccm_tone_valid``, ``ccm_tone_beat``, ``tone_ccm_ready``
     - in, in, out
     - ``rgb_beat_t``
     - input beats
   * - ``tone_out_valid``, ``tone_out_beat``, ``out_tone_ready``
     - out, out, in
     - ``disp_beat_t``
     - output beats
   * - ``tone_regs_buffer``
     - out
     - ``ecc_status_t``
     - corrected and uncorrectable words of the elastic output buffer
   * - ``regs_all_frame``
     - in
     - ``frame_cfg_t [1:0]``
     - frame size per context
   * - ``tone_stats_valid``, ``tone_stats_beat``, ``stats_tone_ready``
     - out, out, in
     - logic, ``rgb_beat_t``, logic
     - every beat the unit takes, to the statistics unit
   * - ``stats_tone_gain_valid``, ``stats_tone_gain_zone``,
       ``stats_tone_gain``, ``stats_tone_built``
     - in
     - logic, ``zone_t``, ``gain_t``, logic
     - zone gains for the next frame, and the end of their build
   * - ``stats_tone_camera``
     - in
     - logic
     - camera of the frame whose gains and built pulse are on the four ports
       above

Local tone mapping
------------------

The unit keeps grids of 256 zone gains (u4.8): a next grid per camera, which
takes every gain that the statistics unit sends with ``stats_tone_camera``
equal to that camera, and one active grid, which the pixels of the frame use.
When the unit takes the start-of-frame beat of a frame of camera c, the
active grid becomes a copy of c's next grid if all of these hold, and all
unity (256) otherwise:

* ``TONE_CTRL[1]`` is set in the frame's context,
* ``stats_tone_built`` with ``stats_tone_camera`` equal to c has pulsed since
  the start-of-frame beat of c's previous frame, with no abort and no reset
  since, that is c's previous frame reached its end of frame at the
  statistics unit and its gains are complete,
* ``FRAME_SIZE`` and ``TONE_GRID`` of the frame's context equal those of c's
  previous frame's context.

The unit therefore keeps per camera a built flag and the layout (frame size
and zone codes) of the camera's previous frame. A frame of the other camera in
between changes neither, so camera c's frames see c's gains, and c's first
frame after reset or after an abort runs on unity. With one camera this is
the rule of frame N and frame N - 1.

The unit takes no beat while ``stats_tone_ready`` is low, so the first beat
of a frame waits until the gains of the frame before it, of either camera,
are built. Output timing and DRAM responses therefore play no part in the
choice. The gains were built with the target and limits of the frame they
came from.

Each pixel's gain g is interpolated bilinearly between the zone centres. With
Wz = 2^a and Hz = 2^b from ``TONE_GRID`` and NX, NY as in the statistics
chapter, node (i, j) sits at pixel (i Wz + Wz / 2, j Hz + Hz / 2). The pixel
position (x, y) is counted from the start-of-frame beat and the ``eol`` marks,
as in the statistics chapter. For the column:

.. code-block:: text

   u = x - Wz / 2
   u < 0:              i0 = i1 = 0,        fx = 0
   (u >> a) >= NX - 1: i0 = i1 = NX - 1,   fx = 0
   otherwise:          i0 = u >> a,  i1 = i0 + 1,  fx = u & (Wz - 1)

and likewise j0, j1 and fy from v = y - Hz / 2 with b and NY. With G[j][i]
the gain of zone 16 j + i in the active grid:

.. code-block:: text

   h0 = (G[j0][i0] * (Wz - fx) + G[j0][i1] * fx + Wz / 2) >> a
   h1 = (G[j1][i0] * (Wz - fx) + G[j1][i1] * fx + Wz / 2) >> a
   g  = (h0 * (Hz - fy) + h1 * fy + Hz / 2) >> b

The two pixels of a beat always share i0, i1, j0 and j1, because Wz / 2 is
even. Every channel value v of the pixel (26 bits) then becomes

.. code-block:: text

   v' = min((v * g + 128) >> 8, 2^26 - 1)

and v' goes to the global curve, or to the bypass when ``TONE_CTRL[0]`` is
clear. A unity grid gives v' = v exactly, so with ``TONE_CTRL[1]`` clear the
unit gives the same output as a tone unit without a local stage.

The gains of a grid are written by the statistics unit while the active grid
is read. The copy is made at the clock edge that takes the start-of-frame
beat, so that beat already uses the new active grid, and gains of a frame
still in flight never reach the active grid. Where several events meet at
that edge:

* a ``stats_tone_built`` pulse of camera c in the cycle of the take of a
  frame of camera c counts for the frame being taken, and c's flag is
  cleared for c's frame after it,
* a ``stats_tone_built`` pulse of the other camera in that cycle sets that
  camera's flag and plays no part in the take,
* a gain that arrives in the cycle of the take goes into the next grid only,
* an abort in the cycle of a gain drops the gain.

Only the NX x NY zones of the frame's grid are read. The zones outside it
keep whatever they last held, and the statistics unit need not send them.

The next grid of each camera sits in flops. The load of the active grid is
an AND-OR of the two next grids and unity, with one select per camera. Each
select compares the frame's layout with its own camera's previous layout and
folds in the camera bit last, and the camera bit comes straight from the skid
register, so the load has the depth that one camera's grid had.

Curve
-----

Let v be a 26-bit channel value and T[0] to T[127] the nodes of the frame's
bank, which is bank 2 * camera + ``stamp.bank[TBL_TONE]`` of the four. The segment number s (7 bits) and the fraction f (8 bits) are found like
a small floating-point number with a 3-bit mantissa:

* If v < 2048, then E = 0 and w = v.
* Otherwise let L be the position of the leading one of v (11 to 25). Then
  E = L - 10 and w = v >> (E - 1), which lies in 2048 to 4095.
* s = 8E + w[10:8] and f = w[7:0].

Segment s starts at the linear value x(s) = 256 s for s < 16 and
x(s) = (8 + (s mod 8)) * 2^(E + 7) for s = 8E + (s mod 8) >= 16. The first 16
segments are therefore evenly spaced 4 linear units apart, and from 64 units
up each octave is split into eight. Segment 127 starts at 983,040 linear units.
A value of 0 has s = 0 and f = 0, so it gives T[0] exactly.

The display value is

.. code-block:: text

   n0 = T[s]
   n1 = T[s + 1], or T[127] when s = 127
   y  = n0 + (((n1 - n0) * f + 128) >> 8)

where the difference and product are signed and ``>>`` is an arithmetic shift
(floor). Because f is at most 255, y always lies between n0 and n1, so it
needs no clamp. The curve need not be monotonic. The last segment is flat at
T[127].

With the default table below, some values come out as follows:

.. list-table::
   :header-rows: 1

   * - Linear units
     - v
     - s
     - f
     - y
   * - 1
     - 64
     - 0
     - 64
     - 27
   * - 64
     - 4096
     - 16
     - 0
     - 866
   * - 737
     - 47168
     - 43
     - 132
     - 1834
   * - 4095
     - 262080
     - 63
     - 255
     - 2449
   * - 1048320
     - 67092480
     - 127
     - 255
     - 4095

Bypass
------

When ``TONE_CTRL.enable`` of the frame's context is clear, the curve is not
used and each channel gives ``y = min(v >> 6, 4095)``, the integer part of
the linear value clipped to 12 bits. With the reset settings of the other
units this passes the long exposure's 12-bit range straight to the display.

IR curve
--------

In RGB-IR frames the beat's IR sample passes beside the pixels without a
local gain and goes through the IR curve, which has the global curve's form
with the frame's bank of the ``IR`` table (bank 2 * camera +
``stamp.bank[TBL_IR]``) in place of ``TONE``. When ``TONE_CTRL.enable`` is
clear it takes the bypass above. The 12-bit result y becomes the 10-bit IR
output

.. code-block:: text

   ir = min((y + 2) >> 2, 1023)

which leaves in the output beat beside the pixels, with its valid flag. The
``IR`` table resets to the ``TONE`` default below and is written, committed
and switched like ``TONE``.

The output ``ir.valid`` is the input beat's ``ir.valid``, so a Bayer frame
and the rows of an RGB-IR frame without IR sites give it clear. The unit does
not look at the pattern itself. A beat whose ``ir.valid`` is clear leaves
with ``ir.value`` zero, whatever value it came in with, so Bayer beats keep
the output bits of earlier releases. The IR bank, like the TONE bank, is
taken from the start-of-frame beat and holds for the frame.

Default table
-------------

Both banks of the TONE table reset to

.. code-block:: text

   T[s] = floor(4095 * (s / 127)^0.75 + 0.5)

a power curve over the log index. It maps mid grey of the long exposure
(737 linear units) to 1834 and the long exposure's clip level (4095 units) to
2449, which leaves the top third of the display range for the highlights of
the short exposures. The values, eight nodes a row, are:

.. list-table::
   :header-rows: 1

   * - s
     - +0
     - +1
     - +2
     - +3
     - +4
     - +5
     - +6
     - +7
   * - 0
     - 0
     - 108
     - 182
     - 247
     - 306
     - 362
     - 415
     - 466
   * - 8
     - 515
     - 562
     - 609
     - 654
     - 698
     - 741
     - 783
     - 825
   * - 16
     - 866
     - 906
     - 946
     - 985
     - 1024
     - 1062
     - 1100
     - 1137
   * - 24
     - 1174
     - 1210
     - 1246
     - 1282
     - 1318
     - 1353
     - 1388
     - 1422
   * - 32
     - 1456
     - 1490
     - 1524
     - 1558
     - 1591
     - 1624
     - 1657
     - 1689
   * - 40
     - 1722
     - 1754
     - 1786
     - 1818
     - 1849
     - 1881
     - 1912
     - 1943
   * - 48
     - 1974
     - 2005
     - 2035
     - 2066
     - 2096
     - 2126
     - 2156
     - 2186
   * - 56
     - 2216
     - 2245
     - 2275
     - 2304
     - 2334
     - 2363
     - 2392
     - 2421
   * - 64
     - 2449
     - 2478
     - 2506
     - 2535
     - 2563
     - 2591
     - 2620
     - 2648
   * - 72
     - 2675
     - 2703
     - 2731
     - 2759
     - 2786
     - 2814
     - 2841
     - 2868
   * - 80
     - 2895
     - 2923
     - 2950
     - 2977
     - 3003
     - 3030
     - 3057
     - 3083
   * - 88
     - 3110
     - 3136
     - 3163
     - 3189
     - 3215
     - 3242
     - 3268
     - 3294
   * - 96
     - 3320
     - 3346
     - 3371
     - 3397
     - 3423
     - 3449
     - 3474
     - 3500
   * - 104
     - 3525
     - 3551
     - 3576
     - 3601
     - 3626
     - 3651
     - 3677
     - 3702
   * - 112
     - 3727
     - 3752
     - 3776
     - 3801
     - 3826
     - 3851
     - 3875
     - 3900
   * - 120
     - 3925
     - 3949
     - 3973
     - 3998
     - 4022
     - 4047
     - 4071
     - 4095

Flow
----

The unit takes a beat from its input skid buffer only while its elastic
output buffer (see "Flow control and rates" in the architecture) has room for
every beat in flight and ``stats_tone_ready`` is high. Within the unit the
pipeline does not stall, so a full rate of one beat per cycle is sustained
while the next unit and the statistics unit take beats. Beats leave from the
buffer's skid register.

The local gain stages sit in front of the curve. The frame settings, the
position counters and the grid choice are kept at the take, and every later
stage carries what it needs with the beat. Both grids are held in flops,
because the copy at the take moves all 256 gains in one cycle. We read the
two grid rows of a beat into registers and pick the four corners from them
in the next stage, rather than reading four corners from the whole grid at
once. The curve of one channel is its own module with a fixed latency, fed
with any 26-bit value. Its stage 2 first picks the frame's bank of the four,
from a register, while the segment number goes through the increment for the
even node, so the bank choice adds no level to the node read. Each multiply has a stage of its own, and its sum is
formed in the stage after it. The gain g of a lane is held in three equal
registers, one for each channel's multiply, and synthesis must keep them
apart, because one register driving all six partial products of a lane was
the slowest path of the unit.

The IR sample needs no local gain, so we register it at the take and start
its curve, a seventh instance of the same module on the IR table, in stage 1.
Its 12-bit result is rounded, clipped and masked with the valid flag in
stage 7, and the 10-bit sample then waits in stages 8 to 14 for the pixels
of its beat. The rounding has a stage of its own, and the IR sample reaches
the buffer from a register, as the pixels do. The IR table is a separate
table, so the IR lookup adds no load to the ``TONE`` table flops.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - take
     - credit, ``stats_tone_ready``, grid choice by camera and copy at the
       start-of-frame beat, row zones of the beat
   * - 1
     - column zones and fractions of both lanes, the two grid rows j0 and j1
   * - 2
     - four corner gains, the weights Wz - fx and Hz - fy
   * - 3
     - eight horizontal products (12 x 9 bits)
   * - 4
     - h0 and h1 of both lanes
   * - 5
     - four vertical products (12 x 9 bits)
   * - 6
     - g of both lanes, in one register copy per channel
   * - 7
     - partial products of v g with v split into two 13-bit halves
       (twelve of 13 x 12 bits)
   * - 8
     - sum, rounding and clip of v'
   * - 9 to 14
     - curve or bypass
   * - 1 to 7, IR sample
     - IR curve or bypass in 1 to 6, rounding, clip and valid mask in 7
   * - 15
     - encoder of the elastic buffer

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - input handshake to output valid, empty FIFO
     - 18
   * - output FIFO
     - 32 beats

While ``ctrl_all_abort`` is high the unit drops every beat, clears its skid
buffers, pipeline and FIFO, forgets the built flags of both cameras, and
takes nothing. ``tone_ctrl_idle`` is high in the cycle after the abort first sees
it high.

Verification
------------

The unit testbench stands in for the statistics unit and sends random grids
with the camera of the frame being built. Its model keeps a next grid, a built
flag and the previous layout per camera, computes every output beat from this
chapter, and counts the frames that took a built grid and those on unity.
Every case runs at full rate and with gaps, output stalls and statistics
holds (``test_tone``, five runs).

.. list-table::
   :header-rows: 1

   * - Case
     - Frames
     - Result
   * - global curve, banks and contexts
     - camera 0, both banks, both contexts
     - every beat as the model, all unity
   * - layouts at the limits and random layouts
     - camera 0, three frames per layout
     - built grid taken by the second and third frame
   * - disabled, no build, size and layout changes, aborts, reset
     - camera 0
     - unity where the rule says so
   * - cameras in turn
     - A B A B A after an abort, each frame with its own grid
     - A and B unity first, then each camera on its own previous grid
   * - two frames of one camera, then the other
     - A A B A
     - B unity, A's second and third frames on A's grids
   * - both cameras after an abort
     - A B, abort, A B A B
     - both unity after the abort, then built grids again
   * - size change of one camera
     - camera 1's height changed, A B A B
     - camera 1 unity once, camera 0 unaffected
   * - built at a take of the other camera
     - camera 1's pulse in the cycle of camera 0's take
     - camera 0 unity, camera 1's next frame on the grid
   * - curve banks by camera
     - banks 0 and 1 of both cameras, camera 1's banks holding other curves
     - each frame through the bank 2 * camera + b
   * - IR curve
     - IR banks 0 and 1 of both cameras with the curve on and in bypass, the
       TONE bank the other way round, a Bayer frame after each
     - every IR sample as the model, one per beat of every second row, top
       of the IR range reached, ir.valid clear in Bayer frames
   * - IR curve beside local gains
     - camera 0, a built grid taken with IR samples on
     - IR samples without gain, pixels with it
