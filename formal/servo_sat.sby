# The servo's F (unsigned) and phi (signed) accumulators saturate rather than
# wrap: from any ordered pair of limits and any sequence of steps the value
# stays inside them, moves only in the direction of the step and is exact
# while not clamped. k-induction at depth 4; the property holds at step 1.
# The same properties run in simulation as concurrent assertions of the
# servo loop checker, at every applied step.
[tasks]
freq
phase

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
freq: read_slang -G SIGNED=0 --top abq_servo_sat_formal abq_servo_sat.sv abq_servo_sat_formal.sv
phase: read_slang -G SIGNED=1 --top abq_servo_sat_formal abq_servo_sat.sv abq_servo_sat_formal.sv
prep -top abq_servo_sat_formal

[files]
../rtl/servo/abq_servo_sat.sv
abq_servo_sat_formal.sv
