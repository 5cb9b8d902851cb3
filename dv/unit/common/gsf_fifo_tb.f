+incdir+rtl/include
rtl/common/gsf_fifo.v
dv/unit/common/gsf_fifo_tb.sv
