# Abaco-QKD

Abaco-QKD is a photon-timing and synchronization receiver for
discrete-variable QKD, written in SystemVerilog for one 384 MHz clock on
ASAP7. It time-stamps eight SNSPD inputs and a classical pilot through
external delay lines, recovers the transmitter's slot grid from the
pilot, numbers slots and frames, and writes one 64-bit record per
detection into a host ring over AXI4.

```
 lat_therm[9] x 192, lat_hit[9]
        |
  abq_tdc_fe x9 --> abq_tdc_cal --> abq_merge ==2 lanes + watermark==> abq_slot_map ==records==> abq_dma --> AXI4 write
  (ones count)      (tables,        (time order)    |         ^           |   ^   |                 |
        ^            code density)                  |         | epochs    |   |   +--> abq_stats    +--> irq
        | count           ^                         v         |           |   | offsets
  abq_timebase            +--- out-of-gate codes    abq_pilot_acq --> abq_servo --> dco_word, dco_strobe
                                                                 abq_frame_sync
  APB4 --> abq_csr (registers, shadow and commit, interrupt) --> every unit
```

The specification is [doc/interface.rst](doc/interface.rst): ports,
registers, record formats and every rule needed to predict the records.
[doc/architecture.rst](doc/architecture.rst) explains the units and
[doc/design_review.rst](doc/design_review.rst) keeps the review findings
with the tests that cover them. Firmware uses
[sw/abq_regs.h](sw/abq_regs.h).

## Features

- Nine front ends with two-flop capture, a bubble-tolerant ones count
  over 192 taps and the 48-bit coarse count with preload.
- Two calibration table banks per input with hitless swap, per-input
  skew and the dead-time mask on full-resolution times.
- Code-density calibration runs with 192-bin histograms, a one-pass
  table build, span detection and background recalibration.
- A merge of nine streams onto two lanes in global time order, with a
  watermark and counted overflow.
- Pilot acquisition over +/-25 ppm in seven coarse passes and a final
  pass that measures the frequency from phase drift, with a 16-tap
  correlator and parabolic interpolation.
- A type-2 servo with pull-in gear, lock detector, holdover, coasting,
  photon-aided correction and the DCO word, or open-loop epochs from a
  programmed slot period.
- Slot mapping on two lanes, frame numbering, frame-start records,
  armed offsets with realignment and configuration committed at the
  frame start.
- Frame sync with a 65,536-bin slot histogram, a 16-lane correlator in
  pilot-aligned or all-offsets mode, slip correction and reacquisition.
- Statistics: counts, gate efficiency, residual-phase histograms and an
  atomic snapshot.
- The record DMA: admission against ring space, 16-beat bursts with up
  to 16 outstanding, moderated reporting with optional pointer
  writeback, drop markers and bus-error recovery without reset.

## Using it

```
make lint test elab mutants     # what CI runs (.ci/run)
make formal                     # SymbiYosys proofs
make synth                      # full-size synthesis and timing
make pnr                        # place and route
```

`make test TESTS=<pattern>` runs a subset, and `SIM=verilator` runs the
same tests in Verilator. [tools/README.rst](tools/README.rst) says which
tool runs each step and its version. Test inputs that the project writes
are in dv/tests/cases/, the reference model is dv/model/, and the
deliberate test bugs of `make mutants` are listed in
dv/mutants/mutants.tsv.

## Measured results

Each figure but the last three comes from a test of `make test`, which
prints it in the test's log under build/test/. `make coverage` runs the
same 185 tests in Verilator, where they pass alike.

| Figure | Target | Measured | Test |
|---|---|---|---|
| records at 320 M detections/s for 2 ms, AXI accepting 60%, B up to 1 us, 2 us stalls | none lost, duplicated or reordered | 640,069 of 640,069, in order, 320.0 M records/s | `top_throughput` |
| \|INL\| after 2^20 hits per input | 4 ps | 2.05 ps | `tdc_accuracy` |
| RMS timestamp error against the quantization bound | within 1 ps | 5.36 ps against 5.00 ps | `tdc_accuracy` |
| acquisition hand-off from cold, -20 to +20 ppm | within the 1.5 ms lock budget | 854 to 868 us, frequency error 4 to 23 ppb | `acq_full_*` |
| servo lock after the hand-off or first pilot | | 113 to 141 us | `servo_tracking_*` |
| slot-phase error over 10 ms, 30 ps RMS jitter, 1% missing pilots, BW 100 Hz / 1 kHz / 10 kHz | 5 ps RMS, 25 ps peak | 0.51 / 0.81 / 2.63 ps RMS, 2.98 / 2.85 / 9.95 ps peak | `servo_tracking_100`, `_1000`, `_10000` |
| 200 us pilot dropout with noise pulses | no slot slip, lock held | no slip, lock held, noise counted | `servo_dropout` |
| frame sync, pilot-aligned, 100 seeded acquisitions | 98 within 64 frames, no false lock | 100, no false lock | `fsync_figure` |
| frame sync, all offsets, 100 seeded acquisitions | 98 within 64 frames, no false lock | 2, no false lock (a known miss) | `fsync_figure_all` |
| mutants | 30, at most two waived | 28 killed, 2 waived as equivalent | `make mutants` |
| line and branch coverage of the RTL | 90% each | 86.0% of lines, 83.7% of branches | `make coverage` |
| synthesis at 384 MHz, slow corner | no negative slack | +70 ps by the router's timing, -77 ps by the synthesis estimate | `make synth` |

## Known issues

- All-offsets frame sync misses its figure: 2 of 100 acquisitions end
  within 64 frames (`fsync_figure_all`, target 98). One full scan takes
  26 frames, so only 37 frames of counts are left for the decision. The
  design review expected this, and the test is listed as a known
  failure.
- `top_driver_sequence` follows the driver sequence exactly and fails.
  Its calibration run asks for 2^20 hits per input, about 26 ms of
  photons at 40 Mcps, which is far past a CI run, so CAL_STAT DONE never
  rises in it. `top_driver_sequence_open_loop` runs the same sequence
  without the two waits and passes.
- Lock within 1.5 ms from cold is measured in two parts, acquisition
  (`acq_full_*`) and servo lock after a hand-off (`servo_lock_handoff_*`),
  not in one top-level run.
- The accuracy figures use 70,000 hits per input after the swap, with
  bubbles off. The RMS figure uses 0.36 of the 1 ps allowed in Poppy and
  0.77 ps in Verilator on the same seed.
- The ring proof (`formal/dma_ring.sby`, a 16-beat buffer, two bursts
  outstanding, rings of one to three 256-byte blocks) is not finished.
  Its bounded task passes to depth 20, which covers about 12 cycles of
  traffic and never reaches a full ring or a wrap. Its unbounded task
  (abc pdr) timed out after 30 minutes, so `make formal` fails on it. The frame-sync progress proof is bounded
  (depth 24), and the unbounded one did not converge in 10 minutes. The servo saturation proof passes.
  `make formal` is not part of CI yet.
- Coverage misses its target: 86.0% of RTL lines and 83.7% of branches
  against 90% each (`make coverage`), with no exclusions yet. The test
  plan's cover points are not written. Every unit now runs at the top
  level, but coverage and formal are not yet part of CI: coverage misses
  its figure, the ring proof has no decided result, and the full
  coverage run takes about 17 minutes on 8 cores.
- `make synth` takes the whole block to 537,518 cells (160,979 um^2,
  with 51 macros). The router's timing of that netlist meets 2.604 ns
  with +70 ps worst setup slack, but the synthesis tool's own estimate
  shows one slot-map path (a 60-bit subtraction of the epoch) 77 ps
  short. `make pnr` was last run on an earlier build of the block (front
  ends, merge, slot map and DMA at 313,555 cells: +167 ps setup and
  +10 ps hold slack after routing, no DRC), not on the full block, which
  is past the 40,000 cells where the flow should be taken unit by unit.
  The equivalence check and the gate-level test of the release list are
  not set up.
- The synthesis tool warns that the 192-entry table arrays can be read
  past their end. The lookup and window never address beyond 191.
- A skew lowered while its input has events in flight can put a later
  event of that input before an earlier one, because a per-input FIFO
  cannot reorder. The specification has firmware change skews with the
  inputs disabled; the calibration unit does not yet refuse the
  negative gap.
- The merge proof (`formal/merge.sby`, structure, order, no duplicate
  and no loss by induction at three inputs and 8-entry FIFOs) cuts times
  to 36 bits and holds for the first 2^22 cycles after reset. It takes
  about 10 minutes with five solvers and is not part of CI.
- Histogram update queues in stats and frame sync drop an update only if
  they overflow, which the tests never reach; only an assertion reports
  it, with no counter.
- A detection tied exactly with the first pilot's time but more than one
  lane cycle ahead of it is left uncovered by epoch 0.
