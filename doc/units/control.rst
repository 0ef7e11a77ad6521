Register file and control
=========================

The register file (``da_regs``) holds the APB slave, the shadow set, the two
contexts, the ghost, SDN and tone tables, the event counters, the error log and
``irq``. It contains the frame sequencer (``da_ctrl``), which keeps the frames
in flight, the commit request, the stamp of the next frame start and the abort.
Every signal that leaves for another unit comes from a flop, except
``ctrl_align_stamp``, which is an XOR and an OR of flops.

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
   * - control, status, counters, shadow set, unlisted addresses
     - 0
   * - ghost, SDN and tone windows, write
     - 0 once ``STATUS.init_done`` is set
   * - ghost, SDN and tone windows, read
     - 1 once ``STATUS.init_done`` is set
   * - LSC window
     - until init is done, then one more than the cycles the lens-shading
       unit takes to raise ``lsc_regs_rsp.ready``
   * - refused write (busy)
     - 0 once init is done for a table window

An LSC access raises ``regs_lsc_req`` in the cycle after the setup cycle (or
after init completes) and holds it until ``lsc_regs_rsp.ready``. The bank is
the shadow bank of the LSC table when the request is raised. Write data and
read data are masked to the 12 bits of an entry.

Commit and busy
---------------

A commit request is pending from the edge that ends the ``CTRL`` write. An
accepted frame start takes it only if it was pending before that start's
cycle. A commit written in the cycle in which a start takes the earlier request
is a new request and stays pending for the next start. The aligner reports a
start one cycle after the start beat is transferred, so at the ports a commit
write that completes in the cycle of the start beat is taken by that start.

Busy ends at the ``out_ctrl_sof_passed`` pulse of the frame that took the
request. Because an older frame may still be on its way to the output writer,
the sequencer counts the sof pulses still owed by older frames and waits for
the taking frame's own pulse. An abort that completes after the request was
taken also ends busy. A request that is still pending survives the abort.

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
* ``out_ctrl_frame_done`` ends the oldest frame in flight. A pulse with no
  frame in flight is ignored.

Abort
-----

A fatal fault or a ``CTRL.enable`` write from 1 to 0 with no abort running
raises ``ctrl_all_abort`` at the next edge. ``ctrl_align_enable`` falls at the
same edge. The abort is high for at least 16 cycles and ends at the first edge
at which 16 cycles have passed and every bit of ``all_ctrl_idle`` is high. At
that edge the frames in flight go to zero and ``ctrl_align_enable`` rises
again if ``CTRL.enable`` is set. One edge later ``CNT_FRAME_ABORT`` grows by
those frames plus the dropped starts, including a start beat dropped in the
abort's last cycle, which the aligner reports only then. A frame done that arrives during the abort ends its
frame normally, before the remaining frames are aborted.

Error log
---------

* Faults and pixel events set their ``ERR_STATUS`` bits at the edge after the
  input pulse, and ``irq`` follows at the same edge, so the interrupt latency
  is one cycle.
* When two fatal faults arrive in one cycle with the log empty, the aligner's
  is logged first, then the front end's, then the output writer's write
  fault, then its burst-buffer fault, then an elastic buffer's.
* Each unit with an elastic output buffer has its own input
  (``fe_regs_buffer`` to ``tone_regs_buffer``, one corrected and one
  uncorrectable bit each). The corrected bits are ORed into
  ``PIXEL_CORRECTED`` and the uncorrectable bits into
  ``BUFFER_UNCORRECTABLE``. No counter counts them.
* ``ERR_FRAME`` is the number of frame starts accepted before the cycle of the
  fault.
* An ``ERR_STATUS`` clear and a new cause in the same cycle act as if the clear
  came first. The cause stays set, and a fatal cause is logged if the clear
  left ``ERR_STATUS[8:0]`` empty.

Table defaults
--------------

The ghost, SDN and tone tables reset straight to their defaults in both banks
and take no part in the init engine. The ghost table holds the merge chapter's
noise thresholds, the SDN table holds 0 in every entry as the spatial-denoise
chapter sets it, and the tone table holds the tone chapter's default curve.
The YUV matrix resets to the output chapter's BT.709 values.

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
       ``ctrl_lsc_bank_in_use``
     - 1
   * - ``CTRL`` write ending
     - ``ctrl_align_enable``, ``ctrl_all_abort`` after a stop
     - 1
   * - ``all_ctrl_idle`` all high (after 16 abort cycles)
     - ``ctrl_all_abort`` low
     - 1

Verification
------------

The unit testbench drives the APB port and the unit-facing pulses directly,
and takes its register addresses from the C register header, which it also
compares with the shared package. Expected values come from the register map
and the unit chapters. The bound checkers watch the APB
protocol, the frame accounting and the abort rules in every run.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - access in the first cycle after reset, reset values, reserved bits
     - pass
   * - table access during init (tone, ghost, LSC)
     - pass
   * - frames in flight, hold, LSC bank in use, tags, no-history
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
   * - counter mapping, clear in the cycle of an increment
     - pass
   * - ``irq`` latency for every fatal cause
     - pass, 1 cycle
   * - reset in mid-traffic, access in the first cycle after it
     - pass
   * - random frame traffic, two seeds of 20,000 cycles
     - pass

Counter wrap at 2^32 is not exercised, because it cannot be reached in a
simulation of this length.
