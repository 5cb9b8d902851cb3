# ============================================================================
# gsf_egr_sched.sby
# Egress credit accounting proof and reach runs
# ============================================================================

[tasks]
bmc           proof
reach_wait    reach
reach_grant   reach
reach_lost    reach
reach_large   reach

[options]
mode bmc
proof: depth 19
reach: depth 40
reach: expect fail
reach: aigsmt none
timeout 1500

[engines]
abc bmc3

[script]
bmc: read_slang -DFORMAL -DSYNTHESIS -I. --top gsf_egr_sched_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
reach_wait: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=0 -I. --top gsf_egr_sched_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
reach_grant: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=1 -I. --top gsf_egr_sched_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
reach_lost: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=2 -I. --top gsf_egr_sched_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
reach_large: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=3 -I. --top gsf_egr_sched_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
prep -top gsf_egr_sched_fv
script bitlevel.ys

[files]
../rtl/include/gsf_defs.vh
gsf_ram_2p_core_fv.sv
../rtl/common/gsf_ram_2p.v
../rtl/common/gsf_fifo.v
../rtl/egress/gsf_esched_evq.v
../rtl/egress/gsf_esched_pick.v
../rtl/egress/gsf_esched_update.v
../rtl/egress/gsf_esched_status.v
../rtl/egress/gsf_egr_sched.v
gsf_egr_sched_fv.sv
bitlevel.ys
