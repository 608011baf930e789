-Irtl
rtl/tcb_cam_encode.v
rtl/tcb_snoop.v
rtl/checkers/tcb_snoop_chk.sv
dv/unit/snoop/tb_snoop.sv
