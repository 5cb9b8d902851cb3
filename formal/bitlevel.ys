# ============================================================================
# bitlevel.ys
# Gate-level model for the abc engines
# ============================================================================

# Undefined bits left by the mapping become free inputs, because the aiger
# writer refuses them.
flatten
techmap
opt -fast
memory_map -formal
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq
