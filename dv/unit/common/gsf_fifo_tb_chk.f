+incdir+rtl/include
rtl/common/gsf_fifo.v
dv/checkers/gsf_ram_chk.sv
dv/checkers/gsf_fifo_chk.sv
dv/checkers/gsf_common_binds.sv
dv/unit/common/gsf_fifo_tb.sv
