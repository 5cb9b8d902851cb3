# ============================================================================
# gsf_ram_refine.sby
# SECDED RAM cores against the error-free cores
# ============================================================================

[options]
mode prove
depth 1
timeout 1500

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I. --top gsf_secded_fv gsf_secded_enc.v gsf_secded_dec.v gsf_secded_fv.sv
prep -top gsf_secded_fv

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
