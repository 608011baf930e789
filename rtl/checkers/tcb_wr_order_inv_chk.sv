// Invariants across the write trackers and the ordering engine

`include "tcb_defines.vh"

module tcb_wr_order_inv_chk #(
    parameter NUM_WT = 128,
    parameter NUM_STREAMS = 64
) (
    input logic clk,
    input logic rst_n,

    // Ring side: appends, pointers and the engine checker's entry positions
    input logic                                   s_app_valid,
    input logic [             $clog2(NUM_WT)-1:0] s_app_idx,
    input logic [NUM_STREAMS*`TCB_RING_PTR_W-1:0] commit_ptr_bus,
    input logic [                     NUM_WT-1:0] ring_live,
    input logic [ NUM_WT*$clog2(NUM_STREAMS)-1:0] ring_stream,
    input logic [     NUM_WT*`TCB_RING_PTR_W-1:0] ring_pos,

    // Tracker side: the tracker checker's view of the same entries
    input logic [              NUM_WT-1:0] tracker_live,
    input logic [       NUM_WT*NUM_WT-1:0] older,
    input logic [              NUM_WT-1:0] valid_vec,
    input logic [NUM_WT*`TCB_STREAM_W-1:0] stream_bus,
    input logic [              NUM_WT-1:0] stay_vec
);

  localparam PTR_W = `TCB_RING_PTR_W;
  localparam SIDX_W = $clog2(NUM_STREAMS);

  logic [NUM_STREAMS-1:0][PTR_W-1:0] commit_ptr;
  logic [NUM_STREAMS-1:0][PTR_W-1:0] commit_prev;
  logic [NUM_WT-1:0][SIDX_W-1:0] stream;
  logic [NUM_WT-1:0][PTR_W-1:0] pos;
  logic [NUM_WT-1:0][PTR_W-1:0] distance;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) commit_ptr[s] = commit_ptr_bus[s*PTR_W+:PTR_W];
    for (int t = 0; t < NUM_WT; t++) begin
      stream[t] = ring_stream[t*SIDX_W+:SIDX_W];
      pos[t] = ring_pos[t*PTR_W+:PTR_W];
      distance[t] = PTR_W'(pos[t] - commit_ptr[stream[t]]);
    end
  end

  // Mark each entry passed once its commit pointer steps off it, from the
  // pointers alone
  logic [NUM_WT-1:0] passed_q;
  logic [NUM_WT-1:0] passed;

  always_comb begin
    for (int t = 0; t < NUM_WT; t++) begin
      passed[t] = passed_q[t] || (commit_prev[stream[t]] == pos[t] &&
                                  commit_ptr[stream[t]] != commit_prev[stream[t]]);
    end
  end

  always_ff @(posedge clk) begin
    commit_prev <= commit_ptr;
    for (int t = 0; t < NUM_WT; t++) begin
      if (!rst_n) passed_q[t] <= 1'b1;
      else if (s_app_valid && s_app_idx == $clog2(NUM_WT)'(t)) passed_q[t] <= 1'b0;
      else passed_q[t] <= passed[t];
    end
  end

  for (genvar i = 0; i < NUM_WT; i++) begin : gen_tracker
    // Both checkers follow the same ring entry
    a_live_same :
    assert property (@(posedge clk) disable iff (!rst_n) tracker_live[i] == ring_live[i]);

    // Both follow the tracker's stream
    a_stream_same :
    assert property (@(posedge clk) disable iff (!rst_n)
        !valid_vec[i] || stream_bus[i*`TCB_STREAM_W+:`TCB_STREAM_W] == `TCB_STREAM_W'(stream[i]));

    // A live entry has not been passed
    a_live_passed :
    assert property (@(posedge clk) disable iff (!rst_n) !ring_live[i] || !passed[i]);
    a_dead_passed :
    assert property (@(posedge clk) disable iff (!rst_n) ring_live[i] || !valid_vec[i] || passed[i]);

    // The freeing rule: a tracker is freed only after its stream's commit
    // pointer has passed its ring entry
    a_free_after_pass :
    assert property (@(posedge clk) disable iff (!rst_n) !valid_vec[i] || stay_vec[i] || passed[i]);
  end

  // An older write's live entry is ahead of a younger one's
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NUM_WT; i++) begin
        for (int j = 0; j < NUM_WT; j++) begin
          if (i != j && older[i*NUM_WT+j] && ring_live[i] && ring_live[j])
            assert (stream[i] == stream[j] && distance[j] < distance[i])
            else $error("older tracker %0d is not ahead of tracker %0d in the ring", j, i);
        end
      end
    end
  end

endmodule

// The formal proofs instantiate the checker in their own top level
`ifndef TCB_FV_WRAPPER
bind tcb_iocb tcb_wr_order_inv_chk #(
    .NUM_WT(NUM_WT),
    .NUM_STREAMS(NUM_STREAMS)
) u_tcb_wr_order_inv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_app_valid(alloc_fire),
    .s_app_idx(alloc_idx),
    .commit_ptr_bus(u_order.commit_ptr_bus),
    .ring_live(u_order.u_tcb_order_inv_chk.watch_live),
    .ring_stream(u_order.u_tcb_order_inv_chk.watch_stream),
    .ring_pos(u_order.u_tcb_order_inv_chk.watch_pos),
    .tracker_live(u_wr_tracker.u_tcb_wr_inv_chk.live),
    .older(u_wr_tracker.u_tcb_wr_inv_chk.older),
    .valid_vec(u_wr_tracker.valid_vec),
    .stream_bus(u_wr_tracker.stream_bus),
    .stay_vec(u_wr_tracker.stay_vec)
);
`endif
