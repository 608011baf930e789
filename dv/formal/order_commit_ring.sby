# Ordering engine ring contents and commit head buffers at 4 trackers,
# 4 streams, 32 ring entries. Unbounded, by k-induction of depth 1: every
# ring position between the commit and allocate pointers names the live
# tracker whose entry it is, a live tracker's pool entry names it, and each
# commit head buffer holds the ring entries from the commit pointer on. Every
# other commit-side assertion of order_commit is assumed one cycle late, as
# in wr_commit_order. The selection is the one of order_commit.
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
chformal -assert -delay 1 t:$assert */*a_cmt_buf* */*a_live_entry* %u t:$assert a:src=tcb_order_inv_chk.sv* %i */dut.* %d %u %d
chformal -assert -assert2assume t:$assert */*a_cmt_buf* */*a_live_entry* %u t:$assert a:src=tcb_order_inv_chk.sv* %i */dut.* %d %u %d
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
