HDR merge
=========

Merge turns the three or four exposures of a pixel into one HDR sample. It
scales exposures 1 to 3 to the scale of exposure 0 by their exposure ratios,
blends them with weights that fall off as each exposure nears its clipping
level, and falls back to a single exposure where the exposures disagree by
more than the noise allows, which is where something moved between them.
The weights sum to a power of two, so the blend needs no divide.

The unit takes ``fe_beat_t`` beats from the front end and gives
``hdr_beat_t`` beats with the same marks, and the stamp on the sof beat. The
frame's context is ``stamp.ctx`` and the ghost table bank is the physical
bank ``table_bank(stamp, TBL_GHOST)`` of the sof beat, that is
2 * camera + bank. F is read from the context's frame settings when the sof
beat is taken. All three hold for the whole frame. A commit that changes
``EXPOSURES`` while a frame of that context is still in the unit takes effect
with the next sof. The bank is carried down the lane in registers, and the
entry it selects is registered at M11.

In a three-exposure frame the unit treats exposure 3 as saturated with a
value of zero, whatever the idle lane carries. Exposure 3 then never takes
weight, and the cascade gives the three-exposure result bit for bit.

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
   * - ``merge_ctrl_idle``
     - out
     - logic
     - no beat held
   * - ``regs_all_frame``
     - in
     - ``frame_cfg_t [1:0]``
     - frame settings per context, of which the unit reads ``four_exposures``
   * - ``regs_merge_cfg``
     - in
     - ``merge_cfg_t [1:0]``
     - ratios, knees, slopes and ghost enable per context
   * - ``regs_merge_ghost``
     - in
     - ``ghost_lut_t [TABLE_BANKS-1:0]``
     - ghost threshold table, all four physical banks
   * - ``fe_merge_valid``, ``fe_merge_beat``, ``merge_fe_ready``
     - in, in, out
     - ``da_fe_pkg::fe_beat_t``
     - input beats
   * - ``merge_tnr_valid``, ``merge_tnr_beat``, ``tnr_merge_ready``
     - out, out, in
     - ``hdr_beat_t``
     - output beats
   * - ``merge_regs_ghost``
     - out
     - ``event_count_t``
     - pixels that took the ghost fallback, per cycle
   * - ``merge_regs_buffer``
     - out
     - ``ecc_status_t``
     - corrected and uncorrectable words of the elastic output buffer

Arithmetic
----------

Each lane is merged on its own. For exposure e the input gives sat_e,
level_e and gained_e, as defined in the RAW front end chapter. cfg is
``regs_merge_cfg`` of the frame's context, and F is ``four_exposures`` of the
context's frame settings. Exposure 3 takes part only when F is set. Its
input is ignored otherwise, and every formula below then gives exactly the
three-exposure result. All quantities are unsigned
integers and every division by a power of two below is a floor.

Normalization
~~~~~~~~~~~~~

The ratios are r_0 = 256, r_1 = ``cfg.ratio1``, r_2 = ``cfg.ratio2`` and
r_3 = ``cfg.ratio3`` (u8.8). The normalized value n_e is u20.14, 34 bits:

.. code-block:: text

   q_e    = (gained_e * r_e) >> 8                          u20.16
   clip_e = ((q_e >> 2) > NMAX)        NMAX = 4095 * 2^22
   f_e    = min(q_e, 4 * NMAX)
   n_e    = f_e >> 2                                       u20.14

NMAX is the largest sample value in u20.14. The ghost check works on n_e,
and the blend on the finer f_e. The flag clip_e is set only when a ratio times
the largest gain is above 256, which the rules of "Values below 1.0"
exclude.

Weights
~~~~~~~

Weights are in units of 2^-12 and always sum to exactly 4096. For exposures
0, 1 and 2, the ramp falls from 4096 at the knee at a slope given in units of
2^-20 per level code (u8.8 weight units per code):

.. code-block:: text

   d_e    = (level_e > knee_e) ? level_e - knee_e : 0
   drop_e = (d_e * slope_e) >> 8
   ramp_e = 4096 - min(drop_e, 4096)

with knee_0 = max(``cfg.knee[0]``, 64), knee_1 = ``cfg.knee[1]``, knee_2 =
``cfg.knee[2]`` and slope_e = ``cfg.slope[e]``. The ramp reaches zero d = 2^20 / slope codes above the
knee. A slope of 0 keeps the weight at 4096 up to the clipping level, which
is the reset setting.

The knee of exposure 0 never goes below 64 codes. Dark pixels therefore take
exposure 0 alone, whatever the other exposures read. A pixel at level 1 in
exposure 0 and 0 in the others thus becomes the sample nearest its own gained
level g.

A saturated exposure gets no weight, and the shortest unsaturated exposure
takes what the longer ones leave. With u_e = not sat_e for e = 0 to 2, and
u_3 = F and not sat_3:

.. code-block:: text

   c_0 = !u_0 ? 0 : (!u_1 && !u_2 && !u_3) ? 4096 : ramp_0
   c_1 = !u_1 ? 0 : (!u_2 && !u_3) ? 4096 : ramp_1
   c_2 = !F ? 4096 : !u_2 ? 0 : !u_3 ? 4096 : ramp_2
   w_0 = c_0
   w_1 = ((4096 - w_0) * c_1) >> 12
   w_2 = ((4096 - w_0 - w_1) * c_2) >> 12
   w_3 = 4096 - w_0 - w_1 - w_2

An exposure therefore has a weight above zero only when it is unsaturated,
or when every exposure of the frame is saturated. In that last case the
shortest exposure takes the whole weight, w = (0, 0, 4096, 0) with three
exposures and (0, 0, 0, 4096) with four. With F clear, c_2 = 4096 gives
w_2 = 4096 - w_0 - w_1 and w_3 = 0, the three-exposure weights.

Ghost fallback
~~~~~~~~~~~~~~

When ``cfg.ghost_enable`` is set, the exposure with the largest weight is the
reference, the lower index winning a tie. Its normalized value n_ref sets
the threshold

.. code-block:: text

   k = position of the leading one of (n_ref >> 2), 0 when that is 0
   T = GHOST[k] * 2^12

GHOST[k] is the 16-bit entry k of the frame's ghost bank, in units of 1/4 of
a linear unit, and T is in u20.14 like n. Entry k thus covers normalized
values from 2^(k - 12) up to 2^(k - 11). The pixel is a ghost when any other
exposure with w_e > 0 has

.. code-block:: text

   |n_e - n_ref| > T

A ghost pixel takes the reference exposure alone: its weight becomes 4096
and the others 0. Each ghost pixel counts once in ``merge_regs_ghost``. With
ghost detection disabled, or with only one weight above zero, nothing
changes and nothing is counted.

Blend and rounding
~~~~~~~~~~~~~~~~~~

With the weights after the ghost check:

.. code-block:: text

   v = (w_0 * f_0 + w_1 * f_1 + w_2 * f_2 + w_3 * f_3 + 2^13) >> 14      (u20.14, 34 bits)

The blend is rounded once, half up, from u20.16 to u20.14. v never exceeds
the largest sample value. The output sample is v rounded by
``da_sample_enc`` as defined in "HDR sample" of the interface specification,
with the class below. The class is saturated when every exposure of the
frame is saturated, or when an exposure with a final weight above zero has
clip_e set, and valid otherwise. A fully saturated pixel thus carries the
value of the shortest exposure (2 or 3), the best estimate of a level beyond
its range. Since w_3 is 0 with F clear, f_3 never reaches the blend of a
three-exposure frame.

A pixel whose long exposure is saturated while the short ones read zero
blends the short exposures only and leaves as a valid zero. The saturated
exposure has no weight, so the ghost check does not see it.

Values below 1.0
~~~~~~~~~~~~~~~~

The exponent-0 segments hold the accuracy target from a value of 1 up. Below
1.0 the sample has a linear step of 2^-7, so a value there can be off by up
to 2^-8. That is 0.39 % of a value just below 1, and more for smaller
values, so the target holds only while every valid merged value that is not
zero is 1.0 or above. No spacing of the codes would do much better. The
11-bit mantissa of the 24-bit protected word gives exponent 0 its 2,048
codes below 32. Half the gap stays within 0.1 % of the value only while
neighbouring codes differ by a factor of at most 1.001 / 0.999, so even an
ideal logarithmic spacing reaches down from 32 only to about 0.53 in 2,047
steps.

Levels are integers, because black-level subtraction gives integer codes and
DPC replaces a pixel with an integer level. Every valid merged value that is
not zero is then at least 1.0 while software keeps these rules:

* Every LSC table entry is at least 1.0 (1024), so g is at least 1.0.
* Every ratio of the frame's exposures is at least 1.0 (256), and every
  ratio times the largest gain is at most 256, so no exposure clips.
* Either every slope is 0 and ghost detection is off, so that every pixel
  takes a single exposure, or ghost detection is on with GHOST[0] <= 3,
  GHOST[12] <= 3 and GHOST[13] <= 7, with any knees and slopes.

Under the rules every f_e is 0 or at least 1.0. With ghost detection on, an
exposure with a weight that reads 0 differs from a reference of 1.0 to 4.0
by more than T, so the pixel falls back to the reference. From a reference
of 4.0 up, the reference weight of at least 1366 (three exposures) or 1024
(four exposures) alone gives at least 1.33 or 1.0. A
reference that reads 0 falls back to 0 against any exposure of 1.0 or more.
Note that such small entries make the fallback frequent in dark areas above
the knee.

Every register value is legal, and the rules are the condition under which
the accuracy target holds, not a limit of the register map. Outside them,
valid merged values between 0 and 1 occur and miss the 0.1 % MaxRED target,
for example:

* Reset merge settings and LSC on with an interpolated g of 922/1024
  (0.9004), exposure 0 at level 1: v = 14752 (0.90039) rounds to the code
  m = 115 (0.89844), an error of 0.22 %.
* Gains of 1.0, ghost detection off, knee_0 = 64 with slope_0 = 0xFFFF,
  exposure 0 at level 80 and exposure 1 at level 0 with a ratio of 16.0:
  w_0 = 1 and w_1 = 4095 give v = 320 (0.0195), midway between the codes at
  W = 256 and 384, an error of 20 %.

Ghost table defaults
--------------------

The default table, written by the init engine into every bank, models
exposure 0 with a read noise of 4 codes and shot noise of one code per code,
at three sigma: entry k is round(12 * sqrt(16 + 2^(k - 12))), in quarter
units. With the unity ratios of the reset settings it fits exposure 0.
Software reloads it for the ratios in use, because the noise of a normalized
short exposure grows with its ratio.

.. list-table::
   :header-rows: 1

   * - Entries
     - Values
   * - 0 to 10
     - 48
   * - 11 to 15
     - 49, 49, 51, 54, 59
   * - 16 to 23
     - 68, 83, 107, 144, 198, 276, 387, 545
   * - 24 to 31
     - 769, 1087, 1537, 2173, 3072, 4345, 6144, 8689

Accuracy
--------

The double-precision model of this chapter runs the same algorithm with the
same integer decisions: the weights w_e, the saturation and clip flags and
the ghost choice are taken as defined above. Only the values are computed in
double: the gain g as the exact bilinear interpolation of the grid, the
product level * g * r_e / 256 and the blend (w_0 n_0 + w_1 n_1 + w_2 n_2 +
w_3 n_3) / 4096, with no floor anywhere. The fixed-point result is the sample value of
the output.

The relative error of a pixel is |a - r| / r, with a the output value and r
the double-precision value. A pixel with r = 0 counts with error 0 when
a = 0, and with error 1 otherwise. A zero in double comes only from zero
levels or ratios, which the fixed-point path gives as exactly zero too.
Saturated pixels are left out, and nothing else. MRED is the mean of the
relative errors and MaxRED their largest value, with targets of 0.05 % and
0.1 %.

Rounding to the sample costs at most 0.0927 % of the value from 1 up, so
the fixed-point path must keep the rest of the 0.1 %. The gain is off by at
most 2^-17 in absolute value, which is at most 2^-17 of the value for gains
of 1 and more. The normalization floor loses less than 2^-16 of a linear
unit and the rounded blend at most 2^-15. From a value of 1 up these add at
most 7 * 2^-17 (0.0053 %). Under the rules of "Values below 1.0" every
valid value that is not zero is 1 or more and g is at least 1, so every
valid pixel stays below 0.1 %.

Under storage faults the output is measured against the fault-free output of
the same input, not against the double-precision model. A 10-bit output
sample a is compared with the fault-free sample r at the same place, by the
same rule as above: |a - r| / r, and for r = 0 an error of 0 where a = 0 and
1 otherwise. Every sample counts, whatever its value. The output MRED of a
plane is the mean over all its samples in the frames measured, with Y as one
plane and U and V together as the other. A frame that aborts has no output to
measure and is counted apart.

The fault model flips every stored RAM word, once per frame, with
probability F1 in one bit and with probability F2 in two adjacent bits. F1
ranges from 1 % to 4 % and F2 from 0.02 % to 0.08 %. At F1 = 4 % and
F2 = 0.08 % the output MRED of each plane must be 0.5 % or less.

Flow
----

The unit takes a beat only while its elastic output buffer, a FIFO of 32
protected beats, has room for every beat in flight, and beats leave through
the buffer's registered skid. Inside, the
pipeline does not stall, so with the next unit ready the merge takes a beat
in every cycle.

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - input beat to the output FIFO
     - 24
   * - FIFO and skid, with the next unit ready
     - 2

Every multiply has a stage of its own, and products wider than 16 by 16 bits
are split into pieces that are summed in the next stage. Stage M1 works on
the registered input beat, and the lane stages are these:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - M1
     - ratio products in three 10-bit pieces, knee excess
   * - M2
     - sum of the ratio pieces, slope products
   * - M3
     - clip and clamp, ramps, c_0, c_1 and c_2
   * - M4
     - (4096 - w_0) * c_1
   * - M5
     - w_1 and the remainder 4096 - w_0 - w_1
   * - M6
     - remainder * c_2
   * - M7
     - w_2 and w_3
   * - M8
     - ghost reference
   * - M9
     - differences and leading one of n_ref
   * - M10
     - ghost table read
   * - M11
     - ghost decision, final weights and class
   * - M12
     - blend products, each f_e in four 9-bit pieces
   * - M13 to M16
     - sum of the pieces and terms, rounding
   * - M17 to M23
     - ``da_sample_enc``

While ``ctrl_all_abort`` is high the unit drops every beat, clears its
pipeline, FIFO and skid buffer, and takes nothing. ``merge_ctrl_idle`` is
high when no beat is held.

Verification
------------

The unit testbench (``make test_merge``) checks every output sample and the
ghost count against its own model of the arithmetic above, at full rate,
with gaps and stalls, and with heavy stalls. For the ghost table by camera,
each of the four physical banks in turn holds thresholds of 0 to 8, which
flag every disagreement, while the other three hold 0xFFFF, which flags
none. Frames of both cameras and both banks then run on scenes where one
pixel in three moved, and a frame that reads a wrong bank differs in its
samples and in its ghost count.

The model takes F from the frame settings of the sof beat's context. In
three-exposure frames the testbench fills exposure 3 with random values,
which must not show in any output. Four-exposure frames cover:

* exposures 0, then 0 and 1, then 0 to 2 saturated while the others read
  zero, which must give a valid zero, and every exposure saturated, which
  must give exposure 3's own value with the saturated class (both are also
  checked by a direct rule apart from the model),
* every one of the 16 saturation patterns of four exposures,
* ghosts against exposure 3, with exposures 2 and 3 sharing the weight, and
  a tie of exposures 2 and 3 at 2048 each, where exposure 2 must be the
  reference,
* dark scenes under the rules of "Values below 1.0", with the floor checked,
* random frames with ratios, knees and slopes over their whole range,
  including ``ratio3``, ``knee[2]`` and ``slope[2]``, where each context
  switches between three and four exposures every other frame,
* frames of either mode back to back with beats of the last frame in
  flight, and ``four_exposures`` of a context flipped after its frame's sof
  was taken.

The accuracy measurement takes the valid values of zero and of 1 and above
in the random frames of both modes.
