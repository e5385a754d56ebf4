Test plan
==
The block is checked in three ways. Proofs cover what simulation misses
most easily: order, ownership, loss and progress. Unit testbenches
exercise the hardest units on their own (front end and calibration,
merge, acquisition, servo with the slot map, slot map, frame sync, DMA,
register file and statistics), each against a model of its own written
from doc/interface.rst. The top-level testbench runs the whole block
from its ports, with stimulus and expected records from the reference
model in dv/model. Tests are named below as in the tests.list files;
``make test`` runs them all, and ``make coverage`` runs the same set with
line, branch and cover-point coverage.

Features and tests
------------------

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Feature
     - Unit tests
     - Top-level tests
   * - Capture, ones count, edge past the period end
     - ``tdc_all_equal``, ``tdc_edge_past_end``, ``tdc_floor``,
       ``tdc_random_*``
     - ``top_smoke``, ``top_throughput``
   * - Dead time and afterpulse masks
     - ``tdc_dead_time``
     - ``top_ap_window``, ``top_smoke``
   * - Coarse count preload and 48-bit wrap
     - ``tdc_preload_wrap``, ``tdc_preload_refused``
     - ``top_coarse_wrap``
   * - Table window, skews and table swap under load
     - ``tdc_swap_load``, ``tdc_window_errors``, ``tdc_skew_change``
     - ``top_table_window``, ``top_table_swap_load``
   * - Skew guard, CH_STAT.IDLE and CH_EN edges, cycle by cycle
     - ``tdc_skew_edge``, ``tdc_skew_release``, ``tdc_ch_en_edge``,
       ``tdc_ch_en_poll``, ``csr_skew_guard``, ``csr_skew_timing``
     - ``top_skew_guard``, ``top_ch_stat_idle``
   * - Code-density calibration, span, restart
     - ``tdc_calibrate``, ``tdc_cal_swap``, ``tdc_cal_restart``,
       ``tdc_cal_window``, ``tdc_accuracy``
     - ``top_driver_sequence_open_loop``
   * - Tables built from 2^20 hits equal to the reference model's, entry
       for entry, on every input (``tdc_accuracy``, and 100 lines in
       ``tdc_table_model_*`` outside CI); INL and RMS error against the
       true times over 100,000 lines of the model's line generator
     - ``tdc_accuracy``, ``tdc_table_model_*`` and dv/model/inl.py
       (``make inl``)
     - none
   * - Background recalibration
     - ``tdc_cal_background``
     - ``top_background_recal``
   * - Merge order, ties, watermark, overflow
     - ``merge_*``
     - ``top_all_equal``, ``top_smoke``, ``top_throughput``
   * - Pilot acquisition over the span, aborts, resets
     - ``acq_full_*``, ``acq_short_*``, ``acq_abort_*``, ``acq_reset_*``,
       ``acq_noise*``, ``acq_weak``, ``acq_scan_*``
     - ``top_lock_*``
   * - Acquired frequency against the stated accuracy, over 40 to 100
       seeded jitter draws each at DWELL_US 10, 25 and 100 (every draw
       within the bound, RMS within its sampling limit)
     - ``acq_spread_*``
     - none
   * - Servo lock, tracking, holdover, coasting, photon correction
     - ``servo_*``
     - ``top_lock_*``, ``top_pilot_dropout``, ``top_tracking_poisson``
   * - Photon-aided correction at its reset PHOTON_CFG and the rated
       detection rate: closed loop from the first pilot at BW_HZ 1000
       and 10,000, light 40 ps after the slot centre with 5 ps RMS spread
       at 128 M in-gate detections/s, every record not flagged unlocked
       held to the light's grid from 1 ms after lock, the settling
       time the specification gives
     - none
     - ``top_photon_rated``, ``top_photon_rated_bw10k``
   * - Relock after a 5 ns step of the pilot's path at BW_HZ 8,000:
       LOCK_N bad pilots lose lock into PULL_IN (LOCK_LOSS, LOCK_LOST
       cause), and from PILOT_LOCK on every record not flagged unlocked
       is held to the moved grid, with the RMS taken over each locked run
     - none
     - ``top_relock_step``
   * - Photon-aided correction with the reset PHOTON_CFG at 128 M in-gate
       detections/s and BW_HZ 1000 (30 ps RMS jitter, 1% missing pilots,
       light 40 ps after the slot centre with 5 ps RMS), at 8 kHz and at
       10 kHz with 320 M/s, at 1 M/s and BW_HZ 100, at 100 k/s with
       batches of 64, and across a 2 ms gap after which the light comes
       back 30 ps further off. 5 ps RMS and 25 ps peak against the light's
       grid after the settling time the specification gives, and after
       the gap no step of A above 16 ps, half the batch's mean residual
     - ``servo_photon_*``
     - ``top_p2_photon_switch``
   * - Pilot queue overflow in LOCKED: 16 bursts of 32 pilot events on
       both lanes, 400 ps behind the pilot and outside LOCK_WIN, so that
       every burst event counts one PILOT_OUTLIER whether it is queued or
       dropped at the full queue. PILOT_OUTLIER must rise by exactly 512,
       at least one event must be dropped, and lock and tracking hold
     - ``servo_queue_burst``
     - none
   * - Kp and Ki in use against (BW x 256114764) >> 16 and
       (BW^2 x 29829) >> 16 at every change of the pair, through the
       pull-in bandwidth and each halving stage for BW_HZ 1000 and 3000,
       then for 26 BW_HZ values written in the final gear (1 to 65535,
       six of them drawn from the seed), each given 300 cycles
     - ``servo_gains_1000``, ``servo_gains_3000``
     - none
   * - Lock only once the pull-in has settled: one pilot, closed loop from
       the first pilot, 30 ps RMS jitter, then every pilot edge 5 ns later,
       after lock (LOCK_N outliers, a lock loss and PULL_IN) or inside a
       dropout that ends in COAST. Every epoch from each PILOT_LOCK on, the
       first lock's up to the step and the relock's against the moved
       grid, within 25 ps plus one phase step and 5 ps RMS, at BW_HZ 8000
       and 1000 and through COAST
     - ``servo_relock_step``, ``servo_relock_step_1000``,
       ``servo_relock_coast``
     - ``top_p2_rebase_lock_loss``
   * - Slot map, frame numbering, offsets and realignment
     - ``slot_*``
     - ``top_offsets_*``, ``top_offset_realign``, ``top_fs_straddle``
   * - A +1 or +2 slip armed after a frame start that the watermark
       placed: the frame runs on from the stream's position and repeats
       its last slot, whether or not a detection came in its first slots
     - ``slot_slip_mark``, ``slot_hold_chain``
     - ``top_slip_sparse_plus1``, ``top_slip_sparse_plus2``,
       ``top_slip_dense_plus2``, ``top_frame_sync*``
   * - A LEN taken while RUN = 0 and RUN raised before the old
       numbering's boundary: s as specified, and the mapped slot of the
       last frame start's numbering for detections near and far from the
       boundary, a shorter and a longer LEN, an offset that becomes 0
       and several writes in one stop
     - ``slot_len_idle``, ``slot_len_idle_2``, ``slot_len_run0``,
       ``slot_len_grow``, ``slot_len_grow_arm``, ``slot_len_offset_drop``,
       ``slot_len_twice``, ``slot_map_chk_len_run0``
     - ``top_len_run0``, ``top_len_run0_grow``, ``top_len_run0_offset``
   * - Bound checkers on legal input: a reset of exactly one cycle in
       mid-traffic with an access in the first cycle after it, a
       backward time-base load, and ACCUMULATE or LEN changed after a
       lock at an acquisition's last scan
     - ``slot_reset_one_cycle``, ``servo_reset_one_cycle``,
       ``fsync_reset_one_cycle``, ``dma_reset_one_cycle``,
       ``merge_load_backward``, ``fsync_accumulate_change``,
       ``fsync_len_at_lock``
     - ``chk_reset_one_cycle``, ``top_reset_one_cycle``,
       ``top_reset_one_cycle_loop``, ``top_tb_load_backward``,
       ``top_fsync_accumulate_change``
   * - Pilot B as input 9: its front end, tables and window, CH_MASK bit 8
       selecting both pilots, merge, no record, sample or residual, and
       STATS_PILOT0..1 with the snapshot
     - ``tdc_cal_*``, ``tdc_accuracy`` (all ten inputs), ``merge_*``,
       ``slot_pilot_b_random``, ``slot_pilot_b_stress``, ``stats_*``,
       ``csr_pulses``, ``csr_table``, ``csr_stats``
     - ``top_p2_*`` (pilot B's pulses through the front end and the
       merge in every case), ``top_p2_throughput_short``
   * - Acquisition on the pilot that PILOT_SEL.SELECT names at START, with
       the other pilot half a period away, SELECT flipped during the run,
       and the hand-off's pilot
     - ``acq_pilot_b``, ``acq_pilot_b_alone``, ``acq_pilot_a_other``
     - none
   * - PILOT_SEL, PILOT_SWITCH_CFG and PILOT_STAT: reset values, the write's
       arrival at the servo in cycle s + 3 with the SWITCH request, SWITCH
       as a command, SELECT loaded by the servo against a write in the same
       cycle, SWITCH_REFUSED set, cleared and set against its clear, the
       counts and offsets, and the PILOT_SWITCH cause
     - ``csr_pilot``, ``csr_irq``, ``csr_reset_values``
     - none
   * - Second pilot: automatic switch when pilot A fails for good, at
       offsets 0, random and within 1 ns of +T_p/2 and -T_p/2, at the
       tracking conditions. No slip, LOCK_LOSS 0, the tracking figures
       over the 1 ms around the switch and for the whole run, records
       equal to the model, the pilot bit of every frame start and
       SWITCH_COUNT, PILOT_STAT, PILOT_SEL and the PILOT_SWITCH cause
     - ``servo_pilot_*``
     - ``top_p2_switch_auto_0``, ``top_p2_switch_auto_random``,
       ``top_p2_switch_auto_wrap_plus``, ``top_p2_switch_auto_wrap_minus``
   * - Second pilot: refusals while the standby is ABSENT and SEEDING
       (SWITCH_REFUSED set, nothing changes), and a manual switch back
       to pilot A once it qualifies, equally hitless
     - ``servo_pilot_*``
     - ``top_p2_switch_back``
   * - Second pilot: a read-modify-write of PILOT_SEL after an automatic
       switch, and a RESTART with pilot A dead that starts on pilot B
     -
     - ``top_p2_restart_on_b``
   * - Second pilot: a switch with the photon-aided correction settled
       about 60 u off (light 40 ps from the gate centre)
     -
     - ``top_p2_photon_switch``
   * - Second pilot: rebases at D = +40 ns by COAST and D = -40 ns by a
       lock loss, with the data inputs at the throughput load around them.
       Slot numbers never decrease and records equal to the model, on
       pilot B's grid after the rebase
     - ``servo_pilot_*``
     - ``top_p2_rebase_coast``, ``top_p2_rebase_lock_loss``
   * - Second pilot: both pilots lost, then pilot B alone recovers from
       COAST; acquisition from cold on pilot B with pilot A absent; an
       offset drifting by 1 ns across +T_p/2 against its truth;
       qualification and STANDBY_MISS at 1 % and 5 % missing pulses
     - ``servo_pilot_*``
     - ``top_p2_both_lost``, ``top_p2_cold_b``, ``top_p2_drift``,
       ``top_p2_qualify_1pct``, ``top_p2_qualify_5pct``
   * - Second pilot: a switch at the throughput load, reset in mid-switch
       with an access in the first cycle after it and records in open loop
       after it (pilot B disabled by the reset, then enabled, and making no
       record), and the registers from a random initial state
     -
     - ``top_p2_switch_throughput``, ``top_p2_reset_mid``,
       ``top_p2_random_init``
   * - Second pilot: writes of PILOT_SEL at any cycle of a decision. SWITCH
       requests with the standby ABSENT stepped through a pilot period a
       cycle at a time are each refused once with nothing changed, and
       PILOT_SEL written back to back across two automatic switches leaves
       both switches hitless with PROTECT and AUTO as written
     -
     - ``top_p2_select_writes``
   * - Second pilot outside CI: the driver sequence with PROTECT and two
       switches over 10 ms of tracking, 10 ms at SWITCH_MISSES 4 with
       both pilots at 1 % missing (the switch count is reported), and the
       throughput figure with both pilots
     -
     - ``top_p2_driver_sequence_full``, ``top_p2_switch_misses_10ms``,
       ``top_p2_throughput`` (``make driver-sequence``)
   * - Frame sync acquisition, both modes
     - ``fsync_acquire_*``, ``fsync_stress*``, ``fsync_dense_*``,
       ``fsync_surface_*``, ``fsync_figure*``, ``fsync_noise_*``,
       ``fsync_peak_clamp``, ``fsync_config``
     - ``top_frame_sync``, ``top_frame_sync_scan``
   * - Frame sync slips and reacquisition
     - ``fsync_slip_*``, ``fsync_track_figure*``, ``fsync_lost*``,
       ``fsync_relock``
     - ``top_frame_sync``, ``top_frame_sync_relock``
   * - Frame sync tracking at the figure light with FS_TRACK at its
       reset values: one-slot steps each way, two-slot errors, steps
       right after a lock in either mode, and 10,000 locked frames
       without a slip
     - ``fsync_steps_figure``, ``fsync_steps_figure_many``,
       ``fsync_steps_two``, ``fsync_steps_two_many``,
       ``fsync_steps_lock_pilot``, ``fsync_steps_lock_all``,
       ``fsync_hold_figure``
     - none
   * - Frame-sync verdicts against the window rule: kind, first and
       closing frame numbers across the 48-bit wrap, 6 cycles after the
       closing frame start, only after a cycle with LOCKED, none for the
       frames between a slip and its realignment, the BAD verdict that
       drops lock, and none when ENABLE falls or the reset comes before
       the verdict is due (every unit test that tracks also checks them)
     - ``fsync_verdict``
     - none
   * - Two-slot steps of the transmitter's offset at the top with FS_TRACK
       at its reset values, +2 and -2 after a pilot-aligned lock. LEN is
       8,192 and MARKER_LEN 256, so a window of 32 frames takes about
       40,000 cycles. The first pair runs near the figure light (about 16
       marker photons and 0.3 dark counts in the marker per window, MIN_PEAK
       12, ACCUMULATE 63), the dense pair at about 210 records in the marker
       per window with FS_TEST and ACCUMULATE at reset, and a dense lock at
       offset 0 steps to LEN - 2 across the frame boundary. The step must be
       corrected within 8 whole windows after the move, every record after
       each realignment must carry the transmitter's slot in frame, and the
       records and frame starts must match the model bit for bit.
     - ``fsync_steps_two``, ``fsync_steps_two_many``
     - ``top_frame_sync_slip2``, ``top_frame_sync_slip2_minus``,
       ``top_frame_sync_slip2_dense``, ``top_frame_sync_slip2_dense_minus``,
       ``top_frame_sync_slip2_wrap``
   * - Record DMA, ring full, moderation, writeback
     - ``dma_*``
     - ``top_ring_full``, ``top_wb_en``, ``top_throughput``
   * - Bus errors and recovery, IDLE and the RING cause in the error state
     - ``dma_bus_error_*``, ``dma_random_*``, ``dma_idle_*``
     - ``top_slverr``, ``top_slverr_frame_start``, ``top_wb_slverr``,
       ``top_dma_idle_watch``
   * - The report at the end of a run, with the run state up again 1 to
       10 cycles after it fell and B responses 40 to 120 cycles late: one
       report per RUN = 0, after the run's last B and with RING_WR at the
       run's end, also for two short runs that both end before the first
       run's last B is back (WB_EN clear), and with WB_EN set. The checker
       abq_dma_chk counts each run's words and holds every run-end report
       to the B of its last word and to the bound in the specification
     - ``dma_run_restart``, ``dma_run_restart_wb``
     - ``top_run_restart_sweep``
   * - Registers, shadowing, interrupt cause and mask
     - ``csr_*``
     - every top-level test
   * - Statistics and snapshots, one histogram bin per cycle
     - ``stats_*`` (``stats_paced``, ``stats_same_bin`` and
       ``stats_overflow`` for the histogram queue)
     - ``top_statistics``, ``top_stats_dead2``
   * - Reset in traffic, random initial state
     - ``*_reset*``, ``*_random_init``, ``*_randinit``
     - ``top_reset_mid``, ``top_random_init``
   * - Gate times, pitch, offset and delay commits, two gates in a cycle
     - ``gate_nominal``, ``gate_ppm_plus``, ``gate_ppm_minus``,
       ``gate_pitches``, ``gate_delay_limits``, ``gate_two_per_cycle``,
       ``gate_commits``, ``gate_random*``, ``gate_all``
     - ``top_gate_open_pitch``, ``top_gate_width``
   * - Gate generator left disabled, and its registers
     - ``csr_gate``
     - ``top_gate_disabled``
   * - Gates in closed loop at the delay limits under a merge backlog
     - none
     - ``top_gate_closed_limits``
   * - Settings that crowd the gates of the period before and skip the
       first gates of the new set (OFFSET 3 to 0 at N = 4, delays 500 u
       and 5,000 u smaller), a delay 400 u smaller, which skips nothing,
       masking and unmasking two inputs, and a GATE_MIN_GAP above the
       pitch, which drops every second gate as LATE once a gate is taken
       and sets the GATE_LATE cause. GATE_SKIPPED is read in the last
       snapshot.
     - none
     - ``top_gate_commit_close``
   * - Commits at the first gate of a period: changes of pitch, offset
       and delay at slow and fast write rates with no LATE, a pattern moved
       earlier than the gap taken within the bound and the same change
       through a masked period, delay cuts of more than a pilot period at
       N = 128 and 256 that skip across two boundaries in one cycle, and
       writes swept one cycle at a time across the boundaries (seen in the
       cycle of a first gate, one cycle before and one after, and a second
       write replacing the first), with every gate taken held to the
       specification's bound
     - ``gate_commit_legal``, ``gate_commit_legal_fast``,
       ``gate_commit_legal_slow``, ``gate_commit_blocked``,
       ``gate_commit_second``, ``gate_commit_boundary``
     - none
   * - The specification's worked examples: OFFSET 3 to 0 at N = 4 skips
       exactly one gate, GATE_DELAY cuts of 1,000, 468 and 3,000 u at N = 4
       skip one, none and two, and PITCH_LOG2 8 to 2 at OFFSET 128 seen in
       the example's cycle skips 49 gates and puts slots 196 and 200 on the
       port in the stated cycle with the stated codes
     - ``gate_example_offset``, ``gate_example_delay``,
       ``gate_example_pitch``
     - none
   * - An epoch outside the reach of the unit's 46-bit times: the gates
       stop, WAITING is set and the stop counts in LATE
     - ``gate_reach``
     - none
   * - Writes of OFFSET, PITCH_LOG2 and every GATE_DELAY at random points of
       the pilot period, one every 10 to 100 cycles for 37,000 cycles, the
       delays walking in random steps of up to 100,000 u and clipped to
       both limits. Every input must emit gates at both delay limits and
       some gates must be skipped. Every gate, code, width and count,
       GATE_SKIPPED included, must match the model, no gate is LATE and
       the GATE_LATE cause stays clear.
     - none
     - ``top_gate_commit_random``
   * - The same with GATE_MIN_GAP written too (0 to 2,516 u, so no pattern
       at N = 4 drops a gate for the gap), from its own seed, and three
       snapshots with GATE_SKIPPED. Besides the above, no gate on the port
       51 cycles or more after a write's setup phase may belong to a set
       older than that write, and the run must contain set changes seen in
       the cycle in which an input handles a first gate, one cycle before
       it and one cycle after it, and a set replaced by a later write
       before any boundary.
     - none
     - ``top_gate_commit_any``
   * - The specification's examples of a change of settings, in open loop
       at the nominal slot period: OFFSET 3 to 0 at N = 4 skips one gate
       on every input, delay cuts of 468, 1,000 and 3,000 u at N = 4 skip
       0, 1 and 2 gates, PITCH_LOG2 8 to 2 at OFFSET 128 seen after slot 0
       of the period has passed skips the leading gates of that period
       (1 to 63) and at OFFSET 0 skips none, OFFSET 8 to 0 at N = 16 skips
       at most slot 0, and two writes to one delay within a period leave
       the first without effect. OFFSET 8 to 0 at N = 16 is then seen in
       the cycle in which the new slot 0 is handled and one cycle before
       it (both switch there and skip nothing), one cycle after it (slot 0
       is skipped) and one cycle after the old first gate is handled (the
       next period switches). These writes are placed against the
       open-loop epochs. Every switch must skip the stated number, every
       gate and count must match the model, GATE_SKIPPED is read in five
       snapshots and no gate is LATE.
     - none
     - ``top_gate_skip_examples``
   * - Gates on all eight inputs at N = 4 in closed loop with DEAD_TIME = 2,
       OFFSET 0 and GATE_DELAY at both limits, while bursts of 100 M and
       then 180 M detections/s per input overload the merge. Every gate
       must match the model or be counted in LATE. The test prints the
       backlog B of every epoch (its publish cycle less the cycle in which
       the count passed its time, less 5) and holds the first gates of the
       inputs at -131,072 u to the specification: kept below B = 13, LATE
       from B = 14, and at B = 13 either, because the 34.6 cycles behind
       that figure are not whole cycles.
     - none
     - ``top_gate_backlog``
   * - The same load with RUN = 1. Every detection record must be the
       record model's word, mapped with the newest logged epoch that is not
       after the detection, or carry the uncovered mapping of an epoch the
       slot map may still have held (counted and listed by port cycle).
       Records lost in the merge must equal OVF_COUNT of each input, the
       stream keeps time order and DT_DROP matches the model.
     - none
     - ``top_gate_backlog_records``
   * - Gate hold-off after detections
     - ``gate_holdoff``
     - ``top_gate_holdoff``
   * - Gates across epoch restarts, a hand-off and the count wrap
     - ``gate_restart``, ``gate_jump``
     - ``top_gate_restart``, ``top_gate_wrap``
   * - Gates through a reset and from random initial state
     - ``gate_reset_mid``, ``gate_random_init``
     - ``top_gate_reset``, ``top_gate_random_init``
   * - Gate counters saturating at a narrow width
     - ``gate_saturation``, ``gate_skipped_saturation``
     - none
   * - Gates on the true slot grid after an acquisition
     - none
     - ``top_gate_tracking_short``
   * - Records and gates checked over one run from cold. The tables are
       calibrated, RUN = 1 and the gates run at N = 16 on all eight inputs,
       with delays of both signs and at both limits, through the
       acquisition (SPAN_PPM = 3, DWELL_US = 100), the hand-off and the
       lock. The pilot is offset by -2 ppm, with 30 ps RMS jitter and 1 %
       of pilots missing. The records are checked against the record model
       as in ``top_lock_*``, the gates against the gate model, and the
       gates after lock against the true slot grid.
     - none
     - ``top_gate_loop_records``
   * - Gates through a pilot dropout at the tracking conditions, at N = 4
       on all eight inputs, with two gates in many cycles. The pilot is
       offset by +20 ppm, with 30 ps RMS jitter and 1 % of pilots missing,
       and is acquired from cold and tracked at BW_HZ = 1,000. The dropout
       starts once the loop has stepped down to BW_HZ. Outside CI it lasts
       200 us, and the gates run from the final pass of the acquisition and
       are held to the grid from the cycle in which LOCK_STAT first reads
       locked. In CI it lasts 50 us, with gates from 40 us before it. Every
       gated slot gets one gate, no gate is LATE, LOCK_STAT reads HOLDOVER
       inside the dropout and locked after it, LOCK_LOSS stays 0, and the
       gates lie within 5 ps RMS and 25 ps peak of the true slot grid.
     - none
     - ``top_gate_dropout`` (outside CI), ``top_gate_dropout_short``
   * - Gates over 10 ms of tracking at N = 64 and OFFSET = 63 (slots 63,
       127, 191 and 255) on inputs 3 and 4, which hold the most negative
       and the most positive GATE_DELAY. The other six inputs are masked,
       which keeps the log and the model small. The pilot is acquired and
       tracked at BW_HZ = 1,000, offset by 3 ppm, with 30 ps RMS jitter
       and 1 % of pilots missing. From the cycle in which LOCK_STAT first
       reads locked, for at least 10 ms, every gated slot gets one gate
       and the gates lie within 5 ps RMS and 25 ps peak of the true slot
       grid.
     - none
     - ``top_gate_tracking_10ms`` (outside CI)
   * - Sifting with every KIND on the eight inputs in both bases, in
       three runs with other maps, DROP 0xF, 0x2 and 0x9 and windows with
       gaps between them, and the eleven counts of each run's snapshot
     - ``sift_kinds``, ``sift_counters``, ``sift_saturation``
     - ``top_sift_modes``
   * - Groups of all eight inputs in one slot with equal codes, over both
       lanes and four cycles, and with codes that put a raw and a
       drop-mode input among the members, MULTI 0 and 1, one basis and
       mixed bases
     - ``sift_multi_drop``, ``sift_multi_squash``, ``sift_interleave``
     - ``top_sift_multi``
   * - Pulses at both slot edges: records outside the windows counted
       inconclusive, events only in the slot the slot map gives, windows
       written with START >= END empty, and END = 4096
     - ``sift_windows``
     - ``top_sift_edges``
   * - RESTART at RUN = 1 with DROP.unlocked clear: every uncovered record
       counted in SIFT_UNCOVERED, and groups in the held stretch of the
       new epochs
     - ``sift_held``
     - ``top_sift_restart``
   * - Groups in the held stretch after armed offsets (+1, -1 and a jump
       of 4,000 slots)
     - none
     - ``top_sift_slip``
   * - Commits at the frame start with RUN = 1, raw to sifted and back,
       a new map and windows, SIFT_SEED and a seed of 0, and two SIFT_SEED
       writes in one frame (equal and different values)
     - ``sift_seeds``, ``sift_frames``
     - ``top_sift_commit``, ``top_sift_seed_twice``
   * - Word packing at its limits with pulses placed in chosen slots: deltas
       of 255 and 256, four events in adjacent slots, a raw record closing a
       word while a group stays open, a drop-mode record, events in the
       last and first slots around a frame start, and pulses at the two
       edges of adjacent slots
     - ``sift_delta``, ``sift_full_words``, ``sift_burst``
     - ``top_sift_deltas``
   * - Twelve seeded changes of the SIFT_* registers at RUN = 1, each
       committed at a frame start: random maps, ENABLE, MULTI, DROP, seeds
       and windows, some with START >= END
     - none
     - ``top_sift_random``
   * - Sifting in closed loop from cold: code-density calibration of the data inputs
       (HITS_LOG2 12), acquisition (SPAN_PPM 3, DWELL_US 25) and lock at BW_HZ 20,000, then
       RUN = 1 with pulses every 64 slots on the transmitter's grid. A 3 us pilot dropout
       (holdover) and a 15.6 us one (past HOLDOVER_PILOTS = 64, so coasting, pull-in and a
       new lock) each run once with DROP.unlocked set and once with it clear. Raw records
       must land in their grid slots, and the sifted events must be those of the pulses,
       with every group flagged by the servo state of the frame starts around it dropped
       or kept as DROP says and the groups at a state change free either way. The snapshot
       after the run must give the counts of the stream
     - none
     - ``top_sift_closed_loop``
   * - Sifting from random initial state, and random streams against
       the unit bench's model
     - ``sift_random*``
     - ``top_sift_random_init``
   * - Sifting at 320 M detections/s for 2 ms (8 x 40 Mcps Poisson, 20 ns
       dead time), AXI accepting 60%, B up to 1 us, 2 us stalls: no event
       lost, duplicated or out of order, at most 0.3 ring words per event
     - none
     - ``top_sift_throughput``, ``top_sift_throughput_short``
   * - Sifting at RUN = 0 in mid-word: the last word reaches the old ring
       before DMA_STAT.IDLE reads 1, SIFT_STAT.BUSY reads 1 and IDLE 0
       while a group is held, a RING_BASE write retried back to back is
       refused until then, and nothing reaches the new ring
     - ``sift_run_stop``
     - ``top_sift_run_stop``
   * - The run state on the record path: rec.run is RUN one cycle late at
       the slot map and falls once per RUN = 0 write, after the last
       record, at the slot map, the sifting unit's input and output and
       the DMA's port, with sifting on and off; the output register's
       exact cycle for every word (one cycle through, five and more in a
       sifted frame); BUSY and run_seen; IDLE clear with RUN = 0 while a
       record of the run is at the sifting unit's input, inside it or at
       the DMA's port, checked in every cycle by abq_record_path_chk
     - ``slot_run``, ``sift_run_stop``, ``sift_random*``, ``sift_disabled``,
       ``dma_idle_record``, ``csr_sift``
     - ``top_sift_run_stop``, ``top_dma_idle_watch`` (the checker)
   * - Frame marks at the slot map: reconfig on the frame start whose
       commit takes a write (FRAME_CFG, GATE_CFG, AP_WINDOW, a SIFT setting
       or the decoy settings, alone, two in one frame, or of the value
       already held), a lone reconfig with rec.run low for a write taken
       while RUN = 0 or taken when RUN falls, none when RUN rises in the
       next cycle, restart on the first frame start after an epoch restart
       (none when that frame start falls in RUN = 0), and the decoy
       settings committed with FRAME_CFG; the register file's write pulse
       in the cycle the value shows, for every register and strobe
     - ``slot_marks``, ``slot_restart``, ``slot_config``, ``slot_random*``,
       ``csr_config_write``, ``csr_random``
     - none
   * - Decoy tap of the sifting unit: every closed group in stream order
       with its class, basis and outcome (event, squashed, dropped), the
       frame starts and ends of run among them, sifted and passed
       straight through, three cycles after the input, against the unit
       bench's model; out.slot_class of raw, frame-start and passed
       records
     - ``sift_*``
     - none
   * - RUN = 0 written at every setup cycle from 30 before to 40 after the port cycle of a
       run's last record, in runs with sifting off (three raw records), with sifting on and
       the last record kept at an empty unit (after two raw records), and with sifting on
       and a group open, 284 runs in all, with DMA_STAT read back to back before and after
       the write. The write walks over the cycles in which the run's records leave the slot
       map, enter the sifting unit and reach the DMA, so each record is at each of these
       points when RUN falls in some run, and one offset must decide which records belong
       to the run. Reads take two cycles, so the runs with the kept record at an empty unit
       are made twice, with the reads after the write starting in its second and third
       cycle. IDLE must stay clear from the first record to the last word's B, never read 1
       before an AW or B of the run and never clear again, and each run gives one pointer
       writeback and flushes each ring block once
     - ``sift_run_stop``
     - ``top_run_idle_sweep``
   * - RUN = 0 at every setup cycle from 10 to 40 after the port cycle of a run's last
       kept record, at an empty sifting unit and with a group open, and RUN = 1 again 2, 6
       or 10 cycles later, before the sifting unit has drained, with a short second run
       and its own RUN = 0. One offset must decide which run every record belongs to, the
       first run's words must not mix with the second's, and each RUN = 0 must give one
       pointer writeback, the first before the second RUN = 0
     - ``sift_run_stop``, ``dma_run_restart``
     - ``top_run_restart_sweep``
   * - Sifted stream with the ring full, and with a bus error whose error
       state lasts over 64 frames of 256 slots: drop markers, lost words
       counted, every surviving event placed in its frame by the frame rule
     - none
     - ``top_sift_ring_full``, ``top_sift_bus_error``
   * - Sifted words and a frame start in the last ring entry
     - none
     - ``top_sift_ring_wrap``
   * - Reset in traffic with sifting on, and sifting left disabled with
       its registers written
     - ``sift_reset_mid``, ``sift_disabled``, ``csr_sift``
     - ``top_sift_reset``, ``top_sift_disabled``
   * - A random class table over the four classes, sifting on, windows of four whole frames
     - none
     - ``top_decoy_random_table``
   * - Windows of one frame, then FRAMES = 7 committed at RUN = 1
     - none
     - ``top_decoy_windows``
   * - Windows of FRAMES = 0, which acts as 1, then FRAMES = 65,535 committed at RUN = 1,
       closed by the end of the run with 25 frames
     - none
     - ``top_decoy_frames_limits``
   * - LEN 4,096 with class 3 written above LEN and classes 0 to 2 below it
     - none
     - ``top_decoy_len_short``
   * - LEN 4,096 written in mid-window at RUN = 1 after frames of LEN 8,192, then 8,192
       again, each taken at the next frame start, which closes the window; the second taken
       on a boundary of LEN 8,192 (31,000 cycles)
     - none
     - ``top_decoy_len_commit``
   * - The same with the second commit 4,096 slots from a boundary of LEN 8,192 counted from
       epoch 0, where a whole frame of 8,192 slots starts
     - none
     - ``top_decoy_len_commit_half``
   * - The same with frame offset 1,000, so that each commit keeps m = 1,000 at its frame
       start
     - none
     - ``top_decoy_len_commit_offset``
   * - The same with frame offset 5,000, which becomes 0 when LEN 4,096 is taken, so that
       the new frames start with m = 0 at slot 136 of an epoch
     - none
     - ``top_decoy_len_commit_drop``
   * - ENABLE cleared and set at RUN = 1, each taken at the next frame start
     - none
     - ``top_decoy_enable_toggle``
   * - RUN = 0 in mid-frame twice: the partial frame discarded, the window closed and
       delivered, each run marked for the host by RING_WR and FRAME_NUM_LO
     - none
     - ``top_decoy_run_stop``
   * - RUN = 0 pulses of two writes and of 100 cycles inside frames
     - none
     - ``top_decoy_run_pulse``
   * - Offsets armed at RUN = 1 (+1, -1 and a jump): the realigned frames discarded, the window closed
     - none
     - ``top_decoy_slip``
   * - RESTART at RUN = 1 in open loop inside a window, with uncovered records after it
     - none
     - ``top_decoy_restart``
   * - Frame sync with QUALIFY set: +1 and -1 marker steps, a RESTART in a pilot dropout, lock lost and regained, bad and slipping windows discarded
     - none
     - ``top_decoy_fsync_relock``
   * - The same run with QUALIFY clear, every whole frame accepted on its own
     - none
     - ``top_decoy_fsync_relock_clear``
   * - A one-slot marker step at the figure light with the reset FS_TRACK and QUALIFY set (565,000 cycles)
     - none
     - ``top_decoy_fsync_figure``
   * - SIFT_MAP, SIFT_CTRL.ENABLE and GATE_CFG committed in mid-window, each closing it
     - none
     - ``top_decoy_sift_commit``
   * - Sixteen table words rewritten at RUN = 1 at 320 M detections/s and ENABLE written in the next access
     - none
     - ``top_decoy_table_enable``
   * - A result left held: later windows lost and counted in DECOY_OVERRUN, released by RELEASE and by the reader
     - none
     - ``top_decoy_overrun``
   * - One release aimed at each cycle from 3 before to 3 after a window's closing cycle, in 14 rounds
     - none
     - ``top_decoy_release_close``
   * - Table access refused while ENABLE is set or COUNTING reads 1, ADDR held, and words read back while disabled
     - none
     - ``top_decoy_table_access``
   * - SIFT_CTRL.ENABLE clear with sift modes mapped: EVENT and MULTI zero, detections counted
     - none
     - ``top_decoy_sift_off``
   * - Counts at 320 M detections/s for 2 ms with sifting on, LEN 65,536, the ring stream as without the counters (825,500 cycles)
     - none
     - ``top_decoy_throughput``
   * - A bus error and a full ring with the counters on: counts as the slot map's records give them
     - none
     - ``top_decoy_bus_error``, ``top_decoy_ring_full``
   * - Reset in mid-window twice, with a transfer held through it and an ID read in the first cycle after it, then the reset values
     - none
     - ``top_decoy_reset``
   * - Counters from random initial state
     - none
     - ``top_decoy_random_init``
   * - RUN = 0 in mid-word with the counters on at LEN 65,536, IDLE and BUSY read back to back (no window completes)
     - none
     - ``top_decoy_run_stop_idle``
   * - Closed loop after an acquisition, a 200 us pilot dropout bridged in holdover, and the
       same dropout with HOLDOVER_PILOTS 256, which loses lock and runs in COAST and
       PULL_IN until it locks again (826,800 cycles each)
     - none
     - ``top_decoy_holdover``, ``top_decoy_lock_loss``
   * - Closed loop after an acquisition with QUALIFY set and frame sync off: whole frames
       but no accepted frame, no result and DECOY_OVERRUN 0 (712,500 cycles)
     - none
     - ``top_decoy_loop_qualify``
   * - From cold with QUALIFY set: calibration of the data inputs, acquisition and lock,
       frame sync's lock and tracking in windows of 4 frames of LEN 8,192, the
       transmitter's marker stepped by one slot in mid-run, the slipping window discarded
       and the decoy window closed, tracking realigned, and every result equal to the one
       that frame sync's verdicts over the records read give (226,000 cycles)
     - none
     - ``top_decoy_loop_fsync``
   * - The RUN = 0 sweep of ``top_run_idle_sweep`` with the counters on at LEN 65,536:
       raw, with an empty sifting unit and with a group open, every record written before
       IDLE and no result, since no run holds a frame start
     - none
     - ``top_decoy_run_idle_sweep``
   * - The RUN = 0 sweep with runs that hold two whole frames of LEN 4,096 and stop in the
       third, raw and with a group open, at every offset of the sweep (142 runs, 454,000
       cycles): the record and IDLE rules of ``top_decoy_run_idle_sweep``, and at each
       RUN = 0 position a result of the two whole frames, closed by the end of the run
     - none
     - ``top_decoy_run_frames_sweep``
   * - FRAME_CFG written again with its value, then FRAMES changed, each in mid-window
       with QUALIFY set and frame sync locked: the tracking window in progress discarded
       and the window closed with the tracking windows accepted before it
     - none
     - ``top_decoy_fsync_commit``
   * - Reset in mid-window twice with a DECOY_TBL_DATA read as the first access after it,
       once held through the reset and once in the first cycle after it: served, and
       DECOY_TBL_ADDR stepped to 1
     - none
     - ``top_decoy_reset_table``
   * - DECOY_CTRL written with ENABLE = 1 and then 0 back to back, with two DECOY_TBL_DATA
       writes and a read right behind, at every setup cycle from 16 before to 48 after the
       port cycle of the record that places a frame start, 65 points at 320 M detections/s
       (LEN 2,048, 55,000 cycles). Every access must be served or refused by the rule with
       PREADY in the stated cycle, the table words and DECOY_TBL_ADDR read back as the
       rule leaves them, and each frame whose commit took ENABLE = 1 counted as the model
       gives it, all under one commit cycle
     - none
     - ``top_decoy_enable_pulse``
   * - RUN = 0 pulses and a mid-frame stop with only DECOY_DONE enabled: ``irq`` rises 3
       cycles after the closing cycle that the model gives for each result
     - none
     - ``top_decoy_run_end_irq``
   * - Three runs that start in mid-frame, one of them inside a single frame with no frame
       start, decoded as the host does: RING_WR read before each RUN = 1 marks the run, its
       first words wait for its first frame start, and FRAME_NUM_LO read after RUN = 0 gives
       the frame of words that no frame start follows
     - none
     - ``top_sift_mid_frame``
   * - A write of each SIFT register (SIFT_CTRL once for MULTI and DROP and once for
       ENABLE) and of GATE_CFG (the FRAME_CFG class, seen in the raw records' in-gate flag)
       at every setup cycle from 40 before to 44 after the port cycle of a frame's first
       record, 688 writes in all, each followed by a frame without one.
       One whole number of cycles must decide, for every register and frame, whether the
       frame or the one after it takes the value
     - none
     - ``top_sift_commit_cycle``
   * - Snapshots at every setup cycle from 30 before to 60 after the first pulse of a
       pattern that holds a squashed group, the record that closes it, a raw record that
       closes the word with a group open, a drop-mode and an inconclusive record and the
       record that closes the group. The SIFT counts and STATS_COUNT of all 91 snapshots
       must each fit one offset, with group and word counts taken two cycles after the
       record that closes them
     - none
     - ``top_sift_snapshot_open``
   * - Decoy counters disabled: every record, frame start, mark, setting
       and the run state leave the unit exactly two cycles later, with
       class 0
     - ``decoy_passthrough``
     - ``top_decoy_enable_toggle``, ``top_decoy_run_stop_idle``
   * - Class table: reads back 300 random words across both banks, a
       write answered one cycle after its request, the last write right
       before an enabled frame seen by every lookup of it on both lanes
     - ``decoy_table``
     - ``top_decoy_table_access``, ``top_decoy_table_enable``,
       ``top_decoy_len_short``
   * - Windows of one, three and four frames, FRAMES 0 acting as 1, a
       change of FRAMES and another commit closing a window
     - ``decoy_frames``
     - ``top_decoy_windows``, ``top_decoy_sift_commit``
   * - Every discard reason with QUALIFY clear: realign, epoch restart,
       an unlocked record, an unlocked opening and closing frame start,
       ENABLE off, an uncovered record, and the end of the run
     - ``decoy_discards``, ``decoy_run_pulse``
     - ``top_decoy_slip``, ``top_decoy_restart``, ``top_decoy_run_stop``,
       ``top_decoy_run_pulse``
   * - Qualification: good, bad and misaligned verdicts, a missing
       verdict, a discard and a commit inside a tracking window, one at
       its edge, 260 frames with no verdict and the 256th frame's
       discard, QUALIFY cleared by a commit in mid-run
     - ``decoy_qualify``
     - ``top_decoy_fsync_relock``, ``top_decoy_fsync_figure``
   * - The specification's worked examples: a slip in the second of three
       frames, with QUALIFY clear and set, and a RUN = 0 pulse inside a
       frame, runs with no frame start and records ahead of the first
     - ``decoy_slip_example``, ``decoy_run_pulse``
     - ``top_decoy_slip``, ``top_decoy_run_pulse``
   * - Held results: overruns while a result is held, a release in the
       closing cycle, a release one cycle late, a release with nothing
       held, and the closing and result cycles of the specification
     - ``decoy_overrun``, ``decoy_release_timing``
     - ``top_decoy_overrun``, ``top_decoy_release_close``
   * - Per-frame count limit in detections and in groups, and window
       counts saturating, at 4-bit frame counts and 8-bit results
     - ``decoy_limits``, ``decoy_random_narrow``
     - none
   * - Reset in mid-window with a table read in the first cycle after it:
       the table kept, every result register and the window cleared
     - ``decoy_reset_mid``
     - ``top_decoy_reset``
   * - Random runs of frames with random flags, settings, commits and
       verdicts, one run in six with no release, and from random initial
       state
     - ``decoy_random*``
     - ``top_decoy_random_table``, ``top_decoy_random_init``
   * - Decoy registers: reset values, every writable bit reaching the
       slot map, read-only status and results, DECOY_TBL_DATA refused
       while ENABLE as written is set or was set in the cycle before or
       COUNTING reads 1 and otherwise stepping ADDR, and the two
       interrupt causes
     - ``csr_reset_values``, ``csr_access``, ``csr_decode``, ``csr_irq``,
       ``csr_random*``
     - ``top_decoy_random_init``, ``top_decoy_reset``, ``top_decoy_table_access``,
       ``top_decoy_overrun``, ``top_decoy_release_close``
   * - DECOY_CTRL written with ENABLE = 1 and then 0, 0 to 2 cycles
       apart, and a DECOY_TBL_DATA read or write 0 to 4 cycles behind,
       with one commit of the bench's stand-in for the slot map at each
       cycle from 2 before the first write's access cycle to 4 after the
       second, or a commit in every cycle as while RUN = 0. Each access
       gets PSLVERR with PREADY in its second cycle exactly when the
       specification's rule refuses it, and PREADY in its fourth cycle
       otherwise, with ADDR and the table checked and no served request
       while COUNTING is 1. The register file's checker asserts the rule
       (``decoy_table_refusal``, ``decoy_table_service``,
       ``decoy_table_not_counting``)
     - ``csr_decoy_commit``, ``csr_random*``
     - none

The TDC's accuracy depends on the delay line, and ``tdc_accuracy`` measures only its
ten lines, with 70,000 hits per input after the swap. The INL figure of ``make inl`` is
a rate over lines instead. dv/model/inl.py draws 100,000 lines of +/-40 % taps spanning
1.1 to 1.4 P from the model's line generator, counts 2^20 uniform hits into each line's
histogram, builds the table by the specification's formula and takes each code's error
against the true times from the bin edges. It gives the INL with each line's mean error
taken out, as ``tdc_accuracy`` measures it, and also against the true times with only
D_0 taken out. The ``tdc_table_model_*`` runs show that the RTL builds the same tables,
so the rate applies to the block. In each run dv/tdc/check_table.py compares every entry
that the calibration wrote with the model's table of the bench's histogram.

The specification places a commit, a snapshot's take and the fall of RUN in a cycle
inside the block, and it does not say how many cycles these lie from a port cycle. The
sweep cases (dv/model/sift_sweep.py) therefore place pulses at known port cycles and move
the write over a range of setup cycles around them. The model predicts the stream, or
the counts, for every whole number of cycles between the two, and the check prints the
values that match the block and fails unless one value explains every write of the case.

The gate tests check the gate ports cycle by cycle against the gate model
in dv/model/gates.py. The testbench logs every cycle with a gate, every
strobe, write and count jump, and a monitor bound to the epoch interface
logs every publish and restart. In open loop the model also predicts the
epochs from SLOT_PERIOD and the first pilot and holds the monitored ones
to that. The model then places every gate from those epochs by the rules
of the specification, so the gates, their codes, ``gate_width`` and the
GATES, HELD and LATE counts of each snapshot must match exactly. The
closed-loop tests also hold each gate, less its GATE_DELAY, to the true
slot grid of the pilot source after lock: 5 ps RMS and 25 ps peak, every
gated slot once.

The sifting tests pass the model's record stream through the sifting
model in dv/model/sifting.py, which applies the settings committed for
each frame, groups the kept records by mapped slot and packs the events.
The ring is compared with it word for word, and each snapshot's
SIFT_COUNT registers with the model's counts of that interval. The check
also decodes both streams into events with the host's frame rule and
prints the ring words per event as a FIGURE line. The sifting cases use
delay lines of uniform taps spanning 1.006 periods and the ideal skews,
so the linear tables put a photon within a few picoseconds of its true
time and the slot phases of the sources' pulses stay where the case puts
them.

The decoy tests apply the rules of the specification to the model's
records and closed groups in dv/model/decoy.py. The model finds every
whole frame, accepts frames alone or by frame sync's tracking windows,
closes the windows and loads or loses each result against the releases.
The testbench reads every held result through the registers, logs it
and releases it, and the check compares the 17 counts, FRAMES, FIRST and
DECOY_OVERRUN of each result with the model's. The stream is checked
word for word as in the sifting tests. The release sweep places each
release against the closing cycle that the interrupt gives (3 cycles
before ``irq`` rises) and fails if no round releases in the closing
cycle itself. Results read before the last reset are not checked. In
``top_decoy_run_end_irq`` only DECOY_DONE drives ``irq``, the reader
clears the cause with each release, and every rise must fall 3 cycles
after the model's closing cycle, which spans the record path's latency
range.

The review findings are covered as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Tests
   * - DC1
     - ``top_decoy_fsync_relock`` (RESTART with QUALIFY set), ``top_decoy_restart``
   * - DC2
     - ``top_decoy_holdover``, ``top_decoy_lock_loss``, ``top_decoy_fsync_relock``,
       ``top_decoy_fsync_figure``, ``top_decoy_fsync_commit``, ``top_decoy_loop_fsync``,
       ``top_decoy_len_commit``, ``top_decoy_len_commit_half``,
       ``top_decoy_len_commit_offset``, ``top_decoy_len_commit_drop``
   * - DC3
     - ``top_decoy_run_idle_sweep``, ``top_decoy_run_stop_idle``, and
       ``top_run_idle_sweep`` with the counters off
   * - DC4
     - ``top_decoy_run_pulse``, ``top_decoy_run_stop``, ``top_decoy_run_end_irq``
   * - DC5
     - ``top_decoy_sift_commit``, ``top_decoy_fsync_commit``
   * - DC6
     - ``top_decoy_table_enable``, ``top_decoy_enable_pulse``

Every other top-level test runs with the counters in their reset state,
so the release and sifting tests show the stream unchanged with the
counters disabled.

In closed loop the record model places each record on the slot grid
only within the tracking bound, so there the check applies the same
rules to the records the host read, with sifting off and the settings
fixed for the run. The records are held to the tracked grid only while
the servo is locked or in holdover, so in a case that loses lock the
records from the first COAST frame start to the next LOCKED one must
carry the unlocked flag and are left out of the tracking figures. A
RESTART starts such a span at the first record that may reach the slot
map after it, and the records after it up to the next frame start must
carry the flag too.
A step of the pilot's path moves the undisturbed pilot edges, and the
grid with them. The loop follows the old grid until LOCK_N bad pilots
lose lock, so no record from the step until PILOT_LOCK is seen again is
held to a grid. From then on every record not flagged unlocked is held
to the moved grid, aligned again to whole pilot periods, and each locked
run gets its own RMS. With the photon-aided correction the records are
held to the light's grid from a settling time after lock that the case
gives, and the model places that grid from the timestamps of the in-gate
detections.
Frame sync's verdicts do not show in the records, but tracking judges
its windows from the records it takes, which are the records the host
reads. With frame sync on, the check therefore follows tracking over the
records read from each realignment frame start, by the rules of the
specification, and judges the decoy windows with those verdicts. Each
realignment must follow a slip or a loss of lock, and each slip must be
realigned. The grid check aligns the records again at each realignment,
by whole pilot periods for a lock and by one or two slots for a slip.
``top_decoy_loop_qualify`` keeps frame sync off and expects no accepted
frame, and ``top_decoy_loop_fsync`` runs frame sync from cold.
The second pilot's tests run frame sync off, so they hold the switches
to "no slip" through the records' grid positions, where a slip shows as
a whole slot, and not through frame sync. Across a switch the check
keeps the grid and the alignment on which the locked run began, so the
steps that switches leave count in these tests' figures. That differs
from the specification, which holds the records to the grid as each
switch left it, by the switches' steps. These tests run at BW_HZ = 1000 with one or two
switches. After a rebase or a recovery
from COAST the records are held to the grid of the pilot named by the
frame start that ends the lost span, with a new whole number of periods.
A request refused while the loop is in neither LOCKED nor HOLDOVER is
not run at the top.
The record model takes a LEN commit at RUN = 1 in open loop without
offsets armed, and ``top_decoy_len_commit`` runs one in mid-window with
the counters on. The model starts a whole frame of the new LEN at the
committing frame start, with m = d there, and not at the next m = d
counted from epoch 0, so the half, offset and drop variants each commit
at a point where the two differ. A LEN taken while RUN = 0 after epoch 0
is modelled at the top level in ``top_len_run0`` only. The slot map's own
bench checks that rule in ``slot_run``, which takes two LEN writes while
RUN = 0 and raises RUN right after the second, and in the ``slot_len_*``
tests, where RUN rises well before the old boundary. They take a shorter
LEN (``slot_len_run0``, ``slot_len_idle``), a longer one at offset 100
(``slot_len_grow``), one that drops offset 1,000 to 0
(``slot_len_offset_drop``) and two writes in one stop
(``slot_len_twice``). In ``slot_len_grow_arm`` an offset applied while
RUN = 0 after a longer LEN moves the boundary 1,310 slots ahead of the
stream, so the detections before it count modulo the old LEN of 256 and
their mapped slots repeat. Frame sync's model holds one FRAME_CFG per case, so
``top_decoy_fsync_commit`` commits FRAME_CFG with its own value instead.

Cover points
------------

The covergroups are in dv/cover and bind into the units, so the same
points are collected in the unit and top-level testbenches. A bin counts
as hit when any test of the set hits it.

.. list-table::
   :header-rows: 1
   :widths: 22 46 32

   * - Group (unit)
     - Bins
     - Hit by
   * - ``record_in_cg`` (abq_dma)
     - kind: detection, frame first word, frame second word. Each flag
       (in gate, in marker, afterpulse, unlocked) at 0 and 1, and the
       realign flag of a frame start. Lane by kind: detection on either
       lane, first word on lane 0, second word on lane 1.
     - ``dma_*``, every top-level test
   * - ``record_out_cg`` (abq_dma)
     - words written: detection, both frame words, drop marker, and a
       marker with the ring-full, buffer-full and bus-error reasons
     - ``dma_pack``, ``dma_buffer_full``, ``dma_bus_error_*``,
       ``top_ring_full``, ``top_slverr``
   * - ``burst_cg``, ``response_cg`` (abq_dma)
     - a burst that wraps the ring, the first burst after an error
       response, and OKAY, SLVERR and DECERR responses
     - ``dma_pack``, ``dma_bus_error_*``, ``dma_random_1``,
       ``dma_random_3``
   * - ``merge_cg`` (abq_merge)
     - one, several and all ten inputs arriving in a cycle, two or ten
       equal times, both lanes used, equal times on both lanes, a FIFO
       overflow
     - ``merge_ties``, ``merge_overflow``, ``merge_random_*``,
       ``top_all_equal``
   * - ``swap_cg``, ``applied_cg`` (abq_tdc_cal)
     - SWAP written while idle, during a run and during a build, and a
       swap applied at once, held to the end of a build, or automatic
     - ``tdc_cal_swap``, ``tdc_cal_background``, ``tdc_random_*``
   * - ``run_cg`` (abq_tdc_cal)
     - START from idle, while busy and during background recalibration,
       and a background pass starting
     - ``tdc_cal_restart``, ``tdc_cal_background``
   * - ``state_cg`` (abq_servo)
     - published states OPEN_LOOP, PULL_IN, LOCKED, HOLDOVER and COAST,
       and the steps PULL_IN to LOCKED, LOCKED to HOLDOVER and back,
       HOLDOVER to COAST, COAST to PULL_IN and LOCKED to PULL_IN
     - ``servo_mode_switch``, ``servo_dropout``,
       ``servo_dropout_loss``, ``servo_lock_loss_outliers``
   * - ``fsync_cg``, ``slip_cg`` (abq_frame_sync)
     - lock, lock after a loss, miss and slip, each mode, slips of the
       offset down and up by one, and slips across the frame boundary
       (down from 0, up from LEN - 1)
     - ``fsync_acquire_*``, ``fsync_noise_*``, ``fsync_lost_relock``,
       ``fsync_slip_plus``, ``fsync_slip_minus``, ``fsync_slip_wrap``
   * - ``verdict_cg`` (abq_frame_sync)
     - GOOD, BAD and SLIP verdicts, and the BAD verdict that drops LOCKED
     - ``fsync_verdict``, ``fsync_lost``
   * - ``input_cycle_cg`` (abq_gate_gen)
     - one and two gates on the port in a cycle for each input, one and
       two gates held in a cycle, a cycle with a dropped gate, and one and
       three gates skipped in a cycle
     - ``gate_*``, ``top_gate_open_pitch``, ``top_gate_holdoff``,
       ``top_gate_commit_close``
   * - ``settings_cg``, ``width_cg`` (abq_gate_gen)
     - every PITCH_LOG2 from 2 to 8 while gates run, hold-off on and
       off, negative and positive delays, a masked input, and gate_width
       changing to a width and back to 0
     - ``gate_pitches``, ``gate_delay_limits``, ``gate_holdoff``,
       ``top_gate_open_pitch``, ``top_gate_width``
   * - ``stop_cg`` (abq_gate_gen)
     - a run of gates ended by clearing ENABLE, by an epoch restart and
       by a time-base load
     - ``gate_restart``, ``gate_jump``, ``top_gate_restart``
   * - ``stop_cg`` (its reach bins), ``switch_cg`` (abq_gate_gen)
     - stops for an epoch out of reach, while running and at a start, and
       a switch with no skip phase open and one while a skip phase is
       still open
     - ``gate_reach``, ``gate_commit_*``, ``gate_example_*``
   * - ``queue_cg`` (abq_sift)
     - one to four words pushed in a cycle, the queue empty, at one, two
       and three or four words, one and two words sent, and a frame start
       sent
     - ``sift_burst``, ``sift_frames``, ``top_sift_throughput``
   * - ``tokens_cg`` (abq_sift)
     - events and raw records on either lane and every pair of them, a
       frame start, the end of a run, and a squashed event on lane 1
     - ``sift_interleave``, ``sift_multi_squash``, ``sift_run_stop``
   * - ``path_cg`` (abq_sift)
     - records passed straight through and held back in the pipeline
     - ``sift_disabled``, ``sift_kinds``, ``top_sift_commit``
   * - ``tap_cg`` (abq_sift)
     - a group of each outcome (event, squashed, dropped) on the first
       tap lane and an event on the second, a group closed by a frame
       start and by the end of a run, and a frame start and an end of run
       passed straight through. The second of two groups closed in one
       cycle was opened by the first lane's record of that cycle, so it is
       always a single click and has no squashed or dropped bin
     - ``sift_multi_drop``, ``sift_multi_squash``, ``sift_frames``,
       ``sift_run_stop``
   * - ``frame_cg`` (abq_decoy)
     - each entry kind (no frame, frame, run end), whole and not whole,
       and each reason a frame is not whole: ENABLE off, an unlocked
       record, a count at its limit, realign, an unlocked frame start,
       an epoch restart, and a reconfig mark
     - ``decoy_discards``, ``decoy_limits``, ``decoy_random*``
   * - ``judge_cg`` (abq_decoy)
     - a whole frame alone or tracked, a full stretch, a verdict in hand,
       each outcome (kept, discarded, added, added and closed) with QUALIFY
       set and added or added and closed with QUALIFY clear, and a reconfig
       mark. A whole frame with QUALIFY clear is never kept, and it is
       discarded only after a stretch that no change mark ended, which the
       slot map never sends, since every QUALIFY change comes with the mark;
       the judge's proof takes that discard with free inputs
     - ``decoy_qualify``, ``decoy_frames``, ``decoy_random*``
   * - ``result_cg`` (abq_decoy)
     - a window closed full or early, taken or lost, a release in the
       closing cycle and one with nothing held
     - ``decoy_overrun``, ``decoy_release_timing``
   * - ``table_cg`` (abq_decoy)
     - a table read and write, lookups on one lane and on both
     - ``decoy_table``

   * - ``switch_cg`` (abq_servo)
     - a switch by each cause (automatic, manual), to each pilot, and
       with the new active pilot's offset near 0, in the middle, and within
       1 ns of +T_p/2 and of -T_p/2
     - ``top_p2_switch_*``, ``top_p2_rebase_*``, ``servo_*``
   * - ``standby_cg`` (abq_servo)
     - the standby in ABSENT, SEEDING and QUALIFIED, seeded, qualified,
       and lost back to ABSENT from SEEDING and from QUALIFIED
     - ``top_p2_qualify_*``, ``top_p2_switch_back``,
       ``servo_pilot_seed_lost`` (pilot B lost while its standby seeds)
   * - ``refusal_cg`` (abq_servo)
     - a refused request with the loop locked and the standby ABSENT or
       SEEDING, and one with the loop in another state
     - ``top_p2_switch_back``, ``servo_pilot_manual`` (the loop in
       another state)
   * - ``recovery_cg`` (abq_servo)
     - a recovery from COAST that makes pilot A or pilot B active
     - ``top_p2_both_lost``, ``top_p2_rebase_coast``,
       ``servo_pilot_rebase_coast`` (the recovery onto pilot A)

The servo bench samples these four groups too, since they are bound
into abq_servo. The top-level tests reach no recovery onto pilot A, no
refusal outside LOCKED and HOLDOVER and no standby lost while it seeds.

Frame starts always leave as a pair, first word on lane 0 and second
word on lane 1, so the other two lane and kind pairs have no bin.

Proofs
------

The proofs run with ``make formal``. Each file gives its size and depth.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Proof
     - Property
     - Size and depth
   * - formal/merge.sby
     - merge loses and duplicates nothing and keeps time order
     - three inputs, two lanes, 8-entry FIFOs; k-induction of depth 2,
       valid for the first 2^22 cycles after reset
   * - formal/dma_ring.sby
     - the ring never writes past the host read pointer
     - admission, AXI engine and report units, 32-byte blocks, 4-bit
       positions, 4-beat buffer, two bursts, rings of one to three
       blocks; k-induction of depth 1, unbounded
   * - formal/tdc_table.sby
     - every event uses one whole table
     - three inputs, 4-entry banks; unbounded (PDR)
   * - formal/fsync_progress.sby
     - frame sync decides within a bound of scans
     - full size; k-induction of depth 4
   * - formal/servo_sat.sby
     - accumulators saturate rather than wrap
     - both accumulators; k-induction of depth 4
   * - formal/gate_gen.sby
     - no input of the gate generator takes three gates for one cycle, no
       gate is emitted twice or out of order, no handled gate counts twice,
       and a gate is skipped only at a switch or in its skip phase
     - one walker and its output stage at full width, with the shared
       precompute and placement, the seen set, count and hits free;
       k-induction of depth 6
   * - formal/sift.sby
     - the sifting unit's grouping and packing lose and duplicate no
       event and keep their order, every closed group reaches the decoy
       tap exactly once, a cycle after it closes, and its output queue
       never holds more than four words
     - group stage, packer and queue at full size with the input stage
       free; order by k-induction of depth 8 over the first 65,533 kept
       records after reset, the queue unbounded (PDR)
   * - formal/decoy.sby
     - every record and closed group is counted once, in its frame, a
       frame is whole exactly when the rules say, a result lies within
       one unbroken streak of whole frames, and qualified frames join a
       window only as the stretch that a good verdict names
     - count takes the record side, entry queue and tap side with 3-bit
       frame counts, 6-bit frame numbers and four entries, a bounded
       check of 16 cycles. window takes the judge alone, fed completed
       frames in order, a bounded check of 13 cycles. They took 221 s
       and 210 s side by side. Both also run as
       concurrent assertions in abq_decoy_chk (``records_counted_once``,
       ``result_in_streak``, ``window_contiguous``)
   * - formal/pilot_switch.sby
     - a switch only at a decision that keeps lock in LOCKED or HOLDOVER
       and only to a standby that the decision leaves QUALIFIED, the
       active pilot moved only for a cause and once per switch, and in the
       loop one decision per period whose applied outcome is the active
       pilot's
     - switch takes the switch control and the standby detector at full
       width with the loop's side free, k-induction of depth 14. outcome
       takes the loop with its watermark compares, phase detectors,
       pilot errors and settle verdict cut, k-induction of depth 20. Both also run as
       concurrent assertions in abq_pilot_switch_chk

Coverage
--------

``make coverage`` builds every testbench with line and branch coverage
and merges the results. Each RTL line is counted once, whichever
testbench reaches it, because every testbench names the RTL by its own
path and instance. Testbenches, bound checkers, macro models and the
cover modules' own lines are left out. The target is 90% of lines and of
branches, and every cover bin hit.

Code that no stimulus can reach is left out in the RTL itself, between
Verilator's ``coverage_off`` and ``coverage_on`` metacomments with the
reason on the line above, so an exclusion moves with its code:

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Code
     - Reason
   * - default arms of the state machines in abq_acq_control,
       abq_fsync_corr, abq_fsync_ctrl and abq_recip
     - the state is reset and only ever takes named values, each with
       its own arm
   * - the second queue slot at the freeze in abq_fsync_hist
     - records are pushed only while accumulating, so nothing has been
       pushed yet in a freeze cycle
   * - the SIGNED selects in abq_servo_sat
     - SIGNED is a parameter, so each instance keeps one arm

Not covered
-----------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Code
     - Why
   * - function arms that end in ``return`` (abq_slot_out ``in_window``
       and ``mapped``, abq_frame_track ``held_slot``, abq_fsync_track
       ``weight_at``, abq_dma_admit ``reason_for``, abq_dma_pack
       ``pick``, abq_gate_start ``multiple``, abq_gate_walker
       ``renumbered`` and ``place_of``)
     - they run in every test that carries records, but the coverage
       tool counts no block that leaves a function through ``return``,
       so they count as missed
   * - saturation of the 32-bit drop counters and of the 24-bit open
       burst age in abq_dma_admit, and of the full-width sift counts in
       abq_sift_count (the narrow unit bench saturates them at 8 bits)
     - they need 2^32 drops or 2^24 cycles with a burst open, far past
       a simulation
   * - MARKER_LEN above 1,024 in abq_frame_sync
     - the register's range ends at 1,024, and the specification says
       nothing about larger values
