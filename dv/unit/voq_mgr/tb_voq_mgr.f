+incdir+rtl/include
-f rtl/gsf_common.f
rtl/ingress/gsf_voq_free.v
rtl/ingress/gsf_voq_walk.v
rtl/ingress/gsf_voq_link.v
rtl/ingress/gsf_voq_mgr.v
dv/checkers/gsf_fifo_chk.sv
dv/checkers/gsf_ram_chk.sv
dv/checkers/gsf_common_binds.sv
dv/checkers/gsf_voq_mgr_chk.sv
dv/checkers/gsf_istore_binds.sv
dv/unit/voq_mgr/tb_voq_mgr.sv
