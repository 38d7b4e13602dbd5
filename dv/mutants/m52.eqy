# Equivalence of mutant m52 with the unchanged fit, seen at its ports. The mutant also loads the
# coefficients of term LAYERS, which stay zero in the unchanged fit. A multiplier is built only
# for a term below LAYERS, so the extra term never reaches a sum. Its write of the corrected
# position falls outside the array and is dropped. The two copies of the corrected position are
# kept apart, because the merge of identical flops otherwise keeps copy 0 on one side and copy 1 on
# the other, and the copies no longer match by name.

[gold]
read_slang -DSYNTHESIS gold/tt_pkg.sv gold/tt_mult_csa.sv gold/tt_fit.sv --top tt_fit
prep -top tt_fit
memory_map
setattr -set keep 1 w:yp_q* %ci1 t:$*dff* %i
opt

[gate]
read_slang -DSYNTHESIS gate/tt_pkg.sv gate/tt_mult_csa.sv gate/tt_fit.sv --top tt_fit
prep -top tt_fit
memory_map
setattr -set keep 1 w:yp_q* %ci1 t:$*dff* %i
opt

[strategy simple]
use sat
depth 2
