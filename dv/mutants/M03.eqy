# ============================================================================
# M03.eqy
# Equivalence of mutant M03 (prep_uncorr_reg reset)
# ============================================================================

# prep_uncorr_reg is read only while prep_valid_reg is set, and
# prep_valid_reg is set only together with a clear of prep_uncorr_reg. Both
# copies start from their reset state. The registers and nets named below
# are left unmatched, so the partitions that read them are checked
# sequentially from that state.

[gold]
read_slang -Irtl/include rtl/common/gsf_crc8.v rtl/common/gsf_crc16.v rtl/link/gsf_link_tx_list.v rtl/link/gsf_link_tx_fetch.v rtl/link/gsf_link_tx_frame.v rtl/link/gsf_link_tx.v --top gsf_link_tx
prep -flatten -top gsf_link_tx
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w gsf_link_tx

[gate]
read_slang -Irtl/include rtl/common/gsf_crc8.v rtl/common/gsf_crc16.v rtl/link/gsf_link_tx_list.v build/mutants/M03/rtl/link/gsf_link_tx_fetch.v rtl/link/gsf_link_tx_frame.v rtl/link/gsf_link_tx.v --top gsf_link_tx
prep -flatten -top gsf_link_tx
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w gsf_link_tx

[match *]
gold-nomatch *prep_*
gate-nomatch *prep_*
gold-nomatch *launch
gate-nomatch *launch
gold-nomatch *launch_new
gate-nomatch *launch_new
gold-nomatch *launch_replay
gate-nomatch *launch_replay
gold-nomatch *l_read
gate-nomatch *l_read
gold-nomatch *rd_issue
gate-nomatch *rd_issue

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
engine abc pdr
