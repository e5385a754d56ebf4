# Second pilot at full width. The proof tasks switch and outcome together
# give the rule: the loop takes exactly one pilot outcome per period, from
# the active pilot only, and a switch happens only at a decision and only to
# a qualified standby.
# switch: the switch control and the standby detector. A switch is made only
# at a decision that keeps lock in LOCKED or HOLDOVER and only to a standby
# that the decision leaves QUALIFIED, judged by a reference model of the
# standby written from the specification. The active pilot moves only at a
# switch, a recovery on the other pilot, a start, a hand-off or in IDLE, and
# a switch moves it once. Every switch pulses, loads SELECT, counts once and
# frees the standby, and a request outside LOCKED and HOLDOVER is refused.
# The loop's side is free within the rules that outcome proves of the loop,
# and the settings are free and constant after reset. k-induction at depth
# 6.
# outcome: the loop with every input free and its watermark compares, both
# phase detectors, the pilot errors and the pull-in's settle verdict cut to
# free values, so any timing and any measurement is covered. One decision
# per period of the loop (none until the epoch it leads to is published),
# decisions at least four cycles apart, lock lost and recoveries only at
# decisions, and the outcome applied at a decision is the active pilot's,
# or the other pilot's at a recovery from COAST onto it. k-induction at
# depth 20.
# switch_cover and outcome_cover show the properties are not vacuous: a
# switch on a QUALIFIED standby (step 20) and on the decision that
# qualifies it (step 15), a refusal at a decision, and a second decision of
# the loop, also in LOCKED (step 23).
# Left out: the loop's arithmetic and the detectors' queues (cut here; the
# servo bench checks them), settings changed while the loop runs, and the
# register file's extra register stage to the servo.
# The same properties run in simulation as concurrent assertions of
# abq_pilot_switch_chk, bound into the servo.
[tasks]
switch: switch_harness proof
outcome: outcome_harness proof
switch_cover: switch_harness reach
outcome_cover: outcome_harness reach

[options]
proof: mode prove
reach: mode cover
switch: depth 6
outcome: depth 20
switch_cover: depth 26
outcome_cover: depth 32

[engines]
smtbmc bitwuzla

[script]
switch_harness: read_slang --top abq_pilot_switch_formal abq_pkg.sv abq_lane_if.sv abq_servo_switch.sv abq_servo_standby.sv abq_pilot_switch_formal.sv
switch_harness: prep -top abq_pilot_switch_formal
outcome_harness: read_slang --top abq_pilot_loop_formal abq_pkg.sv abq_lane_if.sv abq_acq_handoff_if.sv abq_epoch_if.sv abq_servo_mul.sv abq_servo_sat.sv abq_servo_search.sv abq_servo_detect.sv abq_servo_status.sv abq_servo_settle.sv abq_servo_loop.sv abq_pilot_loop_formal.sv
outcome_harness: prep -top abq_pilot_loop_formal
outcome_harness: cutpoint w:u_loop.crossed w:u_loop.behind w:u_loop.u_detect.ready w:u_loop.u_detect.found w:u_loop.u_detect.found_abs w:u_loop.u_detect.found_offset w:u_loop.u_detect.found_outlier w:u_loop.u_detect.error w:u_loop.settled

[files]
../rtl/pkg/abq_pkg.sv
../rtl/if/abq_lane_if.sv
../rtl/if/abq_acq_handoff_if.sv
../rtl/if/abq_epoch_if.sv
../rtl/servo/abq_servo_switch.sv
../rtl/servo/abq_servo_standby.sv
../rtl/servo/abq_servo_mul.sv
../rtl/servo/abq_servo_sat.sv
../rtl/servo/abq_servo_search.sv
../rtl/servo/abq_servo_detect.sv
../rtl/servo/abq_servo_status.sv
../rtl/servo/abq_servo_settle.sv
../rtl/servo/abq_servo_loop.sv
abq_pilot_switch_formal.sv
abq_pilot_loop_formal.sv
