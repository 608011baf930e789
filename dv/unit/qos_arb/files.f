-Irtl
rtl/tcb_rr_pick.v
rtl/tcb_qos_arb_resv.v
rtl/tcb_qos_arb_compact.v
rtl/tcb_qos_arb_lat.v
rtl/tcb_qos_arb_bulk.v
rtl/tcb_qos_arb_pick.v
rtl/tcb_qos_arb.v
rtl/checkers/tcb_qos_arb_chk.sv
rtl/checkers/tcb_qos_arb_slot_chk.sv
dv/unit/qos_arb/tb_qos_arb.sv
