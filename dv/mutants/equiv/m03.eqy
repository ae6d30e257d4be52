# Mutant m03 equivalence
#
# The mutant changes the comparison of the column lane's half maximum from
# (first > second) to (first >= second).
#
# Both versions load the same value into half_q, because the two candidates are
# equal whenever the comparisons differ. The default build is proved.

[gold]
read_slang -D SYNTHESIS gold/rtl/sol_pkg.sv gold/rtl/sol_iti_soft.sv gold/rtl/sol_col_lane.sv --top sol_col_lane
prep -top sol_col_lane
memory_map

[gate]
read_slang -D SYNTHESIS gate/rtl/sol_pkg.sv gate/rtl/sol_iti_soft.sv gate/rtl/sol_col_lane.sv --top sol_col_lane
prep -top sol_col_lane
memory_map

[strategy sat]
use sat
depth 5
