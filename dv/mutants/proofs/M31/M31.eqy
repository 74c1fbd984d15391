# M31: the upper clamp of the spacing factor in ppy_loop_engine also takes
# sigma_difference equal to SPACING_MAX. That value fits the mantissa, so the
# unclamped branch would give the same word and the engine sees no change.
# The gain table and the CORDIC are untouched and stay black boxes.

[gold]
read_slang -F gold/common/common.f -F gold/loops/loops.f --top ppy_loop_engine --blackboxed-module ppy_loop_gain_table --blackboxed-module ppy_loop_cordic
hierarchy -top ppy_loop_engine
proc
memory
flatten
opt_clean

[gate]
read_slang -F gate/common/common.f -F gate/loops/loops.f --top ppy_loop_engine --blackboxed-module ppy_loop_gain_table --blackboxed-module ppy_loop_cordic
hierarchy -top ppy_loop_engine
proc
memory
flatten
opt_clean

[collect ppy_loop_engine]
join *

[strategy sat]
use sat
depth 1
