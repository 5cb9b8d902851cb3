+incdir+rtl/include
rtl/common/gsf_secded_enc.v
rtl/common/gsf_secded_dec.v
rtl/common/gsf_sram_1p_model.v
rtl/common/gsf_sram_1p.v
rtl/common/gsf_ram_1p_core.v
rtl/common/gsf_ram_1p.v
rtl/common/gsf_ram_mirror_1p.v
dv/checkers/gsf_ram_chk.sv
dv/checkers/gsf_fifo_chk.sv
dv/checkers/gsf_common_binds.sv
dv/unit/common/gsf_ram_1p_tb.sv
