# Ordering engine commit side at 4 trackers, 4 streams, 32 ring entries.
# Bounded proof, depth 9 cycles from reset. PDR and k-induction did not
# close within the time budget.
[options]
mode bmc
depth 9
timeout 480

[engines]
abc bmc3

[script]
read_slang -I . tcb_order_ring.v tcb_order_arb.v tcb_order_stream.v tcb_order.v tcb_order_fv.sv --top tcb_order_fv
prep -top tcb_order_fv

[files]
rtl/tcb_defines.vh
rtl/tcb_order_ring.v
rtl/tcb_order_arb.v
rtl/tcb_order_stream.v
rtl/tcb_order.v
dv/formal/tcb_order_fv.sv
