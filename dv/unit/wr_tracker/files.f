-Irtl
rtl/tcb_find_first.v
rtl/tcb_wr_pick.v
rtl/tcb_wr_hold_pick.v
rtl/tcb_acq_hold.v
rtl/tcb_wr_entry.v
rtl/tcb_turn_count.v
rtl/tcb_wr_tracker.v
rtl/checkers/tcb_acq_hold_chk.sv
rtl/checkers/tcb_atomic_commit_chk.sv
rtl/checkers/tcb_wr_entry_chk.sv
rtl/checkers/tcb_wr_tracker_chk.sv
rtl/checkers/tcb_wr_inv_chk.sv
rtl/checkers/tcb_turn_count_chk.sv
dv/unit/wr_tracker/tb_wr_tracker.sv
