# ============================================================================
# gsf_voq_mgr.sby
# VOQ list proofs and reach runs
# ============================================================================

[tasks]
bmc                       proof
bmc_load12                proof
bmc_load16                proof
reach_deq                 reach
reach_flush               reach
reach_release             reach
reach_push                reach
reach_empty               reach
reach_load12_empty        reach
reach_load16_empty        reach
reach_load16_refill       reach
reach_load16_flush_return reach
reach_load16_retake       reach
reach_load16_deq_remove   reach

[options]
mode bmc
bmc: depth 33
bmc_load12: depth 47
bmc_load16: depth 56
reach_deq: depth 33
reach_flush: depth 33
reach_release: depth 33
reach_push: depth 33
reach_empty: depth 50
reach_load12_empty: depth 47
reach_load16_empty: depth 56
reach_load16_refill: depth 56
reach_load16_flush_return: depth 56
reach_load16_retake: depth 56
reach_load16_deq_remove: depth 56
reach: expect fail
reach: aigsmt none
timeout 1500

[engines]
abc bmc3

[script]
bmc: read_slang -DFORMAL -DSYNTHESIS -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
bmc_load12: read_slang -DFORMAL -DSYNTHESIS -DFV_LOAD=12 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
bmc_load16: read_slang -DFORMAL -DSYNTHESIS -DFV_LOAD=16 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_deq: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=0 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_flush: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=1 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_release: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=2 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_push: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=4 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_empty: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=3 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_load12_empty: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=3 -DFV_LOAD=12 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_load16_empty: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=3 -DFV_LOAD=16 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_load16_refill: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=5 -DFV_LOAD=16 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_load16_flush_return: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=6 -DFV_LOAD=16 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_load16_retake: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=7 -DFV_LOAD=16 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
reach_load16_deq_remove: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=8 -DFV_LOAD=16 -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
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
