Abaco-QKD interface specification
==================================

Abaco-QKD time-stamps photon detections from eight SNSPD inputs and two
pilot inputs, maps every detection onto the transmitter's slot grid and
writes one 64-bit record per detection into a ring in host memory. This
document states everything that can be seen at the ports and in the
registers, with enough detail to predict every record bit for bit. Where
two requests can meet on one register or resource, it gives the outcome
or says that the order is free.

Clock and reset
---------------

The block has one clock, ``clk``, at 384 MHz. Its period P = 2.604 ns is
also the coarse period of the TDC. APB, AXI, the delay-line snapshots and
all logic run on it, so there is no clock crossing inside the block. The
slot rate of the transmitter is recovered numerically and is never a
clock.

``rst_n`` is a synchronous, active-low reset for the whole block. It
resets all control state, and the RAM contents are not reset. While
``rst_n`` is low, ``pready``, ``m_axi_awvalid``, ``m_axi_wvalid`` and
``m_axi_bready`` are low and hit strobes are ignored. The AXI subordinate
is expected to share the reset, because a reset abandons every
outstanding write without waiting for its response. An APB transfer or
an AXI handshake in the first cycle after reset is served normally.

After reset the calibration tables are filled with the linear table
(about 200 cycles, see `Calibration tables`_). Until then no hit is
taken. Everything else is ready in the first cycle.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 10 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 384 MHz clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``lat_therm[i]``
     - in
     - 10 x 192
     - thermometer snapshot of input i (i = 8 is pilot A, i = 9 pilot B),
       tap k in bit k
   * - ``lat_hit[i]``
     - in
     - 10
     - hit strobe of input i
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 16
     - APB byte address
   * - ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 32, 4, 3
     - APB write data, byte strobes, protection (ignored)
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB read data, ready, error
   * - ``m_axi_aw*``
     - out/in
     - see text
     - AXI4 write address: ``awid`` 4, ``awaddr`` 40, ``awlen`` 8,
       ``awsize`` 3, ``awburst`` 2, ``awcache`` 4, ``awprot`` 3,
       ``awvalid``, ``awready`` (in)
   * - ``m_axi_w*``
     - out/in
     - see text
     - AXI4 write data: ``wdata`` 128, ``wstrb`` 16, ``wlast``,
       ``wvalid``, ``wready`` (in)
   * - ``m_axi_b*``
     - in/out
     - see text
     - AXI4 write response: ``bid`` 4, ``bresp`` 2, ``bvalid`` (in),
       ``bready`` (out)
   * - ``dco_word``
     - out
     - 24
     - signed steering word for an external oscillator
   * - ``dco_strobe``
     - out
     - 1
     - one-cycle strobe with each new ``dco_word``
   * - ``irq``
     - out
     - 1
     - level interrupt
   * - ``gate_valid[i][n]``
     - out
     - 8 x 2
     - gate n of data input i starts in the cycle 8 cycles ahead (see
       `Gate generator`_)
   * - ``gate_code[i][n]``
     - out
     - 8 x 2 x 12
     - fine position of that gate's start in its cycle
   * - ``gate_width[i]``
     - out
     - 8 x 16
     - GATE_WIDTH of input i, changed with the first gate of a period

Time
----

A time is a 60-bit number, a 48-bit coarse count above 12 fine bits. The
fine unit is u = P / 4096 = 0.6358 ps. Times are taken modulo 2^60, and
a time a is before a time b when the most significant bit of
(a - b) mod 2^60 is set. Every comparison in the block is made this way,
so the 48-bit wrap of the coarse count is ordinary operation. Equal times
are ordered by input number, lowest first.

The time base is a 48-bit register, ``count``. At every rising edge it
becomes 0 when ``rst_n`` is low, PRELOAD when a load is accepted, and
``count + 1`` otherwise. A load (TB_CTRL.LOAD) is accepted only while
RUN = 0 and CH_EN = 0. Events already taken still drain for a few
cycles after CH_EN is cleared, and a load that moves the count backwards
holds them in the merge until the count catches up, so firmware waits
64 cycles after clearing CH_EN before it loads. Otherwise it is refused, the count is untouched
and the PRELOAD_REFUSED cause is set. The count runs whatever RUN and
CH_EN are, and COUNT_LO and COUNT_HI read it.

The delay lines
~~~~~~~~~~~~~~~

The latches are outside the block. At each rising edge at time T, bit k
of an input's snapshot is 1 when T - t_hit > D_k, where t_hit is the time
of the photon edge and D_k the delay to the end of tap k. The strobe is
high in the first snapshot in which bit 0 is set, so the elapsed time
T - t_hit lies in (D_0, D_0 + P]. The line spans 1.1 to 1.4 P, so it
always covers that window. Near the transition the latches may flip a
few bits (bubbles).

The snapshot and strobe seen at the ports in one cycle were latched at
the edge T = count x P, where count is the value of the time base in
that port cycle. That count is the hit's coarse count. A strobe in the
cycle right after a strobe that was taken on the same input is ignored,
because two hits within two cycles cannot be resolved. A strobe is taken
only when the input is enabled in CH_EN and the tables are ready.

Codes and timestamps
~~~~~~~~~~~~~~~~~~~~

The code N of a hit is the number of ones in its snapshot (0 to 192).
Counting ones makes the code tolerant of bubbles. The table address is
a = max(N, 1) - 1, so 0 to 191. The timestamp is

   t = {coarse, 12'b0} - c[a] + SKEW[input]   (mod 2^60)

where c is the active table of that input and SKEW a signed 14-bit value
(-8192 to 8191 u) that includes -D_0 and any cable delay. Table entries
are 13 bits and lie in [0, 4096]. The subtraction and a negative skew
borrow one or two periods from the coarse count, which is how an edge
that falls past the period end is carried into the 48-bit count.

For example, a hit latched at count 1000 with N = 96 on the linear table
has c[95] = (191 x 2731) >> 8 = 2037, so with SKEW = -20 its time is
1000 x 4096 - 2037 - 20 = 4,093,943 u.

Dead time and gap
~~~~~~~~~~~~~~~~~

The dead-time mask works on full-resolution timestamps, after the
lookup. An event is accepted when it is the first accepted on its input
since reset or since the input was enabled, or when
t - t_last >= max(DEAD_TIME, 2) x 4096, where t_last is the time of the
previous accepted event on that input. A rejected event is dropped and
counted in DT_DROP. Each accepted event carries the gap
min(65535, (t - t_last) >> 12) in cycles, or 65535 for the first one.
The slot map sets the afterpulse flag from this gap.

We mask after the lookup because a mask in whole cycles drops hits
unevenly across the coarse period. With 20 ns of dead time and
DEAD_TIME = 8, hits 7.68 to 8 periods after an accepted one may be
captured seven cycles later, so a cycle mask removes them only from the
last third of the period and biases a code-density histogram by tens of
picoseconds.

Latency of the timing path
~~~~~~~~~~~~~~~~~~~~~~~~~~

A hit reaches the merge nine cycles after its port cycle, four in the
front end and five in the lookup. CH_EN and TABLES_READY are sampled two
cycles after the port cycle. A CH_EN write whose setup phase is in cycle
s therefore applies to strobes from port cycle s on, both for a bit it
clears and for a bit it sets, because the register changes at the edge
that ends the access. The code that travels with an event is the
ones count N, not the table address. A write to DEAD_TIME while events
flow applies from some event of each input within a few cycles, and
which event is first is free, so firmware changes it while the inputs
are disabled. SKEW is written only while its input is idle (see
`Changing a skew`_).

Calibration tables
~~~~~~~~~~~~~~~~~~

Each input has two table banks of 192 entries. ACTIVE_BANK (one bit per
input, reset 0) selects the bank that events read. After reset both
banks of every input are filled with the linear table
c[a] = ((2a + 1) x 2731) >> 8, and TABLES_READY is set when the fill is
done. CAL_CTRL.SWAP toggles the active bank of every input at once. A
swap takes effect between two events of each input. Every event reads
exactly one whole table, and it carries the bank it read.

The table window gives firmware access to every table. TBL_ADDR selects
input, bank and address, and each TBL_DATA access reads or writes that
entry, then steps the address. A write to the active bank is refused
with PSLVERR, so a table is always loaded into the shadow bank and
swapped in. A window access during the fill after reset waits until the
fill is done, with PREADY low, and a read with INPUT above 9 or ADDR
above 191 is refused like a write.

Calibration run
~~~~~~~~~~~~~~~

CAL_CTRL.START runs a code-density calibration on the inputs selected by
CH_MASK. Bit i of CH_MASK selects input i, and bit 8 selects both pilot
inputs, 8 and 9, but input 9 only while its CH_EN bit is set when the
run starts. Each selected input has a 192-bin histogram of 24 bits. The run
first clears the histograms in a sweep of 192 cycles, then counts every
hit the front end takes on each selected input at its table address,
before the dead-time mask, until H = 2^HITS_LOG2 hits were counted on
that input. HITS_LOG2 values below 8 act as 8 and values above 24 act
as 24. A bin stops at 2^24 - 1. With a cycle s for the START at the
unit, the sweep runs in cycles s+1 to s+192, BUSY is set and DONE
cleared from s+1, and a hit is counted if it reaches the calibration
(four cycles after its port cycle) at s+193 or later.

When an input has counted H hits it builds its shadow table in one pass
over the bins, a prefix sum:

   c[a] = min(4096, floor((2 x sum_{k<a} h_k + h_a) x 2048 / 2^HITS_LOG2))

With r the cycle in which the H-th hit is counted, the build writes
addresses 0 to 191 of the shadow bank in cycles r+6 to r+197 and then
sets SPAN_TAPS to the highest code N = a + 1 with a non-zero count.
DONE rises, and the CAL_DONE cause is set, 199 cycles after the last
selected input counted its H-th hit. BUSY covers the run only. Inputs
outside CH_MASK keep their tables. A selected input that takes no hits
keeps the run busy until a new START or a reset.

A SWAP while any input is building is held and applied right after the
last build write, so no event ever reads a half-built table. Two held
SWAPs cancel. A TBL_DATA access to a bank being built is refused with
PSLVERR. START while busy restarts the inputs that are clearing or
counting at once, and an input in its build finishes it first. A reset
abandons the run and clears DONE, BUSY and SPAN_TAPS. SWAP is global, so
an input left out of CH_MASK also swaps to whatever its shadow bank
holds. Firmware either loads those shadow banks or selects every input.

With BG_EN set, background recalibration starts once DONE is set. It
counts the out-of-gate codes that the slot map sends back, on the data
inputs of the last run's mask with the last run's HITS_LOG2. A sample is
used one cycle after it arrives, lane 0 wins when both lanes carry the
same input, and a sample in the cycle right after a counted one on the
same input is skipped. When every input of the pass has built, AUTO_SWAP
swaps the tables and starts the next pass, and without AUTO_SWAP the
pass waits for SWAP. Every background pass, the first one too, begins
with the same 192-cycle clear as a run. The first pass begins in the
first cycle b in which DONE and BG_EN are both set, and each later pass
in the cycle b in which the swap that starts it is made. A SWAP written
with its setup phase in cycle s is made in s+2, or later when a build
holds it. The sweep runs in cycles b+1 to b+192, and a sample is
counted if it is used in b+193 or later. Clearing BG_EN stops counting
at once and lets a build in progress finish. A START during background
recalibration runs normally, and background passes resume after it
while BG_EN is set.

Merge order and the watermark
-----------------------------

The ten streams of accepted events are merged into two lanes in global
time order. Lane 0 carries the older of the two events of a cycle, and
lane 1 is used only together with lane 0.

An event is released only when no later-arriving event can be older.
Every event still to come from the front ends is at or after the capture
bound B = {C, 12'b0} - 8192, where C is the newest capture count that has
reached the merge and -8192 is the most negative skew the register
allows. An event is eligible when it is before B. The merge gives lane 0
the oldest eligible event, and lane 1 the next oldest eligible event,
which may be the second event of the same input.

The merge also publishes a watermark W. No event emitted after W is
published is before W. W never decreases, except at a load of the time
base, which is taken only while every input is disabled and restarts W
and the time order from the new count. The servo and the slot map use W
for anything that must happen without an event, such as a missing pilot
or an empty frame.

Each input has a FIFO in the merge. When an event arrives at a full FIFO
it is dropped, counted in OVF_COUNT and the MERGE_OVERFLOW cause is set.

Both pilots go through the merge like the data inputs, so the lanes
carry two pilot events per pilot period of 256 slots, one of each input.
That is about 19.5 M events/s beside the detections, against the 768 M
events/s that the two lanes take.

Changing a skew
~~~~~~~~~~~~~~~

A FIFO in the merge cannot reorder, so all events of one input that are
in flight must carry the same skew. A SKEW write is therefore taken only
while CH_STAT.IDLE of that input is set, which means that none of its
events is left in the front end, the lookup or its merge FIFO. Otherwise
the write gets PSLVERR and the skew is unchanged.

A hit is taken in the cycle in which CH_EN is sampled, two cycles after
its port cycle. It counts against IDLE from the next cycle and stops
counting in the cycle after it leaves its merge FIFO. A transfer
sees IDLE as it was in the cycle before its setup phase, for a CH_STAT
read and for the decision on a SKEW write alike, and every hit taken
from that cycle on is timed with the new skew. For example, take an
idle, enabled input with a strobe at port cycle p. A SKEW write whose
setup phase is in p + 1, p + 2 or p + 3 is taken and that hit is timed
with the new skew. One whose setup phase is in p + 4 or later is refused
until the event has left the merge, and a CH_STAT read reads IDLE clear
over the same cycles.

An event reaches its merge FIFO nine cycles after its port cycle and
leaves it in the first cycle x that meets all of these:

- x is at least two cycles after its arrival, so x >= p + 11.
- The event is before {C, 12'b0} - 8192, where C is the count of port
  cycle x - 11. The merge decides eligibility two cycles after the
  capture count reaches it, so this bound lags the B of `Merge order
  and the watermark`_ by two cycles.
- The slot map does not hold the merge in cycle x.
- The event is one of the two oldest eligible events in cycle x.

For a lone event with table entry c and skew S, taken while the count
runs, this gives x = p + 12 + floor((8192 - c + S) / 4096), which lies
between p + 11 and p + 15. IDLE is then set from x + 1, and a transfer
with its setup phase in x + 2 or later sees it. For example, with
c = 2037 and S = 0 the event leaves in p + 13, a SKEW write with its
setup phase in p + 14 is refused and one in p + 15 is taken. An event
that the dead-time mask drops never reaches the merge and stops counting
in p + 9.

An enabled input can leave IDLE at any hit, so firmware clears its CH_EN
bit, polls CH_STAT until IDLE is set, writes SKEW and sets CH_EN again.
The first poll must start at least one cycle after the CH_EN write ends
(setup phase in s + 3 or later for a write with its setup phase in s).
The last strobe that the write lets in is at port cycle s - 1 and counts
against IDLE only from s + 2, so a poll right after the write can read
IDLE set while that hit is still in flight. The SKEW write that follows
is then refused with PSLVERR, which leaves the skew unchanged.
Other inputs keep running. IDLE rises once the last event of the input
has left the merge, which takes longer while the lanes are held. A write
that finds an enabled input idle is taken too. The dead-time mask then
compares the next event with the last one accepted before the change,
modulo 2^60, so an event that a lowered skew puts before it is accepted
with gap 65535.

No wait is needed before the input is enabled again. The capture bound
B uses the most negative skew the register allows, not the skews in
use, so every event taken after the change is at or after B, and
everything the merge has emitted was before an earlier B. A lowered
skew thus never puts an event below an emitted event or below W.

Epochs
------

The servo publishes the recovered time base as epochs. Epoch k is the
time of slot 0 of pilot period k, with a 22-bit fraction. Each epoch
carries its own slot period and reciprocal, and the slot map uses only
the integer 60 bits of the epoch. The slot period T_s is a 10.22 fixed-point number of fine
units and the reciprocal R = floor(2^63 / T_s) is exact. The nominal
T_s of 400 ps is 629.1456 u (SLOT_PERIOD = 0x9D495183). R saturates to
2^32 - 1 for SLOT_PERIOD at or below 2^31 (512 u), so the supported range
is above that. A new SLOT_PERIOD takes about 46 cycles to reach the
epochs, because the reciprocal is iterated. Until then the old period
and reciprocal stay in use as a pair, and E_{k+1} = E_k + 256 times the
period of epoch k. No epoch is published before the first reciprocal
exists, and pilot events before it are ignored.

Servo modes
~~~~~~~~~~~

The servo runs the epochs in one of two modes. Open loop steps them by
SLOT_PERIOD alone, and closed loop steers them from the pilot with the
loop described below. SERVO_CTRL.CLOSED_LOOP selects the mode. The
servo takes it at every RESTART and in every cycle in which neither mode
has started, so a write while epochs run waits for the next RESTART.
After reset the mode is open loop.

An acquisition hand-off switches to closed loop at once, whatever
CLOSED_LOOP holds, so the driver sequence locks without writing it. The
servo stays in closed loop until a RESTART takes CLOSED_LOOP again. A
hand-off in the same cycle as a RESTART is dropped.

.. list-table::
   :header-rows: 1
   :widths: 16 34 26 24

   * - Mode
     - LOCK_STAT.STATE
     - PILOT_LOCK, LOCK_FREQ, LOCK_PHASE
     - DCO word from
   * - open loop
     - IDLE, then OPEN_LOOP from epoch 0
     - 0
     - SLOT_PERIOD
   * - closed loop
     - IDLE, then PULL_IN, LOCKED, HOLDOVER or COAST
     - the loop's lock, FREQ_PPB and PHASE_FS
     - SLOT_PERIOD until the loop starts, then the loop period F

In either mode the DCO word is (P - 0x9D495183) >>> DCO_SHIFT for the
period P of the table, saturated to signed 24 bits. ``dco_strobe`` is
high for one cycle in the cycle after each epoch is published, with
that epoch's word on ``dco_word``.

Open loop
~~~~~~~~~

The first pilot event (input 8) after reset or SERVO_CTRL.RESTART gives
epoch 0 at its own time, fraction 0, pilot index 0. Every later epoch
adds 256 x SLOT_PERIOD in 60.22 fixed point, modulo 2^60, so the epoch
wraps with the coarse count and never saturates. Epoch k+1 is published
when W reaches E_k + 128 x T_s, which is long before any event can need
it. Later pilot events do not steer the epochs in this mode.

Pilot acquisition
~~~~~~~~~~~~~~~~~

ACQ_CTRL.START, taken only while the acquisition is idle, finds the
pilot's frequency and phase from cold. It samples SLOT_PERIOD, SPAN_PPM
(values above 27 act as 27) and DWELL_US, clears DONE and FAIL, sets
BUSY and clears the eight histograms in 2,048 cycles. PERIOD_SLOTS is
not used, because a pilot period is always 256 slots.

Each pass lasts DWELL_US x 384 cycles of watermark time and tests eight
frequency hypotheses at once. Hypothesis h has the pilot period
T_h = 256 x SLOT_PERIOD x (1 + f_h) and its own epoch, which steps by T_h
when W is strictly past epoch + T_h. A pilot event in the dwell adds one
to bin ((t - epoch) x R_bin) >> 32 mod 2,048 of each hypothesis, where
R_bin = floor(2^57 / SLOT_PERIOD) makes a bin 50 ps. The coarse passes
cover f_h = -S + 8p + j ppm (S = SPAN_PPM) in ceil((2S + 1) / 8) passes,
seven for S = 25, and ACQ_STAT.PASS counts them from 0.

After each pass the histograms are scanned in about 2,068 cycles (5.4
us) through a 16-tap cyclic correlator, out[k] = sum_j tap_j x
H[(k - 15 + j) mod 2048], with the signed taps of TEMPLATE, and each bin
is cleared as it is read. The scan keeps the peak, its two neighbours
and the second peak, which is the best output 9 or more bins away. The
highest coarse peak wins. A final pass (PASS = 7) then runs eight
hypotheses at (2j - 7)/16 ppm around the winner, all starting from the
winner's interpolated pilot position in the middle of its dwell.

The final winner must have a positive peak of at least MIN_PEAK with
16 x peak >= RATIO x second. Otherwise FAIL and the ACQ_FAIL cause are
set and nothing is handed over. On success the phase drift of the final
winner since the coarse position gives the frequency, because peak
heights 1/8 ppm apart differ by less than their counting noise. The
period handed to the servo is SLOT_PERIOD + the winner's offset + 
SLOT_PERIOD x drift / D, where D is the watermark time between the two
positions. The epoch is the winner's interpolated pilot position, with
the parabolic interpolation (r - l) / (2 (2c - l - r)) clamped to half a
bin. DONE, the ACQ_DONE cause and the hand-off come in one cycle.
ACQ_FREQ reads the hypothesis in ppb (positive for a pilot period longer
than SLOT_PERIOD) and ACQ_PHASE the low 32 bits of the epoch. ABORT drops BUSY at once with no hand-off. With S = 25 and
DWELL_US = 100 the whole acquisition takes about 0.86 ms.

The frequency handed over is only as good as the two positions it comes
from. Each position averages the jitter sigma_j of the N pilots in its
dwell (N is about DWELL_US x 1000 / 102.4, less missing pilots), and the
correlator and interpolation leave it an error of about
1.26 sigma_j / sqrt(N) with the reset template at 30 ps. A coarse
position also carries an interpolation bias of up to 2.4 ps (1.8 ps RMS)
that depends on where the pilot falls within its bin. The RMS frequency
error is therefore about

   sqrt(2 x (1.26 sigma_j)^2 / N + (1.8 ps)^2) / D,   D = n x (DWELL_US + 5.4 us)

where n counts the passes from the winning coarse pass to the final
pass. The table gives the accuracy for n = 1 at 30 ps RMS of pilot
jitter, which is the worst case and the one every SPAN_PPM of 3 or less
gets. We took it from a simulation of the estimator described above at
the least favourable offsets and rounded it up. It lies up to 25 %
above the formula when the offset falls on a coarse hypothesis, because
the final pass then sees the pulse centred on a bin edge, where the
interpolation is noisiest. Fewer than one acquisition in 10,000 exceeds
the bound. A larger n divides both figures by about n. With a dwell of
25 us or less the winner can come from a pass next to the true offset,
since a hypothesis a few ppm off hardly lowers the peak, so n varies from
one acquisition to the next.

.. list-table::
   :header-rows: 1
   :widths: 20 20 30 30

   * - DWELL_US
     - Pilots
     - RMS error (ppb)
     - Bound (ppb)
   * - 10
     - 98
     - 450
     - 1,700
   * - 25
     - 244
     - 170
     - 600
   * - 100
     - 977
     - 30
     - 100

Closed loop
~~~~~~~~~~~

The loop starts from the first pilot at SLOT_PERIOD in state PULL_IN,
like open loop, or from an acquisition hand-off at any time. A hand-off sets the
period to the handed-over period and the epoch to the handed-over
epoch, restarts the epochs at the slot map like RESTART, and then
advances the epoch one pilot period every six cycles, without
publishing, until it has caught up with W.

Pilot events wait in an 8-entry queue (a full queue drops the event and
counts an outlier). The decision for pilot k is made once W is half a
pilot period past E_k, or later with a second pilot (see `Second
pilot`_). The phase error is e_k = t + A - E_k for the
event nearest E_k, where A is the photon offset below. In PULL_IN and
COAST every event within half a period is a candidate. In LOCKED and
HOLDOVER only events within LOCK_WIN are.

The loop keeps the period F (unsigned 10.54 fine units), the phase
correction phi (signed 32.32), N (60.32, modular) and the epoch
E = N + phi. Per measured pilot

   phi += (Kp x e) >> 16,  F += (Ki x e) >> 10,  N += F >> 14

with e in signed 21.16 fine units, Kp = (BW x 256114764) >> 16 (0.32)
and Ki = (BW^2 x 29829) >> 16 (0.48), which give a damping of 0.707 with
BW the natural frequency in Hz. F and phi saturate at their limits and
never wrap. F stays within about 99 ppm of the seed period and phi
within 2^15 u (20.8 ns). A missing pilot freezes both corrections and
only advances N.

Pull-in runs at max(BW_HZ, 8 kHz) for 5/(zeta wn). PILOT_LOCK is set at
the first decision after that hold at which LOCK_N consecutive measured
pilots, this one included, lie within LOCK_WIN and the loop has settled.
The bandwidth then halves, each stage held 3/(zeta wn), down to BW_HZ.
The gains are recomputed by a shift-add multiplier in about 70 cycles at
each change.

The loop has settled when each of the last three windows of PULL_IN had a
mean phase error within SETTLE_LIMIT. A window is 256 consecutive measured
pilots, and the windows follow one another from the start of PULL_IN.
Its mean is the sum of the 256 errors e, each in fine units with four
fraction bits (rounded down), divided by 256 and rounded down, and it must
lie within +/-SETTLE_LIMIT. A window counts from the decision after its
last pilot. Every entry to PULL_IN (a start, a hand-off, a lock loss, a
recovery from COAST or a rebase) starts the windows afresh, so the rule
holds for the first lock and for every relock. HOLDOVER returns to LOCKED
without it.

The rule keeps lock from being declared while the loop still rings from a
phase step. After a step of 5 ns in the pilot's path at BW_HZ = 8000 the
pull-in hold ends about 148 us after the step, but the loop has only
settled to within the tracking figures about 120 us later, and PILOT_LOCK
returns then. A pull-in that starts on the pilot's grid, as after a
hand-off, settles within the hold, so there the rule lengthens the
pull-in only when 5/(zeta wn) is shorter than three windows (79 us),
which is for BW_HZ above about 14 kHz. A window's mean carries the pilot jitter divided by
16, 1.9 ps RMS at 30 ps of jitter, so the reset limit of 12 u (7.6 ps)
lies four of those away. SETTLE_LIMIT must grow with the jitter, or lock
waits for windows that pass only by chance. Firmware that writes
LOCK_CFG as a whole word must therefore carry SETTLE_LIMIT along: a
value of 0 passes only windows whose mean is exactly 0, and lock then
practically never comes.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Pilot outcomes
   * - PULL_IN
     - a candidate is applied. Lock is gained as above, once the loop has
       settled.
   * - LOCKED
     - a candidate is applied. An event only outside LOCK_WIN is an
       outlier and a bad pilot, freezes the corrections and resets the
       miss count. LOCK_N consecutive bad pilots lose lock (LOCK_LOSS,
       LOCK_LOST cause) and return to PULL_IN. No event is a miss and
       enters HOLDOVER.
   * - HOLDOVER
     - a lone event, an outlier or no event counts as a miss. Two
       consecutive pilots within LOCK_WIN that agree within LOCK_WIN
       resume LOCKED. HOLDOVER_PILOTS consecutive misses lose lock
       (LOCK_LOSS, LOCK_LOST cause) and enter COAST.
   * - COAST
     - epochs run on at F. Two agreeing pilots restart PULL_IN.

Missing pilots never count towards the LOCK_N bad pilots, so a 200 us
dropout (1,953 pilots) is bridged with lock held when HOLDOVER_PILOTS
is 4096. Noise inside the old half-period window during a dropout is
counted as outliers and never moves the loop. LOCK_STAT reads locked in
HOLDOVER, but records are flagged unlocked there, because the epoch
state is not LOCKED. A reset or RESTART drops lock without a LOCK_LOST
cause.

The photon-aided correction sums PHOTON_COUNT in-gate residuals from the
slot map into a batch. Over the same cycles it sums the loop's bandwidth
B in Hz once per cycle into the batch's weight W, where B is the gear's
bandwidth (BW_HZ once the gear has stepped down). W is bounded at 2^L
with L = min(26 + PHOTON_SHIFT - ceil(log2 PHOTON_COUNT), 28). At the
end of each batch the correction adds

   (sum x ((W x T_s) >> 24)) >>> (13 + PHOTON_SHIFT)

to A, which has 24 fraction bits of a fine unit and is bounded at
+/-1024 u. The loop uses A cut to 16 fraction bits. The batch, its weight
and A advance only while LOCKED, hold in the other states, and are
cleared on RESTART and at a new pull-in. Keeping A apart from phi stops
the integrator from cancelling the photon term and winding phi up.

A batch thus moves A by its mean residual times (PHOTON_COUNT /
2^PHOTON_SHIFT) x W / 2^27, and W grows with the batch's duration. A
therefore integrates the mean residual at 2.86 x B x PHOTON_COUNT /
2^PHOTON_SHIFT per second, whatever the detection rate, which places the
correction's crossover at 0.455 x B x PHOTON_COUNT / 2^PHOTON_SHIFT Hz.
With the reset PHOTON_CFG that is 0.455 B, and the light's offset from
the gate centre decays about tenfold in every 1/B seconds. A PHOTON_SHIFT
above log2 PHOTON_COUNT slows this in proportion. The bound on W keeps
every step within half the batch's mean residual. With the reset
PHOTON_CFG it applies once a batch takes longer than 2^26 / B cycles
(175 us at B = 1000, 1.75 ms at 100 Hz), and the offset then halves about
once per batch, so at low detection rates a smaller PHOTON_COUNT settles
faster. The bound also limits the first step after a gap in the light.
With 2^PHOTON_SHIFT at least PHOTON_COUNT the correction keeps a phase
margin of at least 45 degrees against the loop at every BW_HZ and
detection rate. A smaller PHOTON_SHIFT raises the gain and lowers the
margin, to about 20 degrees at twice the reset gain.

After lock the gear holds 4000 Hz and then 2000 Hz before it reaches a
BW_HZ of 1000. At 128 M in-gate detections per second (a batch every
8 us) with the reset PHOTON_CFG, the offset stays below a tenth of its
first value from 0.2 ms after PILOT_LOCK and below a thirtieth from
1 ms. With the light up to 40 ps from the gate centre, the tracking
figures therefore hold from 1 ms after PILOT_LOCK at that rate and
BW_HZ.

The epochs carry the last exact period and reciprocal pair, which lags
F by one or two updates. The DCO word comes from F[63:32]. FREQ_PPB is ((SLOT_PERIOD << 32) - F) >>> 16 times R x 61035 >> 65,
positive when the slot rate is faster than SLOT_PERIOD says. PHASE_FS is
the last applied e x 40690 >> 22, and the epoch's phase error is
e >>> 16 in fine units.

Tracking accuracy
~~~~~~~~~~~~~~~~~

Once PILOT_LOCK is set, the slot and phase of a detection record place
that detection's own timestamp t on the transmitter's slot grid as a
noiseless pilot would give it. Slot 0 of pilot period k lies at the
undisturbed pilot edge of period k plus the active pilot input's D_0 and
SKEW, and a slot is 1/256 of the pilot period. Take the record's position
p = 4096 x (LEN x frame + slot) + phase in 1/4096 slot and the grid
position g of t. For every record after lock that is not flagged servo
unlocked, p - g - 4096 x 256 x K must stay within 25 ps plus one phase
step (0.1 ps), and its RMS over the run within 5 ps, where K is one
whole number of pilot periods for the whole locked run, because the
epoch count starts wherever the hand-off left it. These are the
tracking figures of the product brief. While the photon-aided
correction runs, g lies instead on the grid on which the mean phase of
the in-gate detections is the gate centre, because the correction moves
the epochs there, and the figures apply once it has settled (see `Closed
loop`_). Light spread evenly over the slot gives A no restoring force,
and A then wanders by up to 1.8 ps RMS per batch of 1,024 photons.

Records in HOLDOVER carry the servo-unlocked flag, although PILOT_LOCK
stays set there, so they are outside the figures. After a dropout that
enters HOLDOVER, the loop returns to LOCKED and the records lose the
flag at once, while the loop still corrects the phase that it drifted in
holdover. The figures apply to them again once the loop has settled. At
BW_HZ = 1000 the figures hold through a 200 us dropout, records in
HOLDOVER included (`top_pilot_dropout`, `servo_dropout`). At higher
bandwidths the period that holdover runs on carries more of the pilot
jitter, so records in and right after such a dropout can lie outside
the figures.

A switch of the active pilot ends neither the locked run nor its K.
From the switch on, g lies on the grid that the switch left. Its slot 0
lies at the new active pilot's undisturbed edge plus that input's D_0
and SKEW, less the offset D that the switch froze (PILOT_OFFSET_A or
PILOT_OFFSET_B). The new pilot's edge of period k is the one expected at
E_k + D, so this grid keeps the numbering of the epochs. It differs from
the grid before the switch by the standby's error at the switch, a step
of the size given in `The standby`_. The records after each switch are
held to the figures against the grid that switch left. Against the grid
on which the locked run began they also carry the steps of every switch
since and any drift of the two paths against each other, and the
figures are not held there. By the estimate in `The standby`_, two
switches at BW_HZ = 8,000 to 10,000 move the records off that grid by
up to about 4.2 ps RMS, which with the loop's own noise can take the
RMS over a run past 5 ps. While the photon-aided correction runs, g
stays on the light's grid across a switch. After the switch the loop
moves the epochs off it by the standby's error, and the correction takes
that offset out as it takes out any offset of the light (see `Closed
loop`_), so the steps of successive switches do not add up there.

We hold a record to its own timestamp and not to the photon's true edge,
because the TDC error of one detection is not a tracking error. Against
the true edge the error also contains the timestamp's own error: half
the widest tap (up to about 13 ps on a 1.4 P line with taps of +/-40 %),
the table's counting error of 2048 / sqrt(H) u RMS at mid-line (1.3 ps
for H = 2^20, 10 ps for H = 2^14), and D_0[i] - D_0[8] where SKEW does
not remove it (up to one tap, about 26 ps). A detection near a slot edge
can therefore land in the slot next to its true edge's slot. Pilot
jitter reaches the grid only through the loop. At BW_HZ = 1000 the loop's
noise bandwidth is about 3.3 kHz, so 30 ps RMS of pilot jitter leaves
30 ps x sqrt(2 x 3.3 kHz x 102.4 ns), about 0.8 ps RMS.

Second pilot
~~~~~~~~~~~~

Links that carry the pilot on two paths give the block a second pilot
input, so the slot grid survives the fade of one path. Input 8 is pilot
A and input 9 is pilot B. Both come from the transmitter's one clock, so
they have the same period and differ only by a path delay that can take
any value and drifts slowly. The loop follows one of them, the active
pilot, and a standby detector measures the other against the loop's own
epochs. When the active pilot fails, or firmware asks, the loop switches
to the standby and applies its offset, so the slot numbers and frame
numbers go on without a slip and the slot grid steps only by the
standby's error (see `The standby`_ and `Tracking accuracy`_).

Pilot B has its own front end, calibration tables, skew, dead-time mask
and counts, and goes through the merge like pilot A. Neither pilot makes
a record. Input 9 is disabled after reset (CH_EN bit 9 is 0), so a
block whose second pilot port is not connected works exactly as it did
with one pilot, and a calibration run never waits for hits that cannot
come. Firmware that uses pilot B sets CH_EN bit 9 before it calibrates.
CAL_CTRL.CH_MASK bit 8 then selects both pilot inputs, so the driver
sequence's mask of 0x1FF calibrates and swaps all ten inputs.

With PILOT_SEL at its reset value (SELECT = A, PROTECT = 0) input 9 is
ignored by the acquisition and the servo, and the block behaves as it
did with one pilot. Once enabled, input 9's events still reach the
merge, the calibration and STATS_PILOT1.

Offsets and the active pilot
............................

Each pilot p has an offset D_p in fine units, signed, in [-T_p/2,
T_p/2), where T_p = 256 x F is the pilot period of the loop. Pilot p's
event of period k is expected at E_k + D_p. The active pilot's offset
is frozen, and the loop measures

   e_k = t + A - E_k - D_active

for the event nearest E_k + D_active, so the epochs stay where they were
across a switch. PILOT_OFFSET_A and PILOT_OFFSET_B read D_A and D_B in
1/256 fine unit (signed 24.8).

ACQ_CTRL.START, SERVO_CTRL.RESTART and the first pilot of open loop or
of a closed loop started without a hand-off use the pilot named by
PILOT_SEL.SELECT. The acquisition samples SELECT at START, runs only on
that input's events and hands the pilot over with its result. A hand-off
or a start from the first pilot makes that pilot active with offset 0,
sets the other pilot's offset to 0 and puts the standby in ABSENT. Open
loop steps the epochs from the first pilot of the pilot named by SELECT
when it starts, and takes no further notice of either pilot.

In LOCKED and HOLDOVER the active pilot's candidates lie within LOCK_WIN
of E_k + D_active. The decision for period k is made once W has passed
the latest of E_k + T_p/2, E_k + D_active + LOCK_WIN and, while the
standby measures, E_k + D_standby + LOCK_WIN, so that
every event the decision needs has arrived. With both offsets 0, or with
D_active = 0 and no standby, that is the decision time of one pilot.

Each pilot has its own queue, and its events are sorted into periods by
its own offset D_p. An event before E_k + D_p - T_p/2 belongs to no period
still open and is dropped (for the active pilot it counts an outlier).
Period k ends at E_k + D_p + T_p/2 for an offset of 0 or less, and at the
later of E_k + T_p/2 and E_k + D_p + W_p for a positive one, where W_p is
that pilot's window (LOCK_WIN, or T_p/2 in PULL_IN and COAST). Events at
or past the end wait in the queue for a later period, because with a
negative offset the window of period k opens before the decision of
period k - 1. An event therefore lies in at most one period's window. In
LOCKED an event of period k outside LOCK_WIN is an outlier and a bad
pilot, as with one pilot.

The next bundle must be published before W reaches E_{k+1}, so a late
decision bounds LOCK_WIN. While PROTECT is set or D_active is not 0, a
LOCK_WIN above LOCK_WIN_MAX acts as LOCK_WIN_MAX (see the table below).
The bundle leaves the servo 14 cycles after W passes the decision point
(three to register and compare the watermark, ten for the update, one to
publish), and later when pilot events are still queued ahead of the
decision. The latest decision is E_k + T_p/2 + LOCK_WIN, and T_p/2 is at
least 80,522 u with F within 100 ppm of 256 x 629.1456 u, so LOCK_WIN
must stay below 80,522 - 14 x 4,096 = 23,178 u. LOCK_WIN_MAX = 16,384 u
(4 cycles, 10.4 ns) leaves 1.6 cycles for queued events. A detection
past E_{k+1} that still finds only E_k is mapped correctly while its dt
fits in the slot map's 18 bits, which at the latest bundle
(E_k + 153,250 u) leaves 26 cycles of merge backlog.

PULL_IN and COAST use windows of half a period around E_k and always run
with D_active = 0. When the loop enters PULL_IN on a loss of lock, or
COAST at the end of holdover, with D_active not 0, it rebases: the
epochs move by D_active, D_active becomes 0, and the other pilot's offset
is reduced by the same amount and wrapped into [-T_p/2, T_p/2). The
epochs then catch up with W as after a hand-off: the new series starts,
with pilot index 0, at the first of E_{k+1} + D_active, E_{k+2} +
D_active, ... that lies more than half a pilot period ahead of W, so no
detection already mapped lies after it. A rebase is an epoch restart at
the slot map, exactly as a hand-off is, and records between the restart
and the first epoch of the new series are uncovered. No record
is mapped across it, slot numbers never decrease, the frame number
continues and the next frame starts at the first m = d after the new
epoch 0 (see Frames). The grid therefore moves at a rebase, and frame
sync must find the frame offset again. Records are flagged unlocked in
PULL_IN and COAST in any case.

The standby
...........

While PROTECT is set and the loop is LOCKED or HOLDOVER, a second phase
detector watches the other pilot against the same epochs, with a queue
of its own as large as the active's (a full queue drops the event and
counts a standby miss). PILOT_STAT.STANDBY reads its state.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Behaviour
   * - ABSENT
     - the first standby event seeds D = (t + A - E_j) wrapped into
       [-T_p/2, T_p/2), where E_j is the newest epoch not after t with
       its fraction cut to 16 bits and A is the loop's photon offset, and the detector enters SEEDING with
       no measurement counted. The first decision after the seed neither
       measures the standby nor waits for it, so a seed never delays an
       epoch, and measurements start at the decision after that.
   * - SEEDING
     - at each decision of the active pilot for period k, the standby
       event nearest E_k + D within LOCK_WIN gives the measurement
       m = t + A - E_k - D, and D moves towards it. No event in the window is
       a standby miss. QUALIFY_N measurements since the seed make the
       standby QUALIFIED. Misses in between are allowed.
   * - QUALIFIED
     - measured as in SEEDING. The standby can now take over.

In SEEDING and QUALIFIED, SWITCH_MISSES consecutive standby misses
return the detector to ABSENT. A decision that loses lock measures no
standby. The n-th measurement after the seed
(n = 1, 2, ...) adds m >>> s to D with s = min(1 + floor(log2 n),
AVG_LOG2), so the gain starts at 1/2, halves each time the count of
measurements doubles, and stays at 2^-AVG_LOG2 once it gets there. D
starts as the running mean of its measurements and then becomes an
exponential average. D is kept in fine units with 16 fraction bits. An
offset that drifts past +/-T_p/2 wraps by T_p, which only moves the
standby's association by one period. A wrap past +T_p/2 leaves the next
decision without a standby event, which counts one standby miss, and a
wrap past -T_p/2 drops one event as before its period. A QUALIFY_N below
2^AVG_LOG2 acts as 2^AVG_LOG2.

The standby detector stops, and its state returns to ABSENT, when
PROTECT is written 0, when the loop leaves LOCKED and HOLDOVER, and at a
switch. Its offset stays readable until the next seed.

At 30 ps RMS pilot jitter and AVG_LOG2 = 8 the standby's offset has an
error of about 1.3 ps RMS from the jitter of its own events, and the
loop's epochs add their own noise (about 0.8 ps RMS at BW_HZ = 1000), so
a switch leaves a step of about 2 ps RMS in the grid. The epochs' noise
scales with the square root of BW_HZ (see `Tracking accuracy`_), from
about 0.25 ps RMS at BW_HZ = 100 to 2.5 ps at 10,000, so a switch steps
the grid by about 1.5 ps RMS at BW_HZ = 100 and by up to about 3 ps RMS
at 8,000 to 10,000. The steps of successive switches are independent,
so after n switches the grid has moved by about sqrt(n) times one step,
2 x sqrt(n) ps RMS at BW_HZ = 1000. A drifting offset adds a lag,
because the average follows a drift of r per period about 2^AVG_LOG2
periods late, so a switch also steps the grid by about r x 2^AVG_LOG2.
For a drift of 1 ns in 30 ms at AVG_LOG2 = 8 that is 0.9 ps, and for
1 ns in 3 ms it is 8.7 ps. The floor of 4 on SWITCH_MISSES keeps
switches rare under random missing pilots: at 1% missing on both pilots a run of four
misses comes about once in 10^8 periods.

Switching
.........

A switch is made only at a decision of the active pilot, and only to a
QUALIFIED standby. It is made in one of two ways.

- Automatic, while PILOT_SEL.AUTO and PROTECT are set and the loop is
  LOCKED or HOLDOVER: the active pilot has had no candidate within
  LOCK_WIN at SWITCH_MISSES consecutive decisions, this one included,
  and the standby is QUALIFIED after this decision's measurement (one
  that qualifies at it counts, one that returns to ABSENT at it does
  not). SWITCH_MISSES below 4
  acts as 4.
- Manual: writing PILOT_SEL.SWITCH = 1 requests a switch. The request is
  judged at the next decision of the loop. It is taken if the loop is
  LOCKED or HOLDOVER, the decision keeps lock and the standby is
  QUALIFIED after this decision's measurement. Otherwise it is
  refused: PILOT_STAT.SWITCH_REFUSED is set and nothing changes. A
  request written while the loop is in any other state is refused when
  it reaches the servo, without waiting for a decision. For such a write
  with its setup phase in cycle s, a read whose setup phase is in s + 5
  or later sees SWITCH_REFUSED set, and one in s + 4 does not yet. A
  request that reaches the servo in the cycle of a decision waits for
  the next one, and no switch is made in a cycle in which a RESTART, a
  start or a hand-off restarts the loop.

The decision at which a switch is made still applies the old active's
outcome to the loop, so exactly one pilot outcome reaches the loop per
period. If that decision loses lock (the lock rules of Closed loop act
first), no switch is made. From period k + 1 on the loop measures the
new active pilot with its offset frozen, and the old active becomes the
standby in ABSENT. A switch in HOLDOVER returns the loop to LOCKED at
once, because the new pilot is already qualified. The lock state, the
miss and bad-pilot runs, the gains and the gear are otherwise kept, and
the first measured pilot of the new active clears the runs as any
measured pilot does. The new pilot's events stay in its own queue, so
its event of period k + 1 counts even when it came before the switch.
The old active's events still waiting are dropped and not counted. The
new active's offset is the standby's offset after the measurement of
the switching decision.

At every switch SELECT is set to the new active pilot, SWITCH_COUNT
counts one (saturating), and the PILOT_SWITCH cause is set. The active
pilot reads in PILOT_STAT.ACTIVE, and the first word of every frame-start
record carries it in bit 57 (0 for A, 1 for B).

SWITCH_MISSES must be below LOCK_N and below HOLDOVER_PILOTS. If it is
not, the lock rules act first, as with one pilot: LOCK_N bad pilots lose
lock into PULL_IN, HOLDOVER_PILOTS misses into COAST.

In COAST, two agreeing pilots of either input (of input 9, or of input 8
when B is active, only while PROTECT is set) restart PULL_IN. When both
inputs agree at the same decision, the pilot named by SELECT wins. The
winner becomes the active pilot with offset 0 and is written into
SELECT, and the other pilot's offset is kept. A recovery onto the other
pilot does not apply that pilot's error e through the gains. It moves the
epochs by e instead, as an epoch restart at the slot map that catches up
with W like a rebase, so the pull-in starts on the new pilot without a
phase step of up to T_p/2, which would ring and hold off lock until the
loop has settled. A recovery onto the active pilot applies its error as
with one pilot. In COAST the other pilot's
events are searched within half a period of E_k, as the active's are,
and a full queue of them counts a standby miss. A recovery is not a
switch: it counts nothing in SWITCH_COUNT and sets no PILOT_SWITCH
cause, even when it moves the loop to the other pilot.

Configuration and reset
.......................

PILOT_SEL and PILOT_SWITCH_CFG are not shadowed, because the servo is
not framed. A write is seen by the servo from the second cycle after
its transfer completes, and a SWITCH request reaches the servo in that
same cycle, together with the fields written with it. A write of SELECT
never switches, so a read-modify-write of PILOT_SEL is harmless. If the
hardware sets SELECT at a switch in the cycle in which a write of
PILOT_SEL is taken, SELECT takes the hardware's value and the other
fields take the written ones.
A write of PROTECT = 0 stops the standby detector and never changes the
active pilot, so the loop goes on with the pilot it follows.

Reset returns PILOT_SEL and PILOT_SWITCH_CFG to their reset values, the
active pilot to A, the standby to ABSENT, both offsets to 0 and
SWITCH_COUNT and STANDBY_MISS to 0. RESTART and an acquisition
hand-off clear both offsets and the standby too, but keep the counts.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Value
   * - LOCK_WIN_MAX
     - 16,384 u (about 10.4 ns)
   * - latest decision
     - E_k + T_p/2, E_k + D_active + LOCK_WIN or, while the standby
       measures, E_k + D_standby + LOCK_WIN, the latest. At most
       E_k + T_p/2 + LOCK_WIN_MAX.
   * - gate generator
     - LATE begins at a merge backlog stated in `Which epoch a gate uses`_
       for the latest decision

Slot mapping
------------

Each detection is mapped onto the slot grid with the newest epoch that
is not after it. With dt = t - E (18 bits) and the 50-bit product
dt x R, the slot is bits [49:41] and the in-slot phase bits [40:29]. A
slot of 256 or more has 256 subtracted and adds one to k.
The mapped slot is

   m = (256 x k + slot - z) mod LEN,   0 <= m < LEN

where k is the number of the epoch counted from epoch 0 and LEN = 256 x
(FRAME_CFG.LEN_PILOTS_M1 + 1) is the frame length in slots, up to 65,536,
that the last frame start took.
The origin z is 0 from epoch 0 of each epoch series on, so that m = 256
x (k mod LEN/256) + slot, until a frame start takes a new LEN and moves
it (see `Configuration commit`_). Until the first frame start after a
reset or an epoch restart, z is 0 and m counts modulo the LEN in effect.
The slot map forms m by counting, so LEN/256 need not be a power of two.

An event that no epoch covers is mapped just before the first epoch it
can see. That is an event before epoch 0, or one whose dt does not fit
in 18 bits. It gets the m of slot 255 of epoch k - 1, (256 x k - 1 - z)
mod LEN, for the epoch k it was compared with, or m = LEN - 1 when there
is no epoch yet, phase 0 and the servo-unlocked flag.

An event at exactly E_0 belongs to slot 0 of epoch 0, with phase 0. Equal
times go by input number, so detections tied with the first pilot come
ahead of it in the merged stream and reach the slot map before epoch 0
exists. The slot map therefore compares a detection that found no epoch
with epoch 0 once more, four cycles later. A tied detection that leaves
the merge at most five clock cycles before the pilot is covered, and its
stream cycle counts as mapped with epoch 0 for the servo state of a
frame-start record. One that leaves six or more cycles before it gets
the uncovered mapping with no epoch. The same holds for the first epoch
after every restart of the epochs.

Above the specification's rates, with a dead time of 2 cycles and bursts
beyond what two lanes carry, the merge can build a backlog of tens of
cycles. While it drains, the watermark runs ahead of the count and can
pass the newest epoch by more than one and a half pilot periods before
the servo publishes the next one. Records stay exact as long as each
detection lies within the reach of the epoch it is compared with (its dt
fits in 18 bits, about 1.6 periods), and a detection beyond that reach is
mapped uncovered as above. In `top_gate_backlog_records` (`make test`) a
backlog of 64 cycles left no detection uncovered.

The merge sends two events per cycle while it has eligible ones, and
tied events are eligible together, so the eight data inputs leave at
most four cycles before the pilot. Only a hold by the slot map stretches
this. The slot map holds the merge for single cycles, never two in a
row, while its output is behind the stream: each frame-start record puts
it one cycle behind and each offset search (an arm from OFFSET_ARM or
frame sync) three, and each held cycle makes up one. A tie is therefore
left uncovered only when the merge is held twice or more between it and
the pilot. No frame starts are placed before epoch 0, so that takes an
offset search shortly before the pilot, or frame starts of the old
epochs still being made up after a restart.

The slot in frame is s = (m - d) mod LEN, where d < LEN is the frame
offset in effect. The flags of a detection record are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Flag
     - Set when
   * - in gate
     - the phase lies in [GATE_START, GATE_END) modulo 4096. The window
       may wrap, and GATE_START = GATE_END means the whole slot.
   * - in marker
     - s < MARKER_LEN
   * - afterpulse
     - the event's gap is below AP_WINDOW
   * - servo unlocked
     - the event is not covered, or the epoch's servo state is neither
       OPEN_LOOP nor LOCKED

Pilot events of either input make no record, background sample or
residual. Every covered out-of-gate detection also goes to the
calibration as a background sample, and every covered in-gate
detection gives the servo a residual, the phase minus the gate centre
GATE_START + ((GATE_END - GATE_START) mod 4096) / 2, as a signed 12-bit
number. Background samples and residuals are not gated by RUN. A
whole-slot gate (GATE_START = GATE_END) gives no residuals, so the
photon-aided correction only runs with a gate narrower than the slot.
We chose this because light spread over the whole slot has no phase
mean to track, and A would random-walk by up to 1.8 ps per 1,024
photons.

Frames
------

The slot map counts frames with a 48-bit frame number. After reset the
frame number is 0 and the slot map stands at the last slot of frame 0.
A frame starts wherever the slot in frame wraps below that of the
previous point in the stream, which is at every m = d. Each frame start
puts a two-word frame-start record into the stream with the new frame
number. It follows every record of the old frame and precedes every
record of the new one. It goes out when the first record of the new
frame arrives, or when W, mapped like an event, is more than one slot
past the boundary, whichever is first. The second word carries the
servo state, DCO word and phase error of the newest epoch held when the
record or watermark that placed it was mapped. A frame with no detection therefore still gets its frame
start, and several boundaries in a row give several frame starts.

With d = 1,000 and LEN = 65,536, a detection at m = 999 is the last slot
of its frame (s = 65,535), and one at m = 1,000 starts the next frame
with s = 0.

A restart of the epochs (SERVO_CTRL.RESTART or an acquisition hand-off)
places no frame-start record and keeps the frame number F. An armed
offset becomes d at that point, and the next frame start does not carry
the realign flag. The frame in progress then ends at the first m = d of
the new epochs, where frame F + 1 starts. Until then a record's slot in
frame is the larger of (m - d) mod LEN and the slot in frame of the
record before it, so slot numbers never decrease. Uncovered records in
this stretch have m = LEN - 1 as above. For example, with d = 1,000 and
LEN = 65,536, after a last record at m = 500 (s = 65,036) the uncovered
records and the new records at m = 0 to 500 get s = 65,036, those at
m = 501 to 999 get s = 65,037 to 65,535, and m = 1,000 starts frame
F + 1 with s = 0.

Configuration commit
~~~~~~~~~~~~~~~~~~~~

FRAME_CFG (LEN and MARKER_LEN), GATE_CFG and AP_WINDOW are shadowed.
A write changes the register at once, and the slot map takes the new
values at the next frame start, so every record of the new frame uses
them and every earlier record the old ones. While RUN = 0 the values
are taken at once.

A new LEN starts a whole frame of the new length at the frame start
that takes it. That frame start keeps m = d, where d is the offset in
effect from there on, and m counts on modulo the new LEN from it. So z
becomes 256 x k + slot - d for the epoch k and slot of that frame start,
and the next frame starts LEN slots later. An offset in effect that is
not below the new LEN becomes 0 (see `Frame offsets`_), and the new
frame then starts with m = 0 wherever the old frame ended, which need
not be slot 0 of an epoch.

For example, take d = 1,000 and frames of LEN 4,096, and write LEN =
8,192 in mid-frame. Say the next frame start lies at slot 232 of epoch
307, which is m = 5,096 of a LEN of 8,192 counted from epoch 0. It keeps
m = 1,000 and starts a frame of 8,192 slots, so a detection 8,191 slots
later has s = 8,191 and one 8,192 slots later starts the next frame with
s = 0.

A LEN taken while RUN = 0 does the same at the next frame boundary of
the numbering in effect, which stays where it was. If RUN rises before
that boundary, a detection n slots before it gets s = LEN - n, or 0 when
n is larger than LEN. Its mapped slot m is still that of the numbering
in effect, with the z and the LEN that the last frame start took,
whatever the stream's position when RUN rose. Where an offset applied
while RUN = 0 after a longer LEN moves the boundary more than the old LEN
ahead, m therefore repeats modulo the old LEN before it. For example, with d = 0, RUN = 0 about
350 slots into a frame of 2,048 and LEN = 256 taken before RUN rises
again, a detection 1,697 slots before the boundary gets s = 0 and
m = 351, and one 100 slots before it gets s = 156 and m = 1,948. The
frame start at the boundary then keeps m = d under the new LEN.

The slot map also notes that a commit took a write. Every write to
FRAME_CFG, GATE_CFG, AP_WINDOW, a shadowed SIFT register, DECOY_CTRL or
DECOY_CFG with at least one byte strobe set counts, also one that writes
the value already held.
The frame start whose commit takes such a write is marked as a change
of settings, and so is the first frame start after an epoch restart
(SERVO_CTRL.RESTART or an acquisition hand-off) as a new epoch series.
The marks travel with the records to the units after the slot map and
are not visible at the ports.

Frame offsets
~~~~~~~~~~~~~

A new offset, written to OFFSET_ARM or sent by frame sync, is armed and
not applied at once. A newer offset replaces an armed one, and when both
sources arm in the same cycle OFFSET_ARM wins. An offset not below the
LEN in effect stays armed until a larger LEN is committed, and an offset
in effect that is not below a newly committed LEN becomes 0. The frame
start that commits the larger LEN keeps the old offset, and the armed
offset then realigns as any armed offset does. The old numbering
continues, with its slot in frame held at LEN - 1 instead of wrapping,
until the first point after the stream's position where m equals the new
offset. The stream's position is the furthest point the stream has
passed when the slot map takes the offset: its last record, its last
frame start, or the last point that W, mapped like an event, is more
than one slot past. A frame start placed by the watermark therefore
counts as passed, as a record does. At that first point the frame-start
record goes out with the realign flag, the frame number rises by exactly
one and the new offset takes effect. The frame in progress therefore
ends one slot short for a -1 slip, and repeats its last slot once for a
+1 slip. Slot numbers never decrease. For example, with LEN = 4,096 and
d = 4,094, frame sync decides a +2 slip a few cycles after the
watermark placed the frame start at m = 4,094. W is then past the m = 0
two slots later, so that frame runs on for LEN + 2 slots, the last three
with s = 4,095, and the next frame starts with the realign flag at the
m = 0 after them. While RUN = 0 an armed offset takes effect at once. The
frame number then keeps its value and rises by one at the next boundary
of the new numbering. Whether the point of the change itself counts as
a boundary is free, so firmware that needs the frame number reads
FRAME_NUM_LO and FRAME_NUM_HI after the change. The same holds for a
change of LEN while RUN = 0.

RUN
~~~

RUN gates the record path. While RUN = 0 the slot map emits no records,
neither detections nor frame starts, but its numbering and frame number
run on. The timing path (front ends, calibration, merge, servo) runs
whenever its inputs are enabled.

The slot map takes RUN into its output register, one cycle after the
register, and this run state travels with the records through every
later stage. The sifting unit and the DMA act on that copy, never on the
register, so each of them sees a run end exactly once per RUN = 0 write,
after the last record of the run, however the run state was delayed on
the way. A run with no record still passes as one rise and one fall.
Past the slot map only the register file's guard of the ring registers
reads RUN itself.

Records
-------

Records are 64 bits and little-endian in memory. Two records make one
128-bit beat, the earlier in the low half. The top four bits say what a
record is.

.. list-table:: Detection record (input 0 to 7)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - input
     - 63:60
     - detector input 0 to 7
   * - flags
     - 59:56
     - in gate (59), in marker (58), afterpulse (57), servo unlocked (56)
   * - phase
     - 55:44
     - in-slot phase in units of 1/4096 slot
   * - slot
     - 43:28
     - slot in frame
   * - frame
     - 27:0
     - frame number, low 28 bits

.. list-table:: Frame-start record (code 15, two words)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - code
     - 63:60
     - 15 in both words
   * - second
     - 59
     - 0 in the first word, 1 in the second
   * - realign
     - 58 (first)
     - the frame started at a new offset
   * - pilot
     - 57 (first)
     - the active pilot of the newest epoch: 0 for A, 1 for B
   * - unlocked
     - 56 (first)
     - no epoch yet, or the servo state is neither OPEN_LOOP nor LOCKED
   * - frame
     - 47:0 (first)
     - full frame number
   * - servo state
     - 58:56 (second)
     - 0 idle, 1 open loop, 2 acquiring, 3 pull-in, 4 locked,
       5 holdover, 6 coasting
   * - DCO word
     - 55:32 (second)
     - signed steering word
   * - phase error
     - 31:0 (second)
     - signed servo phase error in fine units (0 in open loop)

.. list-table:: Drop marker (code 14, one word)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - code
     - 63:60
     - 14
   * - reasons
     - 58:56
     - bus error (58), buffer full (57), ring full (56)
   * - lost
     - 31:0
     - records lost since the previous marker, saturating (a frame start
       counts as one record)

In a sifted frame the stream also holds sifted words (code 13, see
`Sifting`_) in place of the sifted detection records.

The two words of a frame start are always written together and are never
separated by any other word. One record is written per accepted
detection, none is duplicated and the stream order is the time order,
which a load of the time base restarts (see `Merge order and the
watermark`_).

DMA and the host ring
---------------------

The ring is RING_SIZE bytes at RING_BASE in host memory. Both are
multiples of 256 bytes. The host owns RING_RD and the block owns RING_WR.
Both are byte offsets in steps of 8 bytes, one record word per entry.
The ring is empty when they are equal. Written entries stay in
[RING_WR, RING_RD - 1) modulo the ring, so at most RING_SIZE/8 - 1
entries are in use and no entry the host has not read is overwritten.
A write of RING_BASE or RING_SIZE that changes the ring starts a new
one. The DMA takes it once it is quiet (see `Bus errors`_ for the error
state), RING_WR then reads 0, and the next record is written to the
first entry of the new ring. A write of the values already held changes
nothing.

Admission
~~~~~~~~~

The DMA takes up to two record words per cycle and never stalls the
record path. A record (one word, or both words of a frame start) enters
the 512 x 128-bit buffer only if the ring has room for it and any
pending drop marker, counting every word already admitted and not yet
reported, and if the buffer has room. Otherwise the record is dropped
and counted in DROP_RING or DROP_BUFFER, and the RING_DROP or
BUFFER_DROP cause is set. When room returns, a drop marker with the
reasons and the number of records lost goes in ahead of the next record.

Bursts
~~~~~~

The DMA writes INCR bursts of 16-byte beats (AWSIZE = 4) of up to 16
beats, with AWID = 0, AWCACHE = 0011 and AWPROT = 000. A burst never
crosses a 256-byte boundary, so it never crosses a 4 KB boundary or the
ring end. Up to 16 bursts are outstanding. A burst goes out when its
256-byte block is complete, or earlier on the moderation timeout or when
RUN goes to 0. A beat that holds one word has WSTRB set for that half
only, and its other half is written by a later burst.

Reporting and the interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~

RING_WR advances only after the B responses for every word up to it
have returned, and only to a record boundary, never between the two
words of a frame start. A report happens when IRQ_COUNT words are
complete and unreported, or IRQ_TIMEOUT cycles after the oldest
unreported word was admitted. Only the words up to the last complete
record count towards IRQ_COUNT, so the first word of a frame start
counts with its second. The timeout also flushes a partial burst.
At a report RING_WR is updated. With WB_EN set, the DMA then writes
RING_WR as a 64-bit little-endian word to WB_ADDR (one beat, eight byte
strobes) and sets the RING cause when that write's B returns. WB_ADDR
must lie outside the ring. With WB_EN clear it sets the RING cause at
once. The writeback's B sets the RING cause whatever its response and
also in the error state, because
RING_WR and the records before it are complete even when the copy in
host memory is not.

Bus errors
~~~~~~~~~~

A response other than OKAY moves the DMA to its error state. It issues
no new AW, sends the W beats of bursts already accepted, and collects
every outstanding B. RING_WR never passes the start of the record that
holds the failing burst's first word. The buffer is discarded, every
lost record is counted in DROP_BUS, DMA_ERR and ERR_ADDR (the failing
burst's AWADDR) are set and the DMA_ERROR cause is raised. When more
responses fail before the release, DMA_ERR.RESP and ERR_ADDR stay those
of the first failing burst. In the error
state DMA_STAT.IDLE sets at most 10 cycles after the handshake of the
last outstanding B, with RUN = 0 or 1, once the sifting unit holds
nothing (see `RUN and idle`_). Records that arrive in the error
state are dropped at once and leave IDLE set, and the report, writeback
and drop marker that the DMA still owes wait for the release. When
DMA_ERR.ERROR is cleared with RUN = 1, the DMA resumes at that record,
and the first word it writes there is a drop marker with the bus-error
reason and the count. A clear that comes before every B is
back is kept and takes effect when the last one returns, so the 16
cycles for commands count from then.

A writeback that has no AW yet when the error state is entered is
written after the release, ahead of any burst, to WB_ADDR as it is then.
If WB_EN has been cleared in the error state, the RING cause is set at
the release instead. When the failing write is the writeback itself,
ERR_ADDR is WB_ADDR and the DMA resumes at the first record that was not
complete when that B returned. Every record after that point is lost
and counted in DROP_BUS, also one whose burst had an OKAY B after the
error.

Because the DMA is idle in the error state, firmware can write a new
ring there with RUN = 0. The DMA takes it only after the release, once
the words completed in the old ring are reported there, and a drop
marker that is still owed then goes to the start of the new ring.

A record that spans two bursts is resumed whole. Take a frame start
whose first word ends an OKAY burst and whose second word starts a
failing one. RING_WR stays before the first word, and after recovery the
drop marker is written where the first word was, so the host never reads
a frame-start first word followed by anything but its second word.

RUN = 0 outside the error state stops new records at the slot map. Once
the run state that comes with the records falls at the DMA (see `RUN`_),
the DMA drains the buffer, reports and goes idle (DMA_STAT.IDLE). The
last record of a run reaches the DMA in the third cycle after the first
cycle in which RUN reads 0 while no frame is sifted, and within 11
cycles of it in a sifted frame (see `RUN and idle`_). Outside the error state
IDLE is clear from the cycle after a record reaches the DMA, and while
the DMA owes a report, a writeback or, with RUN = 1, a drop marker.
With RUN = 0 it is also clear while a record of the run is still on its
way to the DMA, so IDLE is never set while a record of a stopped run can
still be written. In the error state such a record is dropped on
arrival, so it leaves IDLE set there. With RUN = 0 a drop marker waits for the next record
or for RUN = 1 and leaves IDLE set. When the error state is released,
IDLE clears in the same cycle as ERROR.

The report at the end of a run belongs to the run's last burst, not to
the run state at the time of the report. In the cycle in which the run
state falls at the DMA, the open burst with the run's last word is
closed (a cycle later when a block closes in that cycle). Once the B of
the run's last burst is handshaken, the DMA reports every word
then complete and unreported, also when RUN has been written 1 again
and the next run's records are already arriving. The report is made in
the second cycle after that handshake, so RING_WR holds its new value
from the third cycle, and it is never made before the handshake. When
every burst of the run already had its B at the fall, the report is
made in the third cycle after the fall. A pointer writeback in flight
holds the report back until the second cycle after its own B.

Every RUN = 0 therefore gives exactly one report, after the last word of
the run is written and with RING_WR past that word, with the following
exceptions. A run that wrote no word into the ring gives no report, and
neither does a run whose words were all reported already (by IRQ_COUNT
or IRQ_TIMEOUT) after its last B. Runs whose last B's return while the
same writeback is in flight share the one report made after that
writeback's B. In the error state the report of a run waits for the
release like any other (see `Bus errors`_), and the runs that end in the
error state or lose bursts to it share the first report after the
release.

Registers
---------

Registers are 32 bits at byte addresses on APB. RW registers can be
read and written, RO registers can only be read (a write gets PSLVERR),
SC bits are commands that clear themselves and read 0, and W1C bits are
cleared by writing 1. Bits not listed read 0 and ignore writes. PSTRB
applies per byte, also to the W1C bits, and a command bit acts only when
its byte strobe is set. An unmapped or misaligned address gets PSLVERR.
PREADY is high in the first cycle in which PENABLE is high, so a
transfer takes two cycles, except for TBL_DATA and a served
DECOY_TBL_DATA access, which wait for their tables, and RESID_DATA, which waits until the frozen histogram bank has
drained (see Statistics). A read of any other register returns the
values that its fields hold in the setup cycle of the transfer, the
cycle before PENABLE rises. A transfer that the requester holds
through a reset is served
after it with one wait state, so PREADY rises in the second cycle after
the reset ends. A transfer whose setup phase starts in the first cycle
after reset has no wait state. COUNT_HI and FRAME_NUM_HI read 0 until their low half has been
read once after reset. Every write of 1 to DMA_ERR.ERROR releases the
error state, and a write to its RESP bits is ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 18 56 16

   * - Address
     - Register
     - Fields
     - Reset
   * - 0x000
     - ID
     - RO, 0x4142514B
     -
   * - 0x004
     - VERSION
     - RO, 0x00010000
     -
   * - 0x008
     - RUN
     - [0] RUN
     - 0
   * - 0x00C
     - STATUS
     - RO. [0] TABLES_READY, [1] DMA_IDLE (as DMA_STAT.IDLE), [2]
       DMA_ERROR, [3] PILOT_LOCK, [4] FRAME_LOCK, [5] CAL_BUSY, [6]
       ACQ_BUSY, [7] OFFSET_PENDING, [12:8] BURSTS_OUTSTANDING
     -
   * - 0x010
     - IRQ_CAUSE
     - W1C, [19:0] causes (see `Interrupts`_)
     - 0
   * - 0x014
     - IRQ_MASK
     - [19:0] enables
     - 0
   * - 0x018
     - CH_EN
     - [9:0] input enables, bit 8 pilot A, bit 9 pilot B
     - 0x1FF
   * - 0x01C
     - DEAD_TIME
     - [7:0] cycles, values below 2 act as 2
     - 8
   * - 0x020
     - PRELOAD_LO
     - [31:0] of the 48-bit preload
     - 0
   * - 0x024
     - PRELOAD_HI
     - [15:0] preload bits 47:32
     - 0
   * - 0x028
     - TB_CTRL
     - [0] LOAD (SC)
     -
   * - 0x02C
     - COUNT_LO
     - RO, count[31:0]. Reading it latches count[47:32] for COUNT_HI.
     -
   * - 0x030
     - COUNT_HI
     - RO, [15:0] the latched count[47:32]
     -
   * - 0x034
     - CNT_CTRL
     - [0] CLEAR (SC), clears OVF_COUNT and DT_DROP
     -
   * - 0x038
     - CH_STAT
     - RO, [9:0] IDLE, set while no event of input i is left in the front
       end, the lookup or the merge FIFO
     - 0x3FF
   * - 0x040 + 4i
     - SKEW0..9
     - [13:0] signed skew of input i, read sign-extended. A write while
       IDLE[i] is clear gets PSLVERR and changes nothing.
     - 0
   * - 0x080 + 4i
     - OVF_COUNT0..9
     - RO, merge overflow drops of input i, saturating
     - 0
   * - 0x0C0 + 4i
     - DT_DROP0..9
     - RO, dead-time drops of input i, saturating
     - 0
   * - 0x100
     - CAL_CTRL
     - [0] START (SC), [1] SWAP (SC), [2] AUTO_SWAP, [3] BG_EN,
       [12:4] CH_MASK (bit i selects input i, bit 8 both pilot inputs),
       [20:16] HITS_LOG2. Fields written together with START are used by
       that run.
     - CH_MASK 0x1FF, HITS_LOG2 20
   * - 0x104
     - CAL_STAT
     - RO. [0] DONE, [1] BUSY, [2] TABLES_READY, [25:16] ACTIVE_BANK
     -
   * - 0x108 + 4i
     - SPAN_TAPS0..9
     - RO, [7:0] taps per coarse period of input i
     -
   * - 0x130
     - TBL_ADDR
     - [7:0] ADDR (0 to 191), [8] BANK, [15:12] INPUT (0 to 9)
     - 0
   * - 0x134
     - TBL_DATA
     - [12:0] table entry at TBL_ADDR. A read or write steps ADDR
       (191 wraps to 0). A write to the active bank, INPUT above 9 or
       ADDR above 191 gets PSLVERR and changes nothing.
     -
   * - 0x200
     - PILOT_CFG
     - [9:0] PERIOD_SLOTS, [23:16] SPAN_PPM, [31:24] DWELL_US
     - 256, 25, 100
   * - 0x204
     - ACQ_CTRL
     - [0] START (SC), [1] ABORT (SC)
     -
   * - 0x208
     - ACQ_STAT
     - RO. [0] BUSY, [1] DONE, [2] FAIL, [6:4] PASS
     -
   * - 0x20C
     - ACQ_TEST
     - [7:0] RATIO (unsigned 4.4), [31:16] MIN_PEAK
     - 0x30, 16
   * - 0x210 + 4j
     - TEMPLATE0..3
     - four signed 8-bit taps, tap 4j + b in bits [8b+7:8b]. The reset
       taps are -12 but for taps 6 to 10 (4, 32, 64, 32, 4), a pilot
       pulse on a negative floor, so the driver sequence acquires
       without writing them.
     - 0xF4F4F4F4, 0x2004F4F4, 0xF4042040, 0xF4F4F4F4
   * - 0x220
     - ACQ_FREQ
     - RO, signed hypothesis found, ppb: the offset of the pilot's slot
       period from SLOT_PERIOD, positive for a longer period, so it has
       the opposite sign of FREQ_PPB in LOCK_FREQ
     -
   * - 0x224
     - ACQ_PHASE
     - RO, phase found, fine units
     -
   * - 0x300
     - SERVO_CFG
     - [15:0] BW_HZ, [31:16] HOLDOVER_PILOTS
     - 1000, 4096
   * - 0x304
     - SERVO_CTRL
     - [0] CLOSED_LOOP, [1] RESTART (SC), [12:8] DCO_SHIFT
     - 0, 0, 8
   * - 0x308
     - SLOT_PERIOD
     - [31:0] slot period, fine units, unsigned 10.22
     - 0x9D495183
   * - 0x30C
     - LOCK_CFG
     - [7:0] LOCK_N, [15:8] SETTLE_LIMIT (fine units), [31:16] LOCK_WIN
       (fine units)
     - 64, 12 (7.6 ps), 236 (150 ps)
   * - 0x310
     - LOCK_STAT
     - RO. [0] PILOT_LOCK, [3:1] STATE (as in the frame-start record)
     -
   * - 0x314
     - LOCK_FREQ
     - RO, FREQ_PPB, signed
     -
   * - 0x318
     - LOCK_PHASE
     - RO, PHASE_FS, signed
     -
   * - 0x31C
     - DCO_WORD
     - RO, signed 24 bits, read sign-extended
     -
   * - 0x320
     - PILOT_MISS
     - RO, missing pilots
     -
   * - 0x324
     - PILOT_OUTLIER
     - RO, pilots outside the window
     -
   * - 0x328
     - LOCK_LOSS
     - RO, losses of lock
     -
   * - 0x32C
     - PHOTON_CFG
     - [15:0] PHOTON_COUNT, [23:16] PHOTON_SHIFT
     - 1024, 10
   * - 0x330
     - EPOCH_COUNT
     - RO, epochs published
     -
   * - 0x334
     - PILOT_SEL
     - [0] SELECT (0 pilot A, 1 pilot B; set by the hardware to the new
       active pilot at every switch and COAST recovery), [1] PROTECT,
       [2] AUTO, [3] SWITCH (SC). See `Second pilot`_.
     - 0, 0, 1
   * - 0x338
     - PILOT_SWITCH_CFG
     - [7:0] SWITCH_MISSES (values below 4 act as 4), [23:8] QUALIFY_N
       (values below 2^AVG_LOG2 act as 2^AVG_LOG2), [27:24] AVG_LOG2
       (0 acts as 1, values above 12 act as 12)
     - 4, 256, 8
   * - 0x33C
     - PILOT_STAT
     - [0] ACTIVE (RO, 0 pilot A, 1 pilot B), [2:1] STANDBY (RO, 0
       ABSENT, 1 SEEDING, 2 QUALIFIED), [4] SWITCH_REFUSED (W1C, set
       when a SWITCH request is refused)
     - 0
   * - 0x340
     - SWITCH_COUNT
     - RO, switches of the active pilot, saturating
     - 0
   * - 0x344
     - STANDBY_MISS
     - RO, standby misses (no event in the window, or a full standby
       queue), saturating
     - 0
   * - 0x348
     - PILOT_OFFSET_A
     - RO, D_A in 1/256 fine unit, signed
     - 0
   * - 0x34C
     - PILOT_OFFSET_B
     - RO, D_B in 1/256 fine unit, signed
     - 0
   * - 0x400
     - FRAME_CFG
     - shadowed [7:0] LEN_PILOTS_M1 (LEN = 256 x (value + 1)),
       shadowed [18:8] MARKER_LEN (0 to 1024), [31:24] FRAMES
     - 0xFF, 1024, 64
   * - 0x404
     - GATE_CFG
     - shadowed [11:0] GATE_START, [27:16] GATE_END
     - 0, 0
   * - 0x408
     - AP_WINDOW
     - shadowed [15:0] cycles
     - 0
   * - 0x40C
     - FRAME_OFFSET
     - RO, [15:0] offset in effect
     -
   * - 0x410
     - FRAME_NUM_LO
     - RO, frame number [31:0]. Reading it latches [47:32].
     -
   * - 0x414
     - FRAME_NUM_HI
     - RO, [15:0] the latched frame number [47:32]
     -
   * - 0x418
     - OFFSET_ARM
     - [15:0] arms this offset and reads back the last value written.
       A value not below the LEN of FRAME_CFG gets PSLVERR.
     - 0
   * - 0x41C
     - SLOT_STAT
     - RO, [0] OFFSET_PENDING
     -
   * - 0x500
     - FS_CTRL
     - [0] ENABLE, [1] ALL_OFFSETS, [15:8] ACCUMULATE (frames)
     - 0, 0, 8
   * - 0x504
     - FS_STAT
     - RO. [0] LOCKED, [1] BUSY
     -
   * - 0x508
     - FS_TEST
     - [15:0] MIN_PEAK, [23:16] RATIO (unsigned 4.4)
     - 8, 0x20
   * - 0x50C
     - FS_TRACK
     - [7:0] WINDOW (frames), [15:8] BAD (windows), 0 acting as 1 in each
     - 32, 9
   * - 0x510
     - FS_PEAK
     - RO. [15:0] offset, [31:16] count
     -
   * - 0x514
     - FS_HIST_DROP
     - RO, slot-histogram updates lost since reset or since ENABLE was
       last set from 0, saturating
     - 0
   * - 0x580 + 4i
     - MARKER0..31
     - bit j of word i is marker slot 32i + j
     - 0
   * - 0x600
     - STATS_CTRL
     - [0] SNAPSHOT (SC)
     -
   * - 0x640 + 4i
     - STATS_COUNT0..7
     - RO, detection records of input i in the last snapshot's interval,
       saturating
     - 0
   * - 0x680 + 4i
     - STATS_GATED0..7
     - RO, those of them with the in-gate flag
     - 0
   * - 0x6C0
     - STATS_SLIPS
     - RO, slips in that interval
     - 0
   * - 0x6C4
     - STATS_LOCK_LOSS
     - RO, servo lock losses in that interval
     - 0
   * - 0x6C8
     - RESID_ADDR
     - [7:0] BIN, [10:8] INPUT (0 to 7)
     - 0
   * - 0x6CC
     - RESID_DATA
     - RO, count of the frozen histogram bank at RESID_ADDR. A read steps
       BIN (255 wraps to 0) and waits until the bank has drained.
     -
   * - 0x6D0
     - STATS_HIST_DROP
     - RO, records of that interval missing from the residual histograms,
       saturating
     - 0
   * - 0x6D4 + 4p
     - STATS_PILOT0..1
     - RO, pilot events of input 8 (p = 0) and input 9 (p = 1) that left
       the merge in that interval, saturating
     - 0
   * - 0x700
     - RING_BASE_LO
     - [31:8] base address bits 31:8
     - 0
   * - 0x704
     - RING_BASE_HI
     - [7:0] base address bits 39:32
     - 0
   * - 0x708
     - RING_SIZE
     - [31:8] ring size in bytes
     - 0
   * - 0x70C
     - RING_RD
     - [31:3] host read offset
     - 0
   * - 0x710
     - RING_WR
     - RO, [31:3] block write offset
     - 0
   * - 0x714
     - WB_ADDR_LO
     - [31:3] writeback address bits 31:3
     - 0
   * - 0x718
     - WB_ADDR_HI
     - [7:0] writeback address bits 39:32
     - 0
   * - 0x71C
     - DMA_CTRL
     - [0] WB_EN
     - 0
   * - 0x720
     - IRQ_COUNT
     - [15:0] words per report (0 acts as 1)
     - 64
   * - 0x724
     - IRQ_TIMEOUT
     - [23:0] cycles
     - 3840
   * - 0x728
     - DMA_ERR
     - [0] ERROR (W1C, clearing it releases the error state),
       [2:1] RESP (RO)
     - 0
   * - 0x72C
     - ERR_ADDR_LO
     - RO, failing burst address [31:0]
     -
   * - 0x730
     - ERR_ADDR_HI
     - RO, [7:0] failing burst address [39:32]
     -
   * - 0x734
     - DROP_RING
     - RO, records dropped for a full ring, saturating
     -
   * - 0x738
     - DROP_BUFFER
     - RO, records dropped for a full buffer, saturating
     -
   * - 0x73C
     - DROP_BUS
     - RO, records lost to bus errors, saturating
     -
   * - 0x740
     - DMA_STAT
     - RO. [0] IDLE, set while the DMA is idle, SIFT_STAT.BUSY is
       clear and, with RUN = 0 outside the error state, no record of
       the run is on its way to the DMA, [1] ERROR, [8:4] BURSTS_OUTSTANDING, the writes (pointer
       writebacks included) counted from the cycle in which their
       AWVALID rises until the cycle after their B handshake.
     -
   * - 0x800
     - GATE_CTRL
     - [0] ENABLE, shadowed [7:4] PITCH_LOG2 (values below 2 act as 2,
       above 8 as 8), shadowed [15:8] OFFSET (taken modulo N), shadowed
       [23:16] MASK (bit i gates data input i)
     - 0, 4, 0, 0xFF
   * - 0x804
     - GATE_STAT
     - RO. [0] RUNNING, [1] WAITING
     -
   * - 0x808
     - GATE_HOLDOFF
     - [15:0] cycles
     - 0
   * - 0x80C
     - GATE_MIN_GAP
     - shadowed [15:0] fine units, values below 2048 act as 2048
     - 0
   * - 0x820 + 4i
     - GATE_DELAY0..7
     - shadowed [17:0] signed delay of data input i, fine units, read
       sign-extended
     - 0
   * - 0x840 + 4i
     - GATE_WIDTH0..7
     - shadowed [15:0] width of data input i, fine units
     - 0
   * - 0x860 + 4i
     - GATE_GATES0..7
     - RO, gates of input i emitted in the last snapshot's interval,
       saturating
     - 0
   * - 0x880 + 4i
     - GATE_HELD0..7
     - RO, gates of input i held off in that interval, saturating
     - 0
   * - 0x8A0 + 4i
     - GATE_LATE0..7
     - RO, gates of input i dropped in that interval, saturating
     - 0
   * - 0x8C0 + 4i
     - GATE_SKIPPED0..7
     - RO, gates of input i skipped after a change of settings in that
       interval, saturating
     - 0
   * - 0x900
     - SIFT_CTRL
     - shadowed: [0] ENABLE, [1] MULTI (0 drop, 1 squash), [11:8] DROP
       (8 servo unlocked, 9 afterpulse, 10 in marker, 11 out of gate)
     - 0, 0, 0x7
   * - 0x904
     - SIFT_MAP
     - shadowed, one nibble per data input i in bits 4i+3:4i: [1:0]
       KIND (0 raw, 1 drop, 2 fixed bit, 3 time bin), [2] BASIS, [3]
       FIXED_BIT
     - 0
   * - 0x908
     - SIFT_EARLY
     - shadowed window of bit 0: [11:0] START, [28:16] END
     - 0, 2048
   * - 0x90C
     - SIFT_LATE
     - shadowed window of bit 1: [11:0] START, [28:16] END
     - 2048, 4096
   * - 0x910
     - SIFT_ACCEPT
     - shadowed window of fixed-bit inputs: [11:0] START, [28:16] END
     - 0, 4096
   * - 0x914
     - SIFT_SEED
     - shadowed [31:0] generator seed
     - 1
   * - 0x918
     - SIFT_STAT
     - RO. [0] ACTIVE (the frame at the sifting unit's input is
       sifted), [1] BUSY
     -
   * - 0x940 + 4n
     - SIFT_COUNT0..10
     - RO, counts of the last snapshot's interval, saturating: n = 0 to
       3 SIFT_EVENTS0..3, 4 SIFT_SQUASHED, 5 SIFT_MULTI_DROP, 6
       SIFT_FLAG_DROP, 7 SIFT_UNCOVERED, 8 SIFT_INCONCLUSIVE, 9
       SIFT_MODE_DROP, 10 SIFT_WORDS
     - 0
   * - 0xA00
     - DECOY_CTRL
     - shadowed: [0] ENABLE, [1] QUALIFY
     - 0, 1
   * - 0xA04
     - DECOY_CFG
     - shadowed [15:0] FRAMES, accepted frames per window (0 acts as 1)
     - 1
   * - 0xA08
     - DECOY_STAT
     - RO. [0] HELD, a result is held, [1] OPEN, the open window holds
       an accepted frame, [2] COUNTING, ENABLE is committed for the
       records entering the unit (TBL_DATA is refused)
     - 0
   * - 0xA0C
     - DECOY_RELEASE
     - [0] RELEASE (SC), frees the held result
     -
   * - 0xA10
     - DECOY_TBL_ADDR
     - [11:0] ADDR, word of the class table
     - 0
   * - 0xA14
     - DECOY_TBL_DATA
     - entries 16 ADDR to 16 ADDR + 15, entry 16 ADDR + j in bits
       2j+1:2j. A served access steps ADDR (4,095 wraps to 0). A write
       takes all 32 bits whatever PSTRB. An access gets PSLVERR and
       changes nothing when, in its setup cycle, ENABLE as written is
       set or was set in the cycle before, or COUNTING reads 1 (see
       `Class table`_).
     -
   * - 0xA18
     - DECOY_FRAMES
     - RO, frames of the result
     - 0
   * - 0xA1C
     - DECOY_FIRST_LO
     - RO, number of the result's first frame [31:0]
     - 0
   * - 0xA20
     - DECOY_FIRST_HI
     - RO, [15:0] number of the result's first frame [47:32]
     - 0
   * - 0xA24
     - DECOY_OVERRUN
     - RO, windows lost while a result was held, saturating
     - 0
   * - 0xA40 + 4n
     - DECOY_COUNT0..16
     - RO, count n of the result (see `Decoy counts`_)
     - 0

Commands act within 16 cycles of the write that gives them. That covers
the SC bits, OFFSET_ARM, RING_RD and the clear of DMA_ERR, and a read in
between may still show the old state.

RING_BASE, RING_SIZE, WB_ADDR and DMA_CTRL can be written only while
RUN = 0 and DMA_STAT.IDLE is set, so never while the sifting unit still
holds a word of the run. Otherwise the write gets PSLVERR and changes
nothing. RING_RD can be written at any time.

The driver sequence of the product brief uses these registers as
follows. CAL_CTRL is written with START, CH_MASK = 0x1FF and
HITS_LOG2 = 20. CAL_STAT gives DONE and SPAN_TAPS the spans. PILOT_CFG
takes PERIOD_SLOTS = 256, SPAN_PPM = 25 and DWELL_US = 100. LOCK_STAT,
LOCK_FREQ and LOCK_PHASE give PILOT_LOCK, FREQ_PPB and PHASE_FS.
FRAME_CFG = 0x4004_00FF sets LEN = 65,536, MARKER_LEN = 1,024 and
FRAMES = 64.

Interrupts
----------

``irq`` is high when any cause bit is set whose IRQ_MASK bit is set. It
is registered, so it follows the registers by one cycle.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Bit
     - Cause
     - Set when
   * - 0
     - RING
     - a report has completed (after the writeback's B with WB_EN set)
   * - 1
     - DMA_ERROR
     - a non-OKAY write response
   * - 2
     - RING_DROP
     - a record was dropped for a full ring
   * - 3
     - BUFFER_DROP
     - a record was dropped for a full buffer
   * - 4
     - MERGE_OVERFLOW
     - an event was dropped at a full merge FIFO
   * - 5
     - PRELOAD_REFUSED
     - a load was refused
   * - 6
     - CAL_DONE
     - a calibration run finished
   * - 7
     - ACQ_DONE
     - an acquisition finished
   * - 8
     - ACQ_FAIL
     - an acquisition failed its ratio test
   * - 9
     - LOCK_GAINED
     - the servo locked
   * - 10
     - LOCK_LOST
     - the servo lost lock
   * - 11
     - FRAME_LOCK
     - frame sync locked
   * - 12
     - FRAME_MISS
     - frame sync missed after FRAMES frames
   * - 13
     - SLIP
     - frame sync corrected a slip
   * - 14
     - SNAPSHOT
     - a stats snapshot is ready
   * - 15
     - HIST_DROP
     - a histogram update was lost, in stats (STATS_HIST_DROP) or in
       frame sync (FS_HIST_DROP)
   * - 16
     - GATE_LATE
     - the gate generator dropped a gate (GATE_LATE0..7) or stopped for
       an epoch out of reach
   * - 17
     - DECOY_DONE
     - a decoy window became the result
   * - 18
     - DECOY_OVERRUN
     - a decoy window was lost because a result was held
   * - 19
     - PILOT_SWITCH
     - the servo switched its active pilot

Frame sync
----------

Frame sync finds the frame offset d from the marker slots and keeps it.
It counts only detection records that are in gate and not flagged servo
unlocked. Acquisition histograms the mapped slot m, not the slot in
frame, so its peak is the absolute offset and stays on the pilot grid
after a slip. Bins are 16 bits and saturate.

Setting FS_CTRL.ENABLE (and every miss or loss of lock) clears the
histogram in 258 cycles. Records then count until the ACCUMULATE-th
frame start (0 acts as 1). The histogram freezes and is scanned, and
records during the clear and the scan are not counted. The score of an
offset is

   score(d) = sum_{j < MARKER_LEN} h[(d + j) mod LEN] x w_j

with w_j = +1 where marker bit j is set and -1 elsewhere. Pilot-aligned
mode tests the LEN/256 offsets that are multiples of 256, and
all-offsets mode tests every offset. The peak is the highest score (the
lowest offset on a tie) and the second peak the best score not within
one slot of it, taken as 0 when negative. The test passes when peak >=
MIN_PEAK and 16 x peak >= RATIO x second. FS_PEAK shows the peak of
every scan.

A scan reads only the 16-bin words of the histogram that hold a count.
It scores the offsets in groups, 16 offsets 16g to 16g + 15 over all
offsets and the single offset 256i pilot-aligned. The time of a group
depends on the number n of counted words among the words it needs, as
below. From its start to its last result a scan takes the sum over its
groups and at most 30 cycles more to start and finish.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Mode
     - Cycles per group
     - Full size (LEN = 65,536, MARKER_LEN = 1,024)
   * - pilot-aligned
     - max(2, n) over ceil(MARKER_LEN/16) words
     - 512 with sparse counts, 16,384 with every word counted
   * - all offsets
     - max(16, n) over floor((MARKER_LEN + 30)/16) words
     - 65,536 (6.5 frames) while no group sees more than 16 counted
       words, 266,240 with every word counted

RATIO should suit the number of offsets tested, because over all
offsets the best false offset comes much closer to the true peak than
over the 256 pilot-aligned ones. The architecture notes give the
settings that meet the frame-sync figure in each mode.

A pass arms d at the slot map (see `Frame offsets`_), sets LOCKED and the
FRAME_LOCK cause. A scan runs to its end and is tested before anything
else is decided, unless ENABLE is cleared or one of the settings below
changes. Frame starts that come during the scan count
towards FRAMES but add nothing to the histogram. When the test fails,
the number of frame starts since the clear decides what follows:

- Below FRAMES, records count again on the same histogram from the
  cycle after the test, and the next scan starts at the ACCUMULATE-th
  frame start after it.
- At FRAMES or more, the FRAME_MISS cause is set and acquisition starts
  over with a clear.

The last scan of an acquisition therefore starts at most FRAMES +
ACCUMULATE - 1 frame starts after the clear, and its decision follows
within the scan time above. Every decision falls within FRAMES frames
when ACCUMULATE plus the longest scan in frames is at most FRAMES. For
example, pilot-aligned at ACCUMULATE 63 and FRAMES 64 with every word
counted, frame start 64 comes about 10,070 cycles into a scan of 16,414
cycles, and the test of that scan then locks or misses. A dense
all-offsets scan at ACCUMULATE 57 ends about 19 frames after frame start
64. FS_STAT.BUSY is high during the clear and the scan. Clearing ENABLE
stops at once and clears LOCKED. For a write of ENABLE = 0 with its
setup phase in cycle s, a read whose setup phase is in s + 3 or later
reads LOCKED and BUSY as 0.

The mode (ALL_OFFSETS), ACCUMULATE, LEN and MARKER_LEN are taken when
the clear starts. While ENABLE is set, a change of any of them, by a
write to FS_CTRL or by a FRAME_CFG commit at a frame start, stops a
running scan, clears LOCKED and starts acquisition over with a clear.
It sets no cause. MIN_PEAK and RATIO are read once per scan, in the
cycle after its last result. WINDOW, BAD and MIN_PEAK are read at each
window end, and a window that has already run WINDOW frames ends at the
next frame start. The MARKER registers are read as they are, by the scan
and by tracking, so firmware writes them while ENABLE is clear. A MARKER
write while ENABLE is set starts nothing over, and the scan or window in
progress may then use old bits for some offsets and new bits for others.

Tracking starts at the realignment frame start, the first one under the
applied offset, and judges windows of WINDOW frames (0 acts as 1). Over
a window it keeps five sums and a count of the records it takes. For a
record whose slot in frame is s, the sum of offset k, for k = -2 to +2,
adds w_{s-k}, the weight the record would have under offset d + k, with
w_j = 0 for j < 0 and for j >= MARKER_LEN. The count H is the number of
those records with s < MARKER_LEN. With the marker one at slot 5 and
zero at slots 3, 4, 6 and 7, a record at s = 5 adds +1 to S0 and -1 to
each of S-2, S-1, S+1 and S+2.

A lead x, the difference of two sums, is clear when x >= 4 and x^2 >=
4H, so it must be at least 4 and at least 2 sqrt(H). The best sum of
each side is V+ = max(S+1, S+2) and V- = max(S-1, S-2), and with T =
MIN_PEAK x WINDOW the window end decides:

- The side + slips when V+ - max(S0, V-) is clear and (V+ - S0) x
  ACCUMULATE >= T. The side - slips under the same rule with the signs
  swapped. A clear lead is positive, so at most one side slips.
- The slip of side + arms d + 2 when S+2 - S+1 is clear and d + 1
  otherwise, and the slip of side - arms d - 2 when S-2 - S-1 is clear
  and d - 1 otherwise, modulo LEN.
- A window without a slip is bad when S0 x ACCUMULATE < T. BAD
  consecutive bad windows drop LOCKED and start a new acquisition.

For example, at ACCUMULATE 63, MIN_PEAK 12 and WINDOW 32 (T = 384),
a window with S-2 = -3, S-1 = 1, S0 = 0, S+1 = 11, S+2 = 2 and H = 17
needs leads of 9 (2 sqrt(17) = 8.2). V+ - max(S0, V-) = 10 is clear and
11 x 63 >= 384, and S+2 - S+1 is negative, so the window arms d + 1.
With S+1 = 9 instead, the lead of 8 is not clear, and the window is bad
because S0 x 63 < 384.

A marker hit under offset d + k adds +1 to Sk and at most +1 to every
other sum, so only dark counts can put a wrong offset ahead of the true
one, and each can do so by at most 2. The lead of at least 4 therefore
needs two dark counts in the marker in one window, and at larger H the
square-root term asks for more. A one-slot error that the first window
misses because it holds too few hits slips in a later one. A two-slot
error whose far sum is not yet clear of the near one slips one slot, and
the next window takes the second.

At the figure light (0.1% detection per marker pulse, 10^-5 dark counts
per slot, LEN 65,536, MARKER_LEN 1,024) with ACCUMULATE 63, MIN_PEAK 12
and the reset WINDOW 32 and BAD 9, a window holds about 16 marker hits
and 0.33 dark counts in the marker. Counted in whole windows after the
marker moves, a one-slot step is corrected within 6 windows and a
two-slot error within 8, each in all but about one case in 100,000. A
wrong-way slip after a step and a slip with the offset right each come
in fewer than one window in 10^7. doc/architecture.rst gives the
derivation and the figures at other windows.

While the offset is wrong S0 is small, so the windows before the slip
are usually bad. The bounds therefore need BAD of at least 9, which
covers the window in which the marker moves and 8 whole windows after
it. With a smaller BAD, lock can drop before the slip and acquisition
starts over. A marker that is gone for good drops lock after at least
BAD x WINDOW frames, 288 at the reset values.

The slip arms the new offset and sets the SLIP cause. The arm is
asserted 6 cycles after the cycle in which the record interface carries
the frame start that closes the window. Tracking then waits for the
slot map to apply the new offset and starts again at the realignment
frame start. The records in between are still mapped under the old
offset and belong to no window, so every slip gives exactly one
realignment.

Every window that tracking judges is also handed on inside the block as
a verdict, which the decoy counters read. A window that slips is SLIP, a
bad window is BAD, and any other window is GOOD, so GOOD means no slip
and S0 x ACCUMULATE >= T. The verdict is valid for one cycle, 6 cycles
after the cycle in which the record interface carries the frame start
that closes the window, which is the cycle in which a slip arms its
offset. It names the window by two full 48-bit frame numbers, taken from
the frame-start records.

.. list-table:: Frame-sync verdict (abq_fsync_verdict_if)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - one cycle per judged window
   * - verdict
     - 2
     - GOOD (0), BAD (1) or SLIP (2)
   * - first
     - 48
     - number of the window's first frame
   * - next
     - 48
     - number of the frame whose start closed the window

The first window after a realignment starts at the realignment frame
start, and every later window at the frame start that closed the one
before, so a window holds frames first to next - 1. For example, at
WINDOW 32 after a realignment at frame 1,000, the verdicts name frames
1,000 to 1,032, then 1,032 to 1,064, and so on until a slip or a loss of
lock. Frame numbers run on while RUN = 0 but no frame start reaches frame
sync then, so a window across such a stretch spans more than WINDOW frame
numbers. The records between a slip and its realignment belong to no window
and get no verdict, and nothing is judged while frame sync is not
locked. The bad window that drops LOCKED still gets its BAD verdict, in
the cycle in which LOCKED falls. A window gets no verdict when ENABLE
reads 0, a setting change starts acquisition over or the reset is
asserted in any cycle from its closing frame start to the cycle before
its verdict is due.

A histogram update that frame sync cannot apply is lost, never applied
late. Every lost update adds one to FS_HIST_DROP and sets the HIST_DROP
cause. Up to two updates can be lost in a cycle and they are counted one
per cycle, so a burst of losses reaches FS_HIST_DROP over as many cycles
as it lost updates. Each of these counts sets the cause, so a write
that clears HIST_DROP while counts are still owed sees it set again by
the next one. FS_HIST_DROP restarts from 0 when a write sets ENABLE from
0, because that write starts a new search on a cleared histogram. Counts
still owed to the stopped search are then dropped. They neither reach
FS_HIST_DROP nor set the cause.

Statistics
----------

The stats unit counts, for each data input, the detection records and
those among them with the in-gate flag, so the host gets the gate
efficiency as a ratio. It also keeps a 256-bin histogram per data input
of the in-slot phase (bin = phase bits 11:4), and counts slips and
losses of servo lock. Every detection counts whatever its other flags,
and frame starts and drop markers never count. Pilot events make no
record, so STATS_PILOT0 and STATS_PILOT1 count those of inputs 8 and 9
as they leave the merge on either lane.

All counts cover the interval between two snapshots. STATS_CTRL.SNAPSHOT
is taken in the cycle after the APB write ends. Records of that cycle
and later belong to the next interval. The registers show the copy two
cycles later, the histogram banks swap at once and the new bank reads as
empty. Updates still queued for the old bank drain into it, and the
SNAPSHOT cause is set when they have (3 to 36 cycles after the take). A SNAPSHOT
during a drain or during a RESID_DATA read is held until that ends and
is taken in the first cycle in which neither runs, and several held
commands merge into one. Counts saturate at 2^32 - 1. A pilot event
counts by the cycle in which it leaves the merge, and one that leaves in
the take cycle or later belongs to the next interval. A record leaves
the slot map at least twelve cycles after its event left the merge, so
one snapshot splits the pilot counts and the record counts at slightly
different places in the stream. A slip counts in
the cycle in which frame sync decides it and raises SLIP, not at the
realignment, and a loss of lock in the cycle of its LOCK_LOST cause.
Like records, one in the take cycle or later belongs to the next
interval.

The histogram updates of each input wait in a queue of 32 entries, which
applies one bin in every cycle, so an input keeps up with it at any
DEAD_TIME. Two records of one input on one bin in one cycle make one
entry. An entry can leave the queue in the cycle after it enters. So a
cycle with two entries adds one to the queue and a cycle with none takes
one away, and an input fills its queue only where its cycles with two
entries outnumber those with none by 31. A full queue still takes one
entry in each cycle, the lane-0 record, and the lane-1 record of that
cycle is left out of the histogram. The records left out still count in
STATS_COUNT and STATS_GATED. STATS_HIST_DROP counts them in the interval
of their records and they set the HIST_DROP cause. So in every interval
the bins of all inputs add up to the sum of STATS_COUNT0..7 less
STATS_HIST_DROP, unless a count saturated. For example, an input that
sends two records on two bins in every cycle for 400 cycles, starting
with an empty queue, fills it in 31 cycles and gets 431 of its 800
records into its bins. STATS_HIST_DROP shows the other 369.

Gate generator
--------------

A receiver built with gated InGaAs APDs arms each detector only in short
gates that must sit on the slots where photons arrive. The gate
generator computes those gates from the epochs and emits, for each data
input, the gates that start in a coming cycle as 12-bit fine codes. An
external programmable delay line per input turns a code into an edge,
and the gate driver makes the pulse. The block has no clock at the slot
rate, so a gate is always a cycle and a code, never an edge of a clock.
Records, timing and every other register behave the same whether the
gate generator runs or not, and after reset it is disabled.

Gate times
~~~~~~~~~~

The gates fall on slots s_j = OFFSET + j x N of every pilot period, with
the pitch N = 2^PITCH_LOG2 (4 to 256) and j = 0 to 256/N - 1. The same
pattern serves all eight data inputs. A gate is named by its pilot
period k and its number j, and each input has its own gate (k, j).

The time of gate (k, j) of input i is computed from one epoch r, with
its 60-bit time E_r, its 22-bit fraction f_r and its slot period T_r
(10.22 fine units), as

   T = ({E_r, f_r} + (256 x (k - r) + s_j) x T_r + GATE_DELAY[i] x 2^22) >> 22   (mod 2^60)

where k - r is -1, 0, 1 or 2 and GATE_DELAY is a signed 18-bit value in
fine units (about +/-83 ns). So a time keeps the epoch's fraction until
the final rounding down to a whole fine unit. Epochs are numbered as the
unit sees them published, and k counts pilot periods on the same scale.

A gate with time T is emitted in the cycle in which ``count`` equals
(T >> 12) - GATE_LEAD, with GATE_LEAD = 8 cycles, and its code is
T[11:0]. So every gate leaves the block exactly 8 cycles ahead of the
cycle it starts in, on the timestamp scale, and the fixed delay of the
external path is absorbed in GATE_DELAY. For example, at the nominal
slot period and GATE_DELAY = -1,000 u, slot 9 of an epoch at
4,096,000.5 u (count 1000 plus half a fine unit) starts at
4,096,000.5 + 9 x 629.1456 - 1,000 = 4,100,662.8 u, which rounds down
to 4,100,662 u. It is emitted in the cycle with count 1001 - 8 = 993
with code 4,100,662 - 1001 x 4096 = 566.

Up to two gates of an input start in one cycle. ``gate_valid[i][0]``
and ``gate_code[i][0]`` carry the earlier one, ``[i][1]`` the later one,
and a single gate always uses ``[i][0]``. At N = 4 and +25 ppm the gates
of one input are 2,516 u apart, so two gates in a cycle are normal
there and every input can run at that rate for as long as it likes.

``gate_width[i]`` is GATE_WIDTH[i] of the pilot period of the last gate
that input i emitted, so it changes in the cycle in which the first gate
of a period with a new width is on the port. The block does not time the
width and does not check it against the pitch. It reads 0 after reset
and while the gate generator is disabled, until the first gate, and a
write that clears ENABLE sets it to 0 in the same cycle as it stops the
gates (s + 4 below). An epoch restart or a time-base load leaves it as
it is. All three ports are registers with a synchronous reset, so they
read 0 from the first clock edge at which ``rst_n`` is low.

Which epoch a gate uses
~~~~~~~~~~~~~~~~~~~~~~~

The gate generator watches the epochs that the servo publishes to the
slot map. An epoch published in cycle p comes into use in cycle p + 16
(GATE_EPOCH_DELAY) and stays in use until the next one does. The
settings below are seen 8 cycles after they are written: a write with
its setup phase in cycle s is seen from cycle s + 8.

Each input handles its gates in order of (k, j), at most three in a
cycle. In cycle c the next gate of input i, with emission cycle e, is
looked at as follows:

- e after c + 4 (GATE_LOOK): the input waits for a later cycle.
- e before c + 4: the gate is dropped and counted in LATE.
- e = c + 4, but T is less than max(GATE_MIN_GAP, 2,048) fine units
  after the time of the input's previous gate that was taken: the
  gate is dropped and counted in LATE.
- e = c + 4 otherwise: the gate is taken and is emitted in cycle e,
  unless the hold-off below holds it.

Right after a change of settings a gate that would be dropped is
skipped instead and counted in SKIPPED, not in LATE (see `Changing the
settings`_). A gate is handled in the cycle in which it is dropped,
skipped or taken, and waiting does not handle it. After a handled gate
the next gate is looked at in the same cycle, up to three gates. Because
the effective minimum gap is at least half a cycle, at most two gates
are ever taken for one cycle. Every gate (k, j) is emitted at most once,
and never in any cycle but its own emission cycle.

All gates of one pilot period of one input are computed from one epoch
and one set of settings: the epoch in use and the set seen in the cycle
in which the period's first gate is handled. While an input waits on the
first gate of a period, that gate's time is computed anew in every cycle
from the epoch and the set of that cycle. Once it is handled, a newer
epoch or setting only reaches the next period. In closed loop the epochs after lock differ from each
other's extrapolation by a small fraction of a picosecond, so a gate
moves to another cycle only when it lies
that close to a cycle boundary, and it is then dropped as LATE if it
moved to an earlier cycle. A first gate that would need k - r above 2
waits until a newer epoch is in use. A first gate that would need k - r
below -1 is dropped as LATE, and so is every other gate of its period.

The reach of an epoch is from the start of the pilot period before it
to the end of the second period after it, because k - r runs from -1 to
2. A gate is handled 12 cycles before the cycle it starts in, and the
first gate of period k + 2 starts as early as 32 cycles before
E_(k+2), for OFFSET 0 and the most negative GATE_DELAY (-131,072 u).
E_(k+2) lies 78.6 cycles after E_k, so that gate can be handled as
early as 34.6 cycles after E_k. In closed loop epoch k is published
about 5 cycles after the count has passed E_k, plus the merge backlog B
in cycles (the watermark lags the count by 9 cycles when the merge is
empty), and it comes into use 16 cycles later, 21 + B cycles after E_k.
So the epoch in use for that gate is k or newer while B is at most 13
cycles. At the full detection rate of 320 M detections/s the merge
backlog is a few cycles. In open loop the epoch is published half a
pilot period early, and the most positive GATE_DELAY with the largest
OFFSET then needs k - r = -1, which the reach covers.

A larger backlog costs gates and never emits a wrong one. Say epoch k
is published in cycle p. A first gate of period k + 2 whose handling
cycle (its emission cycle less 4) comes before p + 16 would need k - r
= 3 until then, so it waits until cycle p + 16, when epoch k comes into
use. It is dropped there and counted in LATE, because its emission
cycle is then before p + 20. The input goes on through that period at
up to three gates a cycle, and every gate whose emission cycle is
before c + 4 in the cycle c in which the input reaches it is dropped and
counted in LATE as well. The rest of the period is taken as usual, and
no other period is touched. With OFFSET 0 and GATE_DELAY = -131,072 u
that first gate has its emission cycle 38.6 cycles after E_k, so LATE
begins when p passes E_k by more than 18.6 cycles, that is at B = 14
with B counted as above. Other settings reach further and begin later.
With a second pilot the decision can come up to LOCK_WIN_MAX (4 cycles)
later (see `Second pilot`_), and so does p. For the latest decision
LATE begins at B = 10.

Epoch times are also kept relative to the count, in 46 bits, so an
epoch must lie near the count to be used. An epoch with time E is
within reach in a cycle with count c when

   -1,024 <= (E >> 12) - c < 1,024   (mod 2^48)

that is, when the cycle it falls in is less than 1,024 cycles away. The
rest of the 46-bit range (about 2,048 cycles each way) covers the slot
offsets of k - r from -1 to 2 and GATE_DELAY. The servo keeps its epochs
a few tens of cycles from the count, in closed and in open loop. An
epoch out of reach stops the gates instead of giving wrong times, as
`Starting and stopping`_ describes.

Starting and stopping
~~~~~~~~~~~~~~~~~~~~~

Gates start from the first epoch published after GATE_CTRL.ENABLE is
set, after an epoch restart (SERVO_CTRL.RESTART or an acquisition
hand-off) or after a time-base load. When that epoch comes into use, in
cycle c0, each input starts with its first gate whose emission cycle is
at or after c0 + 4. Earlier gates are neither emitted nor counted. If
that gate is not the first of its period, its period takes the epoch and
settings in use and seen in cycle c0. An input starts with no previous
gate for the minimum gap.
GATE_STAT.WAITING is set while the gate generator is enabled and has no
epoch in use, and RUNNING while it has one.

An epoch out of reach (see `Which epoch a gate uses`_) stops the gates.
In a cycle in which the gates run and the epoch in use is out of reach,
and in the cycle c0 of a start whose epoch is out of reach in c0, no
gate is handled, the gates already taken are dropped without being
counted, RUNNING reads 0 and WAITING reads 1 from the next cycle (from
c0 itself for a start, which never sets RUNNING), and the GATE_LATE
cause is set within 4 cycles. No LATE count is added. The gates start
again from the first epoch published after that cycle, once it comes
into use within reach. For example, if the servo stops publishing while
the gates run, the last epoch leaves reach 1,024 cycles after the cycle
it falls in, the gates stop there, and they start again from the next
epoch published.

A write that sets ENABLE, with its setup phase in cycle s, lets gates
start from an epoch published in cycle s + 3 or later. A write that
clears ENABLE leaves no gate on the ports from cycle s + 4 on. Gates
of the cycles before are emitted normally, and the gates already taken
for later cycles are dropped without being counted.

An epoch restart stops the gates at once: no gate is emitted after the
cycle in which the servo signals the restart to the slot map, and the
gates already taken are dropped without being counted. A time-base load
(TB_CTRL.LOAD taken) stops the gates in the same way, and they wait for
an epoch restart and then for the first epoch after it, because the old
epochs no longer match the count. In holdover and coast the servo keeps
publishing epochs, so the gates run on and none is lost.

The unit sees a load in the first cycle with the loaded count, and that
cycle plays the part of the restart cycle. The gates on the ports in it
were taken for the count before the load, and they are emitted and
counted. A load seen in the cycle of a restart waits for a later
restart. An epoch published in the cycle of a restart is ignored, as
the slot map ignores it. In the cycle that stops the gates (s + 3 for a
write that clears ENABLE, the restart cycle or the first cycle with a
loaded count) and after it, no gate is handled, so none is counted in
LATE.

Changing the settings
~~~~~~~~~~~~~~~~~~~~~

PITCH_LOG2, OFFSET, the input mask, GATE_MIN_GAP, GATE_DELAY and
GATE_WIDTH are shadowed. The set of input i is N, OFFSET modulo N, MASK
bit i, the effective gap max(GATE_MIN_GAP, 2,048), GATE_DELAY[i] and
GATE_WIDTH[i], taken together, with PITCH_LOG2 limited to 2 to 8 as the
register table says. Every pilot period of input i runs under the set
seen in the cycle in which the input handles the period's first gate,
and that set becomes the input's committed set there. So a new set
takes effect at the input's next period boundary whose first gate has
not been handled when the set is seen. It is never refused and never
waits for a later boundary, and inputs with different delays change in
different cycles. At a start the committed set is the set seen in c0,
and a start is no switch (below).

A write with its setup phase in cycle s is seen from cycle s + 8. If
input i is then waiting on the first gate of a period, that period runs
under the new set. Otherwise the input handled the first gate of its
current period in cycle s + 7 or earlier, so that gate is due in cycle
s + 11 at the latest, and the rest of the period spans at most 252
slots. That is 38.7 cycles at the nominal slot period, and the last
gate of the period is due at most 39 cycles after the first for every
slot period below 633.9 u. So no gate of the old set is taken after
cycle s + 46, and every gate of input i on the port from cycle s + 51
on belongs to the new set or to one written later. A write seen in the
very cycle in which the first gate is handled reaches that period, and
one seen a cycle later reaches the next. A second write seen before the
boundary's first gate is handled replaces the first, which then never
takes effect.

A new set can put the first gates of its first period in the past, or
closer than the gap to the last gate of the old set. A period boundary
is a switch when the set seen by input i changed in any field in a
cycle after the one in which the input handled the first gate of the
period before (after c0 for the first boundary after a start), up to
and including the cycle in which the boundary's own first gate is
handled. A set that was changed and changed back makes a switch as
well, because the input may have waited on a gate of the other set
meanwhile. From a switch until the input has taken a gate and then
waits (the next gate's emission cycle is after c + 4, or its first gate
would need k - r above 2), every gate that `Which epoch a gate uses`_
would drop (emission cycle before c + 4, closer than the new set's
effective gap to the previous gate that was taken, or k - r below -1)
is skipped instead. A skipped gate is not emitted, counts in SKIPPED
and never in LATE, and does not set the GATE_LATE cause. Once the input
waits after a gate taken, it has caught up with the count and the
normal rules hold again. The skipping normally ends in the first period
under the new set, and only a GATE_DELAY cut by more than about a pilot
period (256 slots less the gap) skips into the period after it. While
the new set has the input's MASK bit clear its gates are neither taken
nor counted, and the set that sets the bit again is a switch of its
own. An input reaches several period boundaries in one cycle only at
N = 128 or 256, and all of them run under the set seen in that cycle,
so only the first can be a switch.

So one pilot period of one input never mixes two patterns, delays, gaps
or widths, and no gate identity (k, j) is handled twice. A change of
settings never counts LATE by itself. LATE counts only timing faults: an
emission cycle already passed under an unchanged set (an epoch that
moved, or the merge backlog of `Which epoch a gate uses`_) and the
minimum gap within one pattern, and, as no count, an epoch out of reach.
Firmware that changes several of these registers together writes them
within a few cycles of each other, and a period that falls between the
writes runs under the sets seen so far. GATE_HOLDOFF is taken by each
hit as it reaches the unit, and ENABLE acts as above.

The examples below use the nominal slot period (629.1 u), GATE_DELAY
0 and GATE_MIN_GAP 0 (effective gap 2,048 u), unless they say
otherwise.

- OFFSET 3 to 0 at N = 4. The last gate of period k - 1 under the old
  set is slot 255. Under the new set slot 0 of period k lies one slot
  (629 u) after it and is skipped, and slot 4 lies five slots (3,146 u)
  after it and is taken. Exactly one gate is skipped, and period k runs
  at slots 4, 8, ... 252.
- GATE_DELAY cut by 1,000 u at N = 4 and OFFSET 0. The last gate of
  period k - 1 is slot 252. Slot 0 of period k now lies four slots less
  1,000 u (1,517 u) after it and is skipped, and slot 4 lies 4,033 u
  after it and is taken, so exactly one gate is skipped. A cut of up to
  468 u skips nothing. A cut of 3,000 u skips slot 0 (483 u before the
  last old gate) and slot 4 (2,033 u after it), and takes slot 8.
- PITCH_LOG2 8 to 2 in mid-period, with OFFSET 128, so that the new
  OFFSET is 128 modulo 4 = 0. Say a gate at slot 0 of period k would
  be due in cycle 1,000 with code 0. The input waits on slot 128 of period k (due in
  cycle 1,019), and the new set is seen from cycle 1,010, so period k
  runs at N = 4 from slot 0. The input goes through its gates at three
  a cycle and skips every gate whose emission cycle is before c + 4
  when it reaches it: slots 0 to 192 (49 gates) in cycles 1,010 to
  1,026. In cycle 1,026 it takes slots 196 and 200 (both due in 1,030).
  In cycle 1,027 it takes slots 204 and 208 and waits on slot 212, so
  the skipping ends there. With OFFSET 0
  the input would instead have been waiting on slot 0 of period k + 1,
  which keeps its place at N = 4, and nothing would be skipped.
- OFFSET 8 to 0 at N = 16, one cycle too late for the first gate. Slot
  248 of period k - 1 is taken in cycle 1,000 (emission cycle 1,004),
  and the input waits on slot 8 of period k. Under the new set slot 0
  of period k lies 8 slots (5,033 u) after slot 248, with emission cycle
  1,005. If the write is seen from cycle 1,001, slot 0 is due there and
  taken, and period k runs at slots 0, 16, ... 240. If it is seen from
  cycle 1,002, slot 0 is already past and skipped, and period k runs at
  slots 16, 32, ... 240.

A masked input (its GATE_CTRL.MASK bit clear) still steps through its
gates, but emits none and counts none. A gate of a masked period never
counts as a previous gate for the minimum gap.


Hold-off after a detection
~~~~~~~~~~~~~~~~~~~~~~~~~~

A gated APD afterpulses after every avalanche, so gates are held off
for a while after a detection. A hit taken by the front end of data
input i (after CH_EN, see `The delay lines`_) with port cycle h reaches
the gate generator in cycle h + 6. From then on, every gate of input i
that is still to be emitted and whose time T has (T >> 12) below
h + GATE_HOLDOFF is held. A held gate is not emitted, counts in HELD and
still counts as the previous gate for the minimum gap. GATE_HOLDOFF = 0
holds nothing. The hit takes GATE_HOLDOFF as the register holds it
in cycle h + 5, so from a write whose setup phase is in cycle h + 3 or
earlier. A hit's window closes for good in the first cycle whose gates
it does not hold, so a later time-base load never opens it again.

Gates emitted before cycle h + 6 cannot be recalled, and they start up
to cycle h + 6 + GATE_LEAD = h + 14. The detection itself lies up to one
cycle before its port cycle, so the blind span after a detection is up
to 15 cycles (39 ns), whatever GATE_DELAY is. Hold-off windows shorter
than that hold nothing.

Counters and the interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each data input has four counts, GATES for emitted gates, HELD, LATE
and SKIPPED. They belong to the stats snapshot: a gate counts in the
interval of the cycle in which it is on the port (GATES), would have
been on the port (HELD), is dropped (LATE) or is skipped (SKIPPED), and
the registers GATE_GATES0..7, GATE_HELD0..7, GATE_LATE0..7 and
GATE_SKIPPED0..7 show the counts of the last snapshot's interval
together with the other snapshot counts. The counts saturate at
2^32 - 1. At N = 4 and +25 ppm an input is gated 625 M times a second,
so GATE_GATES stays exact for snapshot intervals up to 6.8 s.

Every dropped gate sets the GATE_LATE cause (bit 16) within 4 cycles, so
firmware learns of a delay setting that does not fit or of an epoch that
jumped. A skipped gate never sets it. A stop for an epoch out of reach sets the cause in the same way
without a count.

Sifting
-------

For key distillation the host needs, per detected slot, only the slot
number, the measurement basis and the bit. Sifting turns every slot with
detections into one event, drops what cannot be key material, and packs
up to four events into one 64-bit word, so the ring receives a fraction
of the records. The sifting unit sits in the record path between the
slot map and the DMA. Statistics and frame sync read the slot map's
records before sifting, so their counts and the frame lock are the same
in every mode. Basis reconciliation with the transmitter stays with the
host.

Sifting is disabled after reset. A frame is sifted when SIFT_CTRL.ENABLE
is set in the settings committed for it. In a frame that is not sifted
every record passes unchanged, and while nothing is held from a sifted
frame it reaches the DMA three cycles after the slot map sends it,
through the two stages of the decoy counters (see `Decoy-state
counters`_) and the sifting unit's output register. So with sifting and
the decoy counters disabled the stream and every register behave as in
release 1.0, with every record three cycles later at the DMA.

Normal operation
~~~~~~~~~~~~~~~~

In a sifted frame each detection record of data input i is handled by
the nibble of input i in SIFT_MAP:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - KIND
     - The record
   * - 0, raw
     - leaves as a detection record, unchanged, in stream order among
       the sifted words
   * - 1, drop
     - is dropped and counted in SIFT_MODE_DROP
   * - 2, fixed bit
     - is sifted with the input's BASIS and FIXED_BIT, if its phase lies
       in the ACCEPT window
   * - 3, time bin
     - is sifted with the input's BASIS and bit 0 if its phase lies in
       the EARLY window, else bit 1 if it lies in the LATE window

A window [START, END) holds the phases p with START <= p < END, compared
as unsigned numbers. END goes up to 4,096, so a window never wraps, and
a window with START >= END is empty. A sift-mode record (KIND 2 or 3) is
tested in this order, and the first test that applies decides:

1. No epoch covers it (see `Slot mapping`_): it is dropped and counted
   in SIFT_UNCOVERED, whatever DROP holds.
2. A flag selected by SIFT_CTRL.DROP is set: it is dropped and counted
   in SIFT_FLAG_DROP. DROP bit 8 selects the servo-unlocked flag, 9 the
   afterpulse flag, 10 the in-marker flag, and 11 selects records whose
   in-gate flag is clear.
3. Its phase lies outside its windows: it is inconclusive, dropped and
   counted in SIFT_INCONCLUSIVE.
4. Otherwise it is kept, with its basis and bit.

Frame-start records pass unchanged. Drop markers are made later, by the
DMA, and are not affected by sifting.

Sifting needs every optical pulse to fall inside one slot of the grid,
away from the slot edges, so that all clicks of one pulse share one
mapped slot. Firmware centres the pulse with a gate that does not wrap
(GATE_CFG with GATE_START < GATE_END), so that the photon-aided
correction steers the photons to the middle of the slot, and sets the
windows inside that gate. With a window or gate across the slot edge,
the two halves of one pulse would land in slots n - 1 and n and be
announced as two slots with no multi-click flag.

Groups and multi-clicks
~~~~~~~~~~~~~~~~~~~~~~~

The kept records of one mapped slot m (see `Slot mapping`_), with no
frame start between them, form a group. Records of one slot are close
together in the stream, at most one per input, on either lane and
possibly over several cycles. Raw, drop-mode and dropped records neither
join a group nor end it, so a raw click between two clicks of one slot
does not split them. A group is closed by the next kept record with
another m, by a frame start, or at the end of a run (RUN written 0).
Groups are formed by m and not by the slot in frame, because the slot in
frame is held after a slip or an epoch restart, where distinct slots
share one number.

A group whose members agree in basis and bit makes one event with that
basis and bit. A group whose members disagree is a multi-click. With
SIFT_CTRL.MULTI = 0 it is dropped and counted in SIFT_MULTI_DROP. With
MULTI = 1 it is squashed into one event with the multi-click flag, and
counted in SIFT_SQUASHED. A squashed event takes its bit from the
generator below. Where the members share one basis the event keeps that
basis, and where they do not the basis is random too. The event's slot
is the slot in frame of the group's first record.

Every closed group also goes to the decoy counters, in stream order among
the frame starts and ends of run, with its outcome (event, squashed
multi-click or dropped multi-click), the decoy class of its first record
and a basis. The basis is that of the event, random for a squashed group
of mixed bases, and that of the first record for a dropped multi-click.
The groups that a frame start or the end of a run closes come before it.

The random bits come from a 32-bit xorshift generator with state x. A
squashed group steps it once, in stream order, by

   x = x ^ (x << 13);  x = x ^ (x >> 17);  x = x ^ (x << 5)

(shifts within 32 bits), and then takes bit = x[0] and, for mixed bases,
basis = x[1]. After reset x = 1. A committed SIFT_SEED write loads x
with SIFT_SEED, or with 1 when SIFT_SEED is 0, so the sequence can be
reproduced. This is a pseudo-random source for squashing, not a
certified random number generator.

Sifted words
~~~~~~~~~~~~

Events are packed, in the order in which their groups close, into sifted
words of one to four events of one frame.

.. list-table:: Sifted word (code 13)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - code
     - 63:60
     - 13
   * - count
     - 59:58
     - number of events less one
   * - check
     - 57:52
     - frame number, low 6 bits
   * - slot
     - 51:36
     - slot in frame of event 0
   * - delta 1 to 3
     - 35:28, 27:20, 19:12
     - slot of event n less the slot of event n - 1, 0 to 255
   * - event 0 to 3
     - 11:9, 8:6, 5:3, 2:0
     - multi-click flag, basis, bit

Fields of absent events are 0. A delta of 0 is normal where the slot in
frame is held. A word is closed and sent

- as soon as it holds four events,
- ahead of an event whose delta from the word's last event would be 256
  or more, which then starts the next word,
- ahead of a raw record,
- ahead of a frame start, after the event of the group that the frame
  start closes,
- at the end of a run, after the event of the last group.

A raw record can therefore leave ahead of the event of its own slot,
whose group is still open. Every event lands in exactly one word, none
is duplicated, and the events keep stream order. For example, the word
0xDA30_0640_3930_0398 holds three events of a frame whose number ends
in 0x23: slot 100 with basis 0 and bit 1, slot 103 with basis 1 and bit
0 (a squashed multi-click), and slot 250 with basis 1 and bit 1.

A word's frame is the frame of the frame-start record before it, because
the words of one frame are never split by a frame start. A lost frame
start always brings a drop marker (see `Admission`_). After a drop
marker, and at the start of a run, the host therefore holds the words
until the next frame start, whose frame number less one is theirs. The
check bits only confirm this, since a loss of a multiple of 64 frames
would pass them. At the end of a run the host takes the frame of the
held words from the frame start before them or, where there is none,
from FRAME_NUM_LO read after the run.

Settings and commit
~~~~~~~~~~~~~~~~~~~

SIFT_CTRL, SIFT_MAP, SIFT_EARLY, SIFT_LATE, SIFT_ACCEPT and SIFT_SEED
are shadowed and committed with FRAME_CFG (see `Configuration
commit`_): a write changes the register at once, and the values are
taken at the next frame start, so every record of a frame is handled
with one set of settings. While RUN = 0 they are taken at once. A frame
is therefore wholly sifted or wholly raw. A SIFT_SEED write reloads the
generator when it is committed, so the groups closed by the committing
frame start still use the old sequence.

RUN and idle
~~~~~~~~~~~~

When RUN is written 0 the slot map stops sending records, and its run
state falls in the second cycle in which RUN reads 0. It reaches the
sifting unit's input two cycles later, through the decoy counters. That
cycle, the fourth in which RUN reads 0, is the end of the run at the
sifting unit's input, which then closes its group and word and sends
the last word. The unit's own run state falls only
after that word has left, so the DMA sees the run end after the last
word and writes it before its RUN = 0 flush. The last word leaves the
sifting unit within 11 cycles of the first cycle in which RUN reads 0.
If RUN is written 1 again before then, the unit keeps the two runs
apart: the new run's words leave after a cycle with the run state low.

SIFT_STAT.BUSY shows what the unit held or took in the cycle before.
It is set in the cycle after the unit takes a record of a sifted frame
(a record of an unsifted frame that goes straight through does not
count) or the end of a run, and while it holds a record, a group, an
open word, a word still to leave or an end of run on its way. BUSY can
stay set for up to two cycles after a group that closes with nothing to
send, a dropped multi-click, because the unit still holds it while it
closes. DMA_STAT.IDLE and STATUS.DMA_IDLE read 0 while BUSY is set, and
with RUN = 0 outside the DMA's error state also in the two cycles after
the run state falls at the unit's input, in which a record of the run can be at its input or in
its output register. So a ring written after IDLE never receives a word
of the old run.

Rates, latency and losses
~~~~~~~~~~~~~~~~~~~~~~~~~

The sifting unit takes two records in every cycle and never stalls the
record path. Every record makes at most one word, so over time the
output never exceeds the input. A burst above two words in a cycle (a
closing word ahead of a two-word frame start or of two raw records, or
a word closed by a large delta and the next one closed by a frame start,
ahead of that frame start) waits in an output queue of 4 words, which
never overflows, and the DMA takes up to two words a cycle. A frame start
leaves alone on both lanes, so a single word ahead of it leaves in a
cycle of its own, and the last word of a run leaves last in its cycle,
with no word in the cycle after it.

The unit's outputs are registered, which adds one fixed cycle in every
mode. The times below count from the slot map and include the decoy
counters' two cycles:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Record
     - Leaves after the slot map sends it
   * - a record of an unsifted frame, while the unit holds nothing
     - 3 cycles
   * - a raw record or a frame start in a sifted frame, or any record
       while the unit holds something
     - 7 to 9 cycles

An event leaves in its word
at the latest with the frame start after it, so it waits at most one
frame (26.2 us at LEN = 65,536) plus those cycles.

Sifted words, raw records and frame starts are records for the DMA:
admission, drop markers, bursts and reporting follow `DMA and the host
ring`_, and a drop marker counts a lost word as one record.

Counters
~~~~~~~~

The eleven sifting counts belong to the stats snapshot and show the
counts of the last snapshot's interval.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Count
     - Counts
   * - SIFT_EVENTS0..3
     - events sent in words, by 2 x basis + bit, squashed ones included
   * - SIFT_SQUASHED
     - multi-clicks squashed
   * - SIFT_MULTI_DROP
     - multi-clicks dropped
   * - SIFT_FLAG_DROP
     - sift-mode records dropped by DROP
   * - SIFT_UNCOVERED
     - sift-mode records that no epoch covers
   * - SIFT_INCONCLUSIVE
     - sift-mode records outside their windows
   * - SIFT_MODE_DROP
     - records of drop-mode inputs
   * - SIFT_WORDS
     - sifted words sent to the DMA

A record counts in the interval of the cycle in which it reaches the
sifting unit. An event, a multi-click and a word count in the interval
of the cycle in which its group or word closes, which is two cycles
after the record, frame start or end of run that closes it reaches the
unit. The end of a run is the cycle in which the run state at the
unit's input falls, the fourth cycle in which RUN reads 0. So a snapshot can split a group's records from its
event, and the sift counts from the STATS_COUNT of the same records. The counts saturate at 2^32 - 1. None
grows by more than two in a cycle, so they stay exact for snapshot
intervals up to 5.5 s.

Decoy-state counters
--------------------

A decoy-state transmitter sends each slot at one of up to four
intensities, and the security analysis needs, per intensity class, how
many detections, sifted events and multi-clicks came from slots of that
class over a known run of frames. The decoy unit sits on the record
path between the slot map and the sifting unit. It looks up the class
of every detection record by the record's slot in frame, passes the
record on with its class, and counts per class over windows of whole,
accepted frames. A closed window becomes a result that is held until
firmware releases it. The block does not know which class is signal or
decoy.

The counters are disabled after reset. With DECOY_CTRL.ENABLE clear the
stream that reaches the DMA is the same word for word as without the
unit, and only later by the unit's two cycles.

Class table
~~~~~~~~~~~

The class table has 65,536 entries of 2 bits. Entry s holds the class
of slot s of every frame, and only the entries below the committed LEN
are used. Firmware reaches it through DECOY_TBL_ADDR, a word address
0 to 4,095, and DECOY_TBL_DATA, which holds the 16 entries 16a to
16a + 15 of word a, entry 16a + j in bits 2j + 1:2j. Every TBL_DATA
access that is served steps ADDR by one, and 4,095 wraps to 0. The
table is not reset, so firmware writes every entry below LEN before it
sets ENABLE, and after a reset the contents are only what the RAM kept.

A TBL_DATA access is served only while no commit of ENABLE = 1 can
reach the unit. The register file decides in the setup cycle of the
transfer. The access is served when, in that cycle, DECOY_CTRL.ENABLE
as written is 0 and was 0 in the cycle before, and DECOY_STAT.COUNTING
reads 0. COUNTING is the ENABLE committed for the records now entering
the unit. At any other time the access gets PSLVERR, the table is
unchanged and ADDR does not step. A refused access does not wait, so
PREADY and PSLVERR are high in the second cycle of the transfer, the
first in which PENABLE is high.

The cycle before the setup cycle counts because of the commit's delay.
A commit of the slot map in cycle c takes ENABLE as written in cycle c,
and COUNTING shows it from cycle c + 2. Take a write that clears ENABLE
with its access cycle a. ENABLE as written reads 0 from cycle a + 1, a
commit in cycle a still takes 1, and COUNTING shows that 1 from cycle
a + 2. An access whose setup cycle is a + 1 is therefore refused, and
one whose setup cycle is a + 2 or later is refused exactly when
COUNTING reads 1 in it. With the three conditions met in the
setup cycle, no commit can raise COUNTING while the access is on its
way.

The committed ENABLE outlasts the run, so after a run with ENABLE set
COUNTING stays 1 until a commit takes ENABLE = 0, and while RUN = 0 a
write of 0 is committed at once. A served access waits for the table: PREADY
rises in the fourth cycle of the transfer, after both copies of the
table are written or the read data is back. A table write therefore
always lands before an ENABLE write that follows it. A write to
DECOY_TBL_ADDR is taken at any time.

For example, with ENABLE and COUNTING at 0, firmware writes ENABLE = 1
with access cycle a1 and ENABLE = 0 right after it, with access cycle
a0 = a1 + 2, and then starts a TBL_DATA access. A commit in any cycle from a1 + 1 to a0 takes
ENABLE = 1, COUNTING then reads 1 from two cycles later until a later
commit takes ENABLE = 0, and every TBL_DATA access until then is
refused. Without such a commit only an access whose setup cycle is
a0 + 1 is refused, and one starting in cycle a0 + 2 or later is served.

While ENABLE is committed for a frame, every detection record of that
frame gets the class of its slot in frame. In other frames no lookup is
made and the class is 0.

Whole frames
~~~~~~~~~~~~

Counting works on frames as the slot map numbers them (see `Frames`_).
Frame f is opened by the frame-start record with frame number f and
closed by the next frame start, which carries f + 1, or by the end of
the run. Records before the first frame start of a run belong to no
frame and are not counted.

Frame f is whole when all of the following hold, and otherwise it is
discarded with everything counted in it:

- ENABLE was committed for it, at its opening frame start.
- It was closed by a frame start within the same run, not by the end
  of the run. A RUN = 0 pulse of any length inside a frame therefore
  discards it.
- The closing frame start carries neither the realign flag nor the
  mark of an epoch restart. The slot map marks the first frame start
  after SERVO_CTRL.RESTART or an acquisition hand-off, so the frame in
  which the epochs restarted is never whole.
- Neither its opening nor its closing frame start carries the unlocked
  flag, and none of its detection records does. Uncovered records carry
  the unlocked flag (see `Slot mapping`_), so a frame with an uncovered
  record is not whole either.
- None of its 17 counts below reached 65,535.

A frame of 65,536 slots lasts about 10,070 cycles and holds at most
about 20,200 records, so the count limit is only reached with a long
open-loop slot period.

Decoy counts
~~~~~~~~~~~~

Each frame gets 17 counts, in this order:

.. list-table::
   :header-rows: 1
   :widths: 16 26 58

   * - n
     - Count
     - Counts
   * - 0 to 3
     - DETECT0..3
     - covered detection records of data inputs with class n, whatever
       their flags and sifting mode
   * - 4 to 7
     - EVENT_B0_0..3
     - sifted events of basis 0 whose group has class n - 4, squashed
       multi-clicks included
   * - 8 to 11
     - EVENT_B1_0..3
     - sifted events of basis 1 whose group has class n - 8, squashed
       multi-clicks included
   * - 12 to 15
     - MULTI0..3
     - multi-click groups of class n - 12, squashed or dropped
   * - 16
     - UNCOVERED
     - detection records of data inputs that no epoch covers

A group's class is that of its first record, and every record of a
group shares its slot. A group belongs to the frame of its records,
also when the frame start after them closes it. So a squashed
multi-click of class 2 and basis 1 adds one to EVENT_B1_2 and one to
MULTI2, and two records of class 0 in one cycle add two to DETECT0. In
a frame that is not sifted the EVENT and MULTI counts are 0. Because an
uncovered record makes its frame not whole, UNCOVERED reads 0 in every
result. The counts are taken before the DMA, so ring and buffer drops,
bus errors and merge overflows do not change them, and they are exact
for the records that the slot map made.

Qualification by frame sync
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With DECOY_CTRL.QUALIFY clear (committed for the frame) every whole
frame is accepted on its own. Firmware then vouches for the numbering,
for example with offsets armed through OFFSET_ARM and frame sync off.

With QUALIFY set, the reset value, frames are accepted only by
tracking windows. Frame sync judges each of its tracking windows as
good, bad or slipping and names the window's first frame and the frame
that closes it (see `Frame sync`_). A tracking window is accepted when
its verdict is good and the unit saw every frame from its first up to
the one before the closing frame whole, in one stretch since the last
verdict, discard or end of run. All its frames then join the decoy
window at once. A bad or slipping verdict discards the tracking
window's frames. So do a discarded frame inside it, the end of the
run, and a frame start with a configuration change inside it. Frames
that no verdict names are discarded too, which covers frames while
frame sync is not locked and the frames between a slip and its
realignment. The unit discards them when the next verdict names a
window that does not start with them, or when a 256th whole frame
would join a stretch that no verdict has taken, since no tracking
window exceeds 255 frames. That frame is discarded with the stretch,
and the next whole frame starts a new one. With QUALIFY set and frame sync disabled, no frame is ever
accepted. A whole frame with QUALIFY clear that comes while such a
stretch is still waiting is discarded with it, which only a change of
QUALIFY without a configuration change could bring about.

A tracking window is judged as a whole. When the transmitter's pattern
steps by a slot inside a tracking window that frame sync still judges
good, every frame of that window is accepted, and the frames after the
step are counted against a table that is one slot off. The windows
after it are bad or slip, and are discarded, until frame sync has
corrected the offset. A result can therefore hold up to WINDOW - 1
frames counted after such a step.

The verdict for a window closed by the frame start that the slot map
sends in cycle k must reach the unit by cycle k + 8. Frame sync's fixed
verdict latency is shorter. If two verdicts arrive before the first is
used, the first is lost and its frames are discarded. That needs a
tracking window of one frame lasting fewer than 8 cycles, which the
slot grid never gives.

Windows and results
~~~~~~~~~~~~~~~~~~~

Accepted frames are added to the open decoy window. The window's counts
are 32 bits and saturate at 2^32 - 1. It also keeps the number of its
first frame and the number of its frames. A window holds a contiguous
run of frames FIRST to FIRST + FRAMES - 1, because everything that
discards a frame also closes the window. The window closes when

- it holds DECOY_CFG.FRAMES frames or more (0 acts as 1). With QUALIFY
  set it closes at the first accepted tracking window that takes it
  there, so it can hold up to 254 frames more than FRAMES.
- a frame or a tracking window is discarded. The window closes with the
  frames accepted before them.
- the run ends, after the groups that the sifting unit closes at the
  end of the run.
- a frame start carries a configuration change: its commit took a write
  to FRAME_CFG, GATE_CFG, AP_WINDOW, any SIFT register, DECOY_CTRL or
  DECOY_CFG, even of the value held. With QUALIFY clear the frame that
  this frame start closes still joins the window first. With QUALIFY
  set, a tracking window that ends at this frame start is judged first
  and the frames of the one in progress are discarded.

A DECOY_CTRL or DECOY_CFG write taken at once while RUN = 0 would
close an open window the same way, but the end of the run has already
closed it, so no window is open while RUN = 0.

A window that closes with no frames gives no result. Otherwise it
becomes the result, with its 17 counts in DECOY_COUNT0..16, its
FRAMES and its FIRST, and DECOY_STAT.HELD is set and the DECOY_DONE
cause raised. The result registers keep their values until the next
result replaces them. Counting goes on into the next window meanwhile.
A window that closes while HELD is set is lost, adds one to
DECOY_OVERRUN (saturating) and raises the DECOY_OVERRUN cause, and
the held result stays.

Firmware reads the result and then writes 1 to DECOY_RELEASE.RELEASE,
which clears HELD. The release acts in the cycle after the write's
access cycle. The registers keep the released values, so a read in the
cycle of a release, or after it, returns the released result. A release
while HELD is clear does nothing. A window is loaded in its closing
cycle, and a release that acts in that cycle frees the held result
first, so the closing window becomes the new result and no overrun is
counted.

Latency
~~~~~~~

Every record, frame start, committed setting and mark of the record
path, and its run state, leaves the decoy unit exactly 2 cycles after
the slot map sends it, so a record reaches the sifting unit in cycle
k + 2 when the slot map sends it in cycle k. The sifting unit's table
in `Rates, latency and losses`_ already counts these two cycles, and so
do the RUN = 0 bounds in `RUN and idle`_. The run state goes through the unit with the
records, so with RUN = 0 outside the DMA's error state DMA_STAT.IDLE and
STATUS.DMA_IDLE stay clear while a record of the run is in the decoy
unit, as they do while one is on its way past the sifting unit (see
`RUN and idle`_). SIFT_STAT.BUSY is also set in the two cycles in which
the fall of the run state is inside the decoy unit. When the run state
falls at the slot map's output in cycle f, these are cycles f and
f + 1, whatever the sifting unit holds. DMA_STAT.IDLE counts them only
with RUN = 0 outside the DMA's error state, like every other cycle in
which a record of the run can be on its way, so in the error state the
DMA's own state and the sifting unit decide IDLE.

Take a window closed by the frame start that the slot map sends in
cycle k. Its closing cycle is k + 10. From cycle k + 11 DECOY_STAT and
the result registers show the result, and from cycle k + 12 IRQ_CAUSE
shows DECOY_DONE (or DECOY_OVERRUN), so ``irq`` rises in cycle k + 13
when the cause is enabled. For a window closed by the end of a run, k
is the cycle in which the run state at the slot map's output falls, the
cycle after the run's last record. A discarded frame or tracking window
closes the window in the same cycles after the frame start or run end
that discards it.

Settings and reset
~~~~~~~~~~~~~~~~~~

DECOY_CTRL and DECOY_CFG are shadowed and committed at the frame start
with FRAME_CFG (see `Configuration commit`_), and taken at once while
RUN = 0. A frame is counted under one set of them, and its commit marks
the frame start as a configuration change.

Reset clears every count, the tracking window, the decoy window, the
held result, the result registers, DECOY_OVERRUN and the settings. The
table keeps what the RAM keeps. An APB access in the first cycle after
reset is served, and a TBL_DATA access is then accepted, because ENABLE
is 0.

Worked examples
~~~~~~~~~~~~~~~

Three frames with a slip in the second. QUALIFY is clear, FRAMES = 3,
and a window opens with frame 100. Firmware arms a new offset during
frame 101. Frame 100 is whole and accepted. The frame start of 102
carries the realign flag, so frame 101 is discarded, and the window
closes with FRAMES = 1, FIRST = 100 and the counts of frame 100 alone.
Frame 102 is opened by the realignment frame start and is whole when
its own closing frame start is clean, so the next window holds frames
102, 103 and 104 and closes at the frame start of 105. With QUALIFY set
the same slip comes from frame sync: the slipping window is discarded
with every frame of it, and the window closes with the tracking windows
accepted before it.

A RUN = 0 pulse inside a frame. Frames 200 and 201 have been accepted
with QUALIFY clear and FRAMES = 8. RUN is written 0 and then 1 again
during frame 202. The run state's fall discards frame 202 and closes the
window with FRAMES = 2 and FIRST = 200, and its result is loaded 10
cycles after the run state falls at the slot map's output. The records
of the new run before its first frame start belong to no frame. The
numbering ran on, so that frame start carries 203 (or a later number if
the pulse spanned a boundary), and the next window begins with frame
203.

A release in the closing cycle. A result is held, and firmware writes
DECOY_RELEASE in the cycle before the closing cycle of the next window,
so the release acts in the closing cycle. HELD stays set, the new window
is loaded, DECOY_DONE is raised and DECOY_OVERRUN is unchanged. A read
of DECOY_COUNT0 whose setup cycle is the closing cycle returns the old
result, and one a cycle later the new one. Had the release acted one
cycle later, the window would have been lost to an overrun and the
release would then have freed the old result.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - APB clear of a cause in the cycle the hardware sets it
     - the cause stays set
   * - APB clear of PILOT_STAT.SWITCH_REFUSED in the cycle the servo
       refuses a request
     - SWITCH_REFUSED stays set
   * - a switch or COAST recovery that sets PILOT_SEL.SELECT in the
       cycle a write of PILOT_SEL is taken
     - SELECT takes the servo's value and PROTECT and AUTO the written
       ones. A SWITCH written 1 is still a request.
   * - an ACQ_CTRL.ABORT that reaches the acquisition in the cycle in
       which the acquisition ends, the cycle before DONE or FAIL would
       read 1 (an ABORT written with its setup phase in cycle s reaches
       it in s + 2)
     - the ABORT wins. DONE and FAIL stay clear, ACQ_FREQ and ACQ_PHASE
       are unchanged, no ACQ_DONE or ACQ_FAIL cause is set and nothing
       is handed over.
   * - CNT_CTRL.CLEAR in the cycle of an increment
     - the counter reads 0 afterwards
   * - a write that sets FS_CTRL.ENABLE from 0 in the cycle of a
       frame-sync histogram loss
     - FS_HIST_DROP reads 0 afterwards, and the HIST_DROP cause is set
   * - a write that sets FS_CTRL.ENABLE from 0 while frame-sync loss
       counts are still owed
     - the owed counts are dropped, and FS_HIST_DROP reads 0
   * - frame start FRAMES of an acquisition during its scan
     - the scan ends and is tested. A pass locks and a failure is the
       miss.
   * - a change of ALL_OFFSETS, ACCUMULATE, LEN or MARKER_LEN while
       FS_CTRL.ENABLE is set
     - a running scan is dropped, LOCKED clears and acquisition starts
       over with a clear, with no cause set
   * - a MARKER write while FS_CTRL.ENABLE is set
     - taken at once by the scan and by tracking, with no restart
   * - SNAPSHOT in the cycle of a stats histogram loss
     - the loss counts in the interval of its record, like the record
       itself in STATS_COUNT
   * - records of one input on one bin in consecutive cycles, also
       across the take cycle of a SNAPSHOT
     - every record adds one to that bin in the bank of its own interval
   * - a write to a shadowed register in the slot map's commit cycle
     - the commit takes the values written up to the cycle before, and
       the new value is taken at the next frame start
   * - LOAD while RUN = 1 or CH_EN is not 0
     - refused, count untouched, PRELOAD_REFUSED set
   * - SWAP while events flow
     - taken at once, between two events of each input
   * - a TBL_DATA write to the active bank, or a SWAP that makes the
       written bank active while the write waits
     - the write is checked against the active bank when the table
       answers, and refused with PSLVERR if it is active then
   * - RING_RD written past RING_WR
     - taken as given. The free space is (RING_RD - next write - 8) mod
       RING_SIZE, so the block may overwrite entries the host has not
       read. Firmware must not do this.
   * - a write to RING_BASE, RING_SIZE, WB_ADDR or DMA_CTRL while
       running
     - PSLVERR, no change
   * - OFFSET_ARM while an offset is armed
     - the newer offset replaces the armed one
   * - SERVO_CTRL.RESTART while running
     - epochs are dropped and an armed offset takes effect, with no
       frame-start record. Events are uncovered (m = LEN - 1) until the
       next pilot gives a new epoch 0. The frame number continues, and
       the next frame starts at the first m = d after the new epoch 0.
       "Frames" gives the slot in frame until then.
   * - a hit that reaches the gate generator in the emission cycle of
       a gate inside its hold-off window
     - the gate is held
   * - a write to a shadowed gate register near the cycle in which an
       input handles the first gate of a period
     - the period runs under the new set when that cycle is s + 8 or
       later, for the setup cycle s of the write, and otherwise the
       next period does
   * - an epoch out of reach in the cycle in which gates are taken or
       a start is due
     - the gates stop, no gate is taken in that cycle, and the GATE_LATE
       cause is set
   * - an epoch restart or a time-base load in the cycle in which an
       epoch is published
     - the gates stop, and that epoch does not start them
   * - SNAPSHOT in the cycle of a gate on the port, held or dropped
     - the gate counts in the new interval, like a record
   * - a write to a shadowed sifting register in the slot map's commit
       cycle
     - as for FRAME_CFG: the commit takes the values written up to the
       cycle before
   * - RUN written 0 while the sifting unit holds a group or a word
     - the group and word close, the word is sent, and the DMA sees RUN
       fall after it
   * - a raw record in the cycle after a kept record of a group
     - the open word goes ahead of the raw record, and the group stays
       open
   * - a write to DECOY_CTRL or DECOY_CFG in the slot map's commit
       cycle
     - as for FRAME_CFG: the commit takes the values written up to the
       cycle before
   * - a DECOY_RELEASE that acts in the cycle in which a window closes
     - the held result is freed and the closing window becomes the new
       result, with no overrun
   * - a TBL_DATA access whose setup cycle finds DECOY_CTRL.ENABLE
       as written set, in that cycle or the one before, or
       DECOY_STAT.COUNTING at 1
     - PSLVERR, with PREADY in the second cycle of the transfer, and
       the table and ADDR unchanged
   * - DECOY_CTRL written with ENABLE = 1 and then 0 within a few
       cycles of the slot map's commit cycle, with a TBL_DATA access
       right behind
     - when the commit took ENABLE = 1, the access and every later one
       is refused until a commit takes ENABLE = 0. Otherwise only an
       access whose setup cycle directly follows the access cycle of
       the write of 0 is refused.
   * - reset in mid-traffic
     - every outstanding AXI write is abandoned, records in flight are
       lost, and the tables are refilled with the linear table

Reset of one clock domain
-------------------------

The block has one clock domain and one reset, so there is no partial
reset. A reset in mid-traffic clears every unit at once, as above.
