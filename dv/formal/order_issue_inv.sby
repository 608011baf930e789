# Ordering engine issue side at 4 trackers, 4 streams, 32 ring entries,
# under the environment of the commit proof. Unbounded, by k-induction of
# depth 1 over the issue-side invariants of the ordering engine's invariant
# checker, less the head buffer contents, which order_issue_buf proves. The
# commit-side assertions, which order_commit and order_commit_ring prove,
# and the head buffer contents are assumed one cycle late, as in
# wr_commit_order. The issue order assertions of order_issue_offer are
# removed, because that proof assumes these invariants in the same cycle.
#
# The environment is narrower than that of order_issue, which lets any
# tracker without a watched entry be appended, so order_issue stays as a
# bounded proof beside this one. wr_order proves that the write trackers
# keep this environment.
[options]
mode prove
depth 1
timeout 480

[engines]
smtbmc bitwuzla

[script]
read_slang -D TCB_FV_ISSUE -I . tcb_order_ring.v tcb_turn_count.v tcb_order_arb.v tcb_order_stream.v tcb_order.v tcb_order_inv_chk.sv tcb_order_commit_fv.sv --top tcb_order_commit_fv
prep -top tcb_order_commit_fv
memory_map
opt -fast
setundef -undriven -anyseq
async2sync
chformal -lower
chformal -assert -early
chformal -remove */*a_issue_*
chformal -assert -delay 1 t:$assert */*a_iss_* */*a_live_issued* %u */*a_iss_buf* %d %d
chformal -assert -assert2assume t:$assert */*a_iss_* */*a_live_issued* %u */*a_iss_buf* %d %d
simplemap t:$ff

[files]
rtl/tcb_defines.vh
rtl/tcb_order_ring.v
rtl/tcb_turn_count.v
rtl/tcb_order_arb.v
rtl/tcb_order_stream.v
rtl/tcb_order.v
rtl/checkers/tcb_order_inv_chk.sv
dv/formal/tcb_order_commit_fv.sv
