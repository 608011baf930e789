-Irtl
rtl/tcb_order_ring.v
rtl/tcb_turn_count.v
rtl/tcb_order_arb.v
rtl/tcb_order_stream.v
rtl/tcb_order.v
rtl/checkers/tcb_order_stream_chk.sv
rtl/checkers/tcb_order_chk.sv
rtl/checkers/tcb_order_prop_chk.sv
rtl/checkers/tcb_order_arb_chk.sv
rtl/checkers/tcb_turn_count_chk.sv
rtl/checkers/tcb_order_inv_chk.sv
dv/unit/order/tb_order.sv
