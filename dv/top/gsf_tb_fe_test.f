+incdir+rtl/include
dv/top/gsf_tb_pkg.sv
dv/top/gsf_tb_pcs.sv
dv/top/gsf_tb_fe_port.sv
dv/top/gsf_tb_fe.sv
dv/top/gsf_tb_fe_test.sv
