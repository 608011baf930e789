# Reachability of the longest head waits that order_bound allows, at 4
# trackers, 4 streams, 32 ring entries. Each is reached from reset on a
# fixed input schedule: 3 cycles before any latency-class write, 5 cycles
# after the last latency-class write of a stream has passed, and 15 cycles
# while a stream is urgent. VCD output is off, because writing the traces
# took most of the run time.
[options]
mode cover
depth 40
vcd off
timeout 480

[engines]
smtbmc bitwuzla

[script]
read_slang -D TCB_FV_BOUND -D TCB_FV_BOUND_COVER -I . tcb_order_ring.v tcb_turn_count.v tcb_order_arb.v tcb_order_stream.v tcb_order.v tcb_order_fv.sv --top tcb_order_fv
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
