# Abaco-QKD

Abaco-QKD is a photon-timing and synchronization receiver for
discrete-variable QKD, written in SystemVerilog for one 384 MHz clock on
ASAP7. It time-stamps eight SNSPD inputs and a classical pilot, or two
pilots on separate paths, through external delay lines, recovers the
transmitter's slot grid from the pilot, numbers slots and frames, and
writes one 64-bit record per detection into a host ring over AXI4. For gated InGaAs APDs it also
emits gate start codes for every data input on the recovered slot grid,
and it can sift the records in hardware into packed words of basis and
bit per detected slot and count detections, sifted events and
multi-clicks per decoy intensity class. With a second pilot it switches
to the other path when one fades. The switch makes no slip and steps the
slot grid only by the error of the standby's offset. This
is release 1.0 with four features added, the gate generator, sifting,
the decoy-state counters and the second pilot. All four are disabled
after reset, and the block then writes the same records as release 1.0,
three cycles later, since sifting and the decoy counters add registered
stages to the record path.

```
 lat_therm[10] x 192, lat_hit[10]
        |
  abq_tdc_fe x10 --> abq_tdc_cal --> abq_merge ==2 lanes + watermark==> abq_slot_map ==records==> abq_decoy ==> abq_sift ==words==> abq_dma --> AXI4 write
  (ones count)      (tables,        (time order)    |         ^           |   ^   |              ^  (classes)  |                   |
        ^            code density)                  |         | epochs    |   |   +--> abq_stats +---- tap ---+                   +--> irq
        | count           ^                         v         |           |   | offsets
  abq_timebase            +--- out-of-gate codes    abq_pilot_acq --> abq_servo --> dco_word, dco_strobe
                                                                 abq_frame_sync (and its verdicts to abq_decoy)
  count, hits, epochs of abq_servo --> abq_gate_gen --> gate_valid, gate_code, gate_width
  APB4 --> abq_csr (registers, shadow and commit, interrupt) --> every unit
```

The specification is [doc/interface.rst](doc/interface.rst): ports,
registers, record formats and every rule needed to predict the records.
[doc/architecture.rst](doc/architecture.rst) explains the units and
[doc/design_review.rst](doc/design_review.rst) keeps the review findings
with the tests that cover them. Firmware uses
[sw/abq_regs.h](sw/abq_regs.h).

## Features

- Ten front ends (eight data inputs, pilot A and pilot B) with two-flop capture, a bubble-tolerant ones count
  over 192 taps and the 48-bit coarse count with preload.
- Two calibration table banks per input with hitless swap, per-input
  skew and the dead-time mask on full-resolution times. A skew is taken
  only while its input is idle (CH_STAT), so no input's events leave out
  of order.
- Code-density calibration runs with 192-bin histograms, a one-pass
  table build, span detection and background recalibration.
- A merge of ten streams onto two lanes in global time order, with a
  watermark and counted overflow.
- Pilot acquisition over +/-25 ppm in seven coarse passes and a final
  pass that measures the frequency from phase drift, with a 16-tap
  correlator (its reset template is a pilot pulse) and parabolic
  interpolation. The specification states the frequency accuracy
  against the dwell and the pilot jitter.
- A type-2 servo with pull-in gear, lock detector, holdover, coasting,
  photon-aided correction under a narrow gate and the DCO word, or
  open-loop epochs from a programmed slot period.
- Slot mapping on two lanes, frame numbering, frame-start records,
  armed offsets with realignment and configuration committed at the
  frame start.
- Frame sync with a 65,536-bin slot histogram and an occupancy map, a
  16-lane correlator that reads only the counted words, pilot-aligned or
  all-offsets acquisition, tracking of offsets -2 to +2 that corrects
  one- and two-slot slips only on a lead that grows with the counts, and
  reacquisition. Every tracking window's verdict (good, bad or slipping,
  with its frame numbers) leaves on an internal port for the decoy
  counters.
- Statistics: counts, gate efficiency, residual-phase histograms that
  take one bin per cycle for each input, and an atomic snapshot.
  Histogram updates lost to a full queue, in stats or frame sync, are
  counted (STATS_HIST_DROP, FS_HIST_DROP) and raise the HIST_DROP cause.
- A gate generator for gated InGaAs APDs: gates on slots OFFSET + j x N
  of every pilot period (N = 4 to 256), each input with its own signed
  delay, emitted 8 cycles ahead as 12-bit fine codes, up to two per input
  and cycle, with a hold-off after each detection, a minimum gap, and
  saturating GATES, HELD, LATE and SKIPPED counts in the stats snapshot.
  A changed setting takes effect at the input's next pilot-period
  boundary, always, within a stated bound from the write. Gates of the
  first period under it that would come too close to the last gate of
  the old setting, or are already past, are skipped and counted in
  GATE_SKIPPED, so LATE counts only timing faults. An epoch out of the
  unit's reach stops the gates.
- Sifting between the decoy counters and the DMA: per input raw, drop or
  sift with a basis and a fixed or time-bin bit, non-wrapping phase
  windows, a flag mask, groups by mapped slot over both lanes with
  multi-clicks dropped or squashed from a seeded xorshift generator, and
  up to four events per code-13 word, with settings committed at the
  frame start and eleven saturating counts in the stats snapshot. The
  unit's outputs are registered, so it adds one cycle in every mode.
- The run state travels on the record interface with the records, as
  the slot map applied it, so the sifting unit's end of run and the
  DMA's RUN = 0 drain start after the last record of the run has passed
  every stage, and no idle status reads 1 while a record of the run can
  still be written.
- Decoy-state counters between the slot map and sifting: a class table
  of 65,536 2-bit entries by slot in frame, kept once per lane and
  written through an auto-incrementing data register, per-class counts
  of detections, sifted events by basis and multi-clicks over windows of
  whole frames, accepted alone or by frame sync's verdicts on its
  tracking windows, and a held result with release, overrun count and
  two interrupt causes. Records pass with their class two cycles later.
- A second pilot (input 9) with hitless switchover, off after reset:
  the servo follows the active pilot with its offset frozen, and a
  standby detector measures the other pilot against the same epochs with
  the loop's photon offset, qualifies it after QUALIFY_N measurements
  and averages its offset. The loop switches at a decision, only to a
  qualified standby, after SWITCH_MISSES bad periods of the active (at
  least 4) or on a SWITCH command, and sets SELECT to the new pilot. A
  lock loss or the end of holdover with a non-zero active offset rebases
  the epochs as an epoch restart at the slot map, and COAST recovers on
  either pilot. Acquisition and open loop run on the pilot that SELECT
  names. The frame-start record carries the active pilot, and switches,
  refusals, standby misses and both offsets are readable, with a
  PILOT_SWITCH cause.
- The record DMA: admission against ring space, 16-beat bursts with up
  to 16 outstanding, moderated reporting with optional pointer
  writeback, one report for every end of a run after its last burst
  (also when RUN is set again before it), drop markers and bus-error
  recovery without reset.

## Using it

```
make lint test elab coverage formal mutants   # what CI runs (.ci/run)
make driver-sequence            # the driver sequence with 2^20 calibration hits, and 10 ms of tracking
make inl                        # TDC INL and RMS error over 100,000 lines, and RTL tables against the model
make synth                      # full-size synthesis and timing
make pnr                        # layout, unit by unit
make equiv                      # each laid-out unit against its RTL
make gls                        # top_smoke on the synthesized block, from X
```

`make test TESTS=<pattern>` runs a subset, and `SIM=verilator` runs the
same tests in Verilator. A test listed in dv/known_failures.txt reports
XFAIL only when every failure line of its logs matches the failure its
entry states, and FAIL otherwise. [tools/README.rst](tools/README.rst) says which
tool runs each step and its version. [doc/test_plan.rst](doc/test_plan.rst)
lists the tests, cover points and proofs. Test inputs that the project
writes are in dv/tests/cases/, the reference model is dv/model/, and the
deliberate test bugs of `make mutants` are listed in
dv/mutants/mutants.tsv.

The whole block is about 782,000 cells (`make synth`), far past the
40,000 at which the layout flow takes a block in one piece, so
`make pnr` lays it out unit by unit: each unit of abq_top is synthesized and laid out as its own top
with syn/config.mk and syn/abq_unit.sdc (384 MHz; data inputs arrive at
50% of the period and outputs are due at 50%, and for hold a unit border
gets 2% of the period on both sides, so inputs change no earlier than
52 ps after the edge and outputs hold that long; `rst_n` keeps the
block's 20% and 5%). Synthesis keeps register polarity, without which
the equivalence check of a layout fails. That check does not pair
registers one to one: it proves that the layout, from any power-up
state, acts as the RTL from some power-up state.
syn/check_layout.py fails a unit on negative setup slack at the slow
corner, negative hold slack at the fast corner, any router DRC, an
unrouted net, any warning of the flow's constraint check at the
floorplan (a port without both delays, an unclocked register or an
untimed endpoint), or a report it cannot find or parse. `make synth`
fails on the same warnings for the whole block. At the block's ports
(syn/abq.sdc) the gate outputs (`gate_valid`, `gate_code`,
`gate_width`) get the delay-line latches' budget mirrored, since the
lines take them on `clk` beside the block: due 20% of the period before
the edge and held 5% after it. That hold budget is timed only in a
layout of the whole block, which has not been run, so the unit layouts
do not show the hold buffers it will need on those 336 outputs.

## Measured results

Figures from `make test` are printed in each test's log under
build/test/ (FIGURE lines, or check.log for top-level tests). The four
earlier runs of `make driver-sequence` were last run on the tree before
the second pilot and the review fixes, where they gave the figures
below; its three second-pilot runs were run, three at a time beside
other work, on the RTL before the settled-lock rule, the photon
correction's bandwidth weight and the slot map's stream position. None
of the seven has been run since those changes, which move the lock
time and the photon correction's settling.

| Figure | Target | Measured | Where |
|---|---|---|---|
| records at 320 M detections/s for 2 ms, AXI accepting 60%, B up to 1 us, 2 us stalls | none lost, duplicated or reordered | 640,069 of 640,069, in order, 320.0 M records/s | `top_throughput` |
| \|INL\| against the true times after 2^20 calibration hits, lines of +/-40% taps spanning 1.1 to 1.4 P | 4 ps | missed on some lines (see known issues). Over 100,000 model lines (seed 1), with only D_0 taken out: above 4 ps on 1,672 (1.67%, 95% interval 1.59% to 1.75%), worst 6.36 ps; with each line's mean error also taken out: above on 1 (0.001%, interval up to 0.006%), worst 4.07 ps. `tdc_accuracy`'s ten lines, mean taken out, from 70,000 hits per input after the swap: 2.44 ps at most (input 9, pilot B; 1.30 to 2.28 ps on inputs 0 to 8). The RTL's tables equal the model's on those ten lines and on the 100 of `make inl`'s bench runs (2 of them above 4 ps against the true times, worst 4.48 ps, none with the mean taken out, worst 2.94 ps) | `make inl` (134 s: the ten bench runs eight at a time, then 23 s for the 100,000 lines), `tdc_accuracy` |
| RMS timestamp error against the quantization bound | within 1 ps | within 0.16 ps on each of `tdc_accuracy`'s ten inputs (worst 5.28 ps against 5.13 ps, input 6; pilot B 5.50 ps against 5.39 ps). Over the 100,000 model lines more than 1 ps above on 11 (0.011%, interval 0.005% to 0.020%), worst 1.30 ps (see known issues); about each line's mean error within 0.36 ps on every line | `tdc_accuracy`, `make inl` |
| pilot lock from cold at the top (ACQ_CTRL START to PILOT_LOCK), -20 / 0 / +20 ppm | 1.5 ms | 1006.0 / 1004.1 / 1002.4 us | `top_lock_m20`, `top_lock_0`, `top_lock_p20` |
| slot-phase error after lock at the top, against the true slot grid | 5 ps RMS, 25 ps peak | 0.48 to 1.35 ps RMS, 1.29 to 3.17 ps peak | `top_lock_*` |
| slot-phase error over 10 ms at the top, 30 ps RMS jitter, 1% missing pilots, BW 1 kHz | 5 ps RMS, 25 ps peak | 0.87 ps RMS, 3.19 ps peak | `make driver-sequence` (`top_tracking_10ms`) |
| slot-phase error over 10 ms on the loop bench, BW 100 Hz / 1 kHz / 10 kHz | 5 ps RMS, 25 ps peak | 0.51 / 0.80 / 2.62 ps RMS, 3.01 / 2.50 / 9.95 ps peak | `servo_tracking_100`, `_1000`, `_10000` |
| relock after every pilot edge moves 5 ns later, on the loop bench: a lock loss into PULL_IN at BW 8 kHz and 1 kHz, and a dropout into COAST at 8 kHz | 5 ps RMS, 25 ps peak from PILOT_LOCK on, first lock and relock | 1.94 / 1.25 / 2.24 ps RMS, 6.80 / 3.49 / 6.24 ps peak against the moved grid, PILOT_LOCK back 269 / 269 / 364 us after the step (the COAST case's pilots return 100 us after it); the first locks 1.93 to 2.22 ps RMS, 4.26 to 6.26 ps peak | `servo_relock_step`, `_step_1000`, `_coast` |
| photon-aided correction on the loop bench with the reset PHOTON_CFG, light 40 ps after the slot centre (5 ps RMS), 30 ps RMS jitter, 1% missing pilots: 128 M in-gate detections/s at BW 1 kHz (+40 and -40 ps), 128 M/s at 8 kHz, 320 M/s at 10 kHz, 1 M/s at 100 Hz, 100 k/s with batches of 64 | 5 ps RMS, 25 ps peak against the light's grid from the specification's settling time | 0.71 / 0.87, 2.57, 2.99, 0.82, 1.19 ps RMS; 1.76 / 2.28, 8.15, 11.60, 1.21, 3.32 ps peak | `servo_photon_rated`, `_rated_negative`, `_8000`, `_10000`, `_low_rate`, `_low_rate_small_batch` |
| a 2 ms gap in the light at 128 M/s, the light back 30 ps further off | no step of A above half the batch's mean residual (16 ps), A taken up | largest step 14.3 ps, A 69.97 ps against 70 | `servo_photon_light_gap` |
| 200 us pilot dropout at the top with RUN = 1 | no slot slip, lock held | lock held (LOCK_LOSS 0), no slip, 2.11 ps RMS after it | `top_pilot_dropout` |
| the photon-aided correction at the reset PHOTON_CFG, 128 M in-gate detections/s with the light 40 ps after the slot centre, closed loop from the first pilot, 30 ps RMS jitter, 1% missing pilots, BW 1 kHz / 10 kHz, from 1 ms after lock (the specification's settling time) | 5 ps RMS, 25 ps peak against the light's grid | 0.84 / 3.61 ps RMS, 2.05 / 10.41 ps peak over 92,495 / 93,485 records, LOCK_LOSS 0 | `top_photon_rated`, `top_photon_rated_bw10k` |
| relock after a 5 ns step of the pilot's path, BW 8 kHz, 30 ps RMS jitter | LOCK_LOSS and PULL_IN, then 5 ps RMS and 25 ps peak from PILOT_LOCK on, against the moved grid | LOCK_LOSS 1 and PULL_IN as specified, PILOT_LOCK back 271.4 us after the step, 2.32 ps RMS and 6.04 ps peak over the relocked run (2.49 / 6.64 ps before the step) | `top_relock_step` |
| the driver sequence from cold with 2^20 calibration hits per input | passes | passes: CAL DONE at cycle 41,645,689 (model 41,645,686), lock at 1003.8 us, 8,508 records checked, 1.68 ps RMS | `make driver-sequence` (`top_driver_sequence_full`, 788 s beside the other three) |
| acquisition hand-off on the unit, -20 / 0 / +20 ppm | | 854.9 / 853.0 / 851.5 us, frequency error -7 / +5 / +25 ppb | `acq_full_m20`, `acq_full_0`, `acq_full_p20` |
| acquired frequency against the specification's accuracy, DWELL_US 10 / 25 / 100 | every draw within the stated bound (1,700 / 600 / 100 ppb) | 326 to 373 / 104 to 133 / 26.9 ppb RMS over 40 to 100 draws each, largest 1,085 / 354 / 57.5 ppb | `acq_spread_*` |
| frame sync, pilot-aligned, 100 seeded acquisitions | 98 within 64 frames, no false lock | 100, no false lock; 100 noise-only runs never lock | `fsync_figure`, `fsync_figure_noise` |
| frame sync, all offsets, 100 seeded acquisitions | 98 within 64 frames, no false lock | 100, no false lock; 100 noise-only runs never lock | `fsync_figure_all`, `fsync_figure_all_noise` |
| frame-sync tracking at the figure light and the reset FS_TRACK (WINDOW 32, BAD 9) | no wrong-way or false slip; one-slot steps corrected within 6 windows, two-slot errors within 8 (the specification's bounds) | 2,200 one-slot steps and 2,100 two-slot steps all corrected the right way, within 4 and 5 windows; 20 steps right after locks in each mode; no false slip or lock loss in 10,000 locked frames | `fsync_steps_*`, `fsync_hold_figure` |
| frame-sync tracking at WINDOW 4 and 16 | no wrong-way or false slip | 20 of 20 steps right at each; no false slip in 2,000 and 4,000 locked frames | `fsync_slip_figure`, `fsync_slip_figure_w16`, `fsync_track_figure`, `fsync_track_figure_w16` |
| two-slot steps of the frame offset at the top, reset FS_TRACK | corrected within 8 windows, realigned records match the model | +2 and -2 at about the figure light and dense, and a step across the frame boundary: each corrected within 1 to 3 windows, every record and frame start equal to the model | `top_frame_sync_slip2*` |
| correlator surfaces against `scipy.signal.correlate` | every score equal | equal, acquisition (2,048 scores a round) and frame sync | `acq_scan_surface`, `fsync_surface_*` |
| gate stream against the reference model: every pitch, offsets, delays of both signs, commits at any point, skips, hold-off, widths, restarts, the count wrap, resets, an epoch out of reach | bit for bit | every gate, code, width and count, GATE_SKIPPED included, equal in the 18 top-level gate tests and the 28 unit tests, in both simulators (Verilator by `make coverage`) | `top_gate_*`, `gate_*` |
| OFFSET, PITCH_LOG2 and every GATE_DELAY written at random points of the period, both delay limits | no LATE, bit for bit | 112,119 gate cycles equal to the model, 2,184 switches and 4,933 gates skipped, GATE_SKIPPED equal, every input gated at both limits, no LATE, GATE_LATE never set | `top_gate_commit_random` |
| the same with GATE_MIN_GAP too, and the bound from each write | no LATE, bit for bit, no gate of an older set on the port from 51 cycles after a write's setup phase or taken after 46 | 137,259 gate cycles equal to the model, 2,206 switches and 5,643 gates skipped, GATE_SKIPPED equal in three snapshots, no LATE, the bound held for all 2,408 set changes; 223, 41 and 60 of them seen in the cycle of a first gate, one cycle before and one after it, and 186 replaced before taking effect | `top_gate_commit_any` |
| the specification's examples of a change, writes placed against the epochs | the stated skips, no LATE | OFFSET 3 to 0 at N = 4 skips 1 gate on every input; delay cuts of 468, 1,000 and 3,000 u skip 0, 1 and 2; PITCH_LOG2 8 to 2 at OFFSET 128 seen 2 cycles after slot 0 was due skips slots 0 to 76 (20 gates) on every input, and none at OFFSET 0; OFFSET 8 to 0 at N = 16 seen in the cycle of slot 0 and one cycle before skips none, one cycle after skips slot 0; GATE_SKIPPED equal in five snapshots | `top_gate_skip_examples` |
| gates under the merge's largest backlog (DEAD_TIME 2, all inputs overloaded, beyond the specification's rates) | every gate as the model predicts or counted in LATE, LATE from the stated backlog | largest backlog 64 cycles, 35,947 gates in LATE and every other gate equal to the model; first gates at the most negative delay kept up to B = 12 and LATE from B = 13, as stated (B = 13 can go either way, since the bound is not a whole cycle) | `top_gate_backlog` |
| records under the same load, RUN = 1 | every record as the record model predicts, or uncovered and counted | 13,552 records equal to the model mapped with the logged epochs, none uncovered, the 5,231 lost in the merge equal to each input's OVF_COUNT; the servo checker's timely-epoch assertion holds off while the backlog drains, as the specification states | `top_gate_backlog_records` |
| records and gates over one run from cold, RUN = 1, acquisition at -2 ppm, gates at N = 16 with delays at both limits | records against the record model, gates against the gate model | lock at 369.1 us, 10,684 records and 827,056 gate cycles equal to the models, no LATE; after lock 1.61 ps RMS (records) and 1.59 ps RMS, 3.62 ps peak over 375,296 gates against the true grid | `top_gate_loop_records` |
| gates in closed loop at both GATE_DELAY limits with the merge at full detection rate | no LATE, one gate per gated slot | no LATE, every gated slot once, 1.25 ps RMS and 2.99 ps peak against the true grid | `top_gate_closed_limits` |
| gate error against the true slot grid over 10 ms after lock, 30 ps RMS jitter, 1% missing pilots, BW 1 kHz | 5 ps RMS, 25 ps peak | 1.06 ps RMS, 6.39 ps peak over 786,722 gates in 10.07 ms (every 64th slot, inputs 3 and 4 at the two delay limits), bit for bit against the model, no LATE | `make driver-sequence` (`top_gate_tracking_10ms`, 272 s) |
| 200 us pilot dropout at the tracking conditions (BW 1 kHz, 30 ps RMS jitter, 1% missing pilots, +20 ppm), gates every 4th slot on all eight inputs | no gate lost or doubled, 5 ps RMS, 25 ps peak | none lost or doubled, no LATE, 5,072,711 gates against the true grid over 1.015 ms from lock, 0.86 ps RMS and 2.75 ps peak, HOLDOVER inside the dropout and lock held (LOCK_LOSS 0) | `make driver-sequence` (`top_gate_dropout`, 330 s) |
| the same in CI with a 50 us dropout, and 20k cycles of gates after lock | 5 ps RMS, 25 ps peak | 1.17 and 0.55 ps RMS, 1.92 and 1.71 ps peak, no gate lost or doubled, no LATE | `top_gate_dropout_short`, `top_gate_tracking_short` |
| GATES, HELD and LATE at a counter width of 8 bits | saturate, never wrap | all three saturate | `gate_saturation` |
| the gate generator left disabled | release 1.0 behaviour | ports and counts stay 0 and the records are unchanged; every release test passes unchanged | `top_gate_disabled`, `make test` |
| sifted stream against the reference model: every mode and bit source, multi-clicks dropped and squashed, slot edges, restarts, slips, commits, deltas, RUN stops, ring full, bus errors, the ring wrap, reset, random initial state, mid-frame starts | word for word, counts equal | every word, drop marker and SIFT count equal in the 22 top-level sifting tests and the 20 unit tests, in both simulators (Verilator by `make coverage`); a bus error lasting 191 frames of 256 slots and ring-full losses of 97 to 119 frames leave every surviving event in its right frame | `top_sift_*`, `sift_*` |
| sifting at the throughput load (8 x 40 Mcps Poisson, 20 ns dead time, AXI accepting 60%, B up to 1 us, 2 us stalls, 2 ms) | no event lost, duplicated or out of order, at most 0.3 words per sifted event | 600,577 events, none lost, duplicated or out of order, 0.2503 ring words per event | `top_sift_throughput` |
| sifting in closed loop from cold: calibration of the data inputs, acquisition, lock at BW_HZ 20,000, then holdovers and lock losses with DROP.unlocked set and clear | raw records in their grid slots, sifted events where the model places them, flagged groups dropped or kept as DROP says, counts equal | lock 150.1 us after START, LOCK_LOSS 2; of 9,308 groups 6,152 kept as required, 2,730 dropped while flagged and 426 at a change of state (297 of them kept); every count equal | `top_sift_closed_loop` |
| a write of each SIFT register and GATE_CFG, a snapshot, and RUN = 0 at every cycle around pulses at known port cycles | one offset explains every write of a test | commits: 688 writes fit one offset (22 cycles from the port cycle of a frame's first record to the last setup cycle that the frame takes); snapshots: 91, the SIFT counts and STATS_COUNT fit one offset, 33 taken with a group or a word open; RUN = 0: 284 runs fit one offset, IDLE first read 1 30 to 90 cycles after RUN = 0 and never before a B of the run, one writeback per run | `top_sift_commit_cycle`, `top_sift_snapshot_open`, `top_run_idle_sweep` |
| RUN written 1 again 2 to 10 cycles after RUN = 0, with an IDLE poll | one report per RUN = 0, after the run's last B, also when the next run has started | 186 runs fit one offset, each first run reported by one pointer writeback before the second RUN = 0, IDLE first read 1 32 to 90 cycles after RUN = 0 and never before a B of the run | `top_run_restart_sweep`, `dma_run_restart`, `dma_run_restart_wb` |
| RUN = 0 in mid-word with an IDLE poll and a RING_BASE write at the earliest cycles | the last word in the old ring before IDLE, nothing in the new ring | the last word's B 242 cycles after RUN = 0, IDLE first read 1 four cycles later in 730 back-to-back reads, the RING_BASE write refused 136 times and taken after the last B, nothing in the new ring | `top_sift_run_stop` |
| sifting left disabled | the release stream word for word | the release stream word for word with a drop-all map written, SIFT counts 0; every release test passes unchanged | `top_sift_disabled`, `make test` |
| decoy results against the reference model: a random table with all four classes, windows of one frame and of many, LEN below 65,536, ENABLE at RUN = 1, RUN = 0 in mid-frame and short pulses, slips, epoch restarts, holdover and lock loss, frame sync's steps and relock with QUALIFY set and clear, commits in mid-window, overrun, releases around the closing cycle, table access, sifting off, bus error, ring full, reset with an access in the first cycle after it, random initial state | every result bit for bit, with the frames each window names | every result (17 counts, FRAMES, FIRST, OVERRUN) equal to the model in the 38 top-level decoy tests, in both simulators (Verilator by `make coverage`); releases 7 before, 2 in and 5 after the closing cycle in the sweep; the stream word for word as without the counters | `top_decoy_*` |
| decoy counters and sifting at the throughput load (8 x 40 Mcps Poisson, 20 ns dead time, AXI accepting 60%, B up to 1 us, 2 us stalls, 2 ms) | counts exact, stream unchanged | 10 results equal to the model, 601,131 events, none lost or duplicated, 0.2503 ring words per event | `top_decoy_throughput` |
| decoy counters in closed loop after acquisition, QUALIFY set, frame sync off | no frame accepted without a good verdict | acquired -3,004 ppb against the pilot's -3,000, 104 whole frames in the records read and no result, as the specification requires | `top_decoy_loop_qualify` |
| ENABLE written 1 and then 0 with two DECOY_TBL_DATA writes and a read right behind, at every setup cycle from 16 before to 48 after the record that places a frame start, 8 x 40 Mcps | every access served or refused as the specification says, every result equal to the model, the checker's access rule never fires | 65 points explained by one commit cycle (24 cycles after that record), refused accesses answered in the transfer's second cycle and served ones in the fourth, table and DECOY_TBL_ADDR as the model says, every result equal | `top_decoy_enable_pulse`, `csr_decoy_commit` |
| decoy counters in closed loop from cold with QUALIFY set and frame sync locked, a one-slot marker step in the middle | windows accepted by good verdicts only, the bad window discarded, every result bit for bit | lock at 150.0 us; 10 good tracking windows and one slip realigned (replayed by the specification's rules over the records read); every result equal to the model | `top_decoy_loop_fsync` |
| FRAME_CFG.LEN committed at RUN = 1 in mid-window, also halfway through a frame of the new length and with frame offsets 1,000 and 5,000 | the window closed at that frame start, the next under the new LEN, records and results equal to the model | all four pass | `top_decoy_len_commit`, `_half`, `_offset`, `_drop` |
| RUN = 0 at every cycle around the end of runs that hold two whole frames | one result per run, the same at every distance of RUN's fall | 142 runs, every result equal to the model | `top_decoy_run_frames_sweep` |
| decoy counters left disabled (reset state) | the stream word for word as without the unit, only later by its two cycles, and every release, gate and sifting test unchanged | every other top-level test runs with the counters disabled and passes unchanged | `make test` |
| automatic switch when pilot A drops out for good, both pilots at 30 ps RMS jitter and 1% missing, BW 1 kHz, pilot B at offsets 0, random (23.4 ns), +50.8 ns and -50.9 ns (within 1 ns of +/-T_p/2) | no slot slip, LOCK_LOSS 0, 5 ps RMS and 25 ps peak over the 1 ms either side of the switch, records equal to the model. The test holds the records to the grid on which the locked run began, so the switch's step counts in them, where the specification holds them to the grid as the switch left it | one switch each (SWITCH_COUNT 1, the frame-start pilot bit changes once), LOCK_LOSS 0, no slip in the records; 2.36 / 2.43 / 2.10 / 0.99 ps RMS and 4.18 / 4.42 / 4.21 / 3.29 ps peak over the 2 ms around it | `top_p2_switch_auto_0`, `_random`, `_wrap_plus`, `_wrap_minus` |
| pilot A back and qualified, then a manual switch back | as above | 2.66 and 2.73 ps RMS, 5.20 ps peak around the automatic and the manual switch, SWITCH_COUNT 2 | `top_p2_switch_back` |
| photon-aided correction settled (light 40 ps off the gate centre), then a switch | as above | 2.55 ps RMS, 5.60 ps peak, against the light's grid | `top_p2_photon_switch` |
| a switch at the throughput load (8 x 40 Mcps, AXI accepting 60%) | as above, records equal to the model | records equal to the model, 1.63 ps RMS and 3.46 ps peak over the 31,377 records of the 0.1 ms around the switch (the CI run is that short) | `top_p2_switch_throughput` |
| a rebase at the detection load with pilot B active at D = +40 ns, by COAST | slot numbers never decrease, frame starts only where the specification puts them, records equal to the model | passes, records after the recovery on pilot B's grid at 1.00 ps RMS, 3.48 ps peak | `top_p2_rebase_coast` |
| a rebase with D = -40 ns by a lock loss (pilot B's path steps by 5 ns) | as above, and the tracking figures once PILOT_LOCK is set again | passes: slot numbers and frame starts as specified, records after the relock on pilot B's grid at 0.94 ps RMS, 4.34 ps peak | `top_p2_rebase_lock_loss` |
| both pilots lost, then pilot B alone recovers; acquisition from cold on pilot B; RESTART with pilot A dead | the tracking figures after lock, the loop on B | 1.25 / 1.41 / 1.65 ps RMS, 5.12 / 4.53 / 4.45 ps peak | `top_p2_both_lost`, `top_p2_cold_b`, `top_p2_restart_on_b` |
| standby qualification at 1% and 5% missing pilots; pilot B's offset drifting by 1 ns over the run | qualified; the offset read against its truth | both qualify; the drift run tracks at 1.07 ps RMS, 4.44 ps peak with PILOT_OFFSET_B following the truth | `top_p2_qualify_1pct`, `_5pct`, `top_p2_drift` |
| SWITCH requests stepped a cycle at a time through a pilot period, PILOT_SEL writes across switches | every request taken or refused at the next decision, no switch back | 44 requests refused once each, two hitless automatic switches under back-to-back writes | `top_p2_select_writes`, `csr_pilot` |
| the driver sequence exactly as the requirements give it (CH_MASK = 0x1FF with pilot B enabled, 2^20 hits), then PROTECT set, pilot A lost and back, and two switches over 10 ms of tracking at the tracking conditions | passes, 5 ps RMS and 25 ps peak against the grid on which the locked run began, so both switches' steps count as in the switch tests above | passes: CAL DONE at cycle 41,648,925 (model 41,648,923), lock at 1003.8 us, an automatic and a manual switch (SWITCH_COUNT 2), LOCK_LOSS 0, 2.53 ps RMS and 6.16 ps peak over 166,623 records; 1.03 and 2.53 ps RMS, 2.95 and 5.27 ps peak over the 2 ms around each switch | `make driver-sequence` (`top_p2_driver_sequence_full`, 4,053 s) |
| 10 ms of tracking at SWITCH_MISSES 4, both pilots at 30 ps RMS jitter and 1% missing, BW 1 kHz, PROTECT and AUTO set | 5 ps RMS, 25 ps peak; the switch count reported | 0 switches (SWITCH_COUNT 0), LOCK_LOSS 0, 0.85 ps RMS and 2.86 ps peak over 165,434 records | `make driver-sequence` (`top_p2_switch_misses_10ms`, 393 s) |
| records at 320 M detections/s for 2 ms with both pilots present, AXI accepting 60%, B up to 1 us, 2 us stalls | none lost, duplicated or reordered | 639,949 detections and 77 frame starts equal to the model, no drop marker | `make driver-sequence` (`top_p2_throughput`, 82 s) |
| with PILOT_SEL at reset (and pilot B off) | every earlier test unchanged | every earlier test passes unchanged | `make test` |
| synthesis at 384 MHz, slow corner, 15% (390.6 ps) held back on every path | every register path keeps 390 ps, every port meets its budget | 789,485 cells; by the synthesis estimate one register path in the gate generator's walker (`time_q[0]` to `time_q[45]`) misses by 4.6 ps (a miss, see known issues) and the worst port path, `rst_n` to `m_axi_awvalid`, keeps +2.8 ps; by the router's timing of the same netlist every register and port endpoint keeps the margin (worst +297.2 ps); no constraint gap | `make synth` (69 s) |
| gate-level test of the synthesized block, from X | passes, control outputs known after reset | `top_smoke` passes, no X on the control outputs, `gate_valid` among them | `make gls` (238 s, on the netlist of `make synth` above) |
| layout at 384 MHz, unit by unit, slow and fast corners | every net routed, no DRC, no negative setup or hold slack | all fourteen units meet: every net routed, no DRC, no constraint gap in the three units laid out again (abq_csr, abq_slot_map, abq_servo), worst setup +26.9 ps (abq_servo), worst hold +10.4 ps (abq_stats) | `make pnr` (table below) |
| each routed unit equal to its RTL | every unit proved | all fourteen proved, abq_gate_gen whole in 864 s | `make equiv` (table below) |
| proofs (merge order, no loss or duplicate; the ring never writes past the host read pointer; one whole table per event; frame-sync progress; saturation; no gate emitted twice or three in a cycle; sifting loses, duplicates and reorders no event and its queue never overflows; the decoy counters count every record and group once in its frame and a window takes whole frames only; the loop takes one pilot outcome per period, from the active pilot only, and switches only at a decision and only to a qualified standby) | decided | all nine pass: the ring by k-induction of depth 1 over the admission, AXI and report units (unbounded), merge by k-induction (36-bit times), tables unbounded, progress by k-induction of depth 4 at full size, saturation by k-induction of depth 4, the gate walker and output stage by k-induction of depth 6, the sifting group stage, packer and queue at full size by k-induction of depth 8 (the first 65,533 kept records) and PDR (the queue, unbounded), the decoy counters at small size by bounded checks of 16 cycles (counting) and 13 cycles (the judge), the second pilot's switch and standby at full width by k-induction of depth 6 and the loop's one outcome per period by k-induction of depth 20, with the loop's arithmetic and queues cut to free values | `make formal` |
| line and branch coverage of the RTL, and the cover points | 90% each, every cover point hit | 98.1% of lines (1644/1676), 97.9% of branches (2077/2122) and 216 of 216 cover bins, with the unreachable default arms marked in the RTL by metacomments instead of by line number | `make coverage` (in the last .ci/run) |
| mutants (deliberate test bugs) | 30, every one killed or at most two proved equivalent; each later feature's own drawn in addition | 59 rows: the 30 of release 1.0 (28 killed, 2 proved equivalent by Yosys and waived), 8 in the gate generator, all killed, 6 in the sifting unit, 5 killed and 1 proved equivalent and waived, 6 in the decoy counters, 5 killed and 1 proved equivalent and waived (see known issues), 6 for the second pilot (two each in the acquisition, the calibration's histograms and the servo), all killed, and 3 for the servo's lock rule and photon weight (the settle condition, the weight's bound and its bandwidth sum), all killed. m011 is caught by `top_smoke` (see known issues) | `make mutants` (55 killed and 4 waived in the last .ci/run) |

Layout figures, from `make pnr` (one `make pnr-unit UNIT=<unit>` each,
ASAP7 at 384 MHz, setup at the slow corner WC and hold at the fast
corner BC) and `make equiv` (one `make equiv-unit UNIT=<unit>` each,
with no reset named; the checker's own time). Cells are counted after
synthesis, and a layout run includes its synthesis. abq_csr,
abq_slot_map and abq_servo were laid out again from their final RTL,
with the settled-lock rule, the photon correction's bandwidth weight and
the slot map's stream position, under the constraint-gap check.
abq_stats, abq_merge, abq_pilot_acq and
abq_tdc_cal were laid out from their final RTL with ten inputs
(abq_stats, abq_merge, abq_pilot_acq and abq_tdc_cal on the second
pilot's own lines of work, whose unit files equal the final ones).
abq_frame_sync, abq_dma, abq_decoy and abq_sift were laid out from their
final RTL before the package grew to ten inputs, and abq_gate_gen from its final
RTL on its own line of work, whose constraints still held a line, since
removed, that gave a path from a unit's input straight to its output a
tenth of the period beyond the two port budgets. abq_timebase and
abq_tdc_fe were laid out from earlier copies of rtl/. In each of these
copies every file of the unit is the same as now but the shared package
and interfaces, which have since gained definitions such as the tenth
input (build/units/<unit>.rtl.commit records the commit and the
uncommitted files). abq_csr's core is laid out at 35% utilization, the
others at 40%, because the register file's ports with the second
pilot's registers outnumber the pin positions of a core at 40%. The
layouts ran one to three at a time beside simulations on a shared
machine, so the run times are rough.

| Unit | Cells | Setup slack WC | Hold slack BC | DRC, unrouted nets | Layout run | Equivalence |
|---|---|---|---|---|---|---|
| abq_timebase | 287 | +707.8 ps | +28.8 ps | 0, 0 | 146 s | proved (1 s) |
| abq_tdc_fe | 1,394 | +1056.8 ps | +24.1 ps | 0, 0 | 120 s | proved (8 s) |
| abq_sift | 8,294 | +728.1 ps | +21.4 ps | 0, 0 | 339 s | proved (11 s) |
| abq_csr | 16,293 | +441.0 ps | +17.7 ps | 0, 0 | 85 s | proved (11 s) |
| abq_decoy | 18,655 | +286.5 ps | +16.4 ps | 0, 0 | 202 s | proved (8 s) |
| abq_slot_map | 21,890 | +488.7 ps | +13.5 ps | 0, 0 | 83 s | proved (18 s) |
| abq_dma | 22,511 | +48.2 ps | +20.4 ps | 0, 0 | 603 s | proved (89 s) |
| abq_servo | 42,567 | +26.9 ps | +22.4 ps | 0, 0 | 100 s | proved (30 s) |
| abq_stats | 66,085 | +739.7 ps | +10.4 ps | 0, 0 | 483 s | proved (77 s) |
| abq_merge | 94,183 | +97.1 ps | +37.5 ps | 0, 0 | 718 s | proved (146 s) |
| abq_frame_sync | 84,870 | +70.1 ps | +18.0 ps | 0, 0 | 2435 s | proved (306 s) |
| abq_gate_gen | 89,684 | +73.5 ps | +16.3 ps | 0, 0 | about 2,400 s | proved (864 s) |
| abq_pilot_acq | 109,813 | +117.3 ps | +19.1 ps | 0, 0 | not recorded | proved (524 s) |
| abq_tdc_cal | 216,776 | +174.8 ps | +19.9 ps | 0, 0 | 1469 s | proved (128 s) |

The worst setup path of abq_frame_sync used to run from FS_TRACK's
WINDOW through the MIN_PEAK x WINDOW multiply to the tracking threshold
(+8.5 ps, +45.0 ps before the verdict output was added). The threshold
is now multiplied in the decision cycle from registered copies of the
two settings, and the worst path (+70.1 ps) runs from OFFSET_ACTIVE to
the offset that a slip arms. abq_dma's worst path runs from RING_RD to
the admission's free-space difference. The first layout of abq_decoy
missed setup by 53.1 ps and 42.1 ps on two paths from its input port
straight to the register file's status (the run state to the busy
output, the committed ENABLE to COUNTING), which the port budgets leave
no time for. The register file now takes COUNTING and the run state
from the slot map's output flops and only the run state inside the unit
from the unit's own flops, with the cycles unchanged, and the second
layout meets. The first layout
of abq_csr with the decoy bank missed by 171.7 ps on a path from the
APB address to the slot map's DECOY write pulse, which is now
registered.

The calibration unit's first layout missed setup by 68.6 ps on a path
with no register, from the front ends' busy through the calibration to
the register file's skew guard. The calibration now registers its part
of that status and the register file its merge part, which keeps the
status one cycle old as before, and the second layout meets. The first
layout of abq_frame_sync likewise missed by 58.5 ps on a path from
ENABLE to the loss pulse, which now leaves from a flop. The gate
generator's commit rule doubled the unit, and its first layout then
missed setup by 53.2 ps on the path from the GATE_HOLDOFF setting to the
end of a new hit's hold-off window. The compares now add the setting
last, and the start builds its slot product from base-4 digits; the
second layout meets. The first layout of abq_sift missed by 99.0 ps on
its pass-through, a path from input to output that the port budgets
leave no time for, and met once that path got its tenth of the period.

The servo's equivalence check used to give no answer. Its spread
multipliers registered every carry chunk down each row, although a
chunk's carry is zero once the chunk is added and nothing reads it
again, and synthesis removed about 1,000 such constant bits. The rows
now keep only the carries still to be added, and the check proves the
servo. Register polarity alone did not help: the old RTL with polarity
kept still gave no answer after 30 minutes. Synthesis still removes 229
constant register bits of the servo. None is dead, since each is loaded
and read, but always with the same value (36 bits of the open-loop
bundle, 80 compressor carries and 39 bits of the multipliers' piece
products and rows, the zero low words of the frequency limits, and 10
bits that never leave their reset value). Keeping register polarity puts
an inverter behind many flip-flops, because ASAP7's flip-flops have only
an inverted output, and setup slack fell in most units (abq_dma from
+58.3 to +26.6 ps).

## Known issues

- `make synth` misses the 15% margin by its synthesis estimate (listed
  as a miss after two runs). The last run misses by 4.6 ps on one
  register path in the gate generator's walker (`time_q[0]` to
  `time_q[45]`, input 2), a unit this work did not change, and the port
  paths from `rst_n` meet (`m_axi_awvalid` +2.8 ps). The run before
  missed by 46.1 ps from `rst_n` to `pslverr` and by 27.4 ps in the gate
  generator's start, so the estimate moves by tens of picoseconds
  between runs of nearly the same RTL. The router's timing of the same
  netlist keeps the margin on every endpoint (worst +297.2 ps), and
  every unit's own layout meets. The `rst_n` port paths come from the
  outputs that the reset gates in the same cycle (`m_axi_awvalid`,
  `m_axi_wvalid`, `m_axi_bready`, `pslverr`, `pready`). They cannot be
  shortened in the RTL: a synchronous reset changes no flop until the
  edge that ends its first cycle, so in that cycle only the `rst_n`
  port knows of the reset, and a registered copy would show the old
  state in the first cycle after a one-cycle reset, which the
  specification excludes.
- abq_frame_sync's layout keeps +70.1 ps of setup slack, on the path
  from the slot map's OFFSET_ACTIVE input to the offset that a slip
  arms. About 600 ps of that path are hold buffers, which the router
  adds to meet the 52 ps hold budget of the unit's inputs.
- UNCOVERED reads 0 in every decoy result, because an uncovered record
  carries the unlocked flag and so makes its frame not whole. The count
  is kept as the plan asks.
- The decoy counters' unit bench checks against a reading of the
  specification made with the RTL and is no independent check. The
  top-level decoy tests use the reference model, written from the
  specification without reading the RTL. Their proof is bounded: 16 cycles for the
  counting and 13 for the judge, because the judge's part grows hard for
  the solver beyond that.
- Gaps in the top-level decoy tests: a LEN commit in mid-window runs
  only in open loop with frame sync off and no offset armed in the run,
  always between 4,096 and 8,192, and a LEN taken while RUN = 0 after
  epoch 0 is not modelled at the top level (`top_decoy_fsync_commit`
  rewrites FRAME_CFG with its own value). In closed loop with QUALIFY
  set and frame sync locked (`top_decoy_loop_fsync`), the marker step is
  caught as a slip in its first window, so frame sync never loses lock
  and reacquires there; the check replays tracking by the specification's
  rules over the records the host read, since frame sync's verdicts do
  not show in the records, and it does not model the acquisition scan
  or FS_STAT and FS_PEAK. The closing cycle of a window is pinned
  exactly only by the release sweep (`top_decoy_release_close`), while
  the interrupt checks allow about 300 cycles around a close at a frame
  start and 87 at a run end.
- A DECOY_TBL_DATA access is refused while ENABLE as written is set or
  was set in the cycle before, or COUNTING is set, which covers a commit
  of ENABLE = 1 still on its way to the counters. The rule is a little
  wider than needed: an access set up right after a write of ENABLE = 0
  is refused even when no commit of 1 took place.
- The decoy judge takes each frame 8 cycles after its closing frame
  start, which assumes that the sifting unit's tap marks a frame start
  3 cycles after the decoy counters send it and that frame sync's verdict
  comes by then (it comes after 6). The checker asserts both
  (``queue_no_underflow``, ``verdict_in_time``). The class lookup's
  address goes from the unit's input port straight to the macros,
  inside the input budget, which the unit's layout meets.
- The specification gives no cycle count from a record's port cycle to
  the slot map's output, nor the cycle in which the slot map's run state
  falls after a RUN = 0 write, so the commit cycle, the take of a
  snapshot and the fall of RUN are pinned only by the sweep tests, which
  measure each against one offset (`top_sift_commit_cycle`,
  `top_sift_snapshot_open`, `top_run_idle_sweep`), and the decoy model
  allows 32 cycles for the fall.
- The sifting unit's own testbench checks against a model written with
  the RTL, so it is no independent check. The top-level sifting tests use
  the reference model. The closed-loop sifting test knows a record's
  unlocked flag only from the servo states of the frame starts around
  it, so groups at a change of state may be kept or dropped.
- The gate generator stops its gates when the epoch in use lies more
  than 1,024 cycles from the count (the specification's reach limit),
  half of what its 46-bit times allow. The servo keeps its epochs far
  closer, so only a broken epoch stream meets the limit.
- Beyond the specification's rates (DEAD_TIME 2 and bursts of 100 M and
  180 M detections/s per input in `top_gate_backlog` and
  `top_gate_backlog_records`) the merge backlog reaches 64 cycles and
  the watermark can run more than 1.5 pilot periods past the newest
  epoch while it drains. The servo checker's timely-epoch assertion
  holds off for two pilot periods after a backlog above 13 cycles, and
  the specification states the behaviour there: each record is exact or
  uncovered and counted (none was uncovered in the test, and the 5,231
  records the merge lost equal each input's OVF_COUNT).
- The 10 ms gate run gates every 64th slot on two inputs (the two delay
  limits); dense gating on all inputs is run over the 200 us dropout.
- The DMA's checker follows each run end in words taken and words
  answered, independently of the report unit's flags, but it reads the
  report unit's own report, due and writeback signals. After a bus error
  it checks only that some report follows the release, and no proof
  covers the run-end rule. When every burst of a run already had its B
  at the fall of the run state, the report and IDLE now come 3 cycles
  later than before.
- Mutants m043 (sifting) and m050 (decoy counters) widen the declaration
  of a stage's two record words, which changes nothing, and Yosys proves
  each equivalent. They are waived beyond the two that the 30 release
  rows may have; the limit is kept for those 30 rows. Mutant m011 (the
  open-loop epoch generator) is now caught by `slot_stress`, since the
  slot bench's random test at its seed draws a run in which the epochs
  the bench follows hide it.
- The ring proof (`formal/dma_ring.sby`) fixes the ring from reset, so
  a change of ring is not covered, and it leaves out record data, the
  packer and the buffer banks. Its cover run reaches a full ring and a
  rewind past RING_WR after a bus error in 20 cycles, but no wrap.
- Timing across unit borders is checked by no layout beyond the port
  budgets of syn/abq_unit.sdc (half the period each way, 2% of the
  period for hold on both sides), which leave out clock skew between
  units. Six units (abq_stats, abq_frame_sync, abq_merge,
  abq_gate_gen, abq_pilot_acq, abq_tdc_cal) are past the 40,000 cells
  at which the flow should take them at reduced sizes; they were laid
  out whole, and each layout proved equal to its RTL.
  Every equivalence proof compares the RAM macros at their pins only.
- `acq_short_p18p8` fails in Verilator only: its bench bound of 250 ppb
  is tighter than the specification's accuracy for a 10 us dwell
  (450 ppb RMS, 1,700 ppb bound), and a 10 us dwell gives this offset a
  spread of about 190 ppb, so the bound fails on about one draw in five.
  Verilator's draw gives -350 ppb and the simulator's +45 ppb, both
  within the stated bound. The stated accuracy comes from a Monte Carlo
  model of the estimator (dv/acq/acq_accuracy.py), rounded up, and the
  design measures 5% to 18% better than it at 10 and 25 us.
- With FS_TRACK at its reset values (WINDOW 32, BAD 9) a marker that is
  gone for good drops LOCKED only after at least 288 frames (about
  7.5 ms at LEN 65,536). A BAD of 9 is what lets a step's slip come
  before the bad windows drop lock. The per-window figures in
  doc/architecture.rst come from a Monte Carlo model of the rule that is
  not kept in the project; the `fsync_steps_*` and `fsync_hold_figure`
  tests check the stated bounds by simulation. The top-level two-slot
  tests (`top_frame_sync_slip2*`) run at the reset values and always
  slip by two at once; a two-slot error corrected in two one-slot steps
  is made only on the unit bench.
- The merge proof holds by induction for the first 2^22 cycles after
  reset, because it cuts times to 36 bits; doc/architecture.rst lists
  what the cut leaves out (the 48 and 60-bit wraps, times 2^34 u or more
  apart, time-base loads, ready low two cycles running, mid-run resets).
  It takes about 9 minutes of CI's run.
- The last dry run of .ci/run, from a fresh clone with an empty HOME and
  CI=true on 8 cores, took 23.1 minutes (1,384 s) and passed: lint,
  elab and all nine proofs clean, `make test` 514 passed, `make
  coverage` 512 passed and 2 known failures in Verilator, and `make
  mutants` 55 killed and 4 waived. It ran on the final tree but for the
  README. A machine of 2 cores would take several times as long.
- The stats residual histograms take one bin per cycle for each input,
  so an input loses updates only where its cycles with two records on
  two bins outnumber its cycles with none by 31 (counted in
  STATS_HIST_DROP, HIST_DROP cause). Each bank is two single-port RAMs
  with a live-copy bit per bin, which doubles the unit's macros (32 of
  256 x 32). The top-level test `top_stats_dead2` passes on the old
  two-cycle queue too, because one input cannot reach the stats unit
  fast enough from the ports to fill it; the unit tests `stats_paced`
  and `stats_same_bin` fail on the old queue. The new read-modify-write
  is checked by the unit tests, its checker and the equivalence of its
  layout, and has had no second design review.
- FS_TEST's reset RATIO (0x20) suits pilot-aligned mode. All-offsets
  mode meets its figure at RATIO 0x12, which firmware must write.
- A dense frame-sync histogram (dark counts near 10^-3 per slot) slows
  the all-offsets scan back towards 266,240 cycles, and FRAMES must
  then cover ACCUMULATE plus the scan, as the specification says.
- A detection tied with the first pilot is covered by epoch 0 only
  while at most one merge hold falls between them; the specification
  states the window in clock cycles (`slot_first_tie_gap2`).
- In the DMA's error state DMA_STAT.IDLE reads 1 once every B is back
  (within 10 cycles), although a report, a writeback and the drop marker
  may still be owed for after the release. The specification says so,
  and firmware must not read IDLE there as "nothing owed". The
  top-level IDLE checks allow two cycles either side of each read.
- A CH_STAT poll that starts less than one cycle after the CH_EN write
  that cleared the input ends can read IDLE set while the last hit that
  write let in is still in flight. The SKEW write that follows is then
  refused with PSLVERR and the skew is unchanged; the specification
  asks firmware to wait that cycle. `top_ch_stat_idle` decides no
  access within 400 cycles of a frame boundary, because the
  specification gives no cycles for the slot map's holds there.
- `tdc_accuracy` measures its ten lines with 70,000 hits per input
  after the swap, with bubbles off. The rates over many lines come from
  the model (`make inl`), and ten runs of the unit bench show that the
  RTL builds the model's tables entry for entry.
- \|INL\| after 2^20 calibration hits misses 4 ps on some lines (a
  missed target). The table is the specification's formula, and its
  cumulative count has an error of 2048 / sqrt(H) u RMS at mid-line
  (1.3 ps at H = 2^20), so against the true times with only D_0 taken
  out some code lies more than 4 ps off on 1.67% of lines (1,672 of
  100,000 model lines, worst 6.36 ps). About one ten-input calibration
  in six then has such an input. With each line's mean error also
  taken out, as `tdc_accuracy` measures, 1 line in 100,000 passes 4 ps
  (4.07 ps). No table built from 2^20 hits can remove the counting
  error. Rounding the build instead of the floor would take out a bias
  of half a unit (0.32 ps) and lower the rate only to about 1.3%. With
  HITS_LOG2 = 22 every one of the 100,000 lines stays within
  3.35 ps (`dv/model/inl.py --hits-log2 22`), at four times the
  calibration time.
- The RMS timestamp error is more than 1 ps above the quantization
  bound on 11 of the 100,000 model lines (0.011%, worst 1.30 ps), the
  lines whose mean error is largest. That error is a constant offset,
  and about each line's mean the RMS stays within 0.36 ps of the
  bound.
- Verilator counts no line inside a function that leaves by `return`, so
  a few such lines stay counted as misses (doc/test_plan.rst lists them).
- The relock test polls PILOT_LOCK for up to 650 us after the step,
  which is the run's length and not a bound of the specification, which
  gives none.
- A phase step of the pilot path loses lock into PULL_IN only when
  LOCK_N consecutive pilots come outside LOCK_WIN. A pilot missing among
  them enters HOLDOVER, where the stepped pilots count as misses, so the
  loop stays in HOLDOVER (PILOT_LOCK set, records flagged unlocked) for
  HOLDOVER_PILOTS pilots, about 420 us at the reset 4096, and then
  recovers through COAST. This is as specified; `servo_relock_step` runs
  with no missing pilots to take the LOCK_N path.
- The settle condition of the lock rule waits for three windows of 256
  pilots (79 us), so at BW_HZ above about 14 kHz, where the pull-in
  hold is shorter, lock comes later than the hold alone would give
  (about cycle 38,240 instead of before 31,000 at 20 kHz in the gate
  cases, whose post-lock steps moved 12,000 cycles later). At 30 ps
  RMS of pilot jitter a window passes the reset SETTLE_LIMIT of 7.6 ps
  with four standard deviations to spare, but far noisier pilots need a
  larger limit.
- Mutant m011 (the epoch generator advances only at the first epoch)
  survives `slot_stress`, the test its row named. There it showed only
  as a wrong mapped slot, and the slot map now forms the mapped slot
  from stream positions and the frame start's origin, so every record of
  that short run comes out as the model predicts. Its row now names
  `top_smoke`, which fails on it. No slot bench test runs long enough in
  open loop to see the epochs stop.
- `dma_reset_one_cycle` fails in Verilator only (listed in
  dv/known_failures.txt): about 5,800 records sent after the reset are
  counted as ring drops, with no drop marker and none written to the
  ring. `dma_reset`, with its three-cycle reset, ends the same way in
  the simulator at seeds 15 and 32 (not the listed seed). The loss is
  not tied to the reset's length, and whether the DMA or the bench's
  memory model is at fault has not been found.
- The specification does not say how frame sync's acquisition histogram
  counts a detection whose mapped slot is not below the LEN taken at
  its clear, which can happen after a LEN taken while RUN = 0, before
  the old numbering's boundary. No test runs frame sync across such a
  change.
- The servo bench checks that phi follows Kp/Ki times the change in F
  (no wind-up) only from BW_HZ 8,000 up, because below that the gear
  changes Kp/Ki after lock. Wind-up of phi below 8 kHz is therefore not
  checked on the bench.
- Gaps in the second pilot's top-level tests: they run frame sync off,
  so "no slip" is judged from the records' grid positions (a slip shows
  as a whole slot) and not by frame sync; the rebases run with D = +40
  ns by COAST and -40 ns by a lock loss, not the other two pairings; a
  SWITCH refused while the loop is neither LOCKED nor HOLDOVER runs only
  on the servo and register benches; `top_p2_drift` checks the offset
  reads and tracking and makes no switch under drift; the model allows
  a window of 440 cycles in which an automatic switch may land.
- Against the grid on which a locked run began, the steps of successive
  switches add up, about sqrt(n) times one step after n switches (the
  specification's estimate under The standby), so with two or more
  switches at BW_HZ 8,000 to 10,000 the RMS over a run can pass 5 ps.
  The specification therefore holds the tracking figures across a switch
  against the grid as the switch left it, with the same K. The top-level
  tests hold the records to the first grid, which differs from it by the
  switches' steps, and they run only at BW_HZ 1000 with at most two
  switches. No test in the tree runs switches at high bandwidth or holds
  the records to the grid as each switch left it.
- The specification's estimate of one switch's step adds the standby's
  own error and the epochs' noise in full at BW_HZ 100 and 1000 (about
  1.5 and 2 ps RMS) but as a root sum of squares at 10,000 (about
  3 ps RMS, where the full sum is 3.8 ps). No test measures the step of
  a single switch, so the estimate is not checked.
- The standby's average lags a drifting offset by about
  r x 2^AVG_LOG2 for a drift of r per period (stated in the
  specification), so a switch under fast drift steps the grid by that
  lag (8.7 ps for 1 ns in 3 ms at AVG_LOG2 = 8).
- LOCK_WIN_MAX (16,384 u) leaves 1.6 cycles for queued events between
  the latest decision and the bundle's deadline, which a noisy pilot
  input with a full queue can use up. The standby's events now move the
  decision cycle (never the epochs' values). A jump of the photon
  offset larger than LOCK_WIN can cause an automatic switch, because a
  standby seeded with the new offset still fits while the active pilot
  does not.
- The switch proof (`formal/pilot_switch.sby`) covers control only: the
  loop's arithmetic and the detectors' queues are cut to free values,
  the settings are held constant, and the register file's extra stage
  for PILOT_SEL is outside it. It closes by k-induction (the switch and
  standby at depth 6, one outcome per period at depth 20).
- The servo's unit bench checks the second pilot against a reading of
  the specification made with the RTL. The independent check is the
  top-level tests against the reference model.
- A block whose second pilot port is unused leaves CH_EN bit 9 at its
  reset value 0. Firmware that uses pilot B must set it before the
  calibration, or CH_MASK bit 8 calibrates pilot A alone and pilot B
  keeps the table it had.
- Found by reading the servo's gain unit, not tested: a gear change
  while a gain calculation runs replaces the bandwidth of that
  calculation, so its Ki can come from the new bandwidth while its Kp
  came from the old one. The loop uses that mixed pair for about 70
  cycles until the pending calculation replaces it. The specification
  does not say whether the pair must match.
