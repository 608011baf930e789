rtl/sim/fakeregfile_128x64.v
rtl/tcb_ram_1r1w.v
rtl/tcb_credit_count.v
rtl/tcb_credit_return.v
rtl/tcb_fabric_queue.v
rtl/tcb_rr_pick.v
rtl/tcb_fabric_acq.v
rtl/tcb_fabric_age.v
rtl/tcb_turn_count.v
rtl/tcb_fabric_ack.v
rtl/tcb_fabric_rel.v
rtl/tcb_fabric_if.v
rtl/checkers/tcb_fabric_if_chk.sv
rtl/checkers/tcb_turn_count_chk.sv
dv/unit/fabric_if/tb_fabric_if.sv
