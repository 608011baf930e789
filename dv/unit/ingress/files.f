+incdir+rtl
rtl/tcb_skid.v
rtl/tcb_ingress_split.v
rtl/tcb_ingress_wdata.v
rtl/tcb_ingress_ar.v
rtl/tcb_ingress_rsplit.v
rtl/tcb_burst_table.v
rtl/tcb_ingress_stream_map.v
rtl/tcb_ingress.v
rtl/checkers/tcb_ingress_chk.sv
dv/unit/ingress/tb_ingress.sv
