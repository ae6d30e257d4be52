# Mutant m09 equivalence
#
# The mutant changes the saturation test of the angle pipeline's ratio from
# (rounded > T_ONE) to (rounded >= T_ONE).
#
# Both versions load T_ONE into the ratio when the rounded product equals
# T_ONE, so the comparisons differ only where their results agree.

[gold]
read_slang -D SYNTHESIS gold/rtl/sol_itr_angle.sv --top sol_itr_angle
prep -top sol_itr_angle

[gate]
read_slang -D SYNTHESIS gate/rtl/sol_itr_angle.sv --top sol_itr_angle
prep -top sol_itr_angle

[strategy sat]
use sat
depth 5
