Abaco-QKD architecture
======================

The receiver is one synchronous block on a 384 MHz clock. Detections
enter as thermometer snapshots from ten external delay lines, become
60-bit timestamps, are merged into two lanes in time order, mapped onto
the transmitter's slot grid and written to host memory as 64-bit
records. A servo recovers the slot grid from one of two pilot inputs, and frame
sync finds the frame offset from marker slots. doc/interface.rst gives
the exact rules, and this page explains how the units meet them.

Data flow
---------

::

   lat_therm[10], lat_hit[10]
        |
   abq_tdc_fe x10 --raw---> abq_tdc_cal ---timed x10--> abq_merge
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
   * - abq_tdc_fe (x10)
     - two-flop capture, ones count, coarse count, 2-cycle floor
     - one hit per 2 cycles per input
   * - abq_timebase
     - 48-bit coarse count with preload
     -
   * - abq_tdc_cal
     - table banks, ten lookups, skew, dead-time mask and gap, the
       code-density run and background recalibration
     - ten lookups per cycle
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
       word, a phase detector per pilot, standby detector, switch and
       rebase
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
     - counts, gate efficiency, residual histograms, pilot counts,
       snapshot
     - 2 records and 2 lane events per cycle in
   * - abq_decoy
     - class lookup, per-class counts of whole frames, windows, held
       result
     - 2 records per cycle in and out, 2 lookups per cycle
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

The calibration unit holds two 192-entry table banks per input, in
abq_tdc_table. Ten lookups run in parallel, one read per event, and an
event always reads the bank that is active in its read cycle. The bank
it read is registered with the read and picks the entry in the next
cycle, so a swap that lands between the two still gives the word of the
bank that was read. That makes "one event, one whole table" a property
of the read itself, and a swap between any two events is safe. The
timestamp subtraction may borrow from the coarse count. The offset
(skew minus entry) moves the count by -3 to +1 periods, so the lookup
adds that step to the low 12 coarse bits only and lets their carry or
borrow pick the upper 36 bits already incremented or decremented. A
full 48-bit carry would not fit the stage with margin. We apply the dead-time mask after it, on full-resolution times,
because a mask in whole cycles would drop hits only from part of the
coarse period and bias calibration.

Merge and the watermark
-----------------------

The front ends and the lookup have one fixed latency, so every event
still to come is later than a bound B that follows the newest capture
count. B uses the most negative skew the register allows, so any skew
setting keeps the order across inputs. Within one input the FIFO cannot
reorder, so a skew lowered while that input has events in flight could
put a later event before an earlier one. The register bank therefore
takes a SKEW write only while its input is idle, with nothing in the
front end, the lookup or the merge FIFO, and the status it decides on
is one cycle old. A hit taken in that cycle or later reaches the skew
adder, three cycles after its take, only after the write has landed.
The calibration registers its own part of that status (the front end
and the lookup) and the register bank registers the merge's part, so
the status never passes through the calibration without a register.
Re-enabling needs no wait, because B never depended on the skews in
use. The merge pops the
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
exact final correction, so no divider is needed. Detections tied with
the first pilot come ahead of it in the stream, before epoch 0 exists,
so a lane that found no epoch compares the time with epoch 0 again at
the end of the multiply.

The slot map owns the frame counter. It places frame-start records by
the first record of a new frame, or by the watermark when no record
comes, so a frame start always lies between the last record of its old
frame and the first record of its new one. New offsets are armed and
applied at their own slot 0 with a realignment record. The frame stage
keeps the stream's position, the furthest of its last record, its last
frame start and the last point the watermark has passed, and an armed
offset takes the first slot 0 after it. A frame start placed by the
watermark therefore counts as passed, and the realignment does not
depend on whether a detection came in the first slots of a frame. The
point where m = 0 and the modulus of m move only at a frame start, so
the detections that a LEN taken while RUN = 0 leaves before the old
numbering's boundary keep that numbering's mapped slot. Shadowed
configuration is committed at the same point, so every record of a
frame sees one configuration.

The record interface also carries marks for the units between the slot
map and the DMA. The register file pulses config_write (FRAME_CFG,
GATE_CFG, AP_WINDOW, the SIFT settings) or decoy_write (the decoy
settings) in the cycle a written value shows, and the frame stage keeps
one bit that says a write is waiting. The commit that takes the waiting
write sets rec.reconfig on its frame start. While RUN = 0 the commit runs
every cycle, so the mark goes out alone in the cycle after the write
reaches the slot map, with rec.run low and no record. We drop a lone mark
that meets the rise of RUN in the output register rather than send it
with the first records of the run, because that run starts with the new
settings anyway. A second bit is set by the restart of the epochs as it
passes the frame stage in stream order, and the next frame start placed
takes it as rec.restart. A frame start placed while RUN = 0 is not sent,
and its restart mark goes with it. The decoy settings are committed with
FRAME_CFG exactly like the sifting settings and leave in rec.decoy_cfg,
which changes inside a run only on a frame start marked reconfig.

Acquisition and the loop
------------------------

The acquisition runs eight frequency hypotheses at once, each with its
own epoch stepped by the watermark, so a pilot event costs one bin
update per hypothesis and never a search. Between passes the histograms
are scanned through the correlator while being cleared. The final pass
measures phase drift instead of comparing peak heights, because at
30 ps of jitter peaks 1/8 ppm apart are not separable in one dwell.

Each hypothesis keeps its 82-bit epoch in three chunks, and a carry
moves up one chunk per cycle, so no add in the NCO is wider than 28
bits and an epoch steps at most every fourth cycle. The final pass
starts from an anchor that can be several thousand pilot periods old,
so while the watermark is more than 2^22 u (over 16 periods) ahead, the
epoch leaps 16 periods at once. For example, a winner in the first of
seven coarse passes leaves about 7,500 periods to catch up, which takes
some 1,875 cycles (469 leaps, four cycles apart) instead of 7,500 at one
period per cycle. Pilot events of those cycles are binned against the
lagging epoch and land far from the peak, about 60 of the roughly 980
events of a dwell at 20 ppm, so they only add to the background.

The acquisition samples PILOT_SEL.SELECT with its other settings at START
and bins only that pilot's events. The other pilot arrives at an
arbitrary offset, often half a period away, and would otherwise put a
second peak of the same height into every histogram, so the contrast
test would fail.

The servo loop decides each pilot once the watermark is half a period
past its epoch, so missing pilots are found without a timer. Its
accumulators saturate and only the epoch is modular, which makes the
48-bit wrap ordinary. The photon term lives in its own bounded offset,
so the integrator does not cancel it. Each batch of residuals is
weighted by the gear's bandwidth summed once per cycle over the batch,
so A moves at a rate set by the loop bandwidth whatever the detection
rate, and no divider is needed. Two pipelined multiplies form the step
(weight times period, then the batch sum times that scale), so a new
batch can end in every cycle.

The pull-in's lock also waits for the settle detector (abq_servo_settle),
which sums the measured errors over windows of 256 pilots. A window of
256 makes the mean a shift, and the compare of the mean with
SETTLE_LIMIT has a register stage of its own, so the detector's longest
path is the 34-bit sum. It is cleared whenever the loop is not in
PULL_IN, so each pull-in judges only its own windows.

Each pilot has its own phase detector (abq_servo_search) with its own
queue, window centre and reach, so a switch only changes which detector
feeds the loop and no queued event has to move. The decision waits for
both detectors, which is why the standby's offset can push it up to
LOCK_WIN past half a period. The standby detector (abq_servo_standby)
measures against the same epochs with the same photon offset A as the
active pilot and averages its offset over a few pipeline stages between
decisions. The switch (abq_servo_switch) holds the active pilot and
both offsets and makes its choice combinationally in the decision cycle,
so the loop's lock rules and the switch see the same outcome. A rebase
adds the active offset to N in the update stage before N += F, restarts
the epochs at the slot map and lets them catch up with W, as a hand-off
does. A recovery from COAST onto the other pilot takes the same path with
that pilot's measured error in place of the offset.

Frame sync
----------

The slot histogram is 4,096 words of 16 bins in sixteen banks,
interleaved so that the correlator reads one word per cycle. Records of
a frame arrive in slot order, so a write-back register merges updates
to one word before each read-modify-write. The histogram counts mapped
slots, so its peak is an absolute offset even after a slip.

At the specified light level the histogram is nearly empty. With 0.1%
detection per marker pulse and 10^-5 dark counts per slot, 57 frames
leave about 30 marker hits and 37 dark counts, so fewer than 70 of the
4,096 words hold anything. A dense all-offsets scan reads 65 words for
each of 4,096 groups of 16 offsets (266,240 cycles, 26 frames), and
since the histogram is frozen meanwhile only about 37 frames were left
to count by frame 64. That found 2 of 100 offsets.

So the histogram keeps a 4,096-bit occupancy map in flops, one bit per
word, set by the first write to the word and zeroed with the clear. The
correlator holds six map rows (96 words) in a window, and for each group
it picks the marked words among the ones the group needs, lowest first,
one per cycle. The weights of a word depend only on its step from the
group's base, so skipping words changes nothing in the sums. A group
with no marked word still issues one step without a read, so every
offset gets its score and the peak rule is unchanged. The 16 results of
a group leave through a shift register at one per cycle, so in
all-offsets mode groups end at least 16 cycles apart. Each lane's
28-bit accumulator adds its two 14-bit halves side by side, the high
half for both values of the low half's carry, so the carry runs through
half the width in the cycle that also loads the shift register. The
window moves by one row every 16 groups in all-offsets mode and every
group in pilot-aligned mode, where the row fetch makes a group take at
least two cycles. A sparse all-offsets scan takes 65,536 cycles (6.5
frames) and a sparse pilot-aligned one about 512. A histogram with
every word counted still takes the dense times.

With the scan down to 7 frames, all-offsets acquisition can count for 57
frames. The true offset then scores the number of marker hits, about
30, while its shifts within the marker length score sums of random
signs over the same hits. The best of those 2,000 or so shifts comes
much closer to the peak than the best of 255 pilot-aligned offsets, so
the contrast test over all offsets runs at RATIO = 0x12 (1.125), which
lets the second peak reach 0.89 of the peak. In ``fsync_figure_all`` it
reached at most 0.74. The pilot-aligned test keeps RATIO = 0x20 (0.5),
and its second peak reached at most 0.41. Both use MIN_PEAK = 12, and
dark counts alone never scored above 5 in the noise runs.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Test
     - Result
     - Conditions
   * - ``fsync_figure``
     - 100/100, no false lock
     - pilot-aligned, ACCUMULATE 63, RATIO 0x20, longest busy time 925
       cycles
   * - ``fsync_figure_all``
     - 100/100, no false lock
     - all offsets, ACCUMULATE 57, RATIO 0x12, longest busy time 66,565
       cycles
   * - ``fsync_figure_noise``
     - 100 runs, no lock, highest peak 5
     - pilot-aligned, dark counts only
   * - ``fsync_figure_all_noise``
     - 100 runs, no lock, highest peak 5
     - all offsets, dark counts only

The figure benches send the frames of a run back to back. A run counts
as found when it locks on the true offset and its frames accumulated
plus its busy cycles, in whole frames of 10,067 cycles, come to 64 or
less. The ``fsync_surface_*`` tests capture every score of a scan at
the correlator's ports and compare it with ``scipy.signal.correlate`` on
the same histogram, wrapped by the marker length. They cover both modes,
frames shorter than the marker (LEN of 256 and 768 slots), a 17-slot
marker and an empty one.

The update queue of the histogram takes up to two finished words a cycle
and the two pipes drain up to two, but only half a word a cycle when the
words fall in one bank, because a single-port bank needs a read and a
write for each. A queue that is full loses the update. Up to two are
lost in a cycle, so a 16-bit counter holds the pulses owed and sends one
per cycle on ``fs_hist_drop_pulse``. ``fsync_overflow`` sends 200
records two a cycle into one bank and checks that the bins kept and the
pulses add up to 200. When ENABLE is set again we zero the owed count
and hold back the pulse of that cycle, because the register has already
restarted its count. ``fsync_overflow`` then sends a second burst,
checks that pulses keep coming after the cause would have been cleared,
toggles ENABLE while 46 are owed and sees none after it. The W1C
itself is in the CSR and is not in the unit bench.

RATIO is one field for both modes, and its reset value suits
pilot-aligned mode, so firmware writes 0x12 before it enables
all-offsets mode. Adding a second field would change the register map
that the CSR tests and the top-level model check, and we left it out.

Decisions and settings
~~~~~~~~~~~~~~~~~~~~~~

A scan is never cut short by frame starts. The control decides a miss
only in the test that follows a scan, so a scan that is still running
when frame start FRAMES comes can still lock. With every word counted a
pilot-aligned scan lasts 1.6 frames and an all-offsets one 26 frames,
so at the figure settings the FRAMES-th frame start always comes in
mid-scan. The ``fsync_dense_*`` tests put one count in every word, send
frame starts every 10,067 cycles during the scan and check the scan
time, the decision and that no clear comes before the test. The
progress proof leaves the scan length to the harness and asserts that
nothing is decided before the scan ends.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Test
     - Result
     - Conditions
   * - ``fsync_dense_pilot``
     - 16,397 cycles, lock
     - groups need 16,384, decision at frame start 64
   * - ``fsync_dense_pilot_noise``
     - 16,397 cycles, miss
     - same, no marker hits
   * - ``fsync_dense_all``
     - 266,268 cycles, lock
     - groups need 266,240, decision at frame start 83
   * - ``fsync_dense_all_noise``
     - 266,268 cycles, miss
     - same, no marker hits

The control takes the mode, ACCUMULATE, LEN and MARKER_LEN in its idle
state, just before it requests the clear, and compares them with the
inputs in every other state. A difference sends it back to idle, which
stops the correlator, drops LOCKED and clears again, so one histogram
never mixes two frame lengths or two modes. ``fsync_config`` makes each
of the three changes during accumulation, during a scan and while
tracking, then relocks at a new offset and checks the peak count
against a model that holds only the records sent after the change.

Tracking and light level
~~~~~~~~~~~~~~~~~~~~~~~~

Tracking judges the offset in effect against the four offsets around it,
two on each side, so that a step of one or two slots is put right
without a new acquisition. The statistics at the figure light set the
rule. A random marker of 1,024 slots has about 512 ones, so at 0.1%
detection per marker pulse a frame brings 0.51 marker hits. Dark counts
at 10^-5 per slot bring 0.66 per frame of 65,536 slots, but only the
0.010 that fall in the marker change a sum. A window of 32 frames
therefore holds about 16 hits and 0.33 dark counts that matter, and a
window of 4 holds 2 and 0.04.

The sums have a useful property. A marker hit adds +1 to the sum of the
true offset and +1 or -1 to each other sum, so hits never put a wrong
offset ahead of the true one. Only a dark count can, by 2 at most, and
with a random marker it does so against a given wrong offset with
probability 1/4. The old rule compared each neighbour with offset 0
alone, with a floor of 4 counts. After a step the wrong neighbour is
just as far from the truth as offset 0. With two hits in a window they
often left it level with the right neighbour, and in ``fsync_slip_figure``
one dark count gave it a lead of 5 against 4. The offset then moved the
wrong way and sat two slots off, where the old tracking could not reach
it.

The new rule asks the best side to clear both offset 0 and the best sum
of the other side, so a wrong-way slip needs dark counts worth the whole
margin. The margin is at least 4 (two dark counts) and at least
2 sqrt(H), where H counts the records in the marker. For two offsets
that are both wrong the difference of their sums moves by 0 or 2 per
record, with a spread of sqrt(2H), so the square-root term keeps the
margin about 1.4 spreads above noise when the truth is further than two
slots away, and at 17 records in the marker it asks for 9, which needs
five favourable dark counts. The far offset of a side is taken only
when its sum clears the near one by the same margin. Otherwise the side
moves by one slot, and the next window takes the second.

We compute the margin without a square root. The tracker keeps M, M^2
and (M + 1)^2 and steps M by one whenever 4H passes M^2. From M = 4 a
step adds at least 9 to M^2, more than the 8 that two records in a cycle
add to 4H, so M is exact one cycle after H and is ready in the cycle
after the window ends, before the decision needs it. The two side bests
are taken in the window-end cycle, the leads and their scaled versions
one cycle later, and the comparisons with the margin one cycle after
that, so the decision keeps its old timing and no stage has more than
one 33-bit subtraction ahead of a compare or a multiply by ACCUMULATE.
The threshold MIN_PEAK x WINDOW is formed in the decision cycle from
copies of the two settings taken in the cycle before, so its multiply
starts at a register and not at the unit's input ports.
A slip arms d +/- 1 or d +/- 2, wrapped at LEN in the control with one
17-bit add and one compare.

A Monte Carlo model of the windows (random markers, Poisson hits and dark
counts, the rule above, ACCUMULATE 63 and MIN_PEAK 12) gives these
probabilities per window. "Right" is the chance that a whole window
after a one-slot step slips the right way, over six markers. The
false-slip and wrong-way figures come from windows with exactly k dark
counts in the marker, weighted by the Poisson chance of k.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - WINDOW
     - right, one-slot step
     - two-slot error taken whole
     - wrong-way slip after a step
     - slip with the offset right
   * - 4
     - 0.06 to 0.08
     - 0.04
     - 6 x 10^-6
     - 1.3 x 10^-5
   * - 16
     - 0.50 to 0.55
     - 0.43
     - 1.7 x 10^-6
     - 4.4 x 10^-6
   * - 32
     - 0.86 to 0.91
     - 0.83
     - 1.2 x 10^-8
     - 3 x 10^-10

At WINDOW 32 a whole window misses a one-slot step with probability
0.14 at most, so six windows miss it with 0.14^6 = 7.5 x 10^-6. A
two-slot error is taken whole with 0.83, is halved with 0.04 and is
left with 0.13, and the chance that it is still open after eight
windows comes to 3.5 x 10^-7. Those are the bounds in the
specification. At WINDOW 4 a window holds too few hits both for the
margin and for the bad-window test, and one window in seven is bad,
which is why the reset WINDOW is 32.

The bad-window test and the slip race each other after a step, because
S0 of a wrong offset is about 0 and every window before the slip is
usually bad. At the old reset BAD of 3, the window in which the marker
moved and two whole windows without a slip dropped lock. That happens
in about one step in 100 (0.13^2 times the chance that the first window
is bad), and ``fsync_steps_two`` lost lock once in 100 two-slot steps.
The reset BAD is therefore 9, which leaves room for the 8 whole windows
of the two-slot bound. About one window in 170 is bad with the offset
right (S0 x 63 < 384), so nine in a row never come in practice, and a
marker that is gone drops lock after 9 windows (288 frames, 7.5 ms at
2.5 G slots/s).

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Test
     - Result
     - Conditions
   * - ``fsync_track_figure``
     - no slip in 500 windows
     - WINDOW 4, ACCUMULATE 63, MIN_PEAK 12, 2,000 frames. 56 windows
       were bad.
   * - ``fsync_track_figure_w16``
     - no slip in 250 windows
     - WINDOW 16, 4,000 frames. 7 windows were bad.
   * - ``fsync_slip_figure``
     - 20 of 20 steps right, mean 49.6 frames to the slip, longest 163
     - WINDOW 4, the marker steps by one slot 20 times
   * - ``fsync_slip_figure_w16``
     - 20 of 20 steps right, mean 38.2 frames, longest 111
     - WINDOW 16

After a slip the control holds tracking off until the slot map applies
the offset and the realignment frame start has passed. The frame between
the deciding frame start and the realignment is still mapped under the
old offset and never enters a window. ``fsync_slip_plus_w1``,
``fsync_slip_minus_w1`` and the ``_w2`` pair step the marker three times
by one slot and check one slip and one arm per step.

Statistics
----------

Each data input has two banks of 256 x 32 bits, one live and one frozen,
and a queue of 32 updates in front of them. A queue passes one update
per cycle into a read-modify-write of three stages: the bin is read, the
next cycle adds one or two to it, and the cycle after writes it back.
That needs a read and a write of one bank in every cycle. Each bank is
therefore two single-port RAMs of 256 x 32 with a live-copy bit per bin
in flops, beside the valid bit. A read goes to the copy that the bit
names, and the write of the same cycle goes to the other copy and moves
the bit there. When no read of that bank runs, the write goes to copy 0.

A read returns the bin as it was before the write of its own cycle, and
the live-copy and valid bits change only with a write, so the two
updates ahead of a read are missing from what it gets. We compare the
bin being read with those two and register the result, and the add
takes the newer matching count in place of the RAM word. For example,
bin 7 read in cycles 10, 11 and 12 gets the RAM word once, and the reads
of cycles 11 and 12 take the count from the write stage. The source of
the count is one-hot over the two forwarded counts and the four RAMs,
so no select drives more than the 32 bits of a count.

We tried the two-port 128 x 64 register file first. Folded to 256 x 32,
its write mask was decoded from bin bit 7, which then drove 128 mask
pins and failed the synthesized netlist's timing by about 4 ns before
repair. Unfolded, with two bins to a word, it met that timing, but its
212 pins on one edge left 2,578 route DRC violations in the unit
layout. The single-port macros routed clean before, so we came back to
them.

A full queue still takes one entry per cycle, so an input can lose only
its lane-1 record, and only when it sends two records on two bins in
most cycles. ``stats_paced`` drives one input at DEAD_TIME = 2 with
extra two-record cycles and checks that nothing is lost,
``stats_same_bin`` repeats bins across cycles and snapshots, and
``stats_overflow`` checks the loss count and that the bins and
STATS_HIST_DROP add up to the count.

The pilots make no record, so the unit also watches the merge's lanes
and counts the events of inputs 8 and 9 there. The lanes are registered
like the records, so the take splits both streams by the cycle in which
they reach the unit, and the pilot counts join the same snapshot.

Gate generator
--------------

abq_gate_gen has one walker per data input, one shared precompute, a
start unit per input and an output stage per input. Every time inside it
is kept relative to the count: a gate's value is its time minus
(count + 12) x 4096 in 24.22 fixed point, so the gate is due (e = c + 4)
exactly when the whole part of that value lies in [0, 4096). The value
drops by 4096 u every cycle, which only touches the bits above the fine
field, and every compare is made on 24-bit whole parts. The 24 whole
bits reach about 2,048 cycles each way, which is why the unit stops for
an epoch more than 1,024 cycles from the count (see below).

The precompute (abq_gate_table) builds, for the epoch in use and the
pattern seen in a cycle, the times of gates 0 to 3 of the progression
that starts at slot OFFSET of periods r - 1 to r + 2, without the
per-input delay. That takes OFFSET x T_r as two 4 x 32 products, the
step N x T_r as a shift, and sixteen adds, over five stages. Its inputs
are the epoch that will be in use five cycles later and the settings
register one cycle later, which is why settings are seen six cycles
after the register changes (s + 8 for a write whose setup phase is
cycle s) and why an epoch waits 16 cycles before use. All inputs share
the table, because only the delay differs between their seen sets. The
table also places the candidates that a walker reads past its locked
period. For the f-th candidate after the boundary (f = 0 to 3) it gives,
a cycle ahead, how many boundaries the candidate lies past the first,
which gate of the progression it is and how many gates are left from it
to the end of its period. These depend only on the pitch, and only
N = 128 and 256 cross a second boundary among four candidates.

A walker holds the next gate of its locked period as one value L0, the
locked step, the number of gates left in the period, the period number
of the next first gate relative to the epoch in use (-8 to 3), and the
mask, gap and width of the locked period. In each cycle it forms four
candidates as pairs of operands. Inside the locked period a candidate is
L0 plus 0 to 3 steps. Past it, a candidate is the table entry that the
placement and the period number pick, plus the seen delay. So every
period past the boundary runs under the set seen in that cycle, as the
specification asks, and one reading of the table is enough. The walker
registers each candidate's place (locked or not, table row and entry,
first gate, stale, beyond reach, period number, gates left) a cycle
ahead, for each of the four outcomes of the decision and for a start,
and the decision only picks one of them. So the operand muxes start from
flops and the pitch no longer enters the loop. A placed candidate adds
the delay to the whole part of its table entry only, because the delay
has no fraction, and a locked candidate adds its steps to L0 from flops.

The whole part of each candidate comes from one 24-bit add of the
operand whole parts and the carry of their fractions, and the gap
checks (against the previous gate kept and between candidates) are
24-bit adds of the same parts, so every compare is one add stage from
registers. The decision then walks the three candidates in order, and
the next L0 is a mux of the candidate sums, which were computed in
parallel. This loop is the longest path of the unit: clock to output,
the operand mux, a 24-bit carry chain, the decision and the
next-state mux. The reach check takes the count from the unit's own
register of it, which differs from the port only in the cycle of a
load, when the gates stop anyway, so no path runs from the count port
through a 48-bit compare.

The unit registers for each input whether its seen set differs from the
set seen a cycle before. A walker keeps one bit that says such a change
came after it last handled a boundary, so a boundary is a switch exactly
as the specification defines it, also for a set that was changed and
changed back, and the walker needs no copy of the committed pattern,
offset or delay to compare with. The skip phase takes two more bits: on
from a switch, and a gate taken since then. It ends at the first
candidate that waits once a gate was taken, because the walker has then
caught up with the count. The phase never changes which gates are taken,
only whether a refused gate counts as LATE or SKIPPED, so it stays off
the loop. The rule it replaced took a new set only where its first
gate could still be taken, which needed the candidates under the
committed set and under two seen readings, doubled the unit and could
leave a write waiting for good.

The start (abq_gate_start) runs from seven cycles before the epoch comes
into use (c0). It first takes the epoch's part of the time left from
slot 0 of period r - 1 to (c0 + 12) x 4096, and a cycle later subtracts
the delay as seen in c0. It multiplies the whole part by the top 16
bits of R (two 20 x 8 products), rounds the slot up onto the pattern in
the same stage as it adds the products, multiplies the slot by T_r to
get L0 and registers L0 before the walker takes it. The slot product
is built in two halves from base-4 digits of the slot, each digit
picking 0, T_r, 2 T_r or 3 T_r, so each half adds three rows. Three
times T_r is registered a stage ahead, next to T_r. The truncated
reciprocal can put the slot up to two below the true one, so the gate
found is the first gate or the one before it. The walker skips a late
gate without counting it in c0, which costs one of its three candidates
there, and at most two gates can be due in c0 anyway. The register
after the final add takes the path from the start's time left to the
walker's L0 off the walker's loop. The start begins a cycle earlier
inside the 16-cycle epoch delay for it, with its own copy of the
epoch, and the settings still enter as seen in c0, so nothing at the
ports moves.

The reach check keeps the cycle of the epoch in use two cycles ahead
and compares it with the count then, so the verdict for a cycle is a
register. A run stops like an epoch restart when the epoch in use
leaves reach, and a start is dropped in the cycle before c0 when its
epoch is out of reach in c0. Either raises the GATE_LATE cause without
a count.

The output stage is a fixed delay of three cycles and the port register,
because every gate taken in cycle c is emitted in c + 4. A hit leaves
the front end four cycles after its port cycle and one more register
makes it act on the port register's input in h + 5, that is on the port
from h + 6 (GATE_HIT_LATENCY). Both gates of a port cycle start in the
same cycle, so the hold-off holds both or neither. The hold-off keeps
only the latest end of the open windows, because a later end covers
every earlier one. GATE_HOLDOFF comes straight from its register, so
the two compares of a new hit's end (against the next start cycle and
against the open window's end) add it last, to the difference of the
registered terms, rather than forming the end first.

The counts (abq_gate_count) register each cycle's emitted, held and
dropped gates and add them one cycle later. The stats unit hands over
its take a cycle late too, from a register, so the copy still splits the
counts at the take cycle of the records' snapshot, and no path runs from
the register file through the stats unit into the gate generator.

A stop (ENABLE seen low, an epoch restart, a count that did not step by
one, or an epoch out of reach) clears the output stage and the start in
the same cycle. The count is an input like any other, so the first
cycle with a loaded count still shows the gates that were taken for the
count before it.

The bound checker (abq_gate_gen_chk) follows each gate's place in its
input's sequence from the walker to the port, and follows the epoch in
use from the publishes to check that no gate is taken while it is out
of reach. It also checks that a gate is skipped only at a switch or in
its skip phase, and that no handled gate counts twice.
``formal/gate_gen.sby`` proves on one walker and its output stage, with
the table, the placement, the seen set, count and hits free, that no
input takes three gates for one cycle, that no identity is emitted
twice, and the two skip properties, by k-induction of depth 6. The unit
testbench (dv/gate) checks every port cycle, the status and the four
counts against a reference model written from the specification, which
steps through gate identities one by one. In ``gate_commit_boundary``
it also holds every gate taken to the specification's bound on a write
(a set seen in one of the last 40 cycles).

Sifting
-------

abq_sift sits between the slot map and the DMA and has four stages:
classification, grouping, packing and an output queue, and an output
register behind them. Records of a frame that is not sifted skip the
stages while the unit holds nothing and go straight to the output
register, so the DMA sees the unit's input stream one cycle later. As
soon as anything is held (a kept record in a stage, an open group or
word, a queued word, an end of run on its way) every record goes
through the stages, the records of an unsifted frame as raw records, so
nothing overtakes what is held. The unit returns to the pass-through
once the queue has drained.

The input stage (abq_sift_classify) looks up each lane's SIFT_MAP nibble
by input number and sorts the record into raw, kept (with basis and bit)
or dropped, in the order the specification gives: coverage, DROP flags,
then the windows. A window test is two 13-bit compares, so the whole
stage is a short mux and compare path. The stage register also carries
the frame start, the end of a run (the fall of rec.run), MULTI of the cycle and a
seed reload flag, set when the committed seed mark differs from the one
seen the cycle before. The record counts (SIFT_FLAG_DROP and the other
three) leave this register, so they count in the cycle the record
arrived, exactly as the gate counts do.

The group stage (abq_sift_group) holds one open group: its mapped slot,
the slot in frame of its first record, basis, bit, and whether the
members disagreed in bit or in basis. The two lanes are handled as a
chain in one cycle. Lane 0 is compared with the open group and lane 1
with whatever lane 0 left, which is the open group or a group lane 0
opened. That is two 16-bit compares and a mux, not a loop. Raw,
drop-mode and dropped records leave the group alone, so a raw click
between two clicks of one slot does not split them. Each lane hands on
at most one token, the event of the group its record closed or its raw
record. A frame start, or the end of a run, closes the group into lane
0. The end of a run never comes with a record, because rec.run falls
only in the cycle after the last one, which keeps the worst case at two
events a cycle. A dropped multi-click makes
no token, only a count.

The packing stage (abq_sift_pack) takes the two tokens in lane order,
then the close of a frame start or the end of a run, then the two
frame-start words. An event first closes the open word if its delta
would be 256 or more, then joins it, and the word closes when it holds
four events. A raw record closes the open word ahead of itself. That
gives seven candidate words in stream order, of which at most four are
valid in one cycle (a word closed by a large delta, the word closed by
the frame start and the two frame-start words). A prefix count places
them on the queue's four write ports. The xorshift generator lives here
too. We compute one and two steps of it every cycle (each is a fixed XOR
network, a few gates deep), give the first squashed event of the cycle
the first step and the second the second, and load the next state from
the number of squashed events, or from the seed when the reload flag
comes through. The reload rides with the records, so the groups closed
by the committing frame start still use the old sequence.

The output queue (abq_sift_queue) holds four words. The packer's ports
are registered on the way in and written into the queue a cycle later,
which keeps the entry decode off the packer's path. Up to four words
enter and up to two leave in a cycle. A frame start leaves alone on both
lanes with frame_start set, so a single word ahead of it leaves in a
cycle of its own. Four is enough because every record makes at most one
word and the queue only grows when a burst spends words that earlier
records had left in the open word. The proof (formal/sift.sby) shows by
PDR that the words queued after a cycle's writes and sends never exceed
four, and a bounded search finds a case with four, so three would not
do.

Latency in a sifted frame is five cycles for a raw record or a frame
start (input stage, group stage, the queue's write register, the queue,
then the output register), and up to two more while the queue drains a
burst. The pass-through takes one cycle. Every output is a register, so
no path crosses the unit from its input to its output, and the unit's
layout needs no constraint beyond the two port budgets.

The run state leaves with the words. While the unit holds nothing,
out.run is rec.run one cycle late, like the records. Otherwise the end
of a run travels through the stages as a token beside the records. The
queue marks the last word written before it (or the newest word left,
or ends the run at once if nothing is left), pops that word last in its
cycle, and pops nothing in the cycle after it. out.run falls in that
gap, so the DMA sees exactly one fall per run, after the run's last
word, even when RUN is written 1 again before the unit has drained. An
end that meets the gap of the run before belongs to a run that left no
word, so the unit shows that run as one cycle high after the gap. With
the decoy counters' two stages ahead of the unit, the last word leaves
at most 11 cycles after RUN reads 0.

BUSY is registered: it is set in the cycle after the unit held anything
or took a record that does not pass straight through, which covers
everything inside the unit, its output register included. A record at
the unit's input, or one in the output register that came straight
through, is not in BUSY, so the register file also holds IDLE clear with
RUN = 0 while the unit's copy of the input's run state (run_seen, rec.run
one cycle late) is still 1. That covers the cycles in which the run's
last record can be at the unit's input or in its output register, and
after that BUSY and the DMA's own IDLE take over. The decoy counters
hand the register file their run state inside (the OR of their two
stages' run flops), which holds IDLE clear with RUN = 0 like run_seen.
The register file forms their busy, the two cycles in which the fall
of the run state is inside them, from that and the slot map's output
run state, and ORs it into SIFT_STAT.BUSY.
The register file's sift_hold, which kept the DMA's RUN up a cycle past
BUSY, is gone: the DMA acts on the rec.run it receives.

The decoy tap leaves the packing stage through a register, so it shows a
group three cycles after the record, frame start or end of run that
closed it reached the unit. Each lane carries at most one closed group,
lane 0 first, with its outcome, the class of its first record (every
member shares the slot, so also its class) and the basis of its event.
The basis is taken here because a squashed group of mixed bases gets its
basis from the generator in this stage. A dropped multi-click makes no
token, so the group stage marks it on its lane for the tap. Frame starts
and ends of run reach the tap in the cycle of the groups they close.
Those that pass straight through, in a frame that is not sifted, take a
two-stage delay line beside the stages, so they come just as late and
the tap keeps stream order across the two paths. Each record's class also
rides through the stages and the output queue, so out.slot_class is right
for raw records and frame starts, and is 0 for sifted words.

At most one squashed event reaches the packer in a cycle, because a
group that lane 0 opens has one member when lane 1 closes it. The
generator still takes one or two steps by the number of squashed
events, which keeps the packer independent of that property of the
group stage.

The event, multi-click and word counts are made in the packing stage,
two cycles after the record that closed the group or word. Their
increments are registered once more and meet the stats unit's take,
which comes a cycle after the take cycle, so each of them counts in the
interval of its close cycle. abq_sift_count keeps the eleven saturating
counts and their copy, like abq_gate_count.

The bound checker abq_sift_chk checks in every simulation that the queue
never overflows, that the write ports fill in order, that the lanes and
frame starts leave as the DMA expects, that the pass-through changes
nothing and takes one cycle, that the unit is busy while it holds
anything, that records travel only inside a run at both ends, that the
run state falls at the output only with the queue empty or in the gap
after a run, that packing
neither loses nor duplicates an event, that the queue gives its words
back in order, and that the tap fills lane 0 first, shows every frame
start and end of run three cycles after the input and carries exactly
the groups counted, by outcome and by basis.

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

The end of a run is tied to the run's last burst, because the run state
can rise again long before that burst's B returns. Admission flushes the
open burst when the run state falls and then passes a run-end mark to
the report unit, which numbers bursts in the order they are formed (the
order of their Bs) and sets a flag on the newest one. When the B of a
flagged burst arrives, or at once when no burst is in flight, an end
falls due and the next report meets it, whatever the run state is then.
We keep one flag per burst credit (64 for 48 credits), since each run
with words has a burst of its own and no more bursts than credits are
ever in flight. Ends that fall due while a writeback is in flight are
met by one report, which keeps the state bounded when runs are shorter
than a writeback's round trip.

AWVALID, WVALID and BREADY are ANDed with rst_n at the port, as PREADY
and PSLVERR are in the register file. A synchronous reset changes no
flop before the edge that ends its first cycle, so in that cycle only
this gate keeps the ports quiet, and it cannot move behind a flop. The
path from rst_n is one gate, and its delay comes from the reset net.
Synthesis buffers rst_n for every synchronous reset it feeds and puts
the gate on one of the shared branches of its polarity. We tried
keeping the complements in the flops, so that the gate would take rst_n
rather than its inverse, but synthesis then built a positive branch of
146 sinks for it and the unit's three port paths lost about 75 ps in its
estimate, so the gates stay as they are. A shorter path needs a branch
of the reset net of its own for these five gates, which synthesis has
to give, since in the RTL they are all one net.

The ring proof (``formal/dma_ring.sby``) takes admission, the AXI engine
and the report unit with 32-byte blocks (the block size is a parameter
of the DMA, 256 bytes by default), 4-bit ring positions, a 4-beat
buffer, two bursts outstanding and rings of one to three blocks. Its
property is that no W beat writes a ring entry outside
[RING_WR, RING_RD - 1) while the host frees only reported entries. It
also holds every W beat to its AW and every burst to its block. The
subordinate answers with any response at any time after a burst's AW and
W, and the records, RUN, IRQ_COUNT, IRQ_TIMEOUT, WB_EN and the error
clear are free, so bursts close, reports come and bus errors are
recovered whenever the units allow. Records carry no data, and the
packer and the buffer banks are left out because the property never
looks at data. The logic of abq_dma itself, which takes a new ring and
restarts the units, is left out, and the ring is fixed from reset, so a
ring change is not covered.

The proof is k-induction of depth 1 and holds without a bound. For that
the harness writes the invariant out. Admission's position never passes
RING_RD - 1, counted from RING_WR, and each stage of the room pipeline,
less the words taken since that stage was computed, is at most the room
that RING_RD leaves now. That is why the three-cycle lag of the room is
safe. Every burst that is answered, awaiting B, prefetched, queued or
open has its place in ring order from the completed position to
admission's, each starting where the one before it ends, and every burst
credit is held once. RING_WR lies at or behind the end of the last whole
record, which is the completed position less a frame start's first word
whose second word is still out. From the gather on the bus is quiet, and
in the halt the rewind position is that record end. The subordinate's
AWs and the W beats in the FIFO and the read stage match the issued
bursts beat by beat, strobes included. These three groups and the
property make four, and each of four tasks asserts one group and assumes
all four in the cycle before, so together the tasks make one induction
step. Together with a 20-cycle cover they take 54 seconds on two cores.
The cover shows that a full ring, a write to the last free entry and a
rewind past RING_WR after a bus error are reachable. A wrap is too deep
for the cover, but the induction needs no depth. The same property runs
in every DMA and top-level simulation as ``a_ring_write`` in the DMA
checker.

Decoy-state counters
--------------------

abq_decoy sits between the slot map and the sifting unit. Every field of
the record interface goes through two register stages, so records, frame
starts, marks, committed settings and the run state all leave exactly two
cycles after they arrive, whatever the counters do. Stats and frame sync
still read the slot map's records directly, so their timing is as before.

The class table is 65,536 entries of 2 bits, 16 entries to a 32-bit
word, so 4,096 words. Each lane needs a lookup in every cycle and the
platform macros have one port, so the table is kept twice, once per
lane, and each copy is two 2,048 x 32 banks behind the RAM wrapper
(fakeram7_2048x39, four macros in all, 7 spare bits each). The address of
a lookup comes straight from the input port's slot bits, the macro
answers in the next cycle, and the entry select and the class register
fill the second stage. A register access writes both copies in one cycle
or reads copy 0, and is acknowledged one cycle later. The register file
refuses a TBL_DATA access at decode while ENABLE as written is set, or
was set in the cycle before, or the committed ENABLE at the unit's input
is set. It reads that ENABLE from the slot map's output flop rather than
through the unit, so that no path crosses the unit from its input port
to the register file. A commit takes ENABLE as written in its own cycle
and shows at that flop two cycles later, so a commit of 1 in the access
cycle of the write that clears ENABLE shows only one cycle after the
register reads 0. The extra cycle of ENABLE covers exactly that commit,
and with all three clear no commit can raise the flop while an access
is on its way, so an access never meets a lookup. The table still gives
lookups priority and holds an access back for a free cycle, and the
checker's access_alone asserts that no access ever waits. The register
file's checker states the refusal and the cycle of its answer.

Counting is split in three, because the records of a frame and its
groups complete at different times. The record side (abq_decoy_frame)
watches the unit's own output. It counts DETECT by class and UNCOVERED
per frame in 16-bit saturating counts, notes an unlocked record or
opening frame start, and at each frame start or fall of the run state
pushes one entry with the frame number, the counts, whether the frame
was whole, the committed QUALIFY and FRAMES, and the reconfig mark. The
sifting unit's tap trails the unit's output by its own latency. The tap
side (abq_decoy_events) delays the tap by a fixed number of cycles,
counts EVENT and MULTI per frame, and at each tap frame start or run end
pops the oldest entry and hands the completed frame, all 17 counts, to
the judge. The entries keep the two streams in step by order alone,
because the tap brings exactly one mark per frame start and one per run
end. The queue holds eight entries, one per cycle of the distance
between the record side and the judge, so even frame starts in
consecutive cycles fit. The checker asserts that it neither overflows
nor underflows.

We delay the tap rather than the verdict so that the judge sees frame f
only after frame sync's verdict on a window ending at f has arrived. The
verdict comes 6 cycles after the closing frame start at the unit's
input, and the judge takes the frame 8 cycles after it, so a verdict is
always in hand when its last frame is judged. The judge
(abq_decoy_judge) has two stages. The first keeps the tracking window in
progress, a stretch of whole qualified frames in 24-bit counts (255
frames of at most 65,534 each), and the one verdict that has arrived but
not been used. A whole frame either joins the window alone (QUALIFY
clear) or joins the stretch, and a verdict whose next frame is f + 1
either accepts the stretch, when it is good and its first frame is the
stretch's first, or discards it. Anything else that is not whole clears
the stretch. The stage hands on one decision per entry: add these counts
and frames to the window, then close it or not. Discards never add in
the same step, so the second stage needs only an add followed by a
close. It keeps the decoy window in 32-bit saturating counts, closes it
on a discard, a run end, a reconfig mark or when it reaches FRAMES, and
loads the closed window into the result unless one is held. A release
is applied ahead of the close in the same cycle, so a release in the
closing cycle frees the old result first.

From the frame start at the unit's input in cycle k, the entry is pushed
at k + 2, the sifting unit's tap marks it at k + 5, the delayed mark pops
it at k + 8, the first judge stage runs at k + 9 and the window stage at
k + 10, the closing cycle. DONE and OVERRUN leave as registered pulses in
k + 11, and the register file sets the cause bit at the end of that
cycle.

The three widths follow from the longest whole frame. A frame of 65,536
slots is about 10,070 cycles at the nominal slot period and 16,384 at
the longest period SLOT_PERIOD can hold, so it carries at most 32,768
records and 16 bits suffice. A frame that reaches 65,535 in any count is
not whole, so a stretch of 255 frames fits in 24 bits and the window
never wraps before it saturates.

The flops are the two record stages (about 2 x 320), the eight queue
entries of 150 bits, the tap delay, 12 event counts, the stretch (17 x
24), the window (17 x 32 and the frame numbers) and the result (17 x 32),
roughly 3,900 in all.

The proof (formal/decoy.sby) has two parts. The first takes the record
side, queue and tap side at 3-bit frame counts, 6-bit frame numbers and
a queue of four, with records, frame starts and tap groups free but the
order of marks. It counts every record and group itself, so it shows
that each is counted once in its frame and that a frame is handed on as
whole exactly when the rules say. The second takes the judge alone, fed
completed frames in the record side's order with free verdicts and
releases, and follows the streak of whole frames and the last verdict.
It shows that a result lies within one unbroken streak of whole frames,
that a window grows only by the frames that follow it, and that
qualified frames join a window only as the stretch that a good verdict
names. Both are bounded, at 16 and 13 cycles from reset, because the
window part grows hard for the solver past that depth (about four
minutes for its 14th cycle). The window part found one fault before it
passed: a whole frame with QUALIFY clear after an untaken qualified
stretch was added to the window past the stretch, leaving a gap. Such a
frame now goes with the stretch.

Proofs of the timing path
-------------------------

Two proofs cover the front of the block in SymbiYosys at small sizes
(``make formal``).

``formal/tdc_table.sby`` takes three inputs with 4-entry banks. The
table banks, the register window, the fill and the swap sequencing are
the design's own, and the histogram builds are modelled by their
contract: addresses 0 to the last in order, with building held until
the last write. pdr proves with no depth bound that an event enables the
read of its active bank only, that the entry of the next cycle is the
word that read returned and carries its bank whatever swap came between,
that the active bank is never written once the fill is done, and that a
bank holding part of a build is never active. The bank depth does not
enter any of these, so 4 entries stand for 192.

``formal/merge.sby`` takes three inputs, two lanes and 8-entry FIFOs and
proves structure, order, no duplicate and no loss by k-induction of
depth 2. Times are cut to 36 bits and the capture count stays below
2^22, so every time stays below 2^34 u and the modular compares of the
design agree with plain ones. The proof therefore holds for the first 2^22 cycles (about
11 ms) after reset and leaves out the rest of a run: the wrap of the
48-bit coarse count and of the 60-bit time, and any two times in flight
2^34 u or more apart. Those are covered only in simulation
(``merge_random_wrap``). The harness also keeps event times on a grid of
512 u, steps the capture count by one every cycle (no time-base load),
never holds ready low two cycles running and resets only at start-up.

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
     - phase histogram, 2 copies of 2 banks per data input
     - 256 x 32
     - fakeram7_256x32
   * - decoy
     - class table, 2 copies of 2 banks
     - 2,048 x 32
     - fakeram7_2048x39
