+incdir+rtl/include
rtl/common/gsf_secded_enc.v
rtl/common/gsf_secded_dec.v
rtl/common/gsf_sram_2p_model.v
rtl/common/gsf_sram_2p.v
rtl/common/gsf_ram_2p_core.v
rtl/common/gsf_ram_2p.v
rtl/common/gsf_ram_mirror_2p.v
dv/checkers/gsf_ram_chk.sv
dv/checkers/gsf_fifo_chk.sv
dv/checkers/gsf_common_binds.sv
dv/unit/common/gsf_ram_2p_tb.sv
