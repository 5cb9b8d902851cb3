# ============================================================================
# gsf_reseq.sby
# Resequencer proofs and cover run
# ============================================================================

[tasks]
arrival
order
cover
ecc

[options]
arrival: mode bmc
order: mode bmc
ecc: mode bmc
arrival: depth 19
order: depth 19
cover: mode cover
cover: depth 25
ecc: depth 19
arrival: timeout 600
order: timeout 600
ecc: timeout 600
cover: timeout 1500

[engines]
arrival: abc bmc3
order: abc bmc3
ecc: abc bmc3
cover: smtbmc bitwuzla

[script]
arrival: read_slang -DFORMAL -DSYNTHESIS -DFV_GROUP_ARRIVAL -I. --top gsf_reseq_fv gsf_ram_1p_core_fv.sv gsf_ram_1p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
order: read_slang -DFORMAL -DSYNTHESIS -DFV_GROUP_ORDER -I. --top gsf_reseq_fv gsf_ram_1p_core_fv.sv gsf_ram_1p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
cover: read_slang -DFORMAL -DSYNTHESIS -I. --top gsf_reseq_fv gsf_ram_1p_core_fv.sv gsf_ram_1p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
ecc: read_slang -DFORMAL -DSYNTHESIS -I. --top gsf_reseq_fv gsf_secded_enc.v gsf_secded_dec.v gsf_sram_1p_model.v gsf_sram_1p.v gsf_ram_1p_core.v gsf_ram_1p.v gsf_fifo.v gsf_rr_arb.v gsf_reseq_rel.v gsf_reseq.v gsf_reseq_fv.sv
prep -top gsf_reseq_fv
arrival: script bitlevel.ys
order: script bitlevel.ys
ecc: script bitlevel.ys

[files]
../rtl/include/gsf_defs.vh
../rtl/common/gsf_secded_enc.v
../rtl/common/gsf_secded_dec.v
../rtl/common/gsf_sram_1p_model.v
../rtl/common/gsf_sram_1p.v
../rtl/common/gsf_ram_1p_core.v
../rtl/common/gsf_ram_1p.v
../rtl/common/gsf_fifo.v
../rtl/common/gsf_rr_arb.v
../rtl/egress/gsf_reseq_rel.v
../rtl/egress/gsf_reseq.v
gsf_ram_1p_core_fv.sv
gsf_reseq_fv.sv
bitlevel.ys
