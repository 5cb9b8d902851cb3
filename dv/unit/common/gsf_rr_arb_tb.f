+incdir+rtl/include
rtl/common/gsf_rr_arb.v
dv/unit/common/gsf_rr_arb_tb.sv
