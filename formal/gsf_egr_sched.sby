# ============================================================================
# gsf_egr_sched.sby
# Credit accounting proofs and cover run
# ============================================================================

[tasks]
bmc
pdr
cover

[options]
bmc: mode bmc
bmc: depth 18
pdr: mode prove
cover: mode cover
cover: depth 24
timeout 600

[engines]
bmc: abc bmc3
pdr: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I. --top gsf_egr_sched_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_egr_sched.v gsf_egr_sched_fv.sv
prep -top gsf_egr_sched_fv
bmc: script bitlevel.ys
pdr: script bitlevel.ys

[files]
../rtl/include/gsf_defs.vh
../rtl/common/gsf_ram_2p.v
../rtl/common/gsf_fifo.v
../rtl/egress/gsf_esched_evq.v
../rtl/egress/gsf_esched_pick.v
../rtl/egress/gsf_esched_update.v
../rtl/egress/gsf_egr_sched.v
gsf_ram_2p_core_fv.sv
gsf_egr_sched_fv.sv
bitlevel.ys
