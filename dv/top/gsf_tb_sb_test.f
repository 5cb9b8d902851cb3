+incdir+rtl/include
dv/top/gsf_tb_sb.sv
dv/top/gsf_tb_sb_test.sv
