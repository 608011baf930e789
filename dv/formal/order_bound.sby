# Ordering engine head bound at 4 trackers, 4 streams, 32 ring entries.
# Unbounded, by k-induction of depth 1. The entry at the commit pointer shows
# as oldest within 7 cycles until a latency-class write is appended and
# within 19 cycles after that, and within 7 cycles in any wait during which
# no stream holds a latency-class write. The helper invariants of the
# harness rank each commit refill request against the refill arbiter's
# round-robin mask and urgent run count, and tie the wait of a watched entry
# to the age of its stream's request. They limit the wait to 3 cycles before
# any latency-class write, 5 cycles in a wait without one held and 15 cycles
# otherwise. The base case at depth 1 checks only the reset state, so the
# induction step carries the proof. order_bound_cover reaches each of these
# waits from reset.
[options]
mode prove
depth 1
timeout 480

[engines]
smtbmc bitwuzla

[script]
read_slang -D TCB_FV_BOUND -I . tcb_order_ring.v tcb_turn_count.v tcb_order_arb.v tcb_order_stream.v tcb_order.v tcb_order_fv.sv --top tcb_order_fv
prep -top tcb_order_fv
setundef -undriven -anyseq

[files]
rtl/tcb_defines.vh
rtl/tcb_order_ring.v
rtl/tcb_turn_count.v
rtl/tcb_order_arb.v
rtl/tcb_order_stream.v
rtl/tcb_order.v
dv/formal/tcb_order_fv.sv
