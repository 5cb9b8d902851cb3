+incdir+rtl/include
-f rtl/gsf_common.f
rtl/ingress/gsf_ibuf_arb.v
dv/checkers/gsf_fifo_chk.sv
dv/checkers/gsf_ram_chk.sv
dv/checkers/gsf_common_binds.sv
dv/checkers/gsf_ibuf_arb_chk.sv
dv/checkers/gsf_istore_binds.sv
dv/unit/ibuf_arb/tb_ibuf_arb.sv
