+incdir+rtl/include
dv/top/gsf_tb_pkg.sv
dv/top/gsf_tb_pkg_test.sv
