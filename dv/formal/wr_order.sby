# Commit order end to end and the freeing rule of review case DR-2, with the
# ordering engine and 4 write trackers at 4 streams and 32 ring entries.
# Bounded proof, depth 9 cycles from reset, which also checks every helper
# invariant of the three invariant checkers. No unbounded proof returned.
# k-induction of depth 1 over those invariants ran 15 minutes without an
# answer, and abc pdr proved 68 of the 236 assertions in 13 minutes. The
# depth reaches a freed tracker (a free that ignores the fence fails at step
# 6). A younger write that commits as chain head appears at step 9, so commit
# order is checked deeper, and alone, by wr_commit_order.
[options]
mode bmc
depth 9
timeout 480

[engines]
smtbmc bitwuzla

[script]
read_slang -D TCB_FV_WRAPPER -I . tcb_order_ring.v tcb_turn_count.v tcb_order_arb.v tcb_order_stream.v tcb_order.v tcb_wr_find_first.v tcb_wr_pick.v tcb_wr_hold_pick.v tcb_acq_hold.v tcb_wr_entry.v tcb_wr_tracker.v tcb_order_inv_chk.sv tcb_wr_inv_chk.sv tcb_wr_order_inv_chk.sv tcb_wr_order_fv.sv --top tcb_wr_order_fv
prep -top tcb_wr_order_fv
memory_map
opt -fast
setundef -undriven -anyseq
async2sync
chformal -lower
chformal -assert -early

[files]
rtl/tcb_defines.vh
rtl/tcb_order_ring.v
rtl/tcb_turn_count.v
rtl/tcb_order_arb.v
rtl/tcb_order_stream.v
rtl/tcb_order.v
rtl/tcb_wr_find_first.v
rtl/tcb_wr_pick.v
rtl/tcb_wr_hold_pick.v
rtl/tcb_acq_hold.v
rtl/tcb_wr_entry.v
rtl/tcb_wr_tracker.v
rtl/checkers/tcb_order_inv_chk.sv
rtl/checkers/tcb_wr_inv_chk.sv
rtl/checkers/tcb_wr_order_inv_chk.sv
dv/formal/tcb_wr_order_fv.sv
