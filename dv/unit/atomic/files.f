-Irtl
rtl/sim/fakeregfile_64x64.v
rtl/sim/fakeregfile_128x64.v
rtl/tcb_ram_1r1w.v
rtl/tcb_fill_buffer.v
rtl/tcb_line_buffer.v
rtl/tcb_atomic_add.v
rtl/tcb_atomic_alu.v
rtl/tcb_atomic.v
rtl/checkers/tcb_line_buffer_chk.sv
rtl/checkers/tcb_atomic_chk.sv
dv/unit/atomic/atomic_model.cpp
dv/unit/atomic/tb_atomic.sv
