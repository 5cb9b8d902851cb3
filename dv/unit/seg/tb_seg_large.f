+incdir+rtl/include
-f rtl/gsf_common.f
rtl/ingress/gsf_seg_write.v
rtl/ingress/gsf_seg.v
dv/checkers/gsf_fifo_chk.sv
dv/checkers/gsf_ram_chk.sv
dv/checkers/gsf_common_binds.sv
dv/checkers/gsf_seg_chk.sv
dv/checkers/gsf_istore_binds.sv
dv/unit/seg/tb_seg.sv
dv/unit/seg/tb_seg_large.sv
