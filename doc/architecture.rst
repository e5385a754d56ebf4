Abaco-QKD architecture
======================

The receiver is one synchronous block on a 384 MHz clock. Detections
enter as thermometer snapshots from nine external delay lines, become
60-bit timestamps, are merged into two lanes in time order, mapped onto
the transmitter's slot grid and written to host memory as 64-bit
records. A servo recovers the slot grid from the pilot input, and frame
sync finds the frame offset from marker slots. doc/interface.rst gives
the exact rules, and this page explains how the units meet them.

Data flow
---------

::

   lat_therm[9], lat_hit[9]
        |
   abq_tdc_fe x9 ---raw---> abq_tdc_cal ---timed x9---> abq_merge
   (capture, ones count)    (tables, lookup, dead time)    |
        ^                          ^                       | 2 lanes + watermark
        | count                    | background samples    v
   abq_timebase                    +---------------- abq_slot_map <--- epochs --- abq_servo
                                                       |     ^                     ^  |
                                   residuals ----------+     | offsets             |  +--> dco_word
                                                       |  abq_frame_sync           |
                                                       v                           |
                                                    records --> abq_dma --> AXI4   |
                                                                                   |
                                         lanes (pilot events, watermark) ----------+
   APB4 --> abq_csr --> every unit, irq

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Unit
     - Job
     - Rate
   * - abq_tdc_fe (x9)
     - two-flop capture, ones count, coarse count, 2-cycle floor
     - one hit per 2 cycles per input
   * - abq_timebase
     - 48-bit coarse count with preload
     -
   * - abq_tdc_cal
     - table banks, nine lookups, skew, dead-time mask and gap, the
       code-density run and background recalibration
     - nine lookups per cycle
   * - abq_merge
     - per-input FIFOs, two oldest eligible events per cycle, watermark,
       overflow counts
     - 2 events per cycle
   * - abq_pilot_acq
     - eight hypothesis histograms per pass, correlator scan, peak test,
       interpolation, hand-off
     - one pilot event per 2 cycles
   * - abq_servo
     - epochs, reciprocal, PI loop, lock, holdover, photon offset, DCO
       word
     - one epoch per pilot period
   * - abq_slot_map
     - slot, phase, flags, frame numbering, frame starts, offsets,
       commit
     - 2 events per cycle
   * - abq_frame_sync
     - slot histogram, 16-lane correlator, contrast test, tracking and
       slips
     - 2 records per cycle in
   * - abq_stats
     - counts, gate efficiency, residual histograms, snapshot
     - 2 records per cycle in
   * - abq_dma
     - admission, buffer, bursts, ring, reporting, errors
     - 2 record words per cycle in
   * - abq_csr
     - APB4 registers, commands, counters, interrupt
     -

Units are joined by SystemVerilog interfaces with modports, and the
shared types live in abq_pkg. The top has flat ports. RAMs sit behind
abq_ram_sp and abq_ram_1r1w, which use a behavioural array up to 4,096
bits and an ASAP7 macro above it. Synchronizers sit behind abq_sync.

Front end and lookup
--------------------

Each front end registers its snapshot twice through abq_sync and counts
the ones in a pipeline. A count is a sum, so a bubble near the
transition moves the code by at most the number of flipped bits instead
of breaking a priority encoder. The time-base count of the port cycle
travels with the hit, so every front end has the same fixed latency.

The calibration unit holds two 192-entry table banks per input. Nine
lookups run in parallel, one read per event, and an event always reads
the bank that is active in its read cycle. That makes "one event, one
whole table" a property of the read itself, and a swap between any two
events is safe. The timestamp subtraction may borrow from the coarse
count. We apply the dead-time mask after it, on full-resolution times,
because a mask in whole cycles would drop hits only from part of the
coarse period and bias calibration.

Merge and the watermark
-----------------------

The front ends and the lookup have one fixed latency, so every event
still to come is later than a bound B that follows the newest capture
count. B uses the most negative skew the register allows, so any skew
setting keeps the order across inputs. Within one input the FIFO cannot
reorder, so a skew lowered while that input has events in flight could
put a later event before an earlier one, and firmware changes skews
while the inputs are disabled. The merge pops the
oldest eligible head to lane 0. Lane 1 competes among the other heads
and the second entry of lane 0's own FIFO, because the two oldest events
can sit in one FIFO when an input hits twice within the bound.

The watermark W = min(B, oldest remaining head) tells later units how
far stream time has advanced even when no event comes. Eligibility is
tested against B, never against W, which would stall on the oldest head.

Epochs and the slot map
-----------------------

The servo publishes one epoch bundle per pilot period: the epoch time,
its pilot index, the slot period and its reciprocal, the servo state.
A bundle is published half a pilot period after its predecessor's
epoch in stream time, so the slot map always holds the bundle an event
needs. The slot map keeps the two newest bundles and maps each event
with a three-stage 18 x 32 multiply of the time since the epoch by the
reciprocal. The reciprocal comes from Newton-Raphson iterations with an
exact final correction, so no divider is needed.

The slot map owns the frame counter. It places frame-start records by
the first record of a new frame, or by the watermark when no record
comes, so a frame start always lies between the last record of its old
frame and the first record of its new one. New offsets are armed and
applied at their own slot 0 with a realignment record. Shadowed
configuration is committed at the same point, so every record of a
frame sees one configuration.

Acquisition and the loop
------------------------

The acquisition runs eight frequency hypotheses at once, each with its
own epoch stepped by the watermark, so a pilot event costs one bin
update per hypothesis and never a search. Between passes the histograms
are scanned through the correlator while being cleared. The final pass
measures phase drift instead of comparing peak heights, because at
30 ps of jitter peaks 1/8 ppm apart are not separable in one dwell.

The servo loop decides each pilot once the watermark is half a period
past its epoch, so missing pilots are found without a timer. Its
accumulators saturate and only the epoch is modular, which makes the
48-bit wrap ordinary. The photon term lives in its own bounded offset,
so the integrator does not cancel it.

Frame sync
----------

The slot histogram is 4,096 words of 16 bins in sixteen banks,
interleaved so that the correlator reads one word per cycle. Records of
a frame arrive in slot order, so a write-back register merges updates
to one word before each read-modify-write. The histogram counts mapped
slots, so its peak is an absolute offset even after a slip.

DMA
---

Records are admitted against the ring space, counting every word
already admitted, so the ring can never be overrun even with bursts in
flight. The buffer holds 512 beats in two single-port banks of even and
odd beats. Bursts are aligned to 256 bytes, so they never cross a 4 KB
page or the ring end. RING_WR advances only over whole records whose
writes have all been acknowledged. A bus error stops new bursts, lets
the outstanding ones finish and resumes at the failing record with a
drop marker.

Rate budget
-----------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Figure
   * - peak aggregate detection rate (20 ns dead time, 8 inputs)
     - 400 M/s
   * - lane capacity (2 lanes at 384 MHz)
     - 768 M/s
   * - sustained record rate
     - 320 M/s, 0.42 beats per cycle
   * - AXI at 60% acceptance
     - 0.6 beats per cycle, 0.18 beats per cycle spare
   * - 16 bursts of 16 beats in flight
     - 256 beats, 1 us of write latency
   * - a 2 us stall
     - fills 320 of the 512 beats, drains in 4.6 us

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 20 30 20 30

   * - Unit
     - Array
     - Words x bits
     - Implementation
   * - tdc_cal
     - table bank, 2 per input
     - 192 x 13
     - behavioural 1R1W
   * - dma
     - record buffer, 2 banks
     - 256 x 128
     - fakeram_256x128
   * - tdc_cal
     - histogram, 1 per input
     - 192 x 24
     - fakeram7_256x32
   * - pilot_acq
     - hypothesis histogram x8
     - 2,048 x 16
     - fakeram7_2048x39
   * - frame_sync
     - slot histogram x16
     - 256 x 256
     - fakeram7_256x256
   * - stats
     - phase histogram, 2 per data input
     - 256 x 32
     - fakeram7_256x32
