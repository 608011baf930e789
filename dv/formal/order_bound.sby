# Ordering engine head bound at 4 trackers, 4 streams, 32 ring entries.
# Bounded proof, depth 16 cycles from reset. An unbounded proof needs an
# invariant that ranks the refill arbiter's round-robin state against every
# waiting stream, and none has been written.
# abc pdr on the proof's assertions gave no answer in 8 minutes.
[options]
mode bmc
depth 16
timeout 480

[engines]
abc bmc3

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
