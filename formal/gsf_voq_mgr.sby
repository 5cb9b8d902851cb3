# ============================================================================
# gsf_voq_mgr.sby
# VOQ list proofs and cover run
# ============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 77
cover: mode cover
cover: depth 80
timeout 600

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I. --top gsf_voq_mgr_fv gsf_ram_1p_core_fv.sv gsf_ram_2p_core_fv.sv gsf_ram_1p.v gsf_ram_2p.v gsf_ram_mirror_1p.v gsf_ram_mirror_2p.v gsf_fifo.v gsf_rr_arb.v gsf_voq_free.v gsf_voq_walk.v gsf_voq_link.v gsf_voq_mgr.v gsf_voq_mgr_fv.sv
prep -top gsf_voq_mgr_fv
bmc: script bitlevel.ys

[files]
../rtl/include/gsf_defs.vh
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
gsf_ram_1p_core_fv.sv
gsf_ram_2p_core_fv.sv
gsf_voq_mgr_fv.sv
bitlevel.ys
