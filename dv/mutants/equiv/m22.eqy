# Mutant m22 equivalence
#
# The mutant widens the cast of t1 in the Farrow interpolator's second product
# by one bit.
#
# The product is unsigned at the wider width and is cut back to the width of
# its variable, so its low bits, the only ones kept, do not change.

[gold]
read_slang -D SYNTHESIS gold/rtl/sol_pkg.sv gold/rtl/sol_itr_farrow.sv --top sol_itr_farrow
prep -top sol_itr_farrow

[gate]
read_slang -D SYNTHESIS gate/rtl/sol_pkg.sv gate/rtl/sol_itr_farrow.sv --top sol_itr_farrow
prep -top sol_itr_farrow

[strategy sat]
use sat
depth 5
