-Irtl
rtl/tcb_cam_compare.v
rtl/tcb_cam_decode.v
rtl/tcb_cam_encode.v
rtl/tcb_conflict_cam.v
rtl/checkers/tcb_conflict_cam_chk.sv
dv/unit/conflict_cam/tb_conflict_cam.sv
