Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had
only the product requirements and the plan. Each reviewer worked
concrete cases through it step by step and reported only faults that a
case could show. A second review later read the plan against the
requirements again. Every finding below was checked against the plan and
the plan was changed as stated. The last column names the tests or runs
that cover the case.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A lone event at t = 1000 P never popped, because a head was
       eligible only below a watermark that included the head itself.
       A negative skew beyond the guard also let an event arrive below
       what had been emitted.
     - high
     - Eligibility is tested against the capture bound B, which uses the
       most negative skew the register allows. W = min(B, oldest head)
       is only published.
     - merge unit tests ``merge_lone``, ``merge_skew_limits``; merge
       proof ``formal/merge.sby``
   * - DR2
     - The driver sequence never writes WB_ADDR, so the first writeback
       went to address 0.
     - high
     - WB_EN selects the writeback. With it clear RING_WR is updated and
       the interrupt raised once the B responses are back. CH_EN resets
       to all ten inputs.
     - top-level ``top_driver_sequence_open_loop`` (WB_EN clear)
       and ``top_wb_en``; DMA unit ``dma_writeback``
   * - DR3
     - With offset 1,000 the slot numbers fell inside a frame and half
       the records carried the wrong frame number.
     - high
     - The slot map owns the 48-bit frame counter. The slot in frame is
       (m - d) mod LEN, and a frame starts where it wraps.
     - slot-map ``slot_offset_0``, ``slot_offset_1000``,
       ``slot_offset_40192``; top-level ``top_offsets_0``,
       ``top_offsets_1000``, ``top_offsets_40192``
   * - DR4
     - A new offset applied at once put old-frame records after the new
       frame start.
     - high
     - A new offset is armed and applied at its own slot 0 with a
       realignment frame start. The old numbering is held at LEN - 1.
     - slot-map ``slot_realign`` (first lock, +1 and -1
       slips); top-level ``top_offset_realign``
   * - DR5
     - The afterpulse window was applied in the front end 20 to 30 ns of
       stream time before the frame start that committed it.
     - medium
     - The front end sends the gap, and the slot map sets the flag
       against its committed window.
     - slot-map ``slot_config``; top-level ``top_ap_window``
   * - DR6
     - An epoch that was itself a saturating accumulator stuck at the
       48-bit wrap, so every pilot became a miss.
     - high
     - The epoch is a modular time. Only the period and phase
       accumulators saturate.
     - slot-map ``slot_wrap``; servo ``servo_coarse_wrap``,
       ``servo_saturate``; top-level ``top_coarse_wrap``; the
       saturation proof ``formal/servo_sat.sby``
   * - DR7
     - During a 200 us dropout a noise pulse inside the half-period
       window was taken as the pilot and the epoch drifted.
     - high
     - After lock only events within LOCK_WIN feed the loop. Holdover
       freezes the corrections and resumes after two agreeing pilots.
     - servo ``servo_dropout``, ``servo_dropout_loss``
   * - DR8
     - After one SLVERR the DMA stopped and RUN = 0 could never drain.
     - medium
     - An error state collects every B, goes idle on RUN = 0 and resumes
       at the failing record with a drop marker.
     - DMA unit ``dma_bus_error_drain``,
       ``dma_bus_error_marker``; top-level ``top_slverr``
   * - DR9
     - The target runs total 80 to 110 M cycles at the top level, far
       past the CI budget.
     - high
     - Accuracy, tracking and frame-sync figures run on unit benches.
       The 2 ms throughput run stays at the top level.
     - top-level ``top_throughput`` (2 ms); units
       ``tdc_accuracy``, ``servo_tracking_*``, ``fsync_figure``; the
       make test log gives each run time
   * - DR10
     - One 8x bandwidth step at lock left 15 ps RMS of phase noise at
       10 kHz and 45 ps peak at 100 Hz.
     - medium
     - Pull-in at max(BW_HZ, 8 kHz) for a fixed hold, then the
       bandwidth halves on a timer down to BW_HZ.
     - servo ``servo_tracking_100``, ``servo_tracking_1000``,
       ``servo_tracking_10000``
   * - DR11
     - All-offsets mode leaves about 37 frames of counts for a decision
       by frame 64.
     - medium
     - No change. The figure is measured in both modes and a shortfall
       in all-offsets mode is reported as a miss.
     - ``fsync_figure`` (pilot-aligned, met) and
       ``fsync_figure_all`` (all offsets, met since the change in R9)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - With DEAD_TIME = 2 an input can hold two of the oldest events.
       Its second event was hidden behind the head and came out after a
       later event of another input, and the slot map took the fall for
       a frame wrap.
     - high
     - Lane 1 competes among the other heads and the second entry of
       lane 0's own FIFO.
     - merge ``merge_review``; merge proof (order)
   * - R2
     - A dead-time mask in whole cycles drops hits only from the last
       third of the coarse period, biasing code-density tables by up to
       47 ps.
     - high
     - The mask works on full-resolution timestamps after the lookup,
       and the histograms count hits before it.
     - tdc ``tdc_dead_time``, ``tdc_calibrate``
   * - R3
     - The photon correction added to the phase accumulator is cancelled
       by the integrator and winds the accumulator up to its limit.
     - medium
     - The photon term accumulates in a separate bounded offset A, and
       e = t_pilot + A - E.
     - servo ``servo_photon``
   * - R4
     - Reacquisition measured offsets relative to the old offset and
       applied them as absolute, and pilot-aligned mode could never find
       a marker left off the 256 grid by a slip.
     - high
     - Acquisition histograms the mapped slot m, before the offset is
       subtracted. The record interface carries m.
     - fsync ``fsync_relock``
   * - R5
     - Two rules for losing lock disagreed during a pilot dropout.
     - medium
     - Only measured pilots outside LOCK_WIN count towards LOCK_N.
       Missing pilots lose lock only through HOLDOVER_PILOTS.
     - servo ``servo_dropout``
   * - R6
     - A bus error on the second word of a frame start let the host read
       the drop marker as servo state.
     - high
     - RING_WR advances only to record boundaries, and recovery resumes
       at the start of the record holding the failing burst's first
       word.
     - DMA unit ``dma_bus_error_split``; top-level
       ``top_slverr_frame_start``
   * - R7
     - SKEW3 lowered from 8191 to -8192 while input 3 had events in its
       merge FIFO put its next event 5,802 u before the one queued
       ahead of it, and the FIFO sent them out in that order.
     - high
     - A SKEW write is taken only while the input is idle (CH_STAT),
       otherwise PSLVERR. The capture bound already uses the most
       negative skew, so re-enabling needs no wait.
     - TDC unit ``tdc_skew_change``; merge checker ``a_input_order``
   * - R8
     - One input at DEAD_TIME = 2 sending two records every cycle fills
       its residual-histogram queue (32 entries, one bin every two
       cycles) after about 20 cycles. The next updates overwrote queued
       ones, seen only by an assertion, and the same held for the
       frame-sync slot histogram.
     - medium
     - A full queue drops the update on purpose. STATS_HIST_DROP counts
       stats losses per snapshot interval, FS_HIST_DROP counts frame-sync
       losses, and both set the HIST_DROP cause. The stats queue now
       applies one bin per cycle through a forwarded read-modify-write,
       so an input at DEAD_TIME = 2 no longer fills it.
     - stats ``stats_overflow``, ``stats_paced``, ``stats_same_bin``;
       CSR ``csr_hist_drop``; fsync ``fsync_overflow``
   * - R9
     - All-offsets acquisition at 0.1% detection per marker pulse and
       10^-5 dark counts per slot found 2 of 100 offsets by frame 64.
       The dense scan took 266,240 cycles with the histogram frozen,
       which left 37 frames to count, and RATIO = 0x20 suits 256
       offsets, not 65,536.
     - high
     - The histogram keeps an occupancy bit per word and the scan reads
       only marked words, so a sparse all-offsets scan takes 65,536
       cycles and acquisition counts 57 frames. All-offsets mode runs
       the contrast test at RATIO = 0x12.
     - fsync ``fsync_figure_all``, ``fsync_figure_all_noise``,
       ``fsync_surface_all``, ``fsync_surface_wrap``
   * - R10
     - Eight detections tied with the first pilot left the merge over the
       four lane cycles ahead of it. The slot map held epoch 0 only from
       the cycle just before the pilot's, so six of them were recorded
       uncovered in the last slot of frame 0 instead of slot 0 of epoch 0.
     - medium
     - The lanes compare a detection that found no epoch with epoch 0
       again four cycles later, which covers ties up to five lane cycles
       ahead of the pilot. A tie pushed further out by merge holds keeps
       the uncovered mapping, as the specification states.
     - slot-map ``slot_first_tie``
   * - R11
     - Pilot-aligned at ACCUMULATE 63 and FRAMES 64 with every word
       counted, the scan needs 16,414 cycles but frame start 64 comes
       after about 10,070. All offsets at ACCUMULATE 57 does the same
       above about 24% of words counted. The specification did not say
       whether the miss waits for the scan, and a restart as written
       would clear the histogram under every scan.
     - high
     - Specification only. The control already decided the miss in the
       test after the scan, and a pass wins. The specification now says
       so, states when a failed scan rescans and bounds the last scan
       at FRAMES + ACCUMULATE - 1 frame starts plus the scan time.
     - fsync ``fsync_dense_pilot``, ``fsync_dense_pilot_noise``,
       ``fsync_dense_all``, ``fsync_dense_all_noise``; progress proof
       ``formal/fsync_progress.sby`` (scan length free, new covers)
   * - R12
     - At ACCUMULATE 57 or 63, MIN_PEAK 12 and WINDOW 4 the scaled
       threshold is one count. One marker hit and one dark count give
       S0 = 0 and a neighbour sum of 2, a false slip in about 0.65% of
       windows at the figure light level.
     - high
     - A slip also needs a lead of at least 4 counts, and equal leads
       on both sides no longer slip (a tie went to -1). At WINDOW 4 a
       real one-slot step could still slip the wrong way, because the
       window holds about 2 hits (one of 20 steps in
       ``fsync_slip_figure``). Tracking now keeps offsets -2 to +2, a
       lead counts only when it is at least 4 and at least 2 sqrt(H),
       and FS_TRACK resets to WINDOW 32 and BAD 9.
     - fsync ``fsync_track_figure`` (WINDOW 4), ``fsync_track_figure_w16``,
       ``fsync_slip_figure`` (WINDOW 4), ``fsync_slip_figure_w16``,
       ``fsync_steps_figure``, ``fsync_steps_figure_many``,
       ``fsync_steps_two``, ``fsync_steps_two_many``,
       ``fsync_steps_lock_pilot``, ``fsync_steps_lock_all``,
       ``fsync_hold_figure`` (reset values)
   * - R13
     - WINDOW 1, d = 1000, marker now at 1001. If frame F+1, still
       mapped at 1000, counted towards the window after the arm, the
       realignment would arm 1002.
     - high
     - Specification only. Tracking was already held off from the
       window's end until the realignment frame start. The
       specification now says that tracking restarts there and that the
       records in between belong to no window.
     - fsync ``fsync_slip_plus_w1``, ``fsync_slip_minus_w1``,
       ``fsync_slip_plus_w2``, ``fsync_slip_minus_w2``
   * - R14
     - 200 losses by cycle 100 and ENABLE toggled at cycles 110 and
       112. About 88 owed pulses then counted into the new search, and
       whether HIST_DROP follows each pulse was unstated.
     - medium
     - The owed count is zeroed when ENABLE is set again and the pulse
       of that cycle is held back. Each pulse sets the cause, so a W1C
       while pulses are owed is followed by a new set. Both are in the
       specification.
     - fsync ``fsync_overflow`` (unit bench, the W1C is modelled)
   * - R15
     - ALL_OFFSETS set during a pilot-aligned scan changed the window
       step mid-scan, and a LEN commit during accumulation mixed two
       frame lengths in one histogram.
     - medium
     - The mode, ACCUMULATE, LEN and MARKER_LEN are taken at the clear,
       and a change restarts acquisition with no cause. MIN_PEAK and
       RATIO are read at the scan end and FS_TRACK at each window end.
       MARKER is read live and firmware writes it with ENABLE clear.
     - fsync ``fsync_config``
   * - R16
     - The specification said the slot in frame is held after a RESTART
       but not at what. With LEN = 65,536 and d = 1,000 and a last
       record at s = 65,036, uncovered records (m = LEN - 1) read
       s = 64,535 by the frame rule, and new records at m = 0 to 999
       fell below 65,036 within frame F. The realign flag and the frame
       number after an armed offset taken at the RESTART were unstated.
     - high
     - Specification only. The slot map already kept the frame number,
       numbered the frame in progress up to the first m = d of the new
       epochs with a slot in frame that never falls below the last one,
       and took an armed offset with no frame-start record and no
       realign flag. The specification now states this with the example.
     - slot-map ``slot_restart_floor_0``, ``slot_restart_floor_1000``,
       ``slot_restart_floor_arm``; top-level ``top_frame_sync_relock``
   * - R17
     - Ties with the first pilot were covered only when the merge was
       not held in between, and when the slot map holds was unstated.
       Two held cycles between eight tied detections and the pilot put
       the first pair six cycles ahead, recorded uncovered.
     - medium
     - Specification only. The window is stated in clock cycles (five
       between a tie and the pilot leaving the merge), and so are the
       holds: single cycles while frame starts or an offset search have
       put the output behind, which before epoch 0 only an offset armed
       just before the pilot or a restart can cause.
     - slot-map ``slot_first_tie``, ``slot_first_tie_gap1``,
       ``slot_first_tie_gap2``
   * - R18
     - The driver sequence on Poisson light spread evenly over the slot,
       with the whole-slot gate of reset. Every detection gave the
       servo a residual, the batch means carried no restoring force, and
       the photon offset A walked the grid 17 to 31 ps off the pilot
       (25 ps RMS against the 5 ps of the tracking figure).
     - high
     - A whole-slot gate gives no residuals, so the photon-aided
       correction runs only with a gate narrower than the slot.
     - top-level ``top_tracking_poisson``; slot-map ``slot_flags``,
       ``slot_random_1``
   * - R19
     - The driver sequence exactly as firmware issues it never writes
       TEMPLATE0..3, whose reset value was 0, so every correlator output
       was 0, no peak reached MIN_PEAK and acquisition failed from reset.
     - high
     - The template resets to a pilot pulse (taps 6 to 10 of 4, 32, 64,
       32, 4 on a floor of -12), the template that the acquisition
       figures use.
     - top-level ``top_driver_sequence`` (writes no template); CSR
       ``csr_reset_values``
   * - R20
     - A strobe at port cycle p on an idle input and a SKEW write with
       its setup phase in p + 2: the specification allowed both PSLVERR
       and acceptance, and did not say when IDLE rises again.
     - medium
     - A hit counts against IDLE from the cycle after it is taken (p + 3)
       until the cycle after it leaves its merge FIFO, and a transfer
       sees IDLE of the cycle before its setup phase. Setups in p + 1 to
       p + 3 are taken with that hit at the new skew. A lone event with
       the lanes free leaves in p + 12 + floor((8192 - c + S) / 4096).
     - TDC unit ``tdc_skew_edge`` (setups p + 1 to p + 6, writes and
       CH_STAT reads) and ``tdc_skew_release`` (the cycle in which IDLE
       rises again); CSR ``csr_skew_guard`` and ``csr_skew_timing``;
       top-level ``top_skew_guard`` and ``top_ch_stat_idle``
   * - R21
     - A winner in the first coarse pass leaves the final pass's epochs
       about 7,500 pilot periods behind. The NCO steps at most every
       fourth cycle, 16 periods a leap, so the epochs lag for about
       1,875 cycles, and the pilot events of that time (about 60 of the
       980 in a dwell at 20 ppm) are binned some 300 bins off.
     - medium
     - No change. Those events fall away from the peak and add to the
       background, and the final pass's frequency and position come from
       the rest. The architecture notes now give the true catch-up time.
     - acquisition ``acq_full_m20``, ``acq_full_p20`` (winner in pass 0
       at -20 ppm, in pass 5 at +20 ppm)
   * - R22
     - Only records had a stated snapshot interval. A slip or loss of
       lock in the take cycle, a slip counted at its decision or at the
       realignment a frame later, and the take cycle of a held SNAPSHOT
       were unstated.
     - medium
     - Specification only. A slip counts when frame sync decides it, a
       loss of lock at its LOCK_LOST cause, and one in the take cycle or
       later belongs to the next interval, like records. A held SNAPSHOT
       is taken in the first cycle in which no drain or RESID_DATA read
       runs.
     - top-level ``top_statistics``, ``top_frame_sync`` (STATS_SLIPS);
       stats ``stats_all``
   * - R23
     - The PREADY rule named only TBL_DATA as waiting, but a RESID_DATA
       read right after SNAPSHOT waits up to about 70 cycles for the
       drain.
     - low
     - Specification only. RESID_DATA is named beside TBL_DATA.
     - top-level ``top_statistics`` (reads RESID_DATA with wait states)

Gate generator
--------------

The gate generator was reviewed before its RTL was written, by a
reviewer who had no part in its plan and read the product requirements,
the plan and the specification's sections on epochs, latency, slot
mapping and the watermark.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - GG1
     - Closed loop, GATE_DELAY = -65,536 u: epoch k + 1 reaches the
       unit up to 5 cycles after E_(k+1), but gate (k + 1, 0) must
       leave about 7 cycles after it and needs several pipeline stages,
       so the first gates of every period were late. At -131,072 u 44%
       of the gates were lost. With positive delays, gates of period k
       not yet computed when epoch k + 1 arrived had no slot offset to
       use.
     - high
     - Each period is computed from the epoch in use with a slot offset
       s + 256n, n = -1 to 2. The specification states the reach and
       shows with the worst watermark lag that every GATE_DELAY is
       reached while the merge backlog stays below 13 cycles.
     - top-level ``top_gate_closed_limits``
   * - GG2
     - N = 4, OFFSET 3 to 0 committed with MIN_GAP = 0: slot 255 of
       period k and slots 0 and 4 of period k + 1 started in one cycle,
       and one of the three was lost uncounted.
     - medium
     - The effective minimum gap is never below 2,048 u, so at most two
       gates start in a cycle. A gate closer than that is dropped and
       counted in LATE, or right after a change of settings skipped and
       counted in SKIPPED (GG6).
     - top-level ``top_gate_commit_close``; gate unit tests
       (``gate_example_offset``); proof ``formal/gate_gen.sby``
   * - GG3
     - N = 4, GATE_LEAD = 16, HOLDOFF of 16 gates: the hit reaches the
       unit cycles after its port cycle, when the gates of the next 49
       ns are already out, so the held gates fell 49 to 75 ns after the
       avalanche.
     - medium
     - The hold-off is a window of GATE_HOLDOFF cycles from the hit's
       port cycle, and gates in it not yet emitted are held and
       counted. The specification states the blind span.
     - top-level ``top_gate_holdoff``
   * - GG4
     - GATE_DELAY = -40,000 u on one input and +40,000 u on another:
       the inputs reach a pilot boundary about 20 cycles apart, so one
       commit cycle of a shared width gave one input 16 gates of a
       period at the other width.
     - low
     - gate_width[i] changes with input i's first gate of the committed
       period.
     - top-level ``top_gate_width``
   * - GG5
     - At N = 4 an input gets 625 M gates/s, and a wrapping 32-bit
       counter read 1.96e9 for 6.25e9 gates over a 10 s interval.
     - low
     - GATES, HELD, LATE and SKIPPED saturate like every snapshot count,
       and the specification gives the longest exact snapshot interval
       (6.8 s).
     - gate unit tests at an 8-bit counter width (``gate_saturation``,
       ``gate_skipped_saturation``)
   * - GG6
     - A PITCH_LOG2 or OFFSET change seen while an input waited on the
       first gate of a period applied to that period, so gates of the new
       pattern already in the past were dropped and counted in LATE (up
       to 139 per input at the mid-period pitch changes of
       ``top_gate_open_pitch``). A legal commit looked like a timing
       fault.
     - medium
     - Each input runs every period under the set seen when it handles
       the period's first gate. A first fix took the seen set there only
       if its first gate could still be taken, which left a change that
       moves the pattern earlier than the last kept gate plus the gap
       (OFFSET 3 to 0 at N = 4) waiting for good and doubled the unit.
       Now the set is always taken at the next boundary, within a bound
       in cycles that the specification states, and from that switch
       until the input has taken a gate and caught up, a gate that would
       be dropped is skipped and counted in GATE_SKIPPED instead of LATE.
     - gate unit tests ``gate_commit_legal``, ``gate_commit_legal_fast``,
       ``gate_commit_legal_slow`` (no LATE over 150 changes each),
       ``gate_commit_blocked``, ``gate_commit_second``,
       ``gate_commit_boundary``, ``gate_example_offset``,
       ``gate_example_delay``, ``gate_example_pitch``,
       ``gate_skipped_saturation``, ``gate_commits``, ``gate_random*``
   * - GG7
     - The unit keeps times relative to the count in 46 bits, so an
       epoch more than about 2,048 cycles from the count gives wrong
       gate times, and the specification did not state the limit.
     - medium
     - An epoch is in reach while its cycle lies within 1,024 cycles of
       the count. The unit checks the epoch in use every cycle and at a
       start, stops the gates as for a restart when it is out of reach,
       shows WAITING and raises the GATE_LATE cause without a count.
     - gate unit test ``gate_reach``; checker ``taken_within_reach``
   * - GG8
     - The reach of GG1 holds only while the merge backlog stays below
       13 cycles, and the specification did not say what a larger
       backlog does.
     - low
     - Specification only. It states exactly which first gates wait
       for their epoch and are dropped as LATE (emission cycle before
       p + 20 for the publish cycle p of the epoch they need), that the
       rest of their period is taken and that none is emitted wrong.
       LATE begins at a backlog of 14 cycles for the worst settings.
     - a top-level test that drives the merge to its largest backlog


Sifting with record compression
-------------------------------

The sifting plan was reviewed before its RTL was written, by a reviewer
who had no part in it and read the product requirements, the plan and
the specification's sections on slot mapping, frames, commits, RUN,
records, the DMA and resets. The reviewer also recomputed the output
queue bound (the open word and the open group, about two words) and the
compression at the throughput load (about 0.25 words per event at
LEN = 65,536 with marker slots dropped), and found both to hold.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SF1
     - Inputs 1 and 2 sift in basis 0 with bits 0 and 1, input 4 is
       raw, and all three click in slot m = 5,000 at phases 100, 1,500
       and 3,000, so the stream is R1, R4, R2. The raw record closed
       the group of R1 and R2 formed a new one: two events in one slot
       with opposite bits and no multi-click flag, about 70,000 times a
       second at the figure load with one raw input.
     - high
     - A group is every kept sift-mode record of one m between frame
       starts. Raw, drop-mode and dropped records neither join nor end
       it. A raw record closes only the open word and may leave ahead
       of the event of its own slot, which the specification states.
     - top-level ``top_sift_multi``; sift unit tests
   * - SF2
     - A wrapping window (EARLY = [3,788, 308)) or a gate centred on
       phase 0 with 30 ps RMS pilot jitter: the early half of slot n's
       photons map to slot n - 1 and are sifted there as bit 0. The
       words carry no phase, so the host cannot correct it, and about
       half of those events fail after basis matching. A click pair at
       phases 4,090 and 20 also becomes two unsquashed events.
     - high
     - Windows never wrap, and one with START >= END is empty.
       Fixed-bit inputs have an ACCEPT window too, and a phase outside
       its input's windows is inconclusive, dropped and counted. The
       specification says that sifting needs each pulse inside one
       slot, centred with a gate that does not wrap.
     - top-level ``top_sift_edges``
   * - SF3
     - The last event alone in its open word when RUN is written 0 in
       cycle t: the word closed at t + 1 and reached the DMA after its
       RUN = 0 flush, with IDLE already set. Firmware read IDLE, took
       RING_WR and wrote a new RING_BASE, and the word was written into
       the new ring.
     - medium
     - The run state travels on the record interface with the records
       (rec.run), and the sifting unit lets it fall only after its last
       word, so the DMA's RUN = 0 drain starts after that word. No idle
       status is set while the sifting unit, or the path from the slot
       map to the DMA, holds a record of the stopped run. This replaced
       a register-file hold of the DMA's RUN past BUSY, which let RUN
       fall, rise and fall again, and let IDLE read 1 with a record at
       the sifting unit's input or the DMA's port.
     - top-level ``top_sift_run_stop``, ``top_run_idle_sweep``; sift,
       slot and DMA unit tests; the checkers abq_sift_chk and
       abq_record_path_chk
   * - SF4
     - DROP.unlocked cleared to keep holdover records, then
       SERVO_CTRL.RESTART at RUN = 1: for a pilot period about 33
       uncovered records (m = LEN - 1, phase 0, unlocked) formed one
       group and became one event, swallowing a real record at
       m = LEN - 1. Before epoch 0 no frame start closed that group, so
       it stayed open without bound.
     - medium
     - An uncovered record is always dropped and counted and never
       joins a group. The slot map passes its covered bit on the record
       interface.
     - top-level ``top_sift_restart``
   * - SF5
     - A four-event word has room for 6 low bits of the frame number.
       At LEN = 256, 64 frames last 6.55 us, and a ring-full or
       bus-error hold easily dropped a multiple of 64 frames, so words
       of frame F + 64 passed the host's check for frame F and every
       event was placed in the wrong frame.
     - medium
     - A word's frame is that of the frame start before it. The words
       of a frame are never split by a frame start and a lost frame
       start always brings a drop marker, so after a drop marker, and
       at the start of a run, the host holds words until the next frame
       start, whose number less one is theirs. The check bits only
       confirm.
     - top-level ``top_sift_ring_full``, ``top_sift_bus_error``,
       ``top_sift_mid_frame``

Two smaller points were left to the specification. Sift counts change
when a group closes, so a snapshot can split them from the STATS_COUNT
of the same records. And the output queue makes the latency in sifted
mode variable, so the specification bounds it.

Decoy-state counters per intensity class
----------------------------------------

The decoy plan was reviewed before its RTL was written, by a reviewer
who had no part in it and read the product requirements, the
architecture, the sifting and decoy plans and the specification's
sections on commits, frame offsets, RUN and sifting. Each finding was
checked against the plan and the plan was changed as stated. The tests
named here are the unit tests of the decoy counters. The top-level
tests that cover each row, written from the specification against the
reference model, are listed by row in the test plan.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DC1
     - LEN 65,536, d = 1,000, frame sync locked, counters on.
       SERVO_CTRL.RESTART in frame F after a record at m = 500. The new
       records at m = 0 to 500 shared the held slot 65,036 and the next
       frame start had no realign flag, so F, about 66,000 slots under
       two numberings, counted as whole, and so did every later frame
       for the 288 frames that frame sync kept LOCKED, although each was
       shifted from the transmitter by a multiple of 256 slots.
     - high
     - The slot map marks the first frame start after an epoch restart,
       and the frame it closes is not whole. With QUALIFY set, frames
       count only inside tracking windows that frame sync judges good,
       so the shifted frames, in bad windows, are discarded.
     - ``decoy_discards``, ``decoy_random*``
   * - DC2
     - Counting was gated by LOCKED at the frame start. With the pilot
       lost every record was flagged unlocked and every window was bad,
       but LOCKED held for 288 frames and all of them counted while the
       grid drifted. A one-slot marker step with the servo locked
       counted up to 192 frames against a table one slot off until the
       slip, and a LEN commit still saw LOCKED at the committing frame
       start.
     - high
     - A frame with an unlocked record or frame start is not whole.
       With QUALIFY set, the reset value, frames are accepted only by
       frame sync's good verdict on their tracking window, so bad and
       slipping windows and frames outside any window are discarded.
       The specification states what a step inside a window that still
       ends good leaves counted.
     - ``decoy_discards``, ``decoy_qualify``, ``decoy_slip_example``
   * - DC3
     - The lookup added cycles to the record path, but RUN and the
       commit did not travel with the records. With both features off,
       RUN = 0 started the DMA's drain while records were still in the
       decoy unit. With sifting on, two clicks of one slot with RUN = 0
       seen between them closed the group early and the second click
       opened another, two events for one slot, one after IDLE.
     - high
     - The run state travels on the record interface and through the
       decoy unit's pipeline with the records, frame starts and
       settings, and the sifting unit and the DMA act on it. IDLE and
       BUSY include the decoy unit's records.
     - ``decoy_passthrough`` (every field delayed by exactly two
       cycles), checker ``record_delay`` and ``run_with_records``
   * - DC4
     - A RUN = 0 pulse of a few microseconds inside one frame: the frame
       starts before and after it both came without a realign flag, so a
       frame with a hole counted as whole. And windows closed only at
       frame starts, so the last result of a run waited for the next run
       or was lost to a reset.
     - high
     - A fall of the run state makes the open frame not whole and closes
       the window once the tap has delivered the groups closed at the
       end of the run. The specification states the cycles from the
       fall to DECOY_DONE.
     - ``decoy_run_pulse``, ``decoy_random*``
   * - DC5
     - SIFT_CTRL.ENABLE (or SIFT_MAP, a window, DROP, MULTI, GATE_CFG,
       AP_WINDOW) committed in mid-window. The window stayed open, and
       its EVENT and MULTI counts mixed two settings with nothing in the
       result to show where.
     - medium
     - A window closes at every frame start whose commit takes a write
       to a shadowed register that shapes the records or the sifted
       stream. With QUALIFY set the tracking window across that frame
       start is discarded.
     - ``decoy_frames``, ``decoy_qualify``
   * - DC6
     - RUN = 1, ENABLE written 1 right after the last table write at the
       figure load. The write waited for a free cycle of both one-port
       copies while lookups ran every cycle, and landed after the first
       counted frame's early records were looked up.
     - low
     - The table belongs to APB while ENABLE as written is 0 and no
       counted frame is open, so no lookups run then. A table access
       completes only once both copies are written, and an access at any
       other time gets PSLVERR.
     - ``decoy_table`` (the last write right before the enabled frame,
       every class checked on both lanes), checker ``access_alone``
   * - DC7
     - ENABLE written 1 and then 0 within a few cycles of a frame start,
       with a DECOY_TBL_DATA access right behind. The access was decoded
       while the commit of 1 was still on its way to the unit, so it was
       served, and the table write landed a few cycles into a counted
       frame, and access_alone fires on that.
     - medium
     - The register file also refuses the access when ENABLE as written
       was set in the cycle before the setup cycle. A commit takes ENABLE
       as written in its own cycle and shows in COUNTING two cycles
       later, so that cycle covers every commit of 1 still on its way.
       The specification states the rule and the cycle of the PSLVERR
       answer.
     - ``csr_decoy_commit``; checkers ``decoy_table_refusal``,
       ``decoy_table_service``, ``decoy_table_not_counting`` and
       ``access_alone``

Second pilot with hitless switchover
------------------------------------

The second-pilot plan was reviewed before its RTL was written, by a
reviewer who had no part in it and read the product requirements, the
architecture, the plan and the specification's sections on epochs, the
closed loop, tracking accuracy, slot mapping and frames. Each finding
was checked against the plan and the plan was changed as stated. The
servo bench tests named here run the servo with the slot map. The
top-level tests run against the reference model written from the
specification.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PS1
     - Pilot B active with D_B = +40 ns at 320 M records/s, then B lost
       into COAST, or lock lost into PULL_IN. Moving the epochs 40 ns
       later while bundle k+1 was already out mapped the detections
       between the old and the new E_{k+1} with epoch k to slots 256 to
       355, carried them into slots 0 to 99 of period k+1, and mapped
       the next record to slot 0. The slot number fell by up to 99, a
       spurious frame start was made and the frame number stayed one
       high from then on.
     - high
     - A rebase is an epoch restart at the slot map, as a hand-off is.
       No record is mapped across it, slot numbers never decrease and
       the next frame start carries the restart mark.
     - ``top_p2_rebase_coast``, ``top_p2_rebase_lock_loss``, servo
       bench rebase tests
   * - PS2
     - The loop settles at E = t_A + A - D_A with the photon offset A,
       but the standby was measured without A, so D_B = t_B - t_A - A +
       D_A and after a switch the loop settled A further on. Light 40 ps
       off the gate centre (A about 63 u) left a 40 ps step, past the
       25 ps peak.
     - high
     - The standby measures m = t + A - E_k - D with the loop's own A.
     - ``top_p2_photon_switch``
   * - PS3
     - The driver sequence writes CH_MASK = 0x1FF, so input 9 kept a
       linear table on a line spanning 1.1 to 1.4 periods. Pilot B's
       times scattered by about 150 ps RMS, past the 150 ps LOCK_WIN,
       seeding restarted at every outlier and B never qualified.
     - high
     - CH_MASK bit 8 selects both pilot inputs, so 0x1FF calibrates and
       swaps all ten. Input 9 is disabled at reset and is selected only
       while enabled, so a block without a second pilot still finishes
       its run (found while the tests were written: a selected input
       with no hits keeps the run busy).
     - ``top_p2_driver_sequence_full`` (`make driver-sequence`),
       register bench ``csr_pulses``
   * - PS4
     - SELECT did not follow the active pilot. After an automatic switch
       to B, a read-modify-write of PILOT_SEL to clear AUTO wrote
       SELECT = A and switched back unasked. With A dead, RESTART or
       ACQ START ran on A and waited for ever for a first pilot. Writing
       PILOT_SEL's reset value left B active.
     - medium
     - The hardware sets SELECT to the active pilot at every switch, and
       the specification states the outcome when that meets a write. A
       write of SELECT never switches, and a manual switch is a separate
       command bit.
     - ``top_p2_restart_on_b``, ``top_p2_select_writes``, register
       bench ``csr_pilot``
   * - PS5
     - SWITCH_MISSES = 1 with 1% missing pilots on both: a switch about
       every 134 us, each freezing an independent offset error of about
       1.9 ps RMS, walked the grid by about 16 ps RMS in 10 ms, past the
       5 ps target. Requiring 256 consecutive measurements to qualify
       made qualification slow (0.99^256 = 7.6% per try) and impossible
       at a few percent missing.
     - medium
     - SWITCH_MISSES has a floor of 4. Qualification counts QUALIFY_N
       measurements and allows isolated misses, and only SWITCH_MISSES
       consecutive misses return the standby to ABSENT. The
       specification states the error per switch and how switches add
       up.
     - ``top_p2_switch_misses_10ms`` (`make driver-sequence`),
       ``top_p2_qualify_1pct``, ``top_p2_qualify_5pct``

Found in testing
----------------

These cases were found by top-level tests after the RTL was written, not
by a review. They are listed here in the same form.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DM1
     - RUN written 0 and then 1 again 2 to 10 cycles later, before the
       first run's B responses are back. The DMA flushed the run's words
       but made its report only while the run state was still low, so
       the report waited for the next RUN = 0 and two RUN = 0 writes gave
       one report. RING_WR stood before the first run's words for the
       whole second run.
     - medium
     - The report at the end of a run is tied to the run's last burst.
       The report unit flags that burst and reports once its B is in,
       whatever the run state is then. The specification states the
       rule, the exceptions and the cycle bound.
     - DMA unit ``dma_run_restart``, ``dma_run_restart_wb``; top-level
       ``top_run_restart_sweep``; the checker abq_dma_chk
   * - PS6
     - A PILOT_SEL.SWITCH request that reached the servo in the cycle of
       a decision, with the loop LOCKED and the standby QUALIFIED. The
       decision cleared the pending request before it could be set, so
       the request was neither taken nor refused and SWITCH_REFUSED
       stayed clear.
     - medium
     - A request that meets a decision waits for the next one. The
       switch checker and the switch proof assert that every request
       taken in LOCKED or HOLDOVER is answered at the first decision
       after it.
     - ``top_p2_select_writes``; checker ``request_answered``;
       ``formal/pilot_switch.sby``
