-Irtl
rtl/tcb_progress.v
rtl/checkers/tcb_progress_chk.sv
dv/unit/progress/tb_progress.sv
