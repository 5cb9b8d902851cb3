# ============================================================================
# gsf_voq_mgr.sby
# VOQ list proof and reach runs
# ============================================================================

[tasks]
bmc           proof
reach_deq     reach
reach_flush   reach
reach_release reach
reach_empty   reach
reach_push    reach

[options]
mode bmc
proof: depth 61
reach_deq: depth 75
reach_flush: depth 75
reach_release: depth 75
reach_empty: depth 130
reach_push: depth 75
reach: expect fail
reach: aigsmt none
timeout 1500

[engines]
abc bmc3

[script]
bmc: read_slang -DFORMAL -DSYNTHESIS -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_deq: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=0 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_flush: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=1 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_release: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=2 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_empty: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=3 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_push: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=4 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
prep -top gsf_voq_mgr_fv
script bitlevel.ys

[files]
../rtl/include/gsf_defs.vh
gsf_ram_1p_core_fv.sv
gsf_ram_2p_core_fv.sv
../rtl/common/gsf_ram_1p.v
../rtl/common/gsf_ram_2p.v
../rtl/common/gsf_ram_mirror_1p.v
../rtl/common/gsf_ram_mirror_2p.v
../rtl/common/gsf_fifo.v
../rtl/common/gsf_rr_arb.v
../rtl/ingress/gsf_voq_free.v
../rtl/ingress/gsf_voq_walk.v
../rtl/ingress/gsf_voq_link.v
../rtl/ingress/gsf_voq_mgr.v
gsf_voq_mgr_fv.sv
bitlevel.ys
