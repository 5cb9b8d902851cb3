+incdir+rtl/include
rtl/common/gsf_secded_enc.v
rtl/common/gsf_secded_dec.v
dv/unit/common/gsf_secded_tb_unit.sv
dv/unit/common/gsf_secded_tb.sv
