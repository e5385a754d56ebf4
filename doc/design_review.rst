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
       to all nine inputs.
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
       ``fsync_figure_all`` (all offsets, a known miss)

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
