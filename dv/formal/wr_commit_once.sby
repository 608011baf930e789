# Every write commits once, end to end, with the ordering engine and 4 write
# trackers at 4 streams and 32 ring entries. Unbounded, by abc pdr on the
# commit-once assertions of the write tracker's invariant checker alone.
# The netlist is mapped to gates and its undefined bits made free here,
# because the AIGER model that pdr reads may hold no undefined bits.
[options]
mode prove
timeout 480

[engines]
abc pdr

[script]
read_slang -D TCB_FV_WRAPPER -I . tcb_order_ring.v tcb_turn_count.v tcb_order_arb.v tcb_order_stream.v tcb_order.v tcb_find_first.v tcb_wr_pick.v tcb_wr_hold_pick.v tcb_acq_hold.v tcb_wr_entry.v tcb_wr_tracker.v tcb_order_inv_chk.sv tcb_wr_inv_chk.sv tcb_wr_order_inv_chk.sv tcb_wr_order_fv.sv --top tcb_wr_order_fv
prep -top tcb_wr_order_fv
memory_map
opt -fast
setundef -undriven -anyseq
async2sync
chformal -lower
chformal -assert -early
chformal -assert -remove t:$assert c:*a_commit_once* %d
techmap
opt -fast
setundef -anyseq

[files]
rtl/tcb_defines.vh
rtl/tcb_order_ring.v
rtl/tcb_turn_count.v
rtl/tcb_order_arb.v
rtl/tcb_order_stream.v
rtl/tcb_order.v
rtl/tcb_find_first.v
rtl/tcb_wr_pick.v
rtl/tcb_wr_hold_pick.v
rtl/tcb_acq_hold.v
rtl/tcb_wr_entry.v
rtl/tcb_wr_tracker.v
rtl/checkers/tcb_order_inv_chk.sv
rtl/checkers/tcb_wr_inv_chk.sv
rtl/checkers/tcb_wr_order_inv_chk.sv
dv/formal/tcb_wr_order_fv.sv
