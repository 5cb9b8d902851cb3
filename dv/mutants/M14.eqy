# ============================================================================
# M14.eqy
# Equivalence of mutant M14 (adm_acc_reg reset)
# ============================================================================

# adm_acc_reg is read only inside a packet (in_pkt_reg set), and the first
# beat of every packet clears it. Both copies start from their reset state.
# The registers and nets named below are left unmatched, so the partitions
# that read them are checked sequentially from that state.

[gold]
read_slang -Irtl/include rtl/common/gsf_crc16.v rtl/common/gsf_crc32.v rtl/ingress/gsf_seg.v rtl/ingress/gsf_seg_write.v --top gsf_seg
prep -flatten -top gsf_seg
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w gsf_seg

[gate]
read_slang -Irtl/include rtl/common/gsf_crc16.v rtl/common/gsf_crc32.v build/mutants/M14/rtl/ingress/gsf_seg.v build/mutants/M14/rtl/ingress/gsf_seg_write.v --top gsf_seg
prep -flatten -top gsf_seg
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w gsf_seg

[match *]
gold-nomatch *in_pkt_reg
gate-nomatch *in_pkt_reg
gold-nomatch *adm_acc_reg
gate-nomatch *adm_acc_reg
gold-nomatch *first_beat
gate-nomatch *first_beat

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
engine abc pdr
