# Second pilot: switch control and standby detector at full width.
# switch: a switch is made only at a decision that keeps lock in LOCKED or
# HOLDOVER and only to a standby that the decision leaves QUALIFIED by a
# reference model of the standby written from the specification; the active
# pilot moves only at a switch, a recovery on the other pilot, a start, a
# hand-off or in IDLE, and a switch moves it once; every switch pulses,
# loads SELECT, counts once and frees the standby; a request outside LOCKED
# and HOLDOVER is refused. The loop's side is free within its rules
# (decisions at least four cycles apart and never while a seed is held,
# lock lost and recoveries only at decisions), and the settings are free and
# constant after reset.
[tasks]
switch

[options]
mode prove
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang --top abq_pilot_switch_formal abq_pkg.sv abq_lane_if.sv abq_servo_switch.sv abq_servo_standby.sv abq_pilot_switch_formal.sv
prep -top abq_pilot_switch_formal

[files]
../rtl/pkg/abq_pkg.sv
../rtl/if/abq_lane_if.sv
../rtl/servo/abq_servo_switch.sv
../rtl/servo/abq_servo_standby.sv
abq_pilot_switch_formal.sv
