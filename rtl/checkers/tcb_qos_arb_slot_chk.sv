// QoS slot table checker

module tcb_qos_arb_slot_chk #(
    parameter SLOT_PTR_W = 3,
    parameter STREAM_W   = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [          63:0] slot_table,
    input logic [SLOT_PTR_W-1:0] slot_ptr_reg,
    input logic                  slot_valid_reg,
    input logic [  STREAM_W-1:0] slot_stream_reg
);

  logic        first_cycle;
  logic [63:0] table_prev;

  always_ff @(posedge clk) begin
    first_cycle <= !rst_n;
    table_prev  <= slot_table;
  end

  // Show slot 0 as empty in the first cycle after reset
  a_reset_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_cycle |-> slot_ptr_reg == '0 && !slot_valid_reg);

  // Follow the table entry of the current slot, as it stood a cycle earlier
  a_slot_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !first_cycle |-> slot_valid_reg == table_prev[{slot_ptr_reg, 3'd7}] &&
      slot_stream_reg == table_prev[{slot_ptr_reg, 3'd0}+:STREAM_W]);

endmodule

bind tcb_qos_arb tcb_qos_arb_slot_chk #(
    .SLOT_PTR_W(SLOT_PTR_W),
    .STREAM_W  (STREAM_W)
) u_tcb_qos_arb_slot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_table(slot_table),
    .slot_ptr_reg(slot_ptr_reg),
    .slot_valid_reg(slot_valid_reg),
    .slot_stream_reg(slot_stream_reg)
);
