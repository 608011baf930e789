--unroll-count 8
+incdir+rtl
rtl/tcb_find_first.v
rtl/tcb_rr_pick.v
rtl/tcb_rd_return_table.v
rtl/tcb_rd_return.v
rtl/checkers/tcb_rd_return_chk.sv
dv/unit/rd_return/tb_rd_return.sv
