// Ordering engine checker

`include "tcb_defines.vh"

module tcb_order_chk #(
    parameter NUM_WT = 128,
    parameter NUM_STREAMS = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                     s_app_valid,
    input logic [`TCB_STREAM_W-1:0] s_app_stream,
    input logic [  NUM_STREAMS-1:0] ring_space,
    input logic [       NUM_WT-1:0] oldest_vec,
    input logic [       NUM_WT-1:0] pass_vec,
    input logic [       NUM_WT-1:0] fence_vec,
    input logic [       NUM_WT-1:0] issue_vec,
    input logic                     s_ctx_wr_valid,
    input logic                     s_ctx_wr_ignored,
    input logic [  NUM_STREAMS-1:0] stream_busy,
    input logic [  NUM_STREAMS-1:0] cmt_head_valid,
    input logic [  NUM_STREAMS-1:0] iss_offer,
    input logic [  NUM_STREAMS-1:0] refill_urgent,
    input logic [  NUM_STREAMS-1:0] cmt_req,
    input logic [  NUM_STREAMS-1:0] cmt_grant
);

  // No append to a missing stream or a full ring
  a_app_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_app_valid |-> (s_app_stream < NUM_STREAMS) && ring_space[s_app_stream]);

  // No ring space in reset
  a_space_reset :
  assert property (@(posedge clk) !rst_n |-> ring_space == '0);

  // One oldest per stream, and no tracker named by two streams
  a_oldest_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      oldest_vec
  ) == $countones(
      cmt_head_valid
  ));

  a_issue_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      issue_vec
  ) == $countones(
      iss_offer
  ));

  // Fence only for the oldest entry that passes
  a_fence_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) fence_vec == (oldest_vec & pass_vec));

  // Context write rule
  a_ctx_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ctx_wr_ignored == (s_ctx_wr_valid && ((|stream_busy) || s_app_valid)));

  // An urgent stream refills ahead of a waiting stream that is not urgent
  c_refill_urgent_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      (cmt_grant & refill_urgent) != '0 && (cmt_req & ~refill_urgent) != '0);

  // A passed entry is left at once, so its fence pulses once
  genvar t;
  generate
    for (t = 0; t < NUM_WT; t = t + 1) begin : gen_tracker
      a_fence_once :
      assert property (@(posedge clk) disable iff (!rst_n) fence_vec[t] |=> !oldest_vec[t]);
    end
  endgenerate

endmodule

bind tcb_order tcb_order_chk #(
    .NUM_WT(NUM_WT),
    .NUM_STREAMS(NUM_STREAMS)
) u_tcb_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_app_valid(s_app_valid),
    .s_app_stream(s_app_stream),
    .ring_space(ring_space),
    .oldest_vec(oldest_vec),
    .pass_vec(pass_vec),
    .fence_vec(fence_vec),
    .issue_vec(issue_vec),
    .s_ctx_wr_valid(s_ctx_wr_valid),
    .s_ctx_wr_ignored(s_ctx_wr_ignored),
    .stream_busy(stream_busy),
    .cmt_head_valid(cmt_head_valid),
    .iss_offer(iss_offer),
    .refill_urgent(refill_urgent),
    .cmt_req(cmt_req),
    .cmt_grant(cmt_grant)
);
