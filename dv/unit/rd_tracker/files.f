-Irtl
rtl/tcb_find_first.v
rtl/tcb_wr_pick.v
rtl/tcb_wr_hold_pick.v
rtl/tcb_acq_hold.v
rtl/tcb_rd_entry.v
rtl/tcb_rd_tracker.v
rtl/checkers/tcb_acq_hold_chk.sv
rtl/checkers/tcb_rd_entry_chk.sv
rtl/checkers/tcb_rd_tracker_chk.sv
dv/unit/rd_tracker/tb_rd_tracker.sv
