Line store
==========

The line store is the protected row buffer behind the spatial denoiser and
the demosaic, which use four rows, and the temporal denoiser, which uses two.
For every beat that goes in, the same beat comes out a fixed number
of cycles later together with the same column of the ROWS rows above it. The
stored rows are kept as protected words, so a flip in a RAM is corrected in
the head or hidden by concealment before a filter sees it.

A beat carries two horizontally adjacent pixels, pixel 0 on the left. Rows
are in raster order. The store has no backpressure and takes at most one
beat per cycle, with gaps of any length between beats.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``ROWS``
     - parameter
     - int
     - rows kept above the current one (4 by default)
   * - ``SIDE_W``
     - parameter
     - int
     - width of ``in_side``
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock and synchronized reset
   * - ``clear``
     - in
     - logic
     - abort: drop every beat in flight and every stored row
   * - ``in_valid``
     - in
     - logic
     - a beat is present
   * - ``in_px``
     - in
     - ``hdr_t [1:0]``
     - the two pixels of the beat
   * - ``in_side``
     - in
     - ``[SIDE_W-1:0]``
     - caller's data, returned with the beat
   * - ``in_sof``
     - in
     - logic
     - first beat of a frame
   * - ``in_eol``
     - in
     - logic
     - last beat of a row
   * - ``in_store``
     - in
     - logic
     - keep this row (low for the rows a unit generates after the frame)
   * - ``out_valid``
     - out
     - logic
     - a beat is present
   * - ``out_px``
     - out
     - ``hdr_t [ROWS:0][1:0]``
     - ``[0]`` is the input beat as it came in, ``[i]`` the same beat
       position i rows above
   * - ``out_row_valid``
     - out
     - ``[ROWS:0]``
     - ``[i]`` is set when row i above is a stored row of this frame, and
       ``[0]`` is always set
   * - ``out_side``
     - out
     - ``[SIDE_W-1:0]``
     - ``in_side`` of the beat
   * - ``out_events``
     - out
     - ``store_events_t``
     - increments of the corrected, concealed and invalid counts

Rows and frames
---------------

A row ends with the beat that has ``in_eol`` set, and the next beat starts
the next row. The beat with ``in_sof`` set starts a frame, and from then on
no row before it counts as a row of the frame. A unit that must emit its last
rows after the frame sends further rows with ``in_store`` low. Those rows
come out like any other, with the stored rows above them, but are not kept.
They still take their place in the order of rows, so in the row after one of
them the row directly above is not valid while the rows above that are.

``out_row_valid[i]`` is therefore set when the row i rows above the current
one exists in this frame and was sent with ``in_store`` high. Where it is
clear, ``out_px[i]`` is zero and the row counts no events.

The caller must keep these rules, which the bound checker asserts:

* every row has an even number of beats, from 2 to 1920,
* every row of a frame has the same number of beats, flushed rows included,
* ``in_store`` is the same on every beat of a row.

Storage
-------

Each of the ROWS rows is held in its own single-port RAM of 960 words of 96
bits. Rows rotate through the RAMs in order, starting with RAM 0 after reset
or ``clear``, and a new row is written to the RAM that held the oldest one.
A word holds beats 2p and 2p + 1 of a row as four protected words, encoded as
in "Protected word" of the interface specification.

.. list-table::
   :header-rows: 1

   * - Word bits
     - Content
   * - 23 to 0
     - beat 2p, pixel 0
   * - 47 to 24
     - beat 2p, pixel 1
   * - 71 to 48
     - beat 2p + 1, pixel 0
   * - 95 to 72
     - beat 2p + 1, pixel 1

No RAM is read and written in the same cycle. Beat b of a row accesses the
RAMs as follows:

* an even beat b = 2p reads word p + 1 of every RAM, so that the right
  neighbour of the following odd beat is at hand (no read when p + 1 is
  960),
* an odd beat b = 2p + 1 writes word p into the RAM of its row, if the row is
  stored,
* the last beat of a row also reads word 0 of every other RAM, for the first
  beats of the next row.

The RAM that is written during the last beat cannot be read then. Its word 0
for the next row is taken from a copy kept in flops when the word was
written. A flip in word 0 of the row directly above therefore first shows in
the row after next, while a flip in any other word shows from the next read
of that word.

Correction and concealment
--------------------------

Every stored pixel is decoded with the protected-word decoder. A pixel is
good when neither ``head_fail`` nor ``mantissa_fail`` is set, and a corrected
head still counts as good. A good pixel comes out as decoded, with its head
corrected and its class as it was stored.

A pixel that is not good is concealed from its neighbours of the same colour
in the same stored row, at x - 2 and x + 2. These are the same pixel of the
previous and of the next beat. In the first beat of a row, x - 2 is replaced
by x + 2, and in the last beat, x + 2 by x - 2. The neighbours are decoded to
their wide values W (u20.14, see "HDR sample" in the interface specification)
with ``da_sample_dec``, and the pixel becomes:

.. list-table::
   :header-rows: 1

   * - Good neighbours
     - Output
   * - both
     - the rounding of v = (W(left) + W(right)) >> 1, with class concealed
   * - one
     - the rounding of v = W of that neighbour, with class concealed
   * - none
     - class invalid, exponent 0, mantissa 0

The rounding is that of "HDR sample", done by ``da_sample_enc``. A single
good neighbour therefore gives back its own exponent and mantissa, and so
does the mean of two equal neighbours. A pixel at a row end whose mirrored
neighbours coincide takes that neighbour's value.

Events
------

Each stored pixel counts at most once, at the first read of its row. That
read comes from the row directly below it, where the stored row sits at
distance 1 (``out_px[1]``). Reads at distances 2 and up correct and conceal
the same way but count nothing.

.. list-table::
   :header-rows: 1

   * - Count
     - Pixel at distance 1
   * - corrected
     - good, with the head corrected
   * - concealed
     - not good, at least one good neighbour
   * - invalid
     - not good, no good neighbour

Nothing counts where ``out_row_valid[1]`` is clear, so the rows after a row
sent with ``in_store`` low count nothing, and neither does the last stored
row of a frame that no further row reads. A flip that reaches a RAM word only
after its distance-1 read is handled by the later reads but never counted.
The same holds for a flip in word 0 of the row directly above, because that
word comes from the flop copy at distance 1 (see Storage).

A beat counts at most two of each kind, one per lane. Its counts appear in
``out_events`` in the cycle after its ``out_valid``, and are zero in every
other cycle.

Latency and abort
-----------------

A beat comes out exactly ``LINE_STORE_LAT`` cycles after the cycle in which
``in_valid`` is high, whatever the gaps around it. The constant is kept in
``da_pkg`` for the callers and equals SAMPLE_DEC_LAT + SAMPLE_ENC_LAT + 6,
which is 16 cycles with the present decoder and encoder.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - input registered, RAM read or write, encode
   * - 2
     - RAM read data
   * - 3
     - read data registered, decode into a two-word window per RAM, pick the
       pixel and its neighbours
   * - 4 to 7
     - picked pixels registered, wide values of the neighbours
       (``da_sample_dec``, SAMPLE_DEC_LAT stages)
   * - 8
     - mean or single neighbour in W
   * - 9 to 15
     - rounding to a concealed sample (``da_sample_enc``, SAMPLE_ENC_LAT
       stages), then the choice of the output and the event counts
   * - 16
     - output registered

While ``clear`` is high the store takes no beat. Every beat that has not
come out by the cycle in which ``clear`` is first high is dropped, the
rotation returns to RAM 0 and no stored row is valid any more. The next beat
must start a frame.
