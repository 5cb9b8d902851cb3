# ============================================================================
# gsf_credit_tbl.sby
# Source credit balance proof and reach runs
# ============================================================================

[tasks]
balance_sign  proof
send_balance  proof
send_none     proof
more          proof
bal_set       proof
answered      proof
reach_bal     reach
reach_send    reach
reach_empty   reach
reach_return  reach
reach_grant   reach
reach_freeze  reach
reach_aging   reach

[options]
proof: mode bmc
proof: depth 23
reach: mode bmc
reach: depth 40
reach: expect fail
reach: aigsmt none
timeout 1500

[engines]
abc bmc3

[script]
balance_sign: read_slang -DFORMAL -DSYNTHESIS -DFV_PROP=0 -I. --top gsf_credit_tbl_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_credit_io.v gsf_credit_src.v gsf_credit_upd.v gsf_credit_tbl.v gsf_credit_tbl_fv.sv
send_balance: read_slang -DFORMAL -DSYNTHESIS -DFV_PROP=1 -I. --top gsf_credit_tbl_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_credit_io.v gsf_credit_src.v gsf_credit_upd.v gsf_credit_tbl.v gsf_credit_tbl_fv.sv
send_none: read_slang -DFORMAL -DSYNTHESIS -DFV_PROP=2 -I. --top gsf_credit_tbl_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_credit_io.v gsf_credit_src.v gsf_credit_upd.v gsf_credit_tbl.v gsf_credit_tbl_fv.sv
more: read_slang -DFORMAL -DSYNTHESIS -DFV_PROP=3 -I. --top gsf_credit_tbl_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_credit_io.v gsf_credit_src.v gsf_credit_upd.v gsf_credit_tbl.v gsf_credit_tbl_fv.sv
bal_set: read_slang -DFORMAL -DSYNTHESIS -DFV_PROP=4 -I. --top gsf_credit_tbl_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_credit_io.v gsf_credit_src.v gsf_credit_upd.v gsf_credit_tbl.v gsf_credit_tbl_fv.sv
answered: read_slang -DFORMAL -DSYNTHESIS -DFV_PROP=5 -I. --top gsf_credit_tbl_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_credit_io.v gsf_credit_src.v gsf_credit_upd.v gsf_credit_tbl.v gsf_credit_tbl_fv.sv
reach_bal: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=0 -I. --top gsf_credit_tbl_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_credit_io.v gsf_credit_src.v gsf_credit_upd.v gsf_credit_tbl.v gsf_credit_tbl_fv.sv
reach_send: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=1 -I. --top gsf_credit_tbl_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_credit_io.v gsf_credit_src.v gsf_credit_upd.v gsf_credit_tbl.v gsf_credit_tbl_fv.sv
reach_empty: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=2 -I. --top gsf_credit_tbl_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_credit_io.v gsf_credit_src.v gsf_credit_upd.v gsf_credit_tbl.v gsf_credit_tbl_fv.sv
reach_return: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=3 -I. --top gsf_credit_tbl_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_credit_io.v gsf_credit_src.v gsf_credit_upd.v gsf_credit_tbl.v gsf_credit_tbl_fv.sv
reach_grant: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=4 -I. --top gsf_credit_tbl_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_credit_io.v gsf_credit_src.v gsf_credit_upd.v gsf_credit_tbl.v gsf_credit_tbl_fv.sv
reach_freeze: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=5 -I. --top gsf_credit_tbl_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_credit_io.v gsf_credit_src.v gsf_credit_upd.v gsf_credit_tbl.v gsf_credit_tbl_fv.sv
reach_aging: read_slang -DFORMAL -DSYNTHESIS -DFV_REACH=6 -I. --top gsf_credit_tbl_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_credit_io.v gsf_credit_src.v gsf_credit_upd.v gsf_credit_tbl.v gsf_credit_tbl_fv.sv
prep -top gsf_credit_tbl_fv
script bitlevel.ys

[files]
../rtl/include/gsf_defs.vh
gsf_ram_2p_core_fv.sv
../rtl/common/gsf_ram_2p.v
../rtl/common/gsf_ram_mirror_2p.v
../rtl/common/gsf_fifo.v
../rtl/ingress/gsf_credit_io.v
../rtl/ingress/gsf_credit_src.v
../rtl/ingress/gsf_credit_upd.v
../rtl/ingress/gsf_credit_tbl.v
gsf_credit_tbl_fv.sv
bitlevel.ys
