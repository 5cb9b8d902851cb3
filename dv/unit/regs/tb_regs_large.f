+incdir+rtl/include
-f rtl/gsf_common.f
rtl/top/gsf_link_health.v
rtl/top/gsf_regs_counters.v
rtl/top/gsf_regs_config.v
rtl/top/gsf_regs_health.v
rtl/top/gsf_regs_voq.v
rtl/top/gsf_regs.v
dv/checkers/gsf_ram_chk.sv
dv/checkers/gsf_fifo_chk.sv
dv/checkers/gsf_common_binds.sv
dv/checkers/gsf_regs_chk.sv
dv/checkers/gsf_regs_binds.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_regs_large.sv
