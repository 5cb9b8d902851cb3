# ============================================================================
# gsf_egr_sched.sby
# Egress credit accounting proofs and reach runs
# ============================================================================

[tasks]
init_space       reset
init_counts      reset
init_turns       reset
init_start       reset_short
reserved_fit     start
unreserved_fit   start
unreserved_whole start
no_floor         start
ghost            start_short
flows            start
reach_wait       reach
reach_grant      reach
reach_lost       reach
reach_large      reach
reach_return     reach
reach_resync     reach
reach_refresh    reach
reach_regrant    reach

[options]
mode bmc
reset: depth 19
reset_short: depth 12
start: depth 4
start_short: depth 3
reach: depth 20
reach: expect fail
reach: aigsmt none
timeout 1500

[engines]
abc bmc3

[script]
init_space: read_slang -DFORMAL -DSYNTHESIS -DFV_INIT -DFV_REQUESTS -DFV_PROP=14 -I. --top gsf_egr_sched_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
init_counts: read_slang -DFORMAL -DSYNTHESIS -DFV_INIT -DFV_REQUESTS -DFV_PROP=15 -I. --top gsf_egr_sched_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
init_turns: read_slang -DFORMAL -DSYNTHESIS -DFV_INIT -DFV_REQUESTS -DFV_PROP=16 -I. --top gsf_egr_sched_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
init_start: read_slang -DFORMAL -DSYNTHESIS -DFV_INIT -DFV_REQUESTS -DFV_PROP=17 -I. --top gsf_egr_sched_fv gsf_ram_2p_core_fv.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
reserved_fit: read_slang -DFORMAL -DSYNTHESIS -DFV_START -DFV_PROP=0 -I. --top gsf_egr_sched_fv gsf_egr_sched_fv_ram.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
unreserved_fit: read_slang -DFORMAL -DSYNTHESIS -DFV_START -DFV_PROP=1 -I. --top gsf_egr_sched_fv gsf_egr_sched_fv_ram.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
unreserved_whole: read_slang -DFORMAL -DSYNTHESIS -DFV_START -DFV_PROP=2 -I. --top gsf_egr_sched_fv gsf_egr_sched_fv_ram.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
no_floor: read_slang -DFORMAL -DSYNTHESIS -DFV_START -DFV_PROP=3 -I. --top gsf_egr_sched_fv gsf_egr_sched_fv_ram.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
ghost: read_slang -DFORMAL -DSYNTHESIS -DFV_START -DFV_PROP=12 -I. --top gsf_egr_sched_fv gsf_egr_sched_fv_ram.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
flows: read_slang -DFORMAL -DSYNTHESIS -DFV_START -DFV_PROP=13 -I. --top gsf_egr_sched_fv gsf_egr_sched_fv_ram.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
reach_wait: read_slang -DFORMAL -DSYNTHESIS -DFV_START -DFV_REACH=0 -I. --top gsf_egr_sched_fv gsf_egr_sched_fv_ram.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
reach_grant: read_slang -DFORMAL -DSYNTHESIS -DFV_START -DFV_REACH=1 -I. --top gsf_egr_sched_fv gsf_egr_sched_fv_ram.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
reach_lost: read_slang -DFORMAL -DSYNTHESIS -DFV_START -DFV_REACH=2 -I. --top gsf_egr_sched_fv gsf_egr_sched_fv_ram.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
reach_large: read_slang -DFORMAL -DSYNTHESIS -DFV_START -DFV_REACH=3 -I. --top gsf_egr_sched_fv gsf_egr_sched_fv_ram.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
reach_return: read_slang -DFORMAL -DSYNTHESIS -DFV_START -DFV_REACH=4 -I. --top gsf_egr_sched_fv gsf_egr_sched_fv_ram.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
reach_resync: read_slang -DFORMAL -DSYNTHESIS -DFV_START -DFV_REACH=5 -I. --top gsf_egr_sched_fv gsf_egr_sched_fv_ram.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
reach_refresh: read_slang -DFORMAL -DSYNTHESIS -DFV_START -DFV_REACH=6 -I. --top gsf_egr_sched_fv gsf_egr_sched_fv_ram.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
reach_regrant: read_slang -DFORMAL -DSYNTHESIS -DFV_START -DFV_REACH=7 -I. --top gsf_egr_sched_fv gsf_egr_sched_fv_ram.sv gsf_ram_2p.v gsf_fifo.v gsf_esched_evq.v gsf_esched_pick.v gsf_esched_update.v gsf_esched_status.v gsf_egr_sched.v gsf_egr_sched_fv.sv
prep -top gsf_egr_sched_fv
script bitlevel.ys

[files]
../rtl/include/gsf_defs.vh
gsf_ram_2p_core_fv.sv
gsf_egr_sched_fv_ram.sv
../rtl/common/gsf_ram_2p.v
../rtl/common/gsf_fifo.v
../rtl/egress/gsf_esched_evq.v
../rtl/egress/gsf_esched_pick.v
../rtl/egress/gsf_esched_update.v
../rtl/egress/gsf_esched_status.v
../rtl/egress/gsf_egr_sched.v
gsf_egr_sched_fv.sv
bitlevel.ys
