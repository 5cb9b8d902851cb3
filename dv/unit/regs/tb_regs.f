+incdir+rtl/include
rtl/common/gsf_secded_enc.v
rtl/common/gsf_secded_dec.v
rtl/common/gsf_sram_2p_model.v
rtl/common/gsf_sram_2p_macro.v
rtl/common/gsf_sram_2p.v
rtl/common/gsf_ram_2p_core.v
rtl/common/gsf_ram_2p.v
rtl/top/gsf_link_health.v
rtl/top/gsf_regs_counters.v
rtl/top/gsf_regs_config.v
rtl/top/gsf_regs_health.v
rtl/top/gsf_regs_voq.v
rtl/top/gsf_regs.v
dv/unit/regs/tb_regs.sv
