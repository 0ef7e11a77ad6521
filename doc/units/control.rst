Register file and control
=========================

The register file (``da_regs``) holds the APB slave with its address decode
and read data, the limit registers and the window logic of the LSC and
statistics tables. It is split into modules along its functions:

* ``da_regs_sets`` holds the shadow set and the active set of each camera,
  the two contexts and the per-camera flags that the stamp takes from them
  (history change and IR plane),
* ``da_regs_tables`` holds the ghost, SDN, tone, noise and IR tables of both
  cameras in flops (``da_regs_table``), their written bits and the read
  select of the table windows,
* ``da_regs_log`` holds the error log, ``irq`` and the event counters, whose
  flops sit in ``da_regs_counters``, once for the global counters and once
  per camera for the scrub counters.

The frame sequencer (``da_ctrl``) keeps the frames in flight with their
cameras and ages, and per camera the commit request, busy, the table banks,
the reference buffer select, the no-history flag and the results of the last
completed frame. It also builds the stamp of each camera's next frame start,
decides its part of the rest scrub at every accepted start, and runs the abort
with its bus-hang watch.

Every signal that leaves for another unit comes from a flop, with two
exceptions. ``ctrl_align_stamp`` is an XOR and an OR of flops, and
``ctrl_stats_frame_done`` is the frame-done decision itself, a few gates from
the done pulses and the sequencer's counts, because the statistics unit must
flip its visible bank at the same edge as the result registers.

Register accesses
-----------------

We decide the response in the setup cycle (or in a wait cycle) and register
it, so ``apb_pready`` and ``apb_pslverr`` come from flops. A write takes effect
at the clock edge that ends the transfer, that is the edge at which
``apb_psel``, ``apb_penable`` and ``apb_pready`` are all high. This cycle is
"the cycle of the write" wherever the specification lets a write meet an
event.

.. list-table::
   :header-rows: 1

   * - Access
     - Wait states
   * - control, status, limits, results, counters, shadow set, unlisted
       addresses
     - 0
   * - ghost, SDN, tone, noise and IR windows, write
     - 0 once ``STATUS.init_done`` is set
   * - ghost, SDN, tone, noise and IR windows, read
     - 1 once ``STATUS.init_done`` is set
   * - LSC window
     - until init is done, then one more than the cycles the lens-shading
       unit takes to raise ``lsc_regs_rsp.ready``
   * - refused write (busy)
     - 0 once init is done for a table window
   * - statistics windows, read
     - 4
   * - statistics windows, write
     - 0

Camera windows
~~~~~~~~~~~~~~

Address bit 16 selects the camera window, and the offset below it is decoded
the same way in both windows. The shadow set, ``CTRL.commit``,
``STATUS.busy``, ``STATUS.results_valid``, ``STATUS.scrubbing``,
``RESULT_FRAME``, the CRCs, the scrub counters, the table windows and the
statistics windows are taken from the window's camera.
Every other register is global. In camera 1's window a global register reads
zero, a write to it changes nothing, and both complete without wait state or
error. We mask the global registers at the read data and the write enables,
not in the target decode, because the read data path has little slack.

An LSC access raises ``regs_lsc_req`` in the cycle after the setup cycle (or
after init completes) and holds it until ``lsc_regs_rsp.ready``. The bank is
the shadow bank of the window camera's LSC table when the request is raised,
and ``regs_lsc_req.camera`` names that camera. Write data and
read data are masked to the 12 bits of an entry.

A read of the statistics windows raises ``regs_stats_req`` in the cycle after
the setup cycle and holds it until ``stats_regs_rsp.ready``, and
``apb_pready`` follows at the next edge. The index is
the histogram bin (0 to 255) or 256 plus the zone word number
((address - 0xC000) / 4). ``regs_stats_req.camera`` is the window's camera and
``regs_stats_req.bank`` names that camera's result bank that was visible in the
setup cycle. The register file keeps one such bit per camera itself. Each is 0
after reset and flips at a ``ctrl_stats_frame_done`` of a frame of its own
camera. The statistics
unit picks the bank by the same rule on its own, so a frame-done event in the
setup cycle or during the wait does not change the frame that the read
returns, and the field serves the checks. ``prdata`` is ``stats_regs_rsp.rdata`` as the unit gives it and
``pslverr`` is ``stats_regs_rsp.error``. The windows wait neither for init nor
for busy, because they are not tables. A write to them completes in the next
cycle without error and raises no request.

Flop tables
~~~~~~~~~~~

The ghost, SDN, tone, noise and IR windows write into the shadow bank of the
window camera's table, which is the inverse of the bank in that camera's
stamp, and read from it. The IR window (0xA600, 128 entries of 12 bits)
behaves as the tone window does. A write is refused while the camera is busy,
it sets the table's written bit, and the camera's next start that takes its
commit switches ``stamp.bank[TBL_IR]``. ``regs_tone_ir_lut`` carries the
four physical banks of the IR table to the tone unit, in the order of
``regs_tone_lut``.

Limits
------

``WATCHDOG`` (32 bits), ``ABORT_LIMIT`` (32 bits) and ``BUS_TIMEOUT``
(16 bits) are plain flops outside the shadow set. A write is never refused and
the new value acts from the cycle after the edge that ends the write.
``BUS_TIMEOUT`` leaves on ``regs_all_timeout`` for the two bus watchers, and
the other two go to the sequencer, which compares them in every cycle.

Rest scrub
----------

The reference DMA runs the sweeps. The sequencer gives it, with every
announcement, its part of the sweep rule for the start's camera c and the
other camera r, and the register file gives it both active sets, so that the
reference DMA can take r's ``FRAME_SIZE``, reference bases and
``REF_STRIDE`` at the announcement.

A start of c sweeps r, as far as the sequencer can tell, when all of these
hold in the cycle of its accepted start pulse:

* the last accepted frame was of c, and both c and r have had an accepted
  frame since reset, since ``CTRL.enable`` was last set and since the last
  abort ended,
* ``TNR_CTRL.enable`` is set in r's active set,
* r has no commit pending.

Whether a camera has had an accepted frame in that time is the inverse of its
no-history flag (see No-history flag), so the sequencer adds only a flop for
the camera of the last accepted start. Writing ``CTRL.enable`` as 1 while it is already set (as a
commit in camera 0's window does) is no new setting and keeps the history.
Because the aligner reports a start one cycle after its beat, r's pending flag
already holds a commit write that completed in the cycle of the beat, so such
a commit stops the sweep, and one completing a cycle later does not. This is
the same timing as the commit take. A B A B therefore sweeps nothing, and
A A A B sweeps at the second and third A.

The reference DMA adds the last condition of the rule, the write errors of
r's reference, and may still decline the sweep.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``ctrl_ref_scrub``
     - out
     - high with ``ctrl_ref_valid`` when the announced start sweeps the
       other camera, low in every other cycle
   * - ``ctrl_ref_scrub_buffer``
     - out
     - r's read buffer, the inverse of r's buffer select, which is the
       buffer that r's last accepted frame wrote and that r's next stamp
       carries as ``ref_read``; valid with ``ctrl_ref_valid``
   * - ``regs_ref_active_frame``
     - out
     - frame settings of each camera's active set, from its flops
   * - ``regs_ref_active_tnr``
     - out
     - temporal-denoise settings of each camera's active set, from its flops
   * - ``ref_regs_scrubbing``
     - in
     - one bit per camera, set by the reference DMA from the cycle after the
       announcement of a sweep until the sweep's last response or the end of
       an abort
   * - ``ref_regs_events.scrub``
     - in
     - corrected words, completed sweeps and scrub read and write errors of
       the swept camera named in its ``camera`` field

A start accepted in the cycle in which an abort begins is not announced, and
it sweeps nothing.

``STATUS.scrubbing`` in camera r's window is ``ref_regs_scrubbing[r]`` ORed
with the announcement of a sweep of r. The beat is taken in cycle t, the start
pulse follows in t + 1, the announcement in t + 2 and the reference DMA's bit
in t + 3. The announcement covers cycle t + 2, so a read set up from the
second cycle after the beat sees the sweep. A commit of r whose write
completes in t + 1, the latest that does not stop the sweep, is followed by a
read set up in t + 2 at the earliest, which therefore reads 1. The bit passes
to the read data without a register stage. When the reference DMA declines
an announced sweep, ``STATUS.scrubbing`` reads 1 in cycle t + 2 alone.

Commit and busy
---------------

Each camera has its own request and busy. A request is pending from the edge
that ends the ``CTRL`` write in the camera's window. An accepted frame start
takes the request of its own camera only, and only if it was pending before
that start's cycle. A request of the other camera stays pending. A commit written in the cycle in which a start takes the earlier request
is a new request and stays pending for the next start. The aligner reports a
start one cycle after the start beat is transferred, so at the ports a commit
write that completes in the cycle of the start beat is taken by that start.

Busy ends at the ``out_ctrl_sof_passed`` pulse of the frame that took the
request. Because an older frame of either camera may still be on its way to
the output writer, the sequencer counts the sof pulses still owed by older
frames and waits for the taking frame's own pulse. While a camera is busy,
writes to its shadow set and table windows are refused, and the other
camera's window stays open. An abort that completes after the request was
taken also ends busy. A request that is still pending survives the abort.

No-history flag
---------------

For each camera the register file compares the next shadow set with the next
active set in every cycle and keeps the result in a flop. The fields compared are the
frame width and height, ``STAGGER.cfa``, the pattern and phase of ``PATTERN``
(the phase in Bayer settings too), ``TNR_CTRL.enable``, both reference bases
and ``REF_STRIDE``. Pattern and phase are compared as ``cfg_from_words`` gives
them, so code 3 counts as Bayer and ``PATTERN.phase[3]`` of a 2x2 pattern is
left out. The phase of a Bayer setting moves no channel, so a change of it
restarts the history although the reference would still fit. A change of
``STAGGER.cfa`` alone restarts it too, because the CFA order moves the
channels as a pattern does. The stamp's no-history bit is that flop ANDed with the pending
request, ORed with the sequencer's own flag of that camera for its first frame after
reset, after ``CTRL.enable`` is set and after an abort. A word that is written and
then restored before the commit therefore changes nothing, and a commit that
changes only ``TNR_CTRL.hist_max``, ``TNR_RAMP`` or a field outside the list
keeps the history. ``EXPOSURES`` and D3 are outside it, so a change of the
exposure mode keeps the history.

IR-plane flag
-------------

The stamp's ``ir_plane`` bit is set when ``IR_PLANE.enable`` of the context
that the start fills is set and its pattern is not Bayer. The register file
keeps the bit per camera for the next shadow set and for the next active set,
each in a flop, and the stamp takes the shadow one with a commit pending and
the active one without. A Bayer frame (code 0 or 3) therefore never writes an
IR plane, whatever ``IR_PLANE.enable`` holds.

Stamps of each camera
---------------------

``ctrl_align_stamp`` carries one stamp per camera, and the aligner keeps the
one of its start beat's camera. The tag and the context index count the
accepted starts of both cameras, so they are the same in both stamps. The
banks, the buffer selects, the no-history flag and the IR-plane flag are the
camera's own:

* a camera's table banks switch only at an accepted start of that camera that
  takes its commit,
* a camera's buffer select toggles at every accepted start of that camera and
  at no other time, and survives an abort, so ``ref_write`` is the select and
  ``ref_read`` its inverse,
* a camera's no-history flag is set by reset, by ``CTRL.enable`` being set and
  by the end of an abort, and cleared by an accepted start of that camera.

The frames in flight keep their camera and physical LSC bank
(2 * camera + bank), and ``ctrl_lsc_bank_in_use`` has one bit per physical
bank.

Frame events
------------

The sequencer relies on these rules at its ports:

* ``align_ctrl_frame_start`` pulses once for each frame-start beat, in the
  cycle after the beat is taken, with ``align_ctrl_frame_accept`` in the same
  cycle. A start that waits on ``ctrl_align_hold_start`` pulses only when it is
  taken.
* A start is counted when, in the cycle its beat was taken,
  ``ctrl_align_enable`` was high, or an abort was running while ``CTRL.enable``
  was set. Other pulses are ignored. Judging the beat's own cycle keeps a
  start that meets a stop from being aborted without being counted.
* A start that is not accepted outside an abort comes with its stream fault,
  or the fault follows within a few cycles. The dropped start is counted as an
  abort event when that abort ends.
* ``out_ctrl_frame_done``, ``ref_ctrl_frame_done`` and
  ``stats_ctrl_frame_done`` each pulse once per accepted frame, in order. Any
  may run ahead of the others by up to the frames in flight. Each comes from
  a flop that the abort clears, so a pulse can meet an abort only in its
  first cycle.

Each accepted start is announced to the reference DMA one cycle later on
``ctrl_ref_valid``, with the stamp that the start carried on
``ctrl_ref_stamp``. A start accepted in the cycle in which an abort begins is
not announced, because that frame is aborted and the reference DMA clears its
frame queue during the abort.

The sequencer keeps three counts of frames in flight that one side has
finished, one each for the output writer, the reference DMA and the
statistics unit. The oldest frame ends, with one frame-done event, in the
cycle in which all three counts are above zero, and all three then drop by
one. In the same cycle ``ctrl_stats_frame_done`` pulses, and ``CRC_Y``,
``CRC_UV``, ``CRC_IR``, ``RESULT_FRAME`` and ``STATUS.results_valid`` of the
frame's camera take that frame's values at the edge that ends it. The sequencer tells
the register file the camera on ``ctrl_regs_oldest_camera``, which is 0 with
no frame in flight. The other camera's results do not change.

The CRCs come on ``out_ctrl_crc`` with ``out_ctrl_frame_done`` and wait in a
queue of two, whose entries are the frames that the output writer has finished
and that have not ended yet. When the output writer's pulse for the oldest frame
comes in the cycle of its frame-done event, the CRCs pass straight to
``CRC_Y``, ``CRC_UV`` and ``CRC_IR``. ``CRC_IR`` takes ``out_ctrl_crc.ir`` as
the output writer gives it, which is 0 for a frame without an IR plane.
``RESULT_FRAME`` takes the frame number that the sequencer stored with the
frame at its accepted start, which is the count of accepted starts before it.

A pulse that would take its count above the frames in flight is ignored, and
so is a pulse while the abort is high, because every frame in flight at an
abort ends with frame-abort. The sequencer is the only place that applies
this rule, and the three units pass their pulses on without looking at the
abort. The abort clears the three counts and the CRC
queue when it ends, and changes none of the result registers.

Abort
-----

A fatal fault or a ``CTRL.enable`` write from 1 to 0 with no abort running
raises ``ctrl_all_abort`` at the next edge. ``ctrl_align_enable`` falls at the
same edge. The abort is high for at least 16 cycles and ends at the first edge
at which 16 cycles have passed and every bit of ``all_ctrl_idle`` is high. At
that edge the frames in flight go to zero and ``ctrl_align_enable`` rises
again if ``CTRL.enable`` is set and no bus hang was seen. One edge later ``CNT_FRAME_ABORT`` grows by
those frames plus the dropped starts, including a start beat dropped in the
abort's last cycle, which the aligner reports only then. Done pulses that
arrive during the abort, its first cycle included, are ignored, so a frame
whose pulses come then is aborted with the others.

.. list-table::
   :header-rows: 1

   * - ``all_ctrl_idle`` bit
     - Unit
   * - 0
     - aligner
   * - 1
     - front end
   * - 2
     - merge
   * - 3
     - spatial denoise
   * - 4
     - demosaic
   * - 5
     - colour matrix
   * - 6
     - tone
   * - 7
     - output writer
   * - 8
     - temporal denoise
   * - 9
     - reference DMA
   * - 10
     - statistics

Watchdog
--------

Each frame in flight carries an age, which is 1 in the cycle after its
accepted start pulse and grows by one in every cycle, also during an abort. It
saturates at 2^32 - 1. In every cycle outside an abort the sequencer compares
the ages with ``WATCHDOG`` when it is not zero. A frame whose frame-done event
falls in the cycle takes no part, so a frame that ends in the cycle its age
reaches the limit does not fault. The oldest frame has the largest age, so
only it, or the second frame in the cycle the oldest ends, is compared.

When an age reaches or passes the limit, the sequencer raises a one-cycle
``WATCHDOG`` fault (exposure and line zero) at the next edge, and the error
log and the abort follow at the edge after. With a limit of N, a frame whose
start pulse came in cycle c therefore raises ``ctrl_all_abort`` and
``ERR_STATUS[10]`` in cycle c + N + 2. A limit written below a running age
raises them in the third cycle after the write ends. A hit in the cycle in
which another fatal fault starts an abort still gives the fault pulse, which
then sets the cause bit during the abort.

Bus hang
--------

The sequencer counts the cycles of every abort. The count is 1 in the first
cycle in which ``ctrl_all_abort`` is high. In a cycle in which the count has
reached ``ABORT_LIMIT`` (not zero) and the abort does not end,
``STATUS.bus_hang`` is set at the edge, a one-cycle ``BUS_HANG`` fault
(exposure and line zero) follows in the next cycle, and ``ERR_STATUS[12]`` and
``irq`` one edge later. Because an abort lasts at least 16 cycles, a limit of
16 or less always hangs, so software keeps it well above that.

While the flag is set:

* the abort goes on until every unit is idle, which may never happen,
* ``ctrl_align_enable`` stays low, so the aligner discards every beat and
  accepts no start,
* the start gate is closed, so frame-start pulses are neither counted nor
  dropped into the abort,
* ``CTRL.enable`` writes change the stored bit and can start a stop abort,
  but no frame is taken.

If the abort completes, the frames that were in flight and the starts dropped
before the flag rose end with frame-abort events as usual. Only reset clears
the flag.

Bus timeouts
------------

The two bus watchers (``da_axi_timeout`` on ``m_out`` and ``m_ref``) report
on ``out_ctrl_timeout_fault`` and ``ref_ctrl_timeout_fault``. Each watcher
names the master in the exposure field and the channel in the line field,
and picks the lowest channel code when two of its timers fire together. The
error log ranks ``m_out`` ahead of ``m_ref``.

Protected buffers
-----------------

Every protected buffer reports on one input, ``all_regs_buffer``, an array of
``buffer_events_t`` with one entry per source: the elastic output buffers of
the front end, merge, temporal denoise, spatial denoise, demosaic, colour
matrix and tone units, the output writer's burst buffers and the statistics
unit's result RAMs. Each entry
carries the codewords corrected in that cycle and an uncorrectable flag. The
register file sums the corrected counts into ``CNT_BUFFER_CORRECTED``, sets
``PIXEL_CORRECTED`` when any count is not zero, and raises
``BUFFER_UNCORRECTABLE`` when any flag is set, except the statistics entry's
flag. A statistics word feeds no pixel, and its read reports the error with
``pslverr``, so that flag is left unused.

An elastic buffer's status port has one corrected bit per popped beat, so it
counts one codeword for a beat whatever the number of codewords that were
repaired in it. The temporal denoiser reports its pixel beat and its reference
beat on one entry, as a count of up to two per cycle. The two halves of a
reference beat pop together and count as that one beat. The output writer
counts both codewords of a 16-byte burst-buffer word.

Error log
---------

* Faults and pixel events set their ``ERR_STATUS`` bits at the edge after the
  input pulse, and ``irq`` follows at the same edge, so the interrupt latency
  is one cycle.
* When two fatal faults arrive in one cycle with the log empty, the aligner's
  is logged first, then the front end's, then the output writer's write
  fault, then a buffer fault, then ``WATCHDOG``, then ``BUS_TIMEOUT`` of
  ``m_out``, of ``m_ref``, then ``BUS_HANG``. ``WATCHDOG`` and ``BUS_HANG``
  come from the sequencer and ``BUS_TIMEOUT`` from the bus watchers.
* A buffer fault logs line and exposure zero, whichever buffer raised it.
* ``REF_READ`` and ``REF_WRITE`` come from the reference DMA's
  ``read_error`` and ``write_error`` events. ``PIXEL_CORRECTED`` also takes
  the temporal line store's corrected pixels and corrected reference words.
  ``PIXEL_LOST`` also takes the temporal line store's concealed and invalid
  pixels and the flagged reference words. A fallback tile sets no cause of
  its own. Its read error, if it had one, sets ``REF_READ``, and its broken
  words are not counted as flagged.
* ``SCRUB_READ`` and ``SCRUB_WRITE`` come from the ``read_error`` and
  ``write_error`` fields of the scrub events and are not fatal. Like the
  other non-fatal causes, they are not enabled in ``IRQ_ENABLE`` after reset.
  ``ERR_STATUS`` and ``IRQ_ENABLE`` keep bits 0 to 20.
* ``ERR_FRAME`` is the number of frame starts accepted before the cycle of the
  fault, over both cameras.
* ``ERR_CAUSE.camera`` is the fault's own camera field for the seven stream
  causes and ``TABLE_FATAL``, and the camera of the oldest frame in flight
  (0 with none) for every other cause.
* An ``ERR_STATUS`` clear and a new cause in the same cycle act as if the clear
  came first. The cause stays set, and a fatal cause is logged if the clear
  left ``ERR_STATUS[12:0]`` empty.

Rest scrub counters
-------------------

``CNT_SCRUB_CORRECTED``, ``CNT_SCRUB_SWEEPS``, ``CNT_SCRUB_READ_ERROR`` and
``CNT_SCRUB_WRITE_ERROR`` exist once per camera, in ``da_regs_log``, and use
the same counter module as the global counters. An event counts in the
counters of the camera named by ``scrub.camera``, and a window
shows its own camera's four. They follow the rules of every counter, including
a clear in the cycle of an increment. We decode the counter window as 32 words
from 0x0040, so the five address bits that index the global counters also
reach the four scrub counters at indices 28 to 31, whose low two bits select
the word. Index 27 (0x00AC) is unlisted and reads zero.

.. list-table::
   :header-rows: 1

   * - Counter
     - Increment per cycle
   * - ``CNT_SCRUB_CORRECTED``
     - ``scrub.corrected``, 0 to 4
   * - ``CNT_SCRUB_SWEEPS``
     - ``scrub.sweep_done``
   * - ``CNT_SCRUB_READ_ERROR``
     - ``scrub.read_error``
   * - ``CNT_SCRUB_WRITE_ERROR``
     - ``scrub.write_error``

The reference DMA does not report corrected words or completed sweeps during
an abort, and reports the errors, so the register file counts every event it
receives.

Table defaults
--------------

The ghost, SDN, tone, noise and IR tables reset straight to their defaults in
both banks and take no part in the init engine. The ghost table holds the merge
chapter's noise thresholds, the SDN table holds 0 in every entry as the
spatial-denoise chapter sets it, the tone table holds the tone chapter's
default curve, as does the IR table, and the noise table holds the temporal denoiser chapter's
reciprocal noise sigma. The YUV matrix resets to the output chapter's BT.709 values.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - fault pulse
     - ``ERR_STATUS``, ``irq``, ``ctrl_all_abort``
     - 1
   * - accepted frame start
     - context filled, next stamp, ``ctrl_align_hold_start``,
       ``ctrl_lsc_bank_in_use``, ``ctrl_ref_valid``, ``ctrl_ref_scrub``
     - 1
   * - frame-start beat of a sweeping start
     - ``STATUS.scrubbing`` of the swept camera
     - 2
   * - ``ref_regs_scrubbing``
     - ``STATUS.scrubbing``
     - 0
   * - ``CTRL`` write ending
     - ``ctrl_align_enable``, ``ctrl_all_abort`` after a stop
     - 1
   * - ``all_ctrl_idle`` all high (after 16 abort cycles)
     - ``ctrl_all_abort`` low
     - 1
   * - last of the three done pulses
     - ``ctrl_stats_frame_done``; ``RESULT_FRAME``, ``CRC_Y``, ``CRC_UV``,
       ``CRC_IR``, ``STATUS.results_valid``
     - 0; 1
   * - age reaching ``WATCHDOG``
     - ``WATCHDOG`` fault pulse; ``ERR_STATUS[10]``, ``ctrl_all_abort``
     - 1; 2
   * - abort count reaching ``ABORT_LIMIT``
     - ``STATUS.bus_hang``; ``ERR_STATUS[12]``, ``irq``
     - 1; 2
   * - ``BUS_TIMEOUT`` write ending
     - ``regs_all_timeout``
     - 1

Verification
------------

The unit testbench drives the APB port and the unit-facing pulses directly,
and takes its register addresses from the C register header, which it also
compares with the shared package. Expected values come from the register map
and the unit chapters. The noise defaults are computed in the testbench from
the formula of the temporal denoiser chapter. A model of the statistics unit
answers window reads from two banks after a chosen delay. The bound checkers
watch the APB protocol, the statistics requests, the frame accounting, the
reference announcements, the abort rules and the bus-hang rules in every run.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - access in the first cycle after reset, reset values and masks of all 61
       shadow words, reserved bits
     - pass
   * - table access during init (tone, ghost, noise, LSC)
     - pass
   * - noise window: defaults in both banks, read and write wait states,
       16-bit mask, bank switch on commit, busy refusal
     - pass
   * - frames in flight, hold, LSC bank in use, tags, no-history
     - pass
   * - no-history for each of ``FRAME_SIZE``, ``TNR_CTRL.enable`` (set and
       cleared), the four reference base words, ``REF_STRIDE``, the CFA order
       (Bayer and RGB-IR), the pattern (Bayer, 2x2, 4x4 and back) and the
       phase of each RGB-IR pattern, and none for ``TNR_CTRL.hist_max``,
       ``TNR_RAMP``, ``STRIDE``, ``EXPOSURES`` (to four and back), D3, D1
       and D2, phase bit 3 of a 2x2 pattern, code 3 after Bayer,
       ``IR_PLANE``, ``CCM_IR_0``, an unchanged ``PATTERN`` or a restored word
     - pass
   * - reference announcements: stamp, tag, context, banks, no-history,
       dropped starts and a start accepted into an abort
     - pass
   * - frame done from either side first, both in one cycle, one side ahead by
       a frame, one-sided pulses forgotten by an abort, both ignored during an
       abort, all three ignored in the first cycle of an abort
     - pass
   * - commits on alternate frames, context fill and copy
     - pass
   * - commit written in the cycle of an accepted start
     - pass
   * - partial table commits
     - pass
   * - busy refusal
     - pass
   * - commit meeting an abort (pending, taken, older frame, stop)
     - pass
   * - fault during an abort, abort held by a busy unit
     - pass
   * - frame start during an abort, faulting start
     - pass
   * - stop with and during an abort, enable before init
     - pass
   * - first-fault log, W1C rearm, clear in the cycle of a cause
     - pass
   * - write and burst-buffer faults in one cycle, burst-buffer fault alone
     - pass
   * - ``REF_READ`` and ``REF_WRITE``: bits 17 and 18, no abort, no log, W1C of
       the 32-bit ``ERR_STATUS``, during an abort
     - pass
   * - ``PIXEL_CORRECTED`` and ``PIXEL_LOST`` from the temporal line store
       and reference words, no cause from a fallback tile alone
     - pass
   * - ``CNT_BUFFER_CORRECTED`` from each of the nine sources, all at once,
       clear in the cycle of an increment, no count for uncorrectable words
     - pass
   * - counter mapping of all 27 global counters, clear in the cycle of an
       increment
     - pass
   * - ``irq`` latency for every fatal cause and for ``REF_READ`` and
       ``REF_WRITE``
     - pass, 1 cycle
   * - reset in mid-traffic, access in the first cycle after it
     - pass
   * - ``WATCHDOG``, ``ABORT_LIMIT``, ``BUS_TIMEOUT``: header, reset, mask,
       ``regs_all_timeout`` in the cycle after the write, writes while busy;
       ``RESULT_FRAME``, ``CRC_Y``, ``CRC_UV`` read-only
     - pass
   * - frame done in each of the six orders of the three sides and with all
       three in one cycle, ``ctrl_stats_frame_done`` only at the event
     - pass
   * - CRC queue with two frames, queue written and read in one cycle, CRC
       passed straight through, abort emptying the queue and keeping the
       results, ``RESULT_FRAME`` and CRC reads in the frame-done cycle
     - pass
   * - statistics windows: first and last entry of each window, index and bank,
       wait states for delays 0 to 5, no wait for init or busy, writes
       ignored with no request, uncorrectable word with ``pslverr`` and no
       abort, frame-done event in the setup cycle and in each wait cycle,
       bank after an abort, statistics buffer report
     - pass
   * - watchdog with one frame, two frames (oldest at the limit, newer at its
       own limit), a frame done at its limit, a limit written below a running
       age, limit zero, no fault during an abort
     - pass
   * - bus hang: limit zero, flag and cause timing, first fault kept, abort
       going on, starts not counted, abort completing with the frames and the
       dropped start, no frame after it whatever ``CTRL.enable`` holds, reset
       clearing it, ``BUS_HANG`` logged after a stop and behind a bus timeout
     - pass
   * - ``BUS_TIMEOUT`` of each master, both in one cycle, behind a buffer fault
       and a write fault, ``WATCHDOG`` ahead of timeouts and behind a buffer
       fault, rearm by ``ERR_STATUS[11]``, timeout during an abort
     - pass
   * - camera windows: header names against the register map, reset values
       of camera 1's shadow set, CTRL, STATUS, results and counter offsets,
       global offsets in camera 1's window read zero with no wait or error and
       ignore writes, shadow sets, flop tables, LSC and statistics windows of
       each camera
     - pass
   * - commit of one camera in the cycle of the other camera's accepted
       start, commit of a camera with its own frame in flight, back-to-back
       commits to both windows, busy per camera with the other window open
     - pass
   * - stamps of each camera in the orders A B A B and A A B: buffer selects,
       no-history, banks, physical LSC bank in use, tag and context over both
     - pass
   * - results, CRCs and statistics banks per camera, ``ERR_CAUSE.camera``
       for stream, table and other faults
     - pass
   * - abort with frames of both cameras in flight: events, no-history and
       selects of both, pending commit kept, taken commit ending busy
     - pass
   * - reset with frames of both cameras, then the first access in the first
       cycle after reset to camera 1's and to camera 0's window
     - pass
   * - random frame traffic with the three done pulses, two seeds of 20,000
       cycles with one camera and one seed with both
     - pass
   * - header: ``STATUS.scrubbing``, the scrub counter offsets and the two scrub
       causes against the register map and the package, cause mask of bits 0
       to 20
     - pass
   * - sweep decision: A B A B, A A A B, B B after it, commit of the resting
       camera pending, written in the cycle of the start beat and a cycle
       later, ``TNR_CTRL.enable`` off in the resting camera's active set,
       after reset, after ``CTRL.enable`` is set and after an abort, camera 1
       first, swept buffer against the frame count
     - pass
   * - ``STATUS.scrubbing``: per window, not set by the start pulse cycle, set
       from the second cycle after the beat, kept by the reference DMA's bit,
       first read after a commit written a cycle after the beat, no sweep for a
       start accepted into an abort
     - pass
   * - scrub counters of both windows: reset, each event and all in one
       cycle, clear by any value, clear in the cycle of an increment of each
       counter, clear of one window at an increment of the other
     - pass
   * - ``SCRUB_READ`` and ``SCRUB_WRITE``: bits 19 and 20, no abort, no log,
       not enabled after reset, ``irq`` one cycle after each once enabled,
       W1C, during an abort
     - pass
   * - active sets for the reference DMA after reset and after a commit of
       camera 1
     - pass
   * - RGB-IR shadow words: header names, reset values and implemented bits in
       both windows, read back, fields of the filled context (pattern, phase,
       IR column, IR base, stride and enable), code 3 running as Bayer, phase
       bit 3 of a 2x2 pattern
     - pass
   * - IR window: held during init, tone default in all four banks, reads with
       one wait state in both windows, 12-bit writes to the shadow bank,
       refusal while busy, bank switch on commit and none without, camera 1's
       own banks and busy
     - pass
   * - ``CRC_IR``: header, reset, read-only, per camera, through the CRC queue
       in every order of the three sides, read in the frame-done cycle
     - pass
   * - IR-plane flag: out of reset, 2x2 and 4x4 RGB-IR with and without
       ``IR_PLANE.enable``, Bayer and code 3 with it, per camera, announced,
       kept by frames without a commit, a word written and restored
     - pass

Counter wrap at 2^32 is not exercised, because it cannot be reached in a
simulation of this length.
