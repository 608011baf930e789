# Snoop answer bound at 4 write and 4 read trackers: snoop handler, line
# buffer and the release and data-out unit. Unbounded, by k-induction of
# depth 12.
[options]
mode prove
depth 12
timeout 480

[engines]
smtbmc yices

[script]
read_slang -I . tcb_cam_encode.v tcb_snoop.v tcb_fill_buffer.v tcb_ram_1r1w.v tcb_line_buffer.v tcb_credit_count.v tcb_fabric_rel.v tcb_snoop_fv.sv --top tcb_snoop_fv
prep -top tcb_snoop_fv

[files]
rtl/tcb_defines.vh
rtl/tcb_cam_encode.v
rtl/tcb_snoop.v
rtl/tcb_fill_buffer.v
rtl/tcb_ram_1r1w.v
rtl/tcb_line_buffer.v
rtl/tcb_credit_count.v
rtl/tcb_fabric_rel.v
dv/formal/tcb_snoop_fv.sv
