+incdir+rtl/include
rtl/common/gsf_crc8.v
rtl/common/gsf_crc16.v
rtl/common/gsf_crc32.v
dv/unit/common/gsf_crc_tb.sv
