Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it. They worked concrete cases through it and reported faults that they
could show. A second reading of the plan added six cases, and a review of
the statistics, tone-grid, watchdog and bus-timeout plan added four more.
One case was found by a top-level resilience test. A review of the line
store's single decode and seen bits, the shared window block and the tile
cache code, read from the chapters alone, added six. A review of the
fallback rework of the temporal denoiser, after the every-unit resilience
run missed its target, added two, and the same review of the two-camera
plan added four. A review of the rest scrub and the pipelined table
scrubber, after two cameras missed their resilience target at two seeds,
added five. The same review recomputed the budgets of the four-exposure plan
and found them sound (see Four exposures below). Building the aligner's
four-exposure pool added one case. A review of the RGB-IR plan, which first
placed a remosaic unit with its own line store after merge, added five, and
the plan was changed to pattern-aware taps in the units that exist (see
RGB-IR patterns below). The table keeps
every case that held, with its fix, or the reason for none, and the test or
run that covers it. Test
names are those of ``make test`` (unit tests by their make target, top-level
tests by their name in ``dv/tb/tb_tests.txt``).

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A 32-slot pool cannot hold D1 = 0, D2 = 16, whose peak is
       2 * D2 - D1 + 4 = 36 lines, so every frame overflows at its start. At
       D1 = 4 the input stalls once a line period when readout starts late.
     - high
     - 40 slots.
     - ``throughput_d1_0``, ``throughput_d1_8``, ``throughput_d1_16``;
       ``test_align``
   * - A dropped or repeated line was only caught at the frame end, and
       misregistered rows reached DRAM as a good frame.
     - high
     - D1 and D2 are frame settings, the checker knows the exact line
       sequence and fails at the next line start, and a beat-gap limit
       catches a stalled source.
     - ``recovery_*`` (every fault kind on every exposure, irq latency
       checked against 5,760 cycles), ``corner_short_beyond_stagger``
       (exposure 2 one line beyond D2 = 16 with the temporal denoiser on);
       ``test_align``
   * - Frames without a commit picked a context by parity and went back to
       old settings. Banks switched at every frame start. A commit taken by a
       frame that was then aborted left busy set or units on different banks.
     - high
     - Every accepted start fills the next context from the shadow set or as
       a copy, tables switch only when written, the start carries context and
       banks, busy clears when an abort completes, and a faulty start takes
       no commit.
     - ``reg_commit_alternate``, ``reg_partial_commit``,
       ``reg_commit_abort``, ``commit_meets_abort_each_unit``; ``test_ctrl``
   * - Swapping the reference buffers at the input frame start made the
       bottom rows of frame N read stale data.
     - high
     - The read and write sides switch separately, and the reads of frame
       N + 1 start only when every reference write of frame N has its B
       response.
     - ``temporal_throughput_d2_0``, ``temporal_throughput_d2_16`` (first
       read of each buffer after the last B response of the frame that
       wrote it, frames back to back); ``temporal_sequence_*``
   * - A line store with one beat per single-port word runs at half a beat
       per clock.
     - medium
     - Two beats per word, reads and writes alternate.
     - ``throughput_*``; the line-store checker asserts that no RAM is read
       and written in one cycle
   * - Shading gain times exposure ratio overflows the 20-bit range, and
       saturation judged after the gain moves with the lens position.
     - medium
     - Software keeps ratio times gain at or below 256, an out-of-range value
       is clamped and marked saturated, and weights and saturation come from
       the level before the gain.
     - ``test_fe``, ``test_merge`` (corner pixel at the largest gain and
       ratio)
   * - An abort with AWVALID waiting for AWREADY, or with W ahead of AW,
       left stray write data. A pending ARVALID returned data into the next
       frame.
     - high
     - An address is issued when its valid rises and is held until ready,
       through an abort too. The burst is completed with empty strobes.
     - ``abort_awvalid_held``; ``test_out``; AXI write checker
   * - Tables under parity or plain SEC-DED made flips fatal at the
       required rates, and flips piled up in tables that are never
       rewritten.
     - high
     - Two interleaved SEC-DED codewords per RAM word and a scrubber that
       sweeps both banks of the LSC table without pause.
     - ``test_fe`` (scrubber corrects a flip, repairs again without a frame
       start, reports an uncorrectable word); ``resilience_4pct``,
       ``resilience_1pct``, ``resilience_all_units_4pct``,
       ``resilience_all_units_1pct``
   * - A reset of the block alone orphaned AXI transactions, and a table
       write in the first cycle after reset raced the init engine.
     - high
     - The AXI peers are reset with the block, or software stops it first.
       Table windows wait with PREADY low until init ends.
     - ``reset_mid_traffic``, ``reg_first_cycle``, ``reg_table_during_init``
   * - An integer LSB gave up to 50 % relative error on dark pixels.
     - high
     - Exponent 0 covers 0 to 32 with fractional steps: 2^-7 below 1 and
       segments of about 0.185 % of the value above.
     - ``accuracy_mixed``, ``accuracy_dark``, ``accuracy_bright``,
       ``accuracy_ghost``, ``sample_edges``
   * - Flagging a whole reference tile for one bad mantissa would reset
       about 23 % of the tiles per frame at 4 % flips.
     - high
     - Per-word fallback for mantissa flags, tile fallback only for bus
       errors and broken words (head or history uncorrectable).
     - ``temporal_faults_one_frame`` (error tiles, broken and flagged
       words in one frame, bit for bit), ``temporal_dram_flips``,
       ``temporal_cache_flips`` (words broken in the tile cache flag only
       their own pixel)
   * - The AE histogram on a single-port RAM needs two read-modify-writes
       per clock.
     - medium
     - Live histogram in flops, 256 counters that each take 0, 1 or 2 per
       clock, copied at frame end.
     - ``tone_hist_runs`` (whole lines in one bin); ``test_stats``
   * - Both AXI masters waited for AWREADY before sending write data, which
       deadlocks with a slave that waits for WVALID before AWREADY.
     - high
     - Write data goes with or after its address valid and never waits for
       the address handshake. An abort completes a burst whose address is
       still waiting.
     - ``aw_waits_for_w``; ``test_out``
   * - An abort reopened the shadow set while a commit was still pending, so
       a half-written set could be committed by the next frame.
     - high
     - Busy holds from the commit request until the frame that takes it has
       passed the last unit. An abort ends busy only if the request was
       already taken.
     - ``reg_commit_abort``, ``commit_meets_abort_each_unit``; ``test_ctrl``
   * - Temporal history survived a change of frame size or reference base.
     - high
     - A commit that changes the frame size, the temporal enable, a
       reference base or the reference stride stamps the frame with no
       history, as do the first frame after reset, enable and an abort,
       and a frame after a reference write error does not use the
       reference.
     - ``temporal_commit_no_history``, ``temporal_abort_no_history``,
       ``corner_abort_no_history``, ``corner_short_beyond_stagger``,
       ``temporal_write_error_*``, ``temporal_reset_mid_traffic``;
       ``test_ctrl`` (no-history flag)
   * - A read address held with ARVALID through an abort, or read data
       still in flight, could feed the next frame's tile cache.
     - high
     - The read side issues no new address during an abort, holds a
       raised ARVALID until ARREADY and collects and drops every R beat.
       The first frame after the abort uses no reference.
     - ``temporal_abort_ar_waiting``, ``temporal_abort_r_in_flight``,
       ``temporal_abort_aw_waiting``, ``temporal_abort_w_in_flight``,
       ``temporal_abort_b_pending``
   * - The bad taps of a flagged reference tile fed the motion measure of
       its clean neighbours, so pixels next to a fallback tile lost their
       blend. Row 1 at the frame edge is the worst case, because output
       row 0 reads it twice through the row mirror.
     - high
     - A reference tap enters the motion measure only when it is good, and
       the mean is taken over the taps that remain.
     - ``temporal_flagged_edge_words``, ``temporal_flagged_edge_read_error``
       (the flagged tile in reference row 1 at the frame edge),
       ``corner_flagged_tile_edges`` (fallback tiles in all four corners
       and at both ends of the middle row)
   * - Below a value of 8 the exponent-0 step of 2^-6 gives more than 0.1 %
       rounding error, so MaxRED on dark pixels missed its target (0.66 %
       to 0.75 %).
     - high
     - Exponent 0 keeps 128 linear codes for 0 to 1 and spends the other
       1,920 on 80 segments of 24 codes, each about a sixteenth of an octave
       from 1 to 32, with a step of at most 0.1854 % of its base. Rounding
       then costs at most 0.0927 %. One encoder and one decoder block serve
       every unit, and merge blends u20.16 values with one rounding so that
       its arithmetic keeps within the rest.
     - ``accuracy_mixed``, ``accuracy_dark``, ``accuracy_ghost``,
       ``sample_edges`` (values just above 1, 2, 4, 8, 16 and at every
       segment boundary); ``common_sample_codec`` (every code decoded,
       every code and midpoint encoded)
   * - A dark pixel with level 1 in exposure 0 and 0 in the others, under
       weights that share the dark range between exposures, merged to about
       0.5, where the linear part below 1 has a step near 1/128 and the
       error is about 0.8 %.
     - medium
     - Exposure 0 keeps full weight up to its knee, and the knee never goes
       below 64 codes. Levels and DPC replacements are integers, and the
       merge chapter states the gain, ratio, weight and ghost settings under
       which every nonzero valid merged value is at least 1.0. The accuracy
       target holds under those rules only.
     - ``sample_dark`` (level 1, 0, 0 under gains from 1.0 to 1.1);
       ``accuracy_mixed``, ``accuracy_dark``, ``accuracy_bright`` and
       ``accuracy_ghost`` (settings drawn over the whole range of those
       rules); ``test_merge``; outside the rules the target is missed, which
       ``accuracy_shading_below_unity``, ``accuracy_register_range`` and
       ``accuracy_steep_slope`` measure as listed known failures
   * - A third frame could start while the oldest still used one of the two
       contexts, so a late burst of frame N took frame N + 2's settings.
     - high
     - At most two frames are in flight. A frame start waits with TREADY low
       until one ends.
     - ``frames_in_flight``; ``test_ctrl``
   * - After an uncorrectable table word, rewriting the table and committing
       did not stop the aborts, because the scrubber still found the word in
       the now unused bank.
     - high
     - An uncorrectable word is fatal only in a bank that a frame in flight
       uses, and only logged in an unused bank.
     - ``test_fe`` (in-use and unused bank)
   * - The output slave held AWREADY low forever, or the reference slave
       never returned R or B. No error response came, the pool filled, and
       only the frame watchdog, set longer than a frame, ever fired, far
       beyond the 5,760-cycle interrupt target.
     - medium
     - A watcher per master times every VALID waiting for READY and the
       oldest outstanding B or R response against ``BUS_TIMEOUT`` (4,096
       cycles after reset), as the fatal cause ``BUS_TIMEOUT``. An abort
       that still cannot retire its transactions sets the sticky bus-hang
       status.
     - ``bus_timeout_out_aw``, ``bus_timeout_out_w``, ``bus_timeout_out_b``,
       ``bus_timeout_ref_aw``, ``bus_timeout_ref_w``, ``bus_timeout_ref_b``,
       ``bus_timeout_ref_ar``, ``bus_timeout_ref_r`` (irq latency, abort,
       clean frame after release), ``bus_hang_out_b``, ``bus_hang_ref_r``;
       ``common_axi_timeout``
   * - A long output AWREADY stall decided whether frame N's tone grid came
       from frame N - 1 or N - 2, because the rule used frame-done, so no
       untimed model could match the output.
     - low
     - Frame N's grid comes from frame N - 1's statistics when frame N - 1
       reached its end of frame at the statistics unit without an abort,
       and is unity otherwise. The tone unit holds frame N's first beat
       until those gains are built.
     - ``tone_ltm_aw_stall``, ``tone_ltm_w_backpressure``,
       ``tone_stats_sequence``; ``test_tone``
   * - A commit that changed the frame size kept the tone grid, so the new
       frame was mapped with zone gains of other scene regions.
     - low
     - A frame whose frame size or zone layout differs from the frame
       before it uses a unity grid.
     - ``tone_ltm_size_change``; ``test_tone`` (grid choice cases)
   * - Statistics written into the result bank during the frame overwrote
       the bank that software reads for the last completed frame whenever
       the previous frame had not yet had its frame-done, and two banks
       cannot hold a visible, a waiting and a live set.
     - medium
     - The live histogram and zone records are separate from the two result
       banks. At the end of frame they are copied into the hidden bank only
       once every earlier frame has ended, and the banks swap at the
       frame-done event.
     - ``tone_stats_read_during_store``, ``tone_stats_sequence``;
       ``test_stats`` (frame-done delayed past the next end of frame)
   * - A DRAM flip and a tile-cache flip in one mantissa parity group of a
       reference word pass the parity, so the word is used with a wrong
       mantissa. Cache flips also flag words that were clean in DRAM.
     - high
     - The tile cache stores each reference word under its own (39,32)
       SEC-DED code over the word as it arrived, corrects single flips on
       read and flags a word with an uncorrectable cache codeword.
     - ``resilience_all_units_4pct``; ``test_ref`` (planted single and
       double flips in cache words)
   * - An abort clears the line store after an even beat has come out, and
       the seen word that beat queued is written into the next frame's row,
       so a flagged pixel of that row reads as already counted.
     - medium
     - The design already drops waiting seen words with the clear. The
       chapter now says so.
     - ``common_line_store`` (aborts in mid-row)
   * - A pixel counted as corrected at its first read takes a mantissa flip
       before a later read, is concealed there and is never counted as lost,
       so ``PIXEL_LOST`` stays clear for a frame that lost a pixel.
     - medium
     - Two seen bits per pixel, corrected and lost, so a pixel counts at most
       once of each kind and a loss after a correction counts too.
     - ``store_sdn_corrected_then_lost``, ``store_dms_corrected_then_lost``,
       ``store_tnr_corrected_then_lost``; ``common_line_store``
   * - In rows of two beats the seen word of the row above is written one
       cycle before the next row's read reaches the stage that would take it
       forwarded, so a pixel in word 0 can count twice.
     - low
     - None needed at the ports: a frame is at least 64 pixels, 32 beats,
       wide. Since the line store reaches two beats ahead for the 4x4
       concealment, it needs rows of at least four beats, so rows of two
       beats no longer occur, not even in its own test.
     - ``common_line_store`` (rows of four beats and more)
   * - A stored invalid pixel (W = 0) serves as a good neighbour for
       concealment, so a pixel beside it is concealed at half its level.
     - low
     - A neighbour serves only when it reads good and its stored class is not
       invalid. Saturated and concealed neighbours serve.
     - ``store_serving_neighbours``; ``common_line_store``
   * - A tile-cache word that becomes uncorrectable after its centre read is
       flagged for the rows above and below it without any count.
     - low
     - A word the cache code cannot correct leaves with its entry not usable
       and is counted by the reference DMA at its last read, which every
       failure reaches because a cache codeword keeps its flips until its
       slot is refilled.
     - ``temporal_cache_flagged_late``, ``temporal_cache_code``; ``test_ref``
   * - The architecture and the unit chapters gave different output buffer
       depths for sdn, demosaic and tnr.
     - low
     - The architecture now defers to the unit chapters, whose depths cover
       each credit loop.
     - ``test_spatial``, ``test_tnr`` (depth against the credit loop at
       elaboration)
   * - With every unit on at 4 % single flips, about 1.6 % of reference
       words are flagged each frame, because the mantissa and its parity only
       detect. Each flag costs a pixel two frames without temporal filtering,
       and in the dark part of the scene that local tone mapping raises, the
       output MRED of Y reaches 0.97 %.
     - high
     - The five spare bits of the reference word and the two mantissa parity
       bits form one SEC-DED code over mantissa and a 3-bit history, so a
       single flip anywhere in a reference word is corrected, and only double
       flips flag a word. The history restart below stays.
     - ``resilience_all_units_4pct``, ``resilience_all_units_1pct`` (default
       seed and seeds 1 to 10), ``temporal_resilience_4pct``,
       ``temporal_resilience_1pct``; ``make formal`` (``ref``: every single
       flip corrected, every double corrected or flagged)
   * - A history reset to zero on motion makes the cap h / (h + 1) give the
       next still frame a weight of zero too, so mild motion costs two frames
       of filtering.
     - low
     - The history counts the frames a reference word holds, and every reset
       writes one, so the next still frame blends at 1/2.
     - ``temporal_accuracy``, ``temporal_*`` against the model; ``test_tnr``
   * - With two cameras in the order A B A B, a reference frame of A rests
       in DRAM through B's frame, so it takes two periods of flips before it
       is read. Flagged words double, and two single flips in one mantissa
       parity group (about 1.2e-4 of the words at 4 %) pass the parity, so A
       blends wrong words silently.
     - high
     - The SEC-DED code over mantissa and history of the row above corrects
       every single flip and flags or corrects every double flip in a
       reference word, however long the word rests. The two-camera tests
       draw DRAM flips once for every frame period that a reference rests.
     - ``cameras_resilience_abab_4pct``, ``cameras_resilience_abab_1pct``,
       ``cameras_resilience_aaab_4pct``, ``cameras_resilience_aaab_1pct``
       (a reference that rests through k frames of the other camera takes
       k + 1 draws, output MRED per camera against a fault-free model, and
       every changed frame traced to a pixel event or to a changed
       reference or statistics handed on by its camera's frame before);
       ``make formal`` (``ref``)
   * - In A1 A2 B1 A3 with contexts 0 1 0 1, buffers chosen by the context
       index made A3 read A1's buffer and overwrite A2's, and in A B A B
       every frame of A read a buffer that no frame of A wrote.
     - high
     - The sequencer keeps a buffer select per camera, toggles it at every
       accepted start of that camera and keeps it through an abort. The
       stamp carries ``ref_write`` equal to the select and ``ref_read`` its
       inverse. The reference DMA stores both selects per context at the
       accepted start and takes its buffers from them and from the camera's
       own ``REF_BASE_0``, ``REF_BASE_1`` and ``REF_STRIDE``, never from the
       context index.
     - ``cameras_reference_a1a2b1a3``, ``cameras_reference_abab`` (all four
       buffers against the model after every frame, and each frame reads
       only the buffer that its camera's previous frame wrote),
       ``cameras_isolation`` (camera A's planes, reference frames,
       statistics and CRCs equal with and without frames of camera B
       between); ``test_ref`` (orders A B, A A B A, B A B A A, A A A B and
       random); ``test_ctrl`` (each camera's selects in its stamps, kept
       through an abort);
       ``make formal`` (``ref_frames``, and ``ctrl``, in which a camera's
       buffer select toggles exactly at its own accepted starts)
   * - ``CAMERA_INDEX`` found no free fatal bit and went to bit 18, which
       the reset value of ``IRQ_ENABLE`` leaves off.
     - low
     - The causes are renumbered so that the 13 fatal ones sit at bits 0 to
       12, ``CAMERA_INDEX`` at bit 3, and the six others at bits 13 to 18.
       ``IRQ_ENABLE`` resets to 0x1FFF.
     - ``cameras_fault_camera_index`` (with ``IRQ_ENABLE`` as after reset,
       a beat of camera B's frame with camera A's index: irq within 8
       cycles of the beat, cause, line, frame and camera B logged, both
       frames aborted, then the first frame of each camera bit for bit),
       ``cameras_fault_camera_and_exposure_index``; ``test_ctrl`` (cause
       numbers and ``IRQ_ENABLE`` reset value)
   * - Two copies of the table and result windows do not fit a 16-bit APB
       address, and the plan counted two more scalar register sets where
       three are needed.
     - low
     - The APB address has 17 bits, and camera c's window of 64 KB starts
       at c * 0x10000. The per-camera registers, the shadow set, the table
       windows and the statistics windows repeat in each window, and the
       global registers sit in camera 0's window only. The register file
       holds a shadow and an active set per camera beside the two shared
       contexts.
     - ``test_ctrl`` (both windows addressed through ``DA_ISP_CAMERA(c)``
       of the register header, each camera's shadow set and tables, and
       the global offsets of camera 1's window, which read zero and ignore
       writes; the header's names and values checked against the register
       map);
       ``cameras_reset_first_access``
   * - In A A A B with two 3840 x 2160 cameras, a sweep with four 64-byte
       reads in flight reads about 1 byte a cycle at 256 cycles of latency
       and needs about 34 million cycles against a 12.4-million-cycle frame,
       so one sweep spans three frames and camera B's words still collect
       several periods of flips. With sweeps cut short at the next
       announcement, A B A B stops one sweep and starts none.
     - high
     - Sweeps read 256-byte bursts, eight in flight beside the frame's 16
       reads, about 8 bytes a cycle. A sweep belongs to the frame that
       starts it, that frame's done and the reads of every later frame wait
       for it, and it is never cut short except by an abort. The interface
       specification states the size limit (the resting frame at most 2.5
       times the streaming frame's pixels).
     - ``cameras_resilience_aaab_4pct``, ``cameras_resilience_long_rest_4pct``
       (camera B under 0.5 % per plane); ``cameras_scrub_sweeps_aaab``,
       ``cameras_scrub_sweeps_a7b``, ``cameras_scrub_sweeps_baaa``
       (``CNT_SCRUB_SWEEPS`` equal to the number of sweeping frames, and
       the model's one complete sweep per such frame equal to DRAM);
       ``cameras_scrub_size_limit`` (a resting frame beyond the limit, bit
       exact); ``test_ref`` (sweep seeds, rate measured);
       ``make formal`` (``ref_frames``, a frame done only after its writes
       and its sweep)
   * - A scrub AW is issued while the frame's burst is not yet ready, and the
       frame's W beats then go first. AXI4 has no WID, so the slave writes
       them at the scrub's address under the scrub's strobes, and both
       references are corrupted with valid check bits. With an ARID of its
       own, the slave may reorder R beats across IDs and feed scrub beats
       into the tile cache.
     - high
     - Write bursts of the frame and of the sweep are arbitrated whole at
       AW, a scrub AW is raised only once its burst is corrected and
       buffered, and W beats follow AW order. Scrub reads carry the frame's
       ARID, and an owner queue in issue order steers each R beat.
     - The reference DRAM model of the testbench writes W beats strictly
       in AW order and fails on a W beat without its AW;
       ``cameras_scrub_backpressure`` (scrub and frame bursts interleaved
       under 25 % backpressure on every channel, both cameras' references
       against the model every frame); ``test_ref`` (a slave that takes W
       beats in AW order only); ``make formal`` (``ref_warb``, bounded);
       the scrub checker's W-order and owner-queue assertions in every
       top-level test
   * - A pipelined table scrubber reads a word with one flip, the APB table
       window writes a new value to that word, and the scrub write-back then
       restores the corrected old value with valid check bits, so a
       committed LSC gain is silently lost.
     - high
     - A register write to a word that the scrubber holds between its read
       and its write-back cancels that write-back. The register port never
       waits.
     - ``table_scrub_write_race`` (flipped words written over APB while the
       scrubber sweeps, then the new gains checked at the output against
       the model, with the cancel cover point hit); ``test_fe`` (the race
       at every reachable offset of the scrub read); the front-end
       checker's assertion that no write-back lands over a newer register
       write
   * - Camera B is taken out of service with a commit of temporal denoise
       off that no frame of B ever takes, so every frame of A sweeps B's old
       buffer for good. If that memory is reused, about 6 % of random words
       decode as correctable and are rewritten with one bit changed.
     - medium
     - A pending commit of the resting camera stops new sweeps of it, the
       running one completes, and ``STATUS.scrubbing`` of that camera shows
       when no sweep runs, after which its buffers may be reused.
     - ``cameras_scrub_commit_stops`` (no scrub transaction after the
       running sweep ends, the status bit read as 0); ``test_ctrl`` (the
       sweep decision with a commit pending and one completing in the cycle
       of the start); ``make formal`` (``ctrl``)
   * - A B A B with two 3840 x 2160 cameras at 15 frames per second: a
       sweep in every frame adds 1.0 GB/s of reads and about 0.5 GB/s of
       writes to the 2.75 GB/s that the requirements state.
     - medium
     - Sweeps start only from the second consecutive frame of the streaming
       camera, so A B A B sweeps nothing. The interface specification states
       the added traffic of irregular orders.
     - ``cameras_resilience_abab_4pct``, ``cameras_resilience_abab_1pct``
       (unchanged, under target without sweeps);
       ``cameras_scrub_abab_none`` (no scrub transaction and zero
       counters)
   * - The four-exposure pool was sized for 3 * D3 - D1 - D2 + 5 = 53 lines
       at D1 = D2 = 0, D3 = 16. That count ends with the exposure 0 line,
       but the read of the merged line ends a few cycles after the exposure
       1 line of the next period has started, so the peak is 54 lines and 55
       slots with the reserved one. The three-exposure count had the same
       gap (2 * D2 - D1 + 5 against the plan's + 4).
     - low
     - 57 slots stay, which leaves two spare slots at the four-exposure
       peak, as 40 slots do at the three-exposure peak. The aligner chapter
       gives both counts, and the unit runs check the larger.
     - ``test_align`` (``four_stagger``, ``four_peak``, ``four_stall``:
       peak at most 3 * D3 - D1 - D2 + 6, a 7,600-cycle output stall at
       the peak without ``tready`` low); ``exposures_corner_pool_peak``
   * - In a 4x4 RGB-IR frame whose row 0 is ``G I G I``, the IR site at
       (0, 1) takes its colours from (-1, 2) and (1, 0). The edge mirror
       gives (1, 2), the other of R and B, and one period back, (3, 2), is a
       row that a five-row window does not yet hold when row 0 is made, so R
       and B swap along the top edge. The same holds at the bottom and
       right edges and in the front-end and spatial-denoise windows.
     - high
     - In 4x4 frames a tap outside the frame takes its partner through the
       centre, and near a corner, where that partner is outside too, the tap
       mirrored about the centre in its outside coordinate. The demosaic
       leaves out a candidate whose partner is not a candidate inside the
       frame and takes the mean over the rest. Concealment at plus or minus
       four takes the other side at a row end.
     - ``rgbir_phases_4x4`` (all 16 phases at heights that end on an odd
       tile row), ``rgbir_edge_flags_4x4`` (flagged R and B pixels at all
       four edges); ``test_fe``, ``test_spatial``, ``common_line_store``
   * - RGB-IR support through a new unit with its own line store would add
       about 2.2 % concealed words per frame to Bayer frames at F1 = 4 %, and
       a commit that changes only the CFA order now restarts history, so
       Bayer frames would not be bit exact with the release before.
     - medium
     - No unit and no store is added, so Bayer frames pass the stores they
       passed before. The no-history rule for a change of the CFA order is
       stated as new in the interface specification.
     - every earlier top-level test, unchanged; ``rgbir_cfa_change_history``
   * - The plan's description said that DPC uses the 5 x 5 same-colour
       neighbours, which for a Bayer G pixel includes the four at (+-1,
       +-1). In 2x2 RGB-IR those sites hold IR, so a G pixel under strong IR
       would look like an outlier and be replaced from IR values.
     - high if built that way
     - DPC and the spatial denoiser use the eight neighbours at a distance
       of two, which hold the centre's channel in Bayer, in 2x2 and for G
       and IR in 4x4. R and B in 4x4 use the four diagonals (the two
       diagonal directions in the spatial denoiser).
     - ``rgbir_dpc_bright_ir_2x2`` (IR at ten times G, DPC on, no G
       replaced), ``rgbir_hot_pixels_4x4``; ``test_fe``, ``test_spatial``
   * - IR output enabled, then a commit switches the camera to Bayer. No IR
       sample comes, the frame's done waits for IR writes that never arrive,
       and the watchdog aborts every frame of that camera.
     - high
     - The stamp's IR-plane flag is the camera's IR enable and a pattern
       that is not Bayer, and the output unit waits for IR writes only in
       frames that carry it.
     - ``rgbir_to_bayer_ir_enabled`` (the Bayer frame completes, writes no
       IR plane, ``CRC_IR`` reads 0); ``test_ctrl``, ``test_out``
   * - The IR plane has no resilience budget. Every IR sample is read from
       protected stores with no averaging after them, so about 2.2 % per
       store and frame are concealed at F1 = 4 %.
     - medium
     - IR pixels pass the temporal denoiser, the spatial denoiser and the
       demosaic like the colours. The model measured the IR plane's output
       MRED under the resilience flips before the RTL was merged, and the
       interface specification records it (at most 0.095 % at 4 %).
     - ``rgbir_resilience_4pct``, ``rgbir_resilience_1pct``;
       ``make model-resilience-rgbir``

Four exposures
--------------

The review of the rest scrub also recomputed the budgets of the
four-exposure plan and agreed with them:

* Pool: 3 * D3 - D1 - D2 + 5 lines at D1 = D2 = 0, D3 = 16, 53 lines, so 57
  slots. The aligner's own count is one line higher (last row of the table).
* Input: a four-exposure 3840 x 2160 frame is 16.6 million beats, 83 % of
  the input's capacity at 30 frames per second.
* Merge: the cascade stage for exposure 2 and the fourth blend term make the
  unit two stages longer. The 32-beat output buffer still covers every beat
  in flight.

They are covered by ``exposures_throughput_*`` (3840 x 64 strips at D3 = 16
and (D1, D2) of (0, 0), (0, 8), (8, 16) and (16, 16), the temporal
denoiser off and on with history, three- and four-exposure strips back to
back, two cameras in both modes, ``tready`` never low),
``exposures_corner_pool_peak`` and ``test_merge`` (no refused cycle at full
rate).

RGB-IR patterns
---------------

The review of the RGB-IR plan recomputed its budgets and found them sound:

* ``m_out`` carries Y 480, UV 240 and IR 120 beats per input line time
  against 4,320 cycles, a peak of 0.625 beats per cycle against 0.75 at 25 %
  W backpressure.
* The IR plane adds 0.124 GB/s at 30 frames per second.
* A 3840 x 64 strip's end drains in about 20,000 of its 368,640 cycles.

They are covered by ``rgbir_throughput_2x2``, ``rgbir_throughput_4x4`` and
``rgbir_throughput_mixed`` (``tready`` never low). The output unit's own run
of three planes at their peak holds up to B responses 350 cycles late and
stalls a few cycles at 400 (output chapter).

