+incdir+rtl/include
rtl/common/gsf_secded_enc.v
rtl/common/gsf_secded_dec.v
rtl/common/gsf_sram_1p_model.v
rtl/common/gsf_sram_2p_model.v
rtl/common/gsf_sram_1p.v
rtl/common/gsf_sram_2p.v
rtl/common/gsf_ram_1p_core.v
rtl/common/gsf_ram_2p_core.v
rtl/common/gsf_ram_1p.v
rtl/common/gsf_ram_2p.v
rtl/common/gsf_ram_mirror_1p.v
rtl/common/gsf_ram_mirror_2p.v
rtl/common/gsf_fifo.v
rtl/common/gsf_rr_arb.v
rtl/common/gsf_crc8.v
rtl/common/gsf_crc16.v
rtl/link/gsf_replay_ram.v
rtl/link/gsf_link_tx_list.v
rtl/link/gsf_link_tx_fetch.v
rtl/link/gsf_link_tx_frame.v
rtl/link/gsf_link_tx.v
rtl/link/gsf_link_rx_store.v
rtl/link/gsf_link_rx_lcw.v
rtl/link/gsf_link_rx.v
dv/checkers/gsf_ram_chk.sv
dv/checkers/gsf_fifo_chk.sv
dv/checkers/gsf_common_binds.sv
dv/checkers/gsf_link_tx_chk.sv
dv/checkers/gsf_replay_ram_chk.sv
dv/checkers/gsf_link_rx_chk.sv
dv/checkers/gsf_link_binds.sv
dv/unit/link/tb_link.sv
