rtl/tcb_acq_hold.v
rtl/checkers/tcb_acq_hold_chk.sv
dv/unit/acq_hold/tb_acq_hold.sv
