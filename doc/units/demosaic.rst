Demosaic and colour matrix
==========================

The demosaic turns the Bayer frame into full linear RGB with the 5 x 5
gradient-corrected bilinear filters of Malvar, He and Cutler. Each missing
colour is the bilinear estimate plus a fraction of the Laplacian of the
centre's own colour, which sharpens the estimate along edges. The filters are
fixed. Frames of an RGB-IR pattern take ring means in their place and give an
IR estimate beside R, G and B. The colour matrix that follows is a
programmable signed 3 x 3 matrix with an offset per channel, with a fourth
column for the IR estimate in RGB-IR frames.

Both units work on u20.6 linear values (``lin_t``, 26 bits, units of 2^-6) and
keep the frame as it came, with the same size, two pixels per beat, marks in
place and the stamp on the start-of-frame beat. Each takes its context from
``stamp.ctx`` of the start-of-frame beat and keeps it for the frame.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk``, ``rst_n``, ``ctrl_all_abort``
     - in
     - logic
     - clock, synchronized reset, abort
   * - ``dms_ctrl_idle``
     - out
     - logic
     - demosaic holds no beat and no frame is open
   * - ``regs_all_frame``
     - in
     - ``frame_cfg_t [1:0]``
     - CFA order (``STAGGER.cfa``), pattern, phase and frame width per context
   * - ``sdn_dms_valid``, ``sdn_dms_beat``, ``dms_sdn_ready``
     - in, in, out
     - ``hdr_beat_t``
     - samples from the spatial denoiser
   * - ``dms_ccm_valid``, ``dms_ccm_beat``, ``ccm_dms_ready``
     - out, out, in
     - ``rgbi_beat_t``
     - demosaic RGB, IR estimate and IR sample to the colour matrix
   * - ``dms_regs_store``
     - out
     - ``store_events_t``
     - line store events, counted in ``CNT_DMS_CORRECTED``,
       ``CNT_DMS_CONCEALED`` and ``CNT_DMS_INVALID``
   * - ``dms_regs_buffer``
     - out
     - ``ecc_status_t``
     - corrected and uncorrectable words of the elastic output buffer
   * - ``ccm_ctrl_idle``
     - out
     - logic
     - colour matrix holds no beat
   * - ``regs_ccm_cfg``
     - in
     - ``ccm_cfg_t [1:0]``
     - matrix, IR column and offsets per context
   * - ``ccm_tone_valid``, ``ccm_tone_beat``, ``tone_ccm_ready``
     - out, out, in
     - ``rgb_beat_t``
     - corrected RGB and the IR sample to the tone curve
   * - ``ccm_regs_buffer``
     - out
     - ``ecc_status_t``
     - corrected and uncorrectable words of the elastic output buffer

Demosaic
--------

The window, its mirroring at the four frame edges and the line store are
those of the spatial denoiser, as given in "Window and frame edges" of the
spatial denoise chapter. P(dy, dx) is the tap dy rows below and dx columns
right of the centre, after mirroring. Every tap arrives decoded from the line
store and enters at its linear value lin(P) = L = (W + 128) >> 8, as defined
in "HDR sample" of the interface specification. A concealed tap has the L of
its unrounded W. The demosaic holds no sample decoder. The class is ignored,
so a concealed or invalid sample is used at the value it carries. No class
leaves the demosaic.

The colour of pixel (x, y) is entry 2 * (y mod 2) + (x mod 2) of the CFA
order of the frame's context:

.. list-table::
   :header-rows: 1

   * - ``STAGGER.cfa``
     - Entries 0, 1, 2, 3
   * - 0
     - R, G, G, B
   * - 1
     - G, R, B, G
   * - 2
     - G, B, R, G
   * - 3
     - B, G, G, R

A green pixel whose row holds red pixels is Gr, and one whose row holds blue
pixels is Gb.

From the window we form six sums, with c = lin(P(0, 0)):

.. list-table::
   :header-rows: 1

   * - Sum
     - Taps
   * - h1
     - P(0, -1) + P(0, 1)
   * - v1
     - P(-1, 0) + P(1, 0)
   * - h2
     - P(0, -2) + P(0, 2)
   * - v2
     - P(-2, 0) + P(2, 0)
   * - d1
     - P(-1, -1) + P(-1, 1) + P(1, -1) + P(1, 1)

The four filters, in sixteenths, are:

.. code-block:: text

   F_G    =  8 * c + 4 * (h1 + v1) - 2 * (h2 + v2)
   F_ROW  = 10 * c + 8 * h1 - 2 * h2 - 2 * d1 + v2
   F_COL  = 10 * c + 8 * v1 - 2 * v2 - 2 * d1 + h2
   F_DIAG = 12 * c + 4 * d1 - 3 * (h2 + v2)

F_G gives green at a red or blue pixel. F_ROW gives the colour of the
horizontal neighbours at a green pixel, F_COL the colour of the vertical
neighbours, and F_DIAG the colour of the diagonal neighbours at a red or blue
pixel. Each is the published filter with its weights multiplied by two, so
the weights of every filter sum to 16.

.. list-table::
   :header-rows: 1

   * - Centre
     - R
     - G
     - B
   * - R
     - c
     - F_G
     - F_DIAG
   * - B
     - F_DIAG
     - F_G
     - c
   * - Gr
     - F_ROW
     - c
     - F_COL
   * - Gb
     - F_COL
     - c
     - F_ROW

A filter result F becomes the channel value

.. code-block:: text

   floor((F + 8) / 16), clamped to [0, LIN_MAX]

with floor toward minus infinity, so a tie rounds up. LIN_MAX is 4095 * 2^14,
the largest sample value. The centre's own channel is c, which never exceeds
LIN_MAX.

RGB-IR demosaic
---------------

Frames of an RGB-IR pattern (``PATTERN`` 1 or 2) take this rule in place of
the Bayer filters, and Bayer frames never take it. The channel of every site
is ``site_channel`` of the frame's ``PATTERN`` (see "Colour filter patterns"
in the interface specification). The result at every pixel is R, G, B and an
IR estimate, each a u20.6 value.

The pixel keeps its own channel at c = lin(P(0, 0)), whatever its class.
Every other channel k is interpolated from candidate taps of channel k in the
5 x 5 window:

#. The rings of the window are the offsets at squared distances 1, 2, 4, 5
   and 8 from the centre. The candidates of k are the sites of k in the
   nearest ring that holds one, then the next ring that holds one, and so on.
#. Position. In 2x2 frames every tap is taken after the edge mirror of the
   window (see "Window and frame edges" of the spatial denoise chapter),
   which keeps the channel. In 4x4 frames a candidate outside the frame
   takes the tap of its partner through the centre, P(-dy, -dx), when that
   partner is a candidate of the same ring and lies inside the frame, and is
   left out otherwise. A candidate that takes its partner's tap is not left
   out, so the pair rule below still applies, with a difference of 0 for
   that pair.
#. Class. A candidate whose tap has class invalid is left out. Valid,
   saturated and concealed taps hold a value.
#. If no candidate of the ring is left, the next ring that holds sites of k
   is taken, with the same rules. If no ring is left, the channel is 0.
#. If the ring's candidates are two pairs symmetric through the centre and
   none was left out, the pair with the smaller absolute difference of its
   two taps is taken, and the estimate is the mean of the pair. On equal
   differences the pair whose tap with the smaller (dy, dx), compared first
   by dy and then by dx, comes first in that order is taken.
#. Otherwise the estimate is the mean of the n candidates that are left
   (n from 1 to 8).

The mean of n taps with the sum S of their lin values is

.. code-block:: text

   mean = (S * Q[n] + 2^26) >> 27
   Q[1] = 2^27, Q[2] = 2^26, Q[3] = 44739243, Q[4] = 2^25

so n = 1, 2 and 4 round half up, and n = 3 gives exactly v for three taps
of the value v. The result never exceeds LIN_MAX.

In 4x4 frames every site of ring 5 around an R, B or IR pixel is G, so that
ring holds eight candidates. It is reached only when all four G taps of
ring 1 are invalid. The eight sites are four pairs, so the pair choice does
not apply, and for n from 5 to 8 the mean is

.. code-block:: text

   mean = (S * R[n] + 2^28) >> 29
   R[5] = 107374183, R[6] = 89478486, R[7] = 76695845, R[8] = 2^26

R[n] is 2^29 / n rounded up. As with n = 3, n taps of the value v give
exactly v, and the result never exceeds LIN_MAX.

The IR estimate is saturated when the centre is an IR site of class
saturated, or when a tap that went into the estimate has class saturated.
The flag rides with the estimate to the colour matrix. Bayer frames give IR
estimates of 0, not saturated.

In 2x2 frames the candidates of every channel lie in ring 1 or ring 2 and
form one pair (the row or column through the centre) or two pairs (the
diagonals). In 4x4 frames a G site between R and B has one candidate of each
in ring 1, and if that one lies outside the frame or is invalid, the two
sites of ring 5 take its place.

RGB-IR datapath
~~~~~~~~~~~~~~~

Each lane has three estimators, one for each channel other than the
centre's, beside the Bayer filters. The candidate sets depend only on the
pattern, the centre's phase and the window's edge flags (``row_phase``,
``col_phase``, ``row_outside`` and ``col_outside`` of the beat information),
so the first stage computes the channel of all 24 taps, marks the sites of
each channel and applies the position rule. In 4x4 frames it also replaces
every tap outside the frame by its partner through the centre, which is
harmless for a site that the position rule leaves out. The stages that
follow are:

* the class rule and the choice of the ring,
* the taps of the chosen ring in eight slots, with the two pairs of a
  four-site ring in slots 0 to 3 and the pair that wins a tie first,
* pair sums and both differences of each pair,
* the sums of four and the pair choice,
* the sum S and the factor of the mean, taken from a table by n,
* the four partial products of S (29 bits) and the factor (30 bits), split
  at bit 15,
* two stages of carries,
* the mean, and the channel order with the centre's own value.

Every mean is formed at 2^29, with 4 * Q[n] as the factor for n up to 4,
which gives the same result as the formula at 2^27. A ring with no
candidate left gives n = 0 and the factor 0. The Bayer result waits in
three registers, and the last stage picks the result of the frame's
pattern and forms the IR sample of the beat.

IR plane sample
~~~~~~~~~~~~~~~

On every row that holds IR sites, each beat holds exactly one IR site. The
beat carries that site's own value c in ``ir`` (valid set) beside the pixels,
and on other rows and in Bayer frames ``ir.valid`` is clear. The sample goes
unchanged through the colour matrix and is mapped by the tone unit's IR
curve.

Colour matrix
-------------

The matrix takes the demosaic's R, G and B as x0, x1 and x2. Coefficient
c[i][j] (output i, input j) is a signed s3.12 value and the offset o[i] a
signed integer in linear units, both from ``CCM_0`` to ``CCM_4``,
``CCM_OFF_0`` and ``CCM_OFF_1`` of the frame's context. Output i is

.. code-block:: text

   T = c[i][0] * x0 + c[i][1] * x1 + c[i][2] * x2 + o[i] * 2^18
   y[i] = floor((T + 2^11) / 2^12), clamped to [0, LIN_MAX]

T is exact in units of 2^-18. Rounding is to the nearest u20.6 value, ties up,
in one step. With the reset values (identity, zero offsets) the output equals
the input.

In RGB-IR frames the matrix has a fourth column: x3 is the IR estimate and
c[i][3] comes from ``CCM_IR_0`` and ``CCM_IR_1``, so

.. code-block:: text

   T = c[i][0] * x0 + c[i][1] * x1 + c[i][2] * x2 + c[i][3] * x3 + o[i] * 2^18

rounded and clamped as above. If the IR estimate is saturated and c[i][3] is
not zero, y[i] = LIN_MAX. In Bayer frames the fourth column is not applied,
and the result is that of the 3 x 3 matrix above in every bit. The IR sample
of the beat passes through unchanged.

A Bayer frame (``ir_column`` clear) loads the fourth column as zero, so the
same datapath gives the 3 x 3 result. The saturation rule is decided per
output as the beat is taken and replaces the clamped value in the last
stage.

Each product of a 26-bit value and a 16-bit coefficient is built from two
partial products of the value's upper and lower 13 bits, which are added one
stage later. The four products of an output are added in pairs, then the
pair sums, and the offset with the rounding bias follows in a stage of its
own. Each lane loads its own copy of the coefficients with the beat,
and synthesis keeps the two copies apart, so that no register drives the
multiplies of both lanes.

Flow and latency
----------------

The demosaic moves beats as the spatial denoiser does (see "Flow and
latency" in the spatial denoise chapter), with 11 filter stages after the
window in place of 15 and an elastic output buffer of 28 entries. Bayer and
RGB-IR frames take the same stages. A credit comes back LINE_STORE_LAT + 16
cycles after it was taken, 24 with the present line store. Its latency from
an input beat to the output beat that it completes is LINE_STORE_LAT + 17
cycles, 25 with the present line store. The buffer holds four entries more
than the credit loop, because one only as deep as the loop stalls the input.

The colour matrix has no window. It takes a beat on every cycle in which its
elastic output buffer of 12 entries has room for every beat in flight, and a
beat leaves 10 cycles after it was taken: one in the input skid buffer,
seven in the matrix and two in the output FIFO and skid buffer.

While ``ctrl_all_abort`` is high both units drop every beat and clear their
buffers, and each raises its idle output in the cycle after.
