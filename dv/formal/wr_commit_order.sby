# Commit order end to end, with the ordering engine and 4 write trackers at
# 4 streams and 32 ring entries. Unbounded, by k-induction of depth 1 over
# the assertions of the write tracker's invariant checker: commit order,
# commit-once, the tracker side of the freeing rule and every tracker state
# invariant. The commit-side assertions of the ordering engine's checker and
# the assertions of the cross-unit checker are assumed one cycle late, and
# order_commit, order_commit_ring and wr_order prove them. Each of these
# proofs assumes every assertion in the step before and checks its own in
# the last step, so together they form the induction step over all of them.
# The issue-side invariants are left to order_issue_inv and order_issue_buf.
#
# The delay registers are mapped to gates, because the model script of sby
# moves a delayed assumption back to the current cycle (chformal -assume
# -early), which would make the proofs assume each other in the same cycle.
[options]
mode prove
depth 1
timeout 480

[engines]
smtbmc bitwuzla

[script]
read_slang -D TCB_FV_WRAPPER -I . tcb_order_ring.v tcb_turn_count.v tcb_order_arb.v tcb_order_stream.v tcb_order.v tcb_find_first.v tcb_wr_pick.v tcb_wr_hold_pick.v tcb_acq_hold.v tcb_wr_entry.v tcb_wr_tracker.v tcb_order_inv_chk.sv tcb_wr_inv_chk.sv tcb_wr_order_inv_chk.sv tcb_wr_order_fv.sv --top tcb_wr_order_fv
prep -top tcb_wr_order_fv
memory_map
opt -fast
setundef -undriven -anyseq
async2sync
chformal -lower
chformal -assert -early
chformal -remove */*a_iss_* */*a_live_issued*
chformal -assert -delay 1 t:$assert a:src=tcb_wr_inv_chk.sv* %d
chformal -assert -assert2assume t:$assert a:src=tcb_wr_inv_chk.sv* %d
simplemap t:$ff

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
