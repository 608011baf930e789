# Ordering engine commit side at 4 trackers, 4 streams, 32 ring entries.
# Unbounded, by k-induction of depth 1 over the commit-side invariants of the
# ordering engine's invariant checker and this proof's own assertions, less
# the ring contents and the commit head buffers, which order_commit_ring
# proves. Those are assumed one cycle late, as in wr_commit_order. The
# issue-side invariants are left to order_issue_inv and order_issue_buf. The
# base case at depth 1 checks only the reset state, so the induction step
# carries the proof, and order_commit_cover shows that the commit events it
# covers are reachable under the same assumptions. Without the invariant
# checker's assertions the step fails.
#
# The window assertion of the invariant checker carries no label, so it is
# selected as the checker's assertions whose names do not start with dut.
[options]
mode prove
depth 1
timeout 480

[engines]
smtbmc bitwuzla

[script]
read_slang -I . tcb_order_ring.v tcb_turn_count.v tcb_order_arb.v tcb_order_stream.v tcb_order.v tcb_order_inv_chk.sv tcb_order_commit_fv.sv --top tcb_order_commit_fv
prep -top tcb_order_commit_fv
memory_map
opt -fast
setundef -undriven -anyseq
async2sync
chformal -lower
chformal -assert -early
chformal -remove */*a_iss_* */*a_live_issued*
chformal -assert -delay 1 */*a_cmt_buf* */*a_live_entry* %u t:$assert a:src=tcb_order_inv_chk.sv* %i */dut.* %d %u
chformal -assert -assert2assume */*a_cmt_buf* */*a_live_entry* %u t:$assert a:src=tcb_order_inv_chk.sv* %i */dut.* %d %u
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
