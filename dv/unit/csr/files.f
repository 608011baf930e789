-Irtl
rtl/tcb_csr.v
rtl/checkers/tcb_csr_chk.sv
dv/unit/csr/tb_csr.sv
