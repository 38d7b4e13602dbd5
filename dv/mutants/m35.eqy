# Equivalence of mutant m35 with the unchanged projection unit. The mutant also takes the lower
# alpha limit when the sum equals it, and the limit it then drives is the same value that the sum
# gives, so the outputs never differ.

[gold]
read_slang -DSYNTHESIS gold/tt_pkg.sv gold/tt_projection.sv --top tt_projection
prep -top tt_projection

[gate]
read_slang -DSYNTHESIS gate/tt_pkg.sv gate/tt_projection.sv --top tt_projection
prep -top tt_projection

[strategy simple]
use sat
depth 2
