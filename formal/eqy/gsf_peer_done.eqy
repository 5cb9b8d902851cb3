# Gold is the RTL file, gate the same file with one mutant line. Internal
# names are hidden so that only the wrapper ports are matched, and the
# whole wrapper is proved unbounded with abc pdr.
[options]

[gold]
read_verilog -sv -I@ROOT@/rtl/include @WORK@/gold.v @ROOT@/formal/eqy/gsf_peer_done_seen.v
prep -flatten -top gsf_peer_done_seen
memory_map
opt_clean
rename -hide w:* c:*

[gate]
read_verilog -sv -I@ROOT@/rtl/include @WORK@/gate.v @ROOT@/formal/eqy/gsf_peer_done_seen.v
prep -flatten -top gsf_peer_done_seen
memory_map
opt_clean
rename -hide w:* c:*

[strategy pdr]
use sby
engine abc pdr
depth 20
xprop off
