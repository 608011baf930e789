# Ordering engine commit side at 4 trackers, 4 streams, 32 ring entries.
# Unbounded, by k-induction of depth 1 over the commit-side invariants of the
# ordering engine's invariant checker. The issue-side invariants are left to
# the issue proof and to simulation. The base case at depth 1 checks only the
# reset state, so the induction step carries the proof, and order_commit_cover
# shows that the commit events it covers are reachable under the same
# assumptions. Without the invariant checker's assertions the step fails.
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

[files]
rtl/tcb_defines.vh
rtl/tcb_order_ring.v
rtl/tcb_turn_count.v
rtl/tcb_order_arb.v
rtl/tcb_order_stream.v
rtl/tcb_order.v
rtl/checkers/tcb_order_inv_chk.sv
dv/formal/tcb_order_commit_fv.sv
