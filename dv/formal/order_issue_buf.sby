# Ordering engine issue head buffers at 4 trackers, 4 streams, 32 ring
# entries, under the environment of the commit proof. Unbounded, by
# k-induction of depth 1 over the head buffer contents of the issue side:
# each buffered index is the ring entry at its position after the issue
# pointer. Every other assertion of the invariant checker and of the commit
# proof is assumed one cycle late, as in order_issue_inv.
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
chformal -assert -delay 1 t:$assert */*a_iss_buf* %d
chformal -assert -assert2assume t:$assert */*a_iss_buf* %d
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
