# ============================================================================
# gsf_ram_refine.sby
# SECDED RAM cores against the error-free cores
# ============================================================================

[tasks]
timer     one_port miter
flow      one_port miter
window    one_port miter
ready     two_port miter
end       two_port miter
code      lemma

[options]
mode prove
miter: depth 2
lemma: depth 1
timeout 1500

[engines]
smtbmc yices

[script]
timer: read_slang -DFORMAL -DSYNTHESIS -DFV_REFINE -I. --top gsf_ram_1p_refine_fv -G DEPTH=8 -G DATA_W=19 gsf_secded_enc.v gsf_secded_dec.v gsf_sram_1p_model.v gsf_sram_1p.v gsf_ram_1p_core.v gsf_ram_1p_core_fv.sv gsf_ram_1p_refine_fv.sv
flow: read_slang -DFORMAL -DSYNTHESIS -DFV_REFINE -I. --top gsf_ram_1p_refine_fv -G DEPTH=8 -G DATA_W=86 gsf_secded_enc.v gsf_secded_dec.v gsf_sram_1p_model.v gsf_sram_1p.v gsf_ram_1p_core.v gsf_ram_1p_core_fv.sv gsf_ram_1p_refine_fv.sv
window: read_slang -DFORMAL -DSYNTHESIS -DFV_REFINE -I. --top gsf_ram_1p_refine_fv -G DEPTH=128 -G DATA_W=19 gsf_secded_enc.v gsf_secded_dec.v gsf_sram_1p_model.v gsf_sram_1p.v gsf_ram_1p_core.v gsf_ram_1p_core_fv.sv gsf_ram_1p_refine_fv.sv
ready: read_slang -DFORMAL -DSYNTHESIS -DFV_REFINE -I. --top gsf_ram_2p_refine_fv -G DEPTH=8 -G DATA_W=14 gsf_secded_enc.v gsf_secded_dec.v gsf_sram_2p_model.v gsf_sram_2p.v gsf_ram_2p_core.v gsf_ram_2p_core_fv.sv gsf_ram_2p_refine_fv.sv
end: read_slang -DFORMAL -DSYNTHESIS -DFV_REFINE -I. --top gsf_ram_2p_refine_fv -G DEPTH=8 -G DATA_W=11 gsf_secded_enc.v gsf_secded_dec.v gsf_sram_2p_model.v gsf_sram_2p.v gsf_ram_2p_core.v gsf_ram_2p_core_fv.sv gsf_ram_2p_refine_fv.sv
one_port: prep -top gsf_ram_1p_refine_fv
two_port: prep -top gsf_ram_2p_refine_fv
code: read_slang -DFORMAL -DSYNTHESIS -I. --top gsf_secded_fv gsf_secded_enc.v gsf_secded_dec.v gsf_secded_fv.sv
lemma: prep -top gsf_secded_fv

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
gsf_ram_1p_core_fv.sv
gsf_ram_2p_core_fv.sv
gsf_ram_1p_refine_fv.sv
gsf_ram_2p_refine_fv.sv
gsf_secded_fv.sv
