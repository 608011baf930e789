// Ordering engine commit order proof, unbounded

`include "tcb_defines.vh"

module tcb_order_commit_fv #(
    parameter NUM_WT = 4,
    parameter NUM_STREAMS = 4,
    parameter RING_ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                             s_app_valid,
    input logic [        `TCB_STREAM_W-1:0] s_app_stream,
    input logic [       $clog2(NUM_WT)-1:0] s_app_idx,
    input logic [               NUM_WT-1:0] pass_vec,
    input logic [               NUM_WT-1:0] issue_adv_vec,
    input logic [          NUM_STREAMS-1:0] ordered_mode,
    input logic                             s_ctx_wr_valid,
    input logic [        `TCB_STREAM_W-1:0] s_ctx_wr_stream,
    input logic [ $clog2(RING_ENTRIES)-1:0] s_ctx_wr_base,
    input logic [`TCB_RING_SIZE_LOG2_W-1:0] s_ctx_wr_size_log2,
    input logic [        `TCB_STREAM_W-1:0] ctx_rd_stream
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam PTR_W = `TCB_RING_PTR_W;
  localparam SIDX_W = $clog2(NUM_STREAMS);

  logic [          NUM_STREAMS-1:0] ring_space;
  logic [               NUM_WT-1:0] oldest_vec;
  logic [               NUM_WT-1:0] fence_vec;
  logic [               NUM_WT-1:0] issue_vec;
  logic                             s_ctx_wr_ignored;
  logic [ $clog2(RING_ENTRIES)-1:0] ctx_rd_base;
  logic [`TCB_RING_SIZE_LOG2_W-1:0] ctx_rd_size_log2;
  logic [          NUM_STREAMS-1:0] stream_busy;
  logic [    NUM_STREAMS*PTR_W-1:0] alloc_ptr_bus;
  logic [    NUM_STREAMS*PTR_W-1:0] commit_ptr_bus;

  // Ports added to the engine later are left free
  tcb_order #(
      .NUM_WT(NUM_WT),
      .NUM_STREAMS(NUM_STREAMS),
      .RING_ENTRIES(RING_ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_app_valid(s_app_valid),
      .s_app_stream(s_app_stream),
      .s_app_idx(s_app_idx),
      .ring_space(ring_space),
      .oldest_vec(oldest_vec),
      .pass_vec(pass_vec),
      .fence_vec(fence_vec),
      .issue_vec(issue_vec),
      .issue_adv_vec(issue_adv_vec),
      .ordered_mode(ordered_mode),
      .s_ctx_wr_valid(s_ctx_wr_valid),
      .s_ctx_wr_stream(s_ctx_wr_stream),
      .s_ctx_wr_base(s_ctx_wr_base),
      .s_ctx_wr_size_log2(s_ctx_wr_size_log2),
      .s_ctx_wr_ignored(s_ctx_wr_ignored),
      .ctx_rd_stream(ctx_rd_stream),
      .ctx_rd_base(ctx_rd_base),
      .ctx_rd_size_log2(ctx_rd_size_log2),
      .stream_busy(stream_busy),
      .alloc_ptr_bus(alloc_ptr_bus),
      .commit_ptr_bus(commit_ptr_bus)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!rst_n);

  // Ring entries of every tracker, as the bound invariant checker follows them
  logic [NUM_WT-1:0] watch_live;
  logic [NUM_WT-1:0][SIDX_W-1:0] watch_stream;
  logic [NUM_WT-1:0][PTR_W-1:0] watch_pos;

  always_comb begin
    for (int t = 0; t < NUM_WT; t++) begin
      watch_live[t] = dut.u_tcb_order_inv_chk.watch_live[t];
      watch_stream[t] = dut.u_tcb_order_inv_chk.watch_stream[t];
      watch_pos[t] = dut.u_tcb_order_inv_chk.watch_pos[t];
    end
  end

  // Environment: the tracker array appends a tracker only while it has no
  // live entry, to a ring with space, and software gives each ring a region
  // of its own
  always_comb begin
    if (started && rst_n && s_app_valid) begin
      assume (s_app_stream < NUM_STREAMS);
      assume (ring_space[s_app_stream]);
      assume (!watch_live[s_app_idx]);
      assume (!dut.u_tcb_order_inv_chk.app_clash);
    end
  end

  // Pointers
  logic [NUM_STREAMS-1:0][PTR_W-1:0] alloc_ptr;
  logic [NUM_STREAMS-1:0][PTR_W-1:0] commit_ptr;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      alloc_ptr[s]  = alloc_ptr_bus[s*PTR_W+:PTR_W];
      commit_ptr[s] = commit_ptr_bus[s*PTR_W+:PTR_W];
    end
  end

  // Position of each tracker's entry
  logic [NUM_WT-1:0] at_commit;
  logic [NUM_WT-1:0][PTR_W-1:0] distance;

  always_comb begin
    for (int t = 0; t < NUM_WT; t++) begin
      distance[t]  = watch_pos[t] - commit_ptr[watch_stream[t]];
      at_commit[t] = watch_live[t] && distance[t] == '0;
    end
  end

  for (genvar t = 0; t < NUM_WT; t++) begin : gen_commit
    logic stay_q;

    always_ff @(posedge clk) stay_q <= rst_n && at_commit[t] && !fence_vec[t];

    always_comb begin
      if (started && rst_n) begin
        // The oldest flag and the fence name a tracker only while its own
        // entry is at the commit pointer, never from a stale entry
        a_oldest_own_entry : assert (!oldest_vec[t] || at_commit[t]);
        a_fence_own_entry : assert (!fence_vec[t] || at_commit[t]);

        // A live entry stays between the commit and allocate pointers, so
        // the commit pointer never skips it
        a_entry_held :
        assert (!watch_live[t] ||
                distance[t] < PTR_W'(alloc_ptr[watch_stream[t]] - commit_ptr[watch_stream[t]]));
        a_no_skip : assert (!stay_q || at_commit[t]);

        // Within a stream, entries pass in allocation order
        for (int u = 0; u < NUM_WT; u++) begin
          if (u != t && watch_live[t] && watch_live[u] && watch_stream[t] == watch_stream[u] &&
              distance[u] < distance[t])
            assert (!fence_vec[t]);
        end
      end
    end
  end

  // Per stream
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_stream
    always_comb begin
      if (started && rst_n) begin
        a_space :
        assert (ring_space[s] == (PTR_W'(alloc_ptr[s] - commit_ptr[s]) <
                                  (PTR_W'(1) << dut.u_tcb_order_inv_chk.size_log2[s])));
        a_busy : assert (stream_busy[s] == (alloc_ptr[s] != commit_ptr[s]));
      end
    end
  end

`ifdef TCB_FV_ISSUE
  // Issue offers a live entry once, in allocation order, and in ordered
  // mode only at the commit pointer
  logic [NUM_WT-1:0] watch_issued;

  always_comb begin
    for (int t = 0; t < NUM_WT; t++) watch_issued[t] = dut.u_tcb_order_inv_chk.watch_issued[t];
  end

  for (genvar t = 0; t < NUM_WT; t++) begin : gen_issue
    always_comb begin
      if (started && rst_n) begin
        a_issue_live :
        assert (!issue_vec[t] || (watch_live[t] && !watch_issued[t] &&
                                  (!ordered_mode[watch_stream[t]] || at_commit[t])));
      end
    end

    for (genvar u = 0; u < NUM_WT; u++) begin : gen_older
      if (u != t) begin : gen_pair
        always_comb begin
          if (started && rst_n && watch_live[t] && watch_live[u] &&
              watch_stream[t] == watch_stream[u] && distance[u] < distance[t] && !watch_issued[u])
            a_issue_order : assert (!issue_vec[t]);
        end
      end
    end
  end
`endif

  // Reach the commit events under the environment above. The cover proof
  // runs these from reset, so the induction step of the commit proof is
  // known to hold over states that the assumptions allow.
  logic [NUM_STREAMS-1:0] stream_fence;
  logic [NUM_STREAMS-1:0] stream_fence_q;

  always_comb begin
    stream_fence = '0;
    for (int t = 0; t < NUM_WT; t++) if (fence_vec[t]) stream_fence[watch_stream[t]] = 1'b1;
  end

  always_ff @(posedge clk) stream_fence_q <= rst_n ? stream_fence : '0;

  always_comb begin
    if (started && rst_n) begin
      c_fence : cover (fence_vec != '0);
      c_head_waits : cover (oldest_vec != '0 && fence_vec == '0);
      c_fence_two_streams : cover ($countones(stream_fence) >= 2);
      c_fence_back_to_back : cover ((stream_fence & stream_fence_q) != '0);
      c_tracker_reused : cover (stream_fence[0] && commit_ptr[0] == PTR_W'(NUM_WT + 1));
      c_ring_wrapped :
      cover (stream_fence[0] &&
             commit_ptr[0] == (PTR_W'(1) << dut.u_tcb_order_inv_chk.size_log2[0]) + PTR_W'(1));
      c_fence_after_ctx_write :
      cover (stream_fence[1] && dut.u_tcb_order_inv_chk.size_log2[1] == '0);
    end
  end

  // A context write is applied only while every ring is empty and nothing
  // is appended
  always_comb begin
    if (started && rst_n) begin
      a_ctx_rule :
      assert (s_ctx_wr_ignored == (s_ctx_wr_valid && (stream_busy != '0 || s_app_valid)));
    end
  end
endmodule
