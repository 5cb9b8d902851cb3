+incdir+rtl/include
-f rtl/gsf_common.f
rtl/ingress/gsf_credit_upd.v
rtl/ingress/gsf_credit_src.v
rtl/ingress/gsf_credit_io.v
rtl/ingress/gsf_credit_tbl.v
rtl/ingress/gsf_tx_sched.v
rtl/ingress/gsf_spray.v
dv/checkers/gsf_ram_chk.sv
dv/checkers/gsf_fifo_chk.sv
dv/checkers/gsf_common_binds.sv
dv/checkers/gsf_credit_tbl_chk.sv
dv/checkers/gsf_tx_sched_chk.sv
dv/checkers/gsf_spray_chk.sv
dv/checkers/gsf_isched_binds.sv
dv/unit/credit_tbl/tb_credit_tbl.sv
