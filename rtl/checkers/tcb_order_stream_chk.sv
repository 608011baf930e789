// Ordering engine stream checker

`include "tcb_defines.vh"

module tcb_order_stream_chk (
    input logic clk,
    input logic rst_n,

    input logic                       app_valid,
    input logic                       space,
    input logic [`TCB_RING_PTR_W-1:0] size,
    input logic [`TCB_RING_PTR_W-1:0] alloc_reg,
    input logic [`TCB_RING_PTR_W-1:0] issue_reg,
    input logic [`TCB_RING_PTR_W-1:0] commit_reg,
    input logic [                1:0] cmt_count_reg,
    input logic [                1:0] iss_count_reg
);

  localparam PTR_W = `TCB_RING_PTR_W;

  logic [PTR_W-1:0] occupancy;
  logic [PTR_W-1:0] issued;
  logic [PTR_W-1:0] unissued;

  assign occupancy = alloc_reg - commit_reg;
  assign issued = issue_reg - commit_reg;
  assign unissued = alloc_reg - issue_reg;

  // Pointer order: commit, then issue, then allocate, within the size
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= size);

  a_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n) issued <= occupancy);

  // Head registers hold ring entries only
  a_cmt_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_count_reg <= 2'd2 && {{(PTR_W - 2) {1'b0}}, cmt_count_reg} <= occupancy);

  a_iss_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_count_reg <= 2'd2 && {{(PTR_W - 2) {1'b0}}, iss_count_reg} <= unissued);

  a_app_space :
  assert property (@(posedge clk) disable iff (!rst_n) app_valid |-> space);

endmodule

bind tcb_order_stream tcb_order_stream_chk u_tcb_order_stream_chk (
    .clk(clk),
    .rst_n(rst_n),
    .app_valid(app_valid),
    .space(space),
    .size(size),
    .alloc_reg(alloc_reg),
    .issue_reg(issue_reg),
    .commit_reg(commit_reg),
    .cmt_count_reg(cmt_count_reg),
    .iss_count_reg(iss_count_reg)
);
