# Issue order of every tracker at 4 trackers, 4 streams, 32 ring entries,
# under the environment of the commit proof: an entry is offered once, in
# allocation order, and in ordered mode only at the commit pointer.
# Unbounded. Every other assertion is assumed in the same cycle, which is
# sound because order_commit, order_commit_ring, order_issue_inv and
# order_issue_buf prove them without these, so the proof checks that the
# invariants imply the issue order in every cycle.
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
chformal -assert -assert2assume t:$assert */*a_issue_* %d

[files]
rtl/tcb_defines.vh
rtl/tcb_order_ring.v
rtl/tcb_turn_count.v
rtl/tcb_order_arb.v
rtl/tcb_order_stream.v
rtl/tcb_order.v
rtl/checkers/tcb_order_inv_chk.sv
dv/formal/tcb_order_commit_fv.sv
