# ============================================================================
# M25.eqy
# Equivalence of mutant M25 (replay_seq_reg reset)
# ============================================================================

# replay_seq_reg is read only while replay_active_reg is set, and
# replay_active_reg is set only together with a load of replay_seq_reg. Both
# copies start from their reset state. The registers and nets named below
# are left unmatched, so the partitions that read them are checked
# sequentially from that state.

[gold]
read_slang -Irtl/include rtl/common/gsf_crc8.v rtl/common/gsf_crc16.v rtl/link/gsf_link_tx_list.v rtl/link/gsf_link_tx_fetch.v rtl/link/gsf_link_tx_frame.v rtl/link/gsf_link_tx.v --top gsf_link_tx
prep -flatten -top gsf_link_tx
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w gsf_link_tx

[gate]
read_slang -Irtl/include rtl/common/gsf_crc8.v rtl/common/gsf_crc16.v build/mutants/M25/rtl/link/gsf_link_tx_list.v rtl/link/gsf_link_tx_fetch.v rtl/link/gsf_link_tx_frame.v rtl/link/gsf_link_tx.v --top gsf_link_tx
prep -flatten -top gsf_link_tx
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w gsf_link_tx

[match *]
gold-nomatch *replay_active*
gate-nomatch *replay_active*
gold-nomatch *replay_seq*
gate-nomatch *replay_seq*
gold-nomatch *replay_step
gate-nomatch *replay_step
gold-nomatch *replay_left*
gate-nomatch *replay_left*
gold-nomatch *launch_seq
gate-nomatch *launch_seq
gold-nomatch *need_fetch
gate-nomatch *need_fetch
gold-nomatch *left_stay
gold-nomatch *left_quiet
gate-nomatch *left_stay
gate-nomatch *left_quiet

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
engine abc pdr
