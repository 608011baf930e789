// Ordering engine stream checker

`include "tcb_defines.vh"

module tcb_order_stream_chk (
    input logic clk,
    input logic rst_n,

    input logic                             app_valid,
    input logic                             space,
    input logic                             ctx_wr,
    input logic [      `TCB_RING_PTR_W-1:0] size,
    input logic [`TCB_RING_SIZE_LOG2_W-1:0] size_log2_reg,
    input logic [      `TCB_RING_PTR_W-1:0] alloc_reg,
    input logic [      `TCB_RING_PTR_W-1:0] issue_reg,
    input logic [      `TCB_RING_PTR_W-1:0] commit_reg,
    input logic [                      1:0] cmt_count_reg,
    input logic                             cmt_land_reg,
    input logic                             cmt_req_reg,
    input logic                             cmt_grant,
    input logic [      `TCB_RING_PTR_W-1:0] cmt_fetch_reg,
    input logic [                      1:0] iss_count_reg,
    input logic                             iss_land_reg,
    input logic                             iss_req_reg,
    input logic                             iss_grant,
    input logic [      `TCB_RING_PTR_W-1:0] iss_fetch_reg
);

  localparam PTR_W = `TCB_RING_PTR_W;

  logic [PTR_W-1:0] occupancy;
  logic [PTR_W-1:0] issued;
  logic [PTR_W-1:0] unissued;
  logic [PTR_W-1:0] cmt_held;
  logic [PTR_W-1:0] iss_held;
  logic [PTR_W-1:0] cmt_unfetched;
  logic [PTR_W-1:0] iss_unfetched;

  assign occupancy = alloc_reg - commit_reg;
  assign issued = issue_reg - commit_reg;
  assign unissued = alloc_reg - issue_reg;
  assign cmt_held = cmt_fetch_reg - commit_reg;
  assign iss_held = iss_fetch_reg - issue_reg;
  assign cmt_unfetched = alloc_reg - cmt_fetch_reg;
  assign iss_unfetched = alloc_reg - iss_fetch_reg;

  // Pointer order: commit, then issue, then allocate, within the size
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= size);

  a_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n) issued <= occupancy);

  // Buffered and landing entries are exactly those between the pointer and
  // the fetch pointer, at most three, and the fetch pointer stays in the ring
  a_cmt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_held == PTR_W'(cmt_count_reg) + PTR_W'(cmt_land_reg) && cmt_held <= 3 &&
      cmt_held <= occupancy);

  a_iss_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_held == PTR_W'(iss_count_reg) + PTR_W'(iss_land_reg) && iss_held <= 3 &&
      iss_held <= unissued);

  // A request stands exactly while an entry is unfetched and there is room
  a_cmt_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_req_reg == (cmt_unfetched != 0 && cmt_held < 3));

  a_iss_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_req_reg == (iss_unfetched != 0 && iss_held < 3));

  a_cmt_grant :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_grant |-> cmt_req_reg);

  a_iss_grant :
  assert property (@(posedge clk) disable iff (!rst_n) iss_grant |-> iss_req_reg);

  // A context write finds no ring read in flight
  a_ctx_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_wr |-> !cmt_land_reg && !iss_land_reg);

  a_app_space :
  assert property (@(posedge clk) disable iff (!rst_n) app_valid |-> space);

  // Registered ring space matches the pointers and the size
  a_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      space == (occupancy < (PTR_W'(1) << size_log2_reg)));

endmodule

bind tcb_order_stream tcb_order_stream_chk u_tcb_order_stream_chk (
    .clk(clk),
    .rst_n(rst_n),
    .app_valid(app_valid),
    .space(space),
    .ctx_wr(ctx_wr),
    .size(size),
    .size_log2_reg(size_log2_reg),
    .alloc_reg(alloc_reg),
    .issue_reg(issue_reg),
    .commit_reg(commit_reg),
    .cmt_count_reg(cmt_count_reg),
    .cmt_land_reg(cmt_land_reg),
    .cmt_req_reg(cmt_req_reg),
    .cmt_grant(cmt_grant),
    .cmt_fetch_reg(cmt_fetch_reg),
    .iss_count_reg(iss_count_reg),
    .iss_land_reg(iss_land_reg),
    .iss_req_reg(iss_req_reg),
    .iss_grant(iss_grant),
    .iss_fetch_reg(iss_fetch_reg)
);
