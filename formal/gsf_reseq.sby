# ============================================================================
# gsf_reseq.sby
# Resequencer proofs and reach runs
# ============================================================================

[tasks]
arrival       proof
order         proof
expiry        proof
clear         proof
reach_lost    reach
reach_behind  reach
reach_wrap    reach
reach_free    reach
reach_ecc     reach
reach_wrap_one reach
reach_lost_one reach
warm_arrival  proof warm
warm_order    proof warm
reach_warm_lost   reach warm
reach_warm_behind reach warm
reach_warm_wrap   reach warm
cross_arrival proof warm
cross_order   proof warm
reach_cross   reach warm

[options]
~clear: mode bmc
clear: mode prove
clear: depth 2
arrival: depth 18
order: depth 18
expiry: depth 20
warm_arrival: depth 16
warm_order: depth 16
cross_arrival: depth 16
cross_order: depth 16
reach: depth 40
reach: expect fail
reach: aigsmt none
timeout 1500

[engines]
~clear: abc bmc3
clear: smtbmc yices

[script]
arrival: read_slang -DFORMAL -DSYNTHESIS -DFV_READ_SAME_STEP -DFV_GROUP_ARRIVAL -I. --top gsf_reseq_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
clear: read_slang -DFORMAL -DSYNTHESIS -DFV_CLEAR -I. --top gsf_reseq_fv -G CLEAR=1 gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
order: read_slang -DFORMAL -DSYNTHESIS -DFV_READ_SAME_STEP -DFV_GROUP_ORDER -I. --top gsf_reseq_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
expiry: read_slang -DFORMAL -DSYNTHESIS -DFV_READ_SAME_STEP -I. --top gsf_reseq_fv -G LINKS=1 -G NEAR=1 -G TRAFFIC=8'b00000001 gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
reach_ecc: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=3 -I. --top gsf_reseq_fv gsf_secded_enc.v gsf_secded_dec.v gsf_sram_1p_model.v gsf_sram_2p_model.v gsf_sram_1p.v gsf_sram_2p.v gsf_ram_1p_core.v gsf_ram_2p_core.v gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
reach_lost: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=0 -I. --top gsf_reseq_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
reach_behind: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=1 -I. --top gsf_reseq_fv -G LINKS=1 -G NEAR=1 -G TRAFFIC=8'b00000001 gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
reach_wrap_one: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=2 -I. --top gsf_reseq_fv -G LINKS=1 -G NEAR=1 -G TRAFFIC=8'b00000001 gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
reach_lost_one: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=0 -I. --top gsf_reseq_fv -G LINKS=1 -G NEAR=1 -G TRAFFIC=8'b00000001 gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
reach_wrap: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=2 -I. --top gsf_reseq_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
reach_free: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=3 -I. --top gsf_reseq_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
warm_arrival: read_slang -DFORMAL -DSYNTHESIS -DFV_READ_SAME_STEP -DFV_GROUP_ARRIVAL -I. --top gsf_reseq_fv -G CLEAR=1 -G PRELUDE=138 -G LINKS=1 -G NEAR=1 -G TRAFFIC=8'b00000001 gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
warm_order: read_slang -DFORMAL -DSYNTHESIS -DFV_READ_SAME_STEP -DFV_GROUP_ORDER -I. --top gsf_reseq_fv -G CLEAR=1 -G PRELUDE=138 -G LINKS=1 -G NEAR=1 -G TRAFFIC=8'b00000001 gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
reach_warm_lost: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=0 -I. --top gsf_reseq_fv -G CLEAR=1 -G PRELUDE=138 -G LINKS=1 -G NEAR=1 -G TRAFFIC=8'b00000001 gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
reach_warm_behind: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=1 -I. --top gsf_reseq_fv -G CLEAR=1 -G PRELUDE=138 -G LINKS=1 -G NEAR=1 -G TRAFFIC=8'b00000001 gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
reach_warm_wrap: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=2 -I. --top gsf_reseq_fv -G CLEAR=1 -G PRELUDE=138 -G LINKS=1 -G NEAR=1 -G TRAFFIC=8'b00000001 gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
cross_arrival: read_slang -DFORMAL -DSYNTHESIS -DFV_READ_SAME_STEP -DFV_GROUP_ARRIVAL -I. --top gsf_reseq_fv -G CLEAR=1 -G PRELUDE=138 -G START=2046 -G LINKS=1 -G NEAR=1 -G TRAFFIC=8'b00000001 gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
cross_order: read_slang -DFORMAL -DSYNTHESIS -DFV_READ_SAME_STEP -DFV_GROUP_ORDER -I. --top gsf_reseq_fv -G CLEAR=1 -G PRELUDE=138 -G START=2046 -G LINKS=1 -G NEAR=1 -G TRAFFIC=8'b00000001 gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
reach_cross: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=4 -I. --top gsf_reseq_fv -G CLEAR=1 -G PRELUDE=138 -G START=2046 -G LINKS=1 -G NEAR=1 -G TRAFFIC=8'b00000001 gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_timer.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
prep -top gsf_reseq_fv
~warm: script bitlevel.ys
# The warm tasks run the prelude in simulation from reset and keep the state
# it ends in as the initial state. The first sim cycle is the reset.
warm: flatten
warm: techmap
warm: opt -fast
warm: memory_map -formal
warm: techmap
warm: opt -fast
warm: chformal -lower
warm: sim -clock clk -resetn rst_n -rstlen 1 -n 139 -assert -w
warm: setundef -undriven -anyseq
warm: setundef -anyseq

[files]
../rtl/include/gsf_defs.vh
../rtl/common/gsf_secded_enc.v
../rtl/common/gsf_secded_dec.v
../rtl/common/gsf_sram_1p_model.v
../rtl/common/gsf_sram_2p_model.v
../rtl/common/gsf_sram_1p.v
../rtl/common/gsf_sram_2p.v
../rtl/common/gsf_ram_1p_core.v
../rtl/common/gsf_ram_2p_core.v
../rtl/common/gsf_ram_1p.v
../rtl/common/gsf_ram_mirror_2p.v
../rtl/common/gsf_fifo.v
../rtl/common/gsf_rr_arb.v
../rtl/egress/gsf_reseq_timer.v
../rtl/egress/gsf_reseq_rel.v
../rtl/egress/gsf_reseq.v
gsf_ram_1p_core_fv.sv
gsf_ram_2p_core_fv.sv
gsf_reseq_fv.sv
bitlevel.ys
