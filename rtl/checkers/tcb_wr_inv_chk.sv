// Write tracker commit order and state invariants

`include "tcb_defines.vh"

module tcb_wr_inv_chk #(
    parameter NUM_WT = 128,
    parameter NUM_STREAMS = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                      s_alloc_valid,
    input logic                      s_alloc_ready,
    input logic [$clog2(NUM_WT)-1:0] s_alloc_idx,
    input logic [ `TCB_STREAM_W-1:0] s_alloc_stream,
    input logic [        NUM_WT-1:0] oldest_vec,
    input logic [        NUM_WT-1:0] fence_vec,
    input logic [        NUM_WT-1:0] commit_vec,
    input logic [        NUM_WT-1:0] land_dst_dec,
    input logic [        NUM_WT-1:0] ns_comp_dec,
    input logic [        NUM_WT-1:0] relaxed_vec,
    input logic [        NUM_WT-1:0] valid_vec,
    input logic [        NUM_WT-1:0] stay_vec,
    input logic                      alloc_ready_reg,
    input logic [$clog2(NUM_WT)-1:0] alloc_idx_reg,
    input logic                      copy1_valid_reg,
    input logic [$clog2(NUM_WT)-1:0] copy1_dst_reg,
    input logic                      copy2_valid_reg,
    input logic [$clog2(NUM_WT)-1:0] copy2_dst_reg
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam STREAM_W = `TCB_STREAM_W;

  // Entry state
  logic [NUM_WT-1:0] committed;
  logic [NUM_WT-1:0] failed;
  logic [NUM_WT-1:0] fenced;
  logic [NUM_WT-1:0] oldest_q;
  logic [NUM_WT-1:0] ns_pending;
  logic [NUM_WT-1:0][STREAM_W-1:0] stream;
  logic [NUM_WT-1:0][1:0] own;
  logic [NUM_WT-1:0] nosnoop;

  for (genvar t = 0; t < NUM_WT; t++) begin : gen_tap
    assign committed[t] = g_entry[t].u_entry.committed_reg;
    assign failed[t] = g_entry[t].u_entry.failed_reg;
    assign fenced[t] = g_entry[t].u_entry.fenced_reg;
    assign oldest_q[t] = g_entry[t].u_entry.oldest_q_reg;
    assign ns_pending[t] = g_entry[t].u_entry.ns_pending_reg;
    assign stream[t] = g_entry[t].u_entry.stream_reg;
    assign own[t] = g_entry[t].u_entry.own_reg;
    assign nosnoop[t] = g_entry[t].u_entry.nosnoop_reg;
  end

  // Writes of each tracker's stream that were in a tracker when it was
  // allocated, and whether each ring entry is still ahead of its commit
  // pointer
  logic alloc_fire;
  logic [NUM_WT-1:0][NUM_WT-1:0] older;
  logic [NUM_WT-1:0] live;
  logic [NUM_WT-1:0] done;
  logic [NUM_WT-1:0] commit_event;
  logic [NUM_WT-1:0] older_open;

  assign alloc_fire = s_alloc_valid && s_alloc_ready;

  always_comb begin
    for (int i = 0; i < NUM_WT; i++) begin
      commit_event[i] = commit_vec[i] || land_dst_dec[i] || (ns_comp_dec[i] && valid_vec[i] &&
                                                              !failed[i]);
      older_open[i] = 1'b0;
      for (int j = 0; j < NUM_WT; j++) begin
        if (older[i][j] && valid_vec[j] && !relaxed_vec[j] && !committed[j] && !failed[j])
          older_open[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_WT; i++) begin
      if (!rst_n) begin
        live[i]  <= 1'b0;
        done[i]  <= 1'b0;
        older[i] <= '0;
      end else if (alloc_fire && s_alloc_idx == IDX_W'(i)) begin
        live[i] <= 1'b1;
        done[i] <= 1'b0;
        for (int j = 0; j < NUM_WT; j++)
        older[i][j] <= j != i && valid_vec[j] && stream[j] == s_alloc_stream;
      end else begin
        if (fence_vec[i]) live[i] <= 1'b0;
        if (commit_event[i]) done[i] <= 1'b1;
        if (alloc_fire) older[i][s_alloc_idx] <= 1'b0;
      end
    end
  end

  // A non-relaxed write commits only after every older non-relaxed write of
  // its stream has committed or failed, and a write commits once
  for (genvar i = 0; i < NUM_WT; i++) begin : gen_order
    a_commit_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !commit_event[i] || relaxed_vec[i] || !older_open[i]);
    a_commit_once :
    assert property (@(posedge clk) disable iff (!rst_n) !commit_event[i] || !done[i]);
  end

  // The ordering engine's oldest flag names a tracker only once no older
  // write of its stream has a ring entry left, and older writes are of the
  // same stream and were allocated first
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NUM_WT; i++) begin
        for (int j = 0; j < NUM_WT; j++) begin
          if (i != j && older[i][j] && valid_vec[i] && valid_vec[j]) begin
            assert (!oldest_vec[i] || !live[j])
            else $error("tracker %0d is oldest while older tracker %0d has a ring entry", i, j);
            assert (stream[i] == stream[j] && !older[j][i])
            else $error("trackers %0d and %0d are older than each other", i, j);
          end
        end
      end
    end
  end

  // Invariants of the proof
  for (genvar i = 0; i < NUM_WT; i++) begin : gen_inv
    // The ring entry is live exactly until the fence, and a tracker is
    // fenced only once it has committed or failed
    a_live_unfenced :
    assert property (@(posedge clk) disable iff (!rst_n) live[i] == (valid_vec[i] && !fenced[i]));
    a_fenced_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        !valid_vec[i] || !fenced[i] || committed[i] || failed[i]);
    a_own_code :
    assert property (@(posedge clk) disable iff (!rst_n) !valid_vec[i] || own[i] != 2'd3);
    a_acquire_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        !valid_vec[i] || own[i] != 2'd1 || (!committed[i] && !nosnoop[i]));
    a_done_committed :
    assert property (@(posedge clk) disable iff (!rst_n) !valid_vec[i] || done[i] == committed[i]);

    // Every later commit of a tracker was decided while it was oldest
    a_oldest_q_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !valid_vec[i] || !oldest_q[i] || relaxed_vec[i] || !older_open[i]);
    a_ns_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !valid_vec[i] || !ns_pending[i] || (!committed[i] && (relaxed_vec[i] || !older_open[i])));
    a_ns_nosnoop :
    assert property (@(posedge clk) disable iff (!rst_n)
        !valid_vec[i] || !nosnoop[i] || (own[i] == 2'd0 && (!ns_pending[i] || !committed[i])));
    a_ns_pending :
    assert property (@(posedge clk) disable iff (!rst_n) !valid_vec[i] || !ns_pending[i] || nosnoop[i]);
    a_copy1_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !copy1_valid_reg || copy1_dst_reg != IDX_W'(i) ||
        (valid_vec[i] && own[i] == 2'd0 && !nosnoop[i] && !committed[i] && (relaxed_vec[i] || !older_open[i])));
    a_copy2_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !copy2_valid_reg || copy2_dst_reg != IDX_W'(i) ||
        (valid_vec[i] && own[i] == 2'd0 && !nosnoop[i] && !committed[i] && (relaxed_vec[i] || !older_open[i])));

    a_older_self :
    assert property (@(posedge clk) disable iff (!rst_n) !older[i][i]);
  end

  // The next allocation takes a free tracker
  a_alloc_idx_free :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_ready_reg || !valid_vec[alloc_idx_reg]);

  // One copy per destination in flight
  a_copy_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      !copy1_valid_reg || !copy2_valid_reg || copy1_dst_reg != copy2_dst_reg);

  // The freeing rule: a tracker leaves the pool only after its ring entry
  // has been passed
  for (genvar i = 0; i < NUM_WT; i++) begin : gen_free
    a_free_passed :
    assert property (@(posedge clk) disable iff (!rst_n) !valid_vec[i] || stay_vec[i] || !live[i]);
  end

endmodule

bind tcb_wr_tracker tcb_wr_inv_chk #(
    .NUM_WT(NUM_WT),
    .NUM_STREAMS(NUM_STREAMS)
) u_tcb_wr_inv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_alloc_valid(s_alloc_valid),
    .s_alloc_ready(s_alloc_ready),
    .s_alloc_idx(s_alloc_idx),
    .s_alloc_stream(s_alloc_stream),
    .oldest_vec(oldest_vec),
    .fence_vec(fence_vec),
    .commit_vec(commit_vec),
    .land_dst_dec(land_dst_dec),
    .ns_comp_dec(ns_comp_dec),
    .relaxed_vec(relaxed_vec),
    .valid_vec(valid_vec),
    .stay_vec(stay_vec),
    .alloc_ready_reg(alloc_ready_reg),
    .alloc_idx_reg(alloc_idx_reg),
    .copy1_valid_reg(copy1_valid_reg),
    .copy1_dst_reg(copy1_dst_reg),
    .copy2_valid_reg(copy2_valid_reg),
    .copy2_dst_reg(copy2_dst_reg)
);
