# The freeing rule of review case DR-2 end to end, with the ordering engine
# and 4 write trackers at 4 streams and 32 ring entries. Unbounded, by
# k-induction of depth 1 over the assertions of the cross-unit invariant
# checker and the append rules of the ordering engine's checker: a tracker
# is freed only after its stream's commit pointer has stepped past its ring
# entry, and is appended only while it has no live entry, to a ring with
# space and outside the live entries of other streams. Those append rules
# are the environment of order_commit, order_commit_ring, order_issue_inv,
# order_issue_buf and order_issue_offer, which prove the engine alone. The
# other assertions of the three checkers are assumed one cycle late, as in
# wr_commit_order, and the issue-side invariants are left out.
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
chformal -assert -delay 1 t:$assert a:src=tcb_wr_order_inv_chk.sv* */*a_app_* %u %d
chformal -assert -assert2assume t:$assert a:src=tcb_wr_order_inv_chk.sv* */*a_app_* %u %d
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
