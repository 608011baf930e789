# Ordering engine issue side at 4 trackers, 4 streams, 32 ring entries.
# Bounded proof, depth 7 cycles from reset. k-induction of depth 1 over the
# issue-side invariants of the ordering engine's invariant checker did not
# return within 10 minutes, so those invariants are checked in simulation.
# abc pdr on the proof's assertions gave no answer in 10 minutes either.
[options]
mode bmc
depth 7
timeout 480

[engines]
abc bmc3

[script]
read_slang -D TCB_FV_ISSUE -I . tcb_order_ring.v tcb_turn_count.v tcb_order_arb.v tcb_order_stream.v tcb_order.v tcb_order_fv.sv --top tcb_order_fv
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
