rtl/sim/fakeregfile_64x64.v
rtl/sim/fakeregfile_128x64.v
rtl/tcb_ram_1r1w.v
rtl/tcb_fill_buffer.v
rtl/tcb_line_buffer.v
rtl/checkers/tcb_line_buffer_chk.sv
dv/unit/line_buffer/tb_line_buffer.sv
