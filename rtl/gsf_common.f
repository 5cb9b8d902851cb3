+incdir+rtl/include
rtl/common/gsf_secded_enc.v
rtl/common/gsf_secded_dec.v
rtl/common/gsf_sram_1p_model.v
rtl/common/gsf_sram_2p_model.v
rtl/common/gsf_sram_1p_macro.v
rtl/common/gsf_sram_2p_macro.v
rtl/common/gsf_sram_1p.v
rtl/common/gsf_sram_2p.v
rtl/common/gsf_ram_1p_core.v
rtl/common/gsf_ram_2p_core.v
rtl/common/gsf_ram_1p.v
rtl/common/gsf_ram_2p.v
rtl/common/gsf_ram_mirror_1p.v
rtl/common/gsf_ram_mirror_2p.v
rtl/common/gsf_fifo.v
rtl/common/gsf_rr_arb.v
rtl/common/gsf_crc8.v
rtl/common/gsf_crc16.v
rtl/common/gsf_crc32.v
