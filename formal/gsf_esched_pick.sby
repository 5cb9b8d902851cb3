# ============================================================================
# gsf_esched_pick.sby
# Scheduler picker round-robin proof and reach run
# ============================================================================

[tasks]
pdr           proof
reach_skip    reach

[options]
proof: mode prove
reach: mode bmc
reach: depth 20
reach: expect fail
reach: aigsmt none
timeout 1500

[engines]
proof: abc pdr
reach: abc bmc3

[script]
pdr: read_slang -DFORMAL -DSYNTHESIS -I. --top gsf_esched_pick_fv gsf_esched_pick.v gsf_esched_pick_fv.sv
reach_skip: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH -I. --top gsf_esched_pick_fv gsf_esched_pick.v gsf_esched_pick_fv.sv
prep -top gsf_esched_pick_fv
script bitlevel.ys

[files]
../rtl/include/gsf_defs.vh
../rtl/egress/gsf_esched_pick.v
gsf_esched_pick_fv.sv
bitlevel.ys
