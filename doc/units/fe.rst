RAW front end
=============

The front end cleans the three or four exposures of the merged RAW line and
applies the lens-shading gain. One datapath with four exposure lanes handles
the exposures in lockstep, two pixels per beat. For every pixel it replaces
a defective or lost code from its same-colour neighbours, subtracts the
black level, notes whether the raw code was clipped, and multiplies by a
gain interpolated from a grid. The grid describes the optics, which all
exposures share, so one gain is computed per pixel position and applied to
every exposure.

The unit hands merge both the level before the gain and the value after it.
Merge weighs and saturates on the first, so a clipped pixel does not move with
its place in the lens, and blends the second.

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
   * - ``fe_ctrl_idle``
     - out
     - logic
     - no frame open and no beat held
   * - ``regs_all_frame``
     - in
     - ``frame_cfg_t [1:0]``
     - frame settings per context (height, CFA order, exposure mode, pattern and
       phase)
   * - ``regs_fe_cfg``
     - in
     - ``fe_cfg_t [1:0]``
     - black, white, DPC and LSC settings per context
   * - ``regs_lsc_req``, ``lsc_regs_rsp``
     - in, out
     - ``table_req_t``, ``table_rsp_t``
     - LSC table access from the register file
   * - ``lsc_regs_init_done``
     - out
     - logic
     - all four LSC banks hold their defaults
   * - ``ctrl_lsc_bank_in_use``
     - in
     - ``logic [TABLE_BANKS-1:0]``
     - physical LSC banks that a frame in flight uses
   * - ``align_fe_valid``, ``align_fe_beat``, ``fe_align_ready``
     - in, in, out
     - ``raw_beat_t``
     - input beats
   * - ``fe_merge_valid``, ``fe_merge_beat``, ``merge_fe_ready``
     - out, out, in
     - ``da_fe_pkg::fe_beat_t``
     - output beats
   * - ``fe_regs_corrected``, ``fe_regs_uncorrectable``
     - out
     - ``event_count_t``
     - window pixels corrected or uncorrectable, per cycle (0 to 8)
   * - ``fe_regs_dpc_replaced``
     - out
     - ``event_count_t``
     - pixels replaced by defective-pixel correction, per cycle (0 to 8)
   * - ``lsc_regs_table_corrected``
     - out
     - ``event_count_t``
     - LSC table words repaired by the scrubber, per cycle
   * - ``fe_ctrl_fault``
     - out
     - ``fault_t``
     - uncorrectable LSC table word
   * - ``fe_regs_buffer``
     - out
     - ``ecc_status_t``
     - corrected and uncorrectable words of the elastic output buffer

Output beat
-----------

``fe_beat_t`` is defined in package ``da_fe_pkg``. It carries the marks and
the stamp as they arrived, and one ``fe_px_t`` per exposure and lane
(``px[exposure][lane]``, lane 0 on the left).

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``mark``
     - 3
     - sof, eol, eof
   * - ``stamp``
     - 10
     - frame stamp, valid on the sof beat
   * - ``px[e][l].sat``
     - 1
     - corrected raw code at or above the exposure's white level
   * - ``px[e][l].level``
     - 12
     - level after the black level, before the gain (integer)
   * - ``px[e][l].gained``
     - 30
     - level times the shading gain, u14.16, exact

The beat is 17 + 8 x 43 = 361 bits wide (marks 3, stamp 14). In a
three-exposure frame every field of ``px[3]`` is zero.

Exposure mode
-------------

A frame carries four exposures when ``four_exposures`` is set in
``regs_all_frame`` of its context, and three otherwise. The unit reads the
mode with the frame's sof beat and keeps it in every beat of the frame, so
frames of either mode can follow each other back to back, in one context or
in both.

In a four-exposure frame lane 3 works exactly as lanes 0 to 2, on exposure 3's
own codes with its own black and white levels, window rows and DPC.

In a three-exposure frame lane 3 sees no beat:

* it ignores ``align_fe_beat.px[3]``, its codes and its flags,
* its window RAMs are neither read nor written,
* it adds nothing to ``fe_regs_corrected``, ``fe_regs_uncorrectable`` and
  ``fe_regs_dpc_replaced``,
* ``px[3]`` of every output beat is zero (sat 0, level 0, gained 0).

Exposures 0 to 2, the counts and the flow of a three-exposure frame are those
of a front end with three lanes, beat for beat and cycle for cycle. The
counts of one beat therefore range from 0 to 6 in three-exposure frames and
from 0 to 8 in four-exposure frames.

Pixel arithmetic
----------------

A frame is W pixels wide and H rows high. The context is ``stamp.ctx`` of
the frame's sof beat, and cfg below is ``regs_fe_cfg`` of that context. The
CFA phase of pixel (x, y) is p = 2 (y mod 2) + (x mod 2). Every step below
runs once per exposure e of the frame on that exposure's own codes, except the
gain, which depends on the position alone.

The unit reads ``pattern`` and ``phase`` from ``regs_all_frame`` of the
frame's context with the sof beat and keeps them for the whole frame, as it
does with the exposure mode. Frames of different patterns can therefore
follow each other back to back. The 2x2 RGB-IR pattern runs exactly as Bayer
in this unit, so the rules below name only the 4x4 pattern where they differ.

Window and frame edges
~~~~~~~~~~~~~~~~~~~~~~

R(dy, dx) is the raw code dy rows below and dx columns right of the centre.
A coordinate outside the frame is mirrored about the edge pixel without
repeating it: column -1 reads column 1, column -2 reads column 2, column W
reads column W - 2 and column W + 1 reads column W - 3, and rows follow the
same rule with H. An offset of two keeps the parity, so a same-colour
neighbour mirrors to a pixel of the same colour, which may be the centre
itself. This holds for Bayer and 2x2 RGB-IR frames.

In 4x4 RGB-IR frames the edge mirror would move a tap to the other of R and B,
so every tap outside the frame takes the code of its partner through the
centre, R(-dy, -dx), which holds the same channel as R(dy, dx) for every tap
that the rules below use.

Near a corner the partner can lie outside as well. This happens for the two
diagonal taps that are outside in one direction only, when the centre is
within two pixels of both edges. Such a tap is mirrored through the centre in
its outside direction only, so R(-2, 2) with its row above the frame reads
R(2, 2), and R(2, -2) with its column left of the frame reads R(2, 2) as
well. That tap is inside, because frames are at least 64 x 16, and it holds
the tap's channel, because all four diagonals of a site do. At centre (0, 0)
of an R site, for example, all four diagonals read R(2, 2).

A pixel is lost when the aligner passed it on flagged (``raw_px_t.flag``) or
when its window word is uncorrectable when it is read as the centre (see
Window storage). A lost pixel enters the sums below with the code as read.

Defective pixels
~~~~~~~~~~~~~~~~

Let C = R(0, 0). The eight neighbours are R(dy, dx) with dy and dx in
{-2, 0, 2}, not both zero. They hold C's channel for every site of Bayer and
2x2 frames and for G and IR sites of 4x4 frames. An R or B site of a 4x4
frame has only the four diagonal neighbours R(+-2, +-2) of its channel, and
its rules below use those four in place of the eight (max4 and min4) and the
four diagonals in place of the four axial neighbours for the replacement:

.. code-block:: text

   D = (R(-2, -2) + R(-2, 2) + R(2, -2) + R(2, 2) + 2) >> 2

For the other sites, let max8 and min8 be their largest and smallest
codes, and t = ``cfg.dpc_threshold``. The pixel is an outlier when

.. code-block:: text

   C > max8 + t   or   C + t < min8

with the sums taken wide enough not to wrap. The pixel is replaced when it is
lost, or when ``cfg.dpc_enable`` is set and it is an outlier. A lost pixel is
replaced with DPC disabled too. The replacement is the rounded mean of the
four axial neighbours:

.. code-block:: text

   D = (R(-2, 0) + R(2, 0) + R(0, -2) + R(0, 2) + 2) >> 2

and otherwise D = C. Each replaced pixel counts once in
``fe_regs_dpc_replaced``.

Black and white level
~~~~~~~~~~~~~~~~~~~~~

With b = ``cfg.black[e][k]`` and w = ``cfg.white[e]``, where the slot k is
the CFA phase p in Bayer and 2x2 frames and the channel code (0 R, 1 G, 2 IR,
3 B) of the pixel in 4x4 frames:

.. code-block:: text

   sat   = (D >= w)
   level = (D > b) ? D - b : 0

The saturation flag is judged on the corrected code, before the offset, so a
replaced hot pixel does not count as clipped.

Shading gain
~~~~~~~~~~~~

The gain channel of a pixel is c = p XOR ``frame.cfa`` (0 R, 1 Gr, 2 Gb,
3 B) in Bayer and 2x2 frames, which follows from the CFA order codes of
``STAGGER``, and the channel code of the pixel (0 R, 1 G, 2 IR, 3 B) in 4x4
frames. In a 4x4 row of R and B sites the channel of a lane alternates
between R and B from beat to beat. G(c, i, j) is
the u2.10 entry 289c + 17j + i of the frame's physical LSC bank
(``table_bank(stamp, TBL_LSC)``, that is 2 * camera + bank).

The cell size is 2^kx by 2^ky pixels. kx is ``cfg.lsc_cell_log2_x``, except
that a field value of 0 stands for 8. The same holds for ky. The field is
three bits wide, so this is how cells of 256 pixels, the reset setting, are
expressed. Cells of one pixel do not exist.

.. code-block:: text

   j  = y >> ky          fy = y - (j << ky)
   j0 = min(j, 16)       j1 = min(j + 1, 16)
   i  = x >> kx          fx = x - (i << kx)
   i0 = min(i, 16)       i1 = min(i + 1, 16)

The gain is interpolated first down the column of nodes, exactly, and then
along the row, rounded once to u2.16 (half up):

.. code-block:: text

   V(i) = (G(c, i, j0) * (2^ky - fy) + G(c, i, j1) * fy) * 2^(8 - ky)
   H    = V(i0) * (2^kx - fx) + V(i1) * fx
   g    = (H * 2^(8 - kx) + 512) >> 10

V is u2.18 and at most 1,048,320, and g is u2.16 and at most 262,080. Past
the last node (i or j at least 16) the last node's value is used unchanged.
When ``cfg.lsc_enable`` is clear, g = 65,536 (exactly 1.0) and the table is
not read.

The output value is the exact product

.. code-block:: text

   gained = level * g            (u14.16, at most 1,073,217,600)

The 18-bit gain is split into two 9-bit halves, and each exposure's two
partial products are summed one stage later. The lens-shading block hands
out one register copy of g per exposure lane, which synthesis keeps apart, so
that no register drives all eight multiplies of a lane. Lane 3 holds its
products in three-exposure frames.

Window storage
--------------

Each exposure lane keeps the last four rows in four single-port RAMs of 960
x 72 bits, one row each, row y in RAM y mod 4, so the unit holds 16 such
RAMs. A word holds two beats, beat 2k in bits [35:0] and beat 2k + 1 in bits
[71:36], each in the RAW pool word layout of the interface specification
(two interleaved (18,12) codewords, pixel 0 in A). The unit reads a word at
the even beat and writes it after the odd beat, so reads and writes
alternate and never meet on a RAM in one cycle.

A pixel that arrives flagged is written with its five check bits (codeword
positions 1, 2, 4, 8 and 16) inverted. That gives syndrome 31 with odd
parity, which decodes as uncorrectable and stays uncorrectable under any
further single or adjacent double flip, so the flag survives the row buffer
without a bit of its own.

Every stored pixel is decoded once as a centre, and only that decode counts:

* ``fe_regs_corrected`` counts centre pixels with a corrected single error,
* ``fe_regs_uncorrectable`` counts centre pixels that decode uncorrectable.
  A pixel that arrived flagged counts here as well, because it was stored
  poisoned.

Neighbour decodes are used with their correction but are not counted. The
input row (dy = +2) is taken from the beat as it arrived. Only the lanes of
the frame's exposures count.

Lens-shading table
------------------

Layout
~~~~~~

The table holds 4 physical banks x 1,156 entries, two banks per camera, with
physical bank b = 2 * camera + bank. A Bayer row of pixels uses two channels,
R and Gr or Gb and B, so a RAM word holds one node of such a channel pair.
Codeword A is channel 2h and codeword B is channel 2h + 1, with h = 0 for R
and Gr and h = 1 for Gb and B. With the channel codes of a 4x4 frame, pair 0
holds R and G and pair 1 holds IR and B. The rows of nodes are split by parity
over two single-port RAMs, so that node rows j and j + 1 are read in the same
cycle.

.. list-table::
   :header-rows: 1

   * - RAM
     - Nodes
     - Words
     - Address of node (i, j), physical bank b, pair h
   * - even rows
     - j = 2m, m = 0 to 8
     - 1,224 x 36
     - ((2b + h) * 9 + m) * 17 + i
   * - odd rows
     - j = 2m + 1, m = 0 to 7
     - 1,088 x 36
     - ((2b + h) * 8 + m) * 17 + i

Camera 0's banks hold the lower half of each RAM at the addresses of the
single-camera layout, and camera 1's banks follow them. Both RAMs still fit
in one 2048 x 39 macro each, so the second camera adds no macro.

A word keeps the RAW pool word layout of the interface specification, with
its two codewords bit-interleaved, and each RAM is built from a single
2048 x 39 macro so that no word is split over two macros. Flips that land in
one macro word at the same read are then either one single flip, which is
corrected, or one adjacent double flip, which puts one flip into each
codeword and is corrected as well. A codeword can only turn uncorrectable
when a second flip reaches it before the scrubber has repaired the first.
The narrower macros would need two per word, and one flip in each could meet
in the same codeword at one read, which is why they are not used here.

Per-row fetch
~~~~~~~~~~~~~

The fetch works on pairs of rows, 2k and 2k + 1. Cells are at least two rows
high and begin on even rows, so both rows of a pair use the same node rows
j0 and j1 and differ only in fy. A 4x4 row needs nodes of both channel pairs
(R, G and B, or G and IR), and a fetch per row would take 34 RAM cycles, one
more than a 64-pixel row lasts. One fetch per pair takes the same 34 cycles
and serves both rows.

The fetch of a pair makes two passes over the 17 nodes, pass h reading the
words of channel pair h. Each cycle reads node (i, j0) and node (i, j1) from
both RAMs at once. The read addresses count in flops from bases that are set
up when the pair starts. Three interpolators compute V(i) from the returned
words, each with the weights of one row of the pair:

.. list-table::
   :header-rows: 1

   * - Frame
     - Pass 0 (words of R and Gr, or R and G)
     - Pass 1 (words of Gb and B, or IR and B)
   * - Bayer and 2x2
     - both channels of the row that uses pair 0
     - both channels of the other row
   * - 4x4
     - R and G of the row of R and B sites, G of the row of IR sites
     - B of the row of R and B sites, IR of the row of IR sites

The values go to a flop buffer that holds one array of 17 values per row and
lane, and a third array for B in the row of R and B sites, whose R and B lane
changes channel from beat to beat. The pixel path picks the lane's array
from the lane's channel at every beat. Two pair slots of 5 x 17 values of
20 bits alternate, so pair k + 1 is fetched while pair k runs. When j0 = j1 =
16 only the even RAM is read. Row 2k is not started before its pair is
fetched, which at widths of 64 and more never holds up a row. The fetch has
every RAM cycle it asks for, and it stops after the pair of rows H - 2 and
H - 1.

A fetch read that decodes uncorrectable raises a fault (see Faults), and its
codes are used as read. A corrected fetch read is used corrected and is not
counted, because every pair reads the same words again. The scrubber counts
and repairs it.

Register access
~~~~~~~~~~~~~~~

A request on ``regs_lsc_req`` names the camera of its window, the bank and the
entry index, and reaches physical bank 2 * camera + bank. The unit splits the
index into c, j and i (j = floor(n * 241 / 4096) for the node index
n = i + 17j, which is exact below 289), reads the word and answers a read with
the entry's corrected value in ``rdata[11:0]`` and zeros above. A write
replaces the entry's codeword with a freshly encoded ``wdata[11:0]`` and
writes the other codeword re-encoded from its corrected value. The scrubber
may have repaired a flip in that codeword after the register port read the
word, and a copy as read would put the flip back. An uncorrectable other
codeword is written back as read, so that a write never hides its error.
``lsc_regs_rsp.ready`` is high for one cycle when the request is done, at the
earliest 7 cycles after it was raised for a read and 8 for a write. The
scrubber never delays a request, so while the fetch is quiet every access
takes exactly that long. Indices of 1,156 and more read zero and ignore
writes.

Init and scrub
~~~~~~~~~~~~~~

After reset an init engine writes every word of both RAMs with two encoded
0x400 entries, one word of each RAM per cycle, in 1,224 cycles, well inside
the 4,096 cycles allowed. The defaults are then in all four banks.
``lsc_regs_init_done`` is then set, and until then the unit takes no beat and
holds register requests.

The scrubber starts its first sweep when init ends and the next sweep in the
cycle after a sweep ends, for as long as the unit is out of reset. Frame
starts and aborts neither start nor stop a sweep.

A sweep walks the addresses 0 to 1,223 of the even RAM in order. Each scrub
read takes one address from both RAMs at once, the odd RAM while the address
is below 1,088. The RAMs serve, in this order:

#. the fetch,
#. the register port,
#. a scrub write-back,
#. a scrub read.

The scrubber uses every cycle that the fetch and the register port leave
free. The word pair of a read at cycle t passes a fixed pipeline:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - t
     - RAM read
   * - t + 1
     - RAM output registered
   * - t + 2
     - SEC-DED decode, registered
   * - t + 3
     - corrected codewords re-encoded, the word pair enters the retire queue
       if it needs a write-back or a fault
   * - t + 4
     - write-back, at the earliest

The retire queue holds 4 word pairs. A read is only issued while fewer than 4
pairs are in flight, counting the pipeline and the queue, so the queue never
overflows. The pair at the head is written back in the next free cycle, both
RAMs in the same cycle when both words need it.

A word with a corrected codeword is written back with that codeword
re-encoded and the other one as read, and counts once in
``lsc_regs_table_corrected`` in the cycle after the write-back (2 when both
words of the pair are written). The count is per word found corrected, and a
repaired word counts again only after a new flip. A write-back that a
register write cancelled (below) is not counted.

Sweep time
~~~~~~~~~~

A sweep takes 1,224 free cycles plus one for every write-back. An
uncorrectable word found can add a few cycles while its fault waits to be
sent. With the fetch quiet and no repair a sweep takes exactly 1,224 cycles.
Under full fetch load, 64-pixel rows at full rate, the fetch holds the RAMs
for 34 of a row pair's 66 cycles, so a sweep takes 1,224 x 33 / 16, or about
2,525 cycles. A 3840 x 2160 frame of about 4.1 million cycles has sweeps of
about 1,235 cycles and sees every word more than 3,000 times.

Scrub hazards
~~~~~~~~~~~~~

A word is in flight from the cycle after its scrub read until its
write-back, which is 4 cycles while the fetch and the register port leave the
RAMs free and longer while they hold them. A register write to a word in
flight cancels that word's write-back, so a scrub never restores an old
value over a new one. The rule compares the RAM and the address of the
register write with every pair in the pipeline and the queue. The register
port does not wait for the scrubber.

A register write comes 3 cycles after its own read of the word. With the
fetch quiet it therefore lands 1, 2 or 4 cycles after a scrub read of the same
word, never 3, because its read would then have taken the scrub read's cycle.

Every other meeting of the scrubber with a read or write of the same word
gives the stored or the corrected value:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - fetch or register read of a word in flight
     - reads the stored word and decodes it, so the corrected value
   * - fetch or register read after the write-back
     - the stored, repaired word
   * - fetch or register access in the cycle the write-back wants
     - the access goes first and the write-back waits for a free cycle
   * - register write before the scrub read
     - the scrubber reads the new word
   * - scrub write-back between the read and the write of a register write
     - the register write stores the new codeword and the other one
       re-encoded from its corrected value, so the repair stays
   * - register write while the word is in flight
     - the new word is stored and the write-back is dropped

Faults
~~~~~~

A read that finds an uncorrectable LSC word gives one ``fe_ctrl_fault``
pulse. A fetch cycle that finds two, one in each RAM, gives one pulse for
the word of the even RAM. A scrub read that finds two gives two pulses, even
RAM first. Scrub faults are sent from the head of the retire queue and wait
for a cycle in which the fetch sends none. The cause is ``TABLE_FATAL`` when
``ctrl_lsc_bank_in_use`` marks the word's physical bank and
``TABLE_UNUSED_BANK`` otherwise. ``camera`` is the camera that owns that
bank, ``exposure`` is 0 and ``line`` holds the entry index of the
uncorrectable codeword, that of A when both are. A fetch fault takes the
bank of the frame, a scrub fault the bank the sweep is in. The fetch raises the fault
again on every row pair that reads the word, and the scrubber on every sweep.

An uncorrectable word therefore raises its fault once a sweep until it is
rewritten, which in a bank that no frame uses sets ``TABLE_UNUSED_BANK``
again within one sweep after software clears it. No counter counts
uncorrectable table words, and the codeword beside an uncorrectable one is
written back and counted only in the sweep that first finds it corrected.

Flow
----

A frame's output row y leaves once input row y + 2 is in. After the
end-of-frame beat the unit generates rows H - 2 and H - 1 itself from the
stored rows, and takes no beat of the next frame until they have left the
window. After every end-of-line beat it leaves one idle cycle to emit the
row's last beat, so a row of B beats takes B + 1 cycles at full rate. A beat
of a frame that has not started is dropped.

The unit takes a beat only while its elastic output buffer, a FIFO of 12
protected beats, has room for every beat in flight. Inside, the pipeline does
not stall, and beats leave for merge through the buffer's registered skid.

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - step that completes a window to the output FIFO
     - 9
   * - FIFO and skid, with merge ready
     - 2

Both paths are the same for three- and four-exposure frames.

While ``ctrl_all_abort`` is high the unit drops every beat, clears its
pipeline, FIFO and skid buffer and the row-fetch state, and takes nothing.
The LSC table, the init engine and the scrubber are not affected.
``fe_ctrl_idle`` is high when no frame is open and no beat is held, and
always in the cycle after an abort.

Verification
------------

The unit testbench drives the front end alone and checks every output beat
against its own frame-level model of the black level, white level, DPC and
shading arithmetic, with the model's copy of the four LSC banks. The model
covers all three patterns and the edge rules above, and it takes the channels
of a 4x4 frame from its own copy of the tile. It drives
codes and flags on exposure 3 in three-exposure frames as well, and expects
them to leave no trace. It runs at full rate, with gaps and stalls, and with
heavy stalls. The bound checker asserts that nothing is taken before init or
during an abort, that a table response lasts one cycle and comes only while
a request is raised, and that in three-exposure frames lane 3 enables no
window RAM and emits zero pixels. It also asserts that the scrubber uses
only cycles that the fetch and the register port leave free, that its retire
queue never overflows, and that no scrub write-back lands on a word that the
register port wrote after the scrub read. For the pair fetch it asserts that
no row starts before its gains are fetched and that a fetch starts only into
a free pair slot.
The testbench follows the scrubber through signals of ``da_lsc_table``:
``scrub_read`` and ``scrub_pos.addr`` for the word read, ``scrub_write`` for a
write-back, ``regs_write`` for a register write and ``scrub_cancelled`` for a
write-back that a register write cancelled.

.. list-table::
   :header-rows: 1

   * - Case
     - What it covers
     - Result
   * - init
     - defaults after reset, sampled in all four banks
     - init within 4,096 cycles, every sample 0x400
   * - table port
     - whole bank 1, part of bank 0, an index past the table, then whole
       banks 2 and 3 through camera 1's window, with every bank read back
     - every entry reads what was written, out-of-range reads zero
   * - shading
     - frames on each of the four physical banks with different tables, the
       largest gain at the corner node
     - every beat matches the model
   * - four exposures
     - a four-exposure frame with exposure 3's own black levels per phase, a
       white level inside the code range, defects and flagged pixels in
       exposure 3, DPC and shading on
     - every beat of all four exposures matches the model, counts cover
       exposure 3
   * - three-exposure frames
     - every three-exposure frame of the run, with codes, defects and flags
       on exposure 3
     - ``px[3]`` zero, no exposure 3 count, no exposure 3 window RAM enabled
   * - exposure 3 window flips
     - a single flip, a check-bit flip and a double flip in exposure 3's
       window words, a single flip in exposure 0
     - three corrected and one lost pixel, as the model says
   * - mode switches
     - five back-to-back frames of 3, 4, 4, 3 and 3 exposures over both
       contexts, each context changing its mode once, and random modes in
       the frames with gaps and stalls
     - every beat and count matches the model
   * - scrubber
     - single, adjacent double and uncorrectable flips in camera 0's banks,
       then a corrected word in bank 2, an uncorrectable word in bank 2 (in
       use) and one in bank 3 (unused)
     - one repair per corrected word, 1,225 cycles from one repair of a word
       to the next, ``TABLE_FATAL`` for the used bank and
       ``TABLE_UNUSED_BANK`` for the unused one, each with its camera, and
       no fault once the words are rewritten
   * - scrub race
     - a flip in codeword A of a word just before the scrubber reads it,
       and a register write of that entry at 20 distances from the scrub
       read, from 6 cycles before to 15 after, then the same with the flip in
       codeword B
     - the stored word equals the testbench's own encoding of the new value
       and the old codeword B, every entry reads back, a write 1, 2 or 4
       cycles after the read cancels the write-back and counts no repair, a
       later one follows the repair, an earlier one leaves no repair
   * - uncorrectable neighbour
     - a register write of entry 75 while codeword B of its word holds a
       double flip
     - codeword B stored as it was read, ``TABLE_FATAL`` for entry 364 in the
       next sweep
   * - many flips
     - single and adjacent double flips in 22 words of both RAMs, adjacent
       addresses and both RAMs at one address among them
     - all repaired within 1,224 cycles plus one per word and the
       pipeline's 8, none again in the next sweep, no fault
   * - both RAMs uncorrectable
     - uncorrectable words at address 100 of both RAMs
     - one ``TABLE_FATAL`` pulse for each, entries 185 and 202, in every
       sweep
   * - sweep time
     - every sweep of the run without register traffic or uncorrectable
       words, a 64 x 96 frame among them
     - free cycles equal 1,224 plus the write-backs, idle sweeps take 1,224
       cycles
   * - fetch faults
     - uncorrectable words read by the fetch in both RAMs of bank 0, and in
       bank 3 for a frame of camera 1
     - ``TABLE_FATAL`` on every row pair that reads the word, with the
       bank's camera
   * - access during fetch, abort
     - table reads and writes while rows fetch, an abort in mid-frame
     - accesses wait for the fetch, clean frame after the abort
   * - 4x4 phases
     - all 16 phases on 64 x 18 frames, four exposures in phases 8 to 15, DPC
       and shading on bank 1 with a random value in every entry, hot, cold
       and flagged R and B sites within two pixels of every edge and inside
     - every beat and count matches the model, every hot and cold site
       replaced, at full rate no beat refused but the one after each row
   * - 2x2 with bright IR
     - three 2x2 phases with IR at ten times G and DPC on
     - no pixel replaced
   * - mixed patterns
     - six back-to-back frames of Bayer, 2x2 and 4x4 over both contexts
     - every beat and count matches the model
   * - random RGB-IR frames
     - three frames of random size, pattern, phase and exposure mode, with
       the gaps and stalls of the run
     - every beat and count matches the model
