// Ordering engine commit order properties

`include "tcb_defines.vh"

module tcb_order_prop_chk #(
    parameter NUM_WT = 128,
    parameter NUM_STREAMS = 64,
    parameter RING_ENTRIES = 512
) (
    input logic clk,
    input logic rst_n,

    input logic                                   s_app_valid,
    input logic [              `TCB_STREAM_W-1:0] s_app_stream,
    input logic [             $clog2(NUM_WT)-1:0] s_app_idx,
    input logic [               `TCB_CLASS_W-1:0] s_app_class,
    input logic [                NUM_STREAMS-1:0] ring_space,
    input logic [                     NUM_WT-1:0] oldest_vec,
    input logic [                     NUM_WT-1:0] fence_vec,
    input logic [                     NUM_WT-1:0] issue_vec,
    input logic [                     NUM_WT-1:0] issue_adv_vec,
    input logic [                NUM_STREAMS-1:0] ordered_mode,
    input logic                                   s_ctx_wr_valid,
    input logic [              `TCB_STREAM_W-1:0] s_ctx_wr_stream,
    input logic [      `TCB_RING_SIZE_LOG2_W-1:0] s_ctx_wr_size_log2,
    input logic                                   s_ctx_wr_ignored,
    input logic [                NUM_STREAMS-1:0] stream_busy,
    input logic [                NUM_STREAMS-1:0] refill_urgent,
    input logic [NUM_STREAMS*`TCB_RING_PTR_W-1:0] alloc_ptr_bus,
    input logic [NUM_STREAMS*`TCB_RING_PTR_W-1:0] commit_ptr_bus
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam PTR_W = `TCB_RING_PTR_W;
  localparam SIZE_W = `TCB_RING_SIZE_LOG2_W;
  localparam POOL_W = $clog2(RING_ENTRIES);
  localparam MAX_SIZE_LOG2 = (POOL_W < 8) ? POOL_W : 8;
  localparam SHARE = (RING_ENTRIES >= NUM_STREAMS) ? RING_ENTRIES / NUM_STREAMS : 1;
  localparam SHARE_LOG2 = $clog2(SHARE + 1) - 1;
  localparam RESET_SIZE_LOG2 = (SHARE_LOG2 < 3) ? SHARE_LOG2 : 3;
  // One round of the refill arbiter, the request register and the two-cycle
  // refill. While a stream is urgent, a round-robin grant comes at least
  // every fourth grant.
  localparam HEAD_BOUND = NUM_STREAMS + 3;
  localparam URGENT_HEAD_BOUND = 4 * NUM_STREAMS + 3;
  localparam WAIT_W = $clog2(URGENT_HEAD_BOUND + 2);
  localparam SIDX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam [`TCB_STREAM_W:0] STREAM_LIMIT = NUM_STREAMS[`TCB_STREAM_W:0];

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Pointers and ring sizes
  logic [PTR_W-1:0] alloc_ptr[NUM_STREAMS];
  logic [PTR_W-1:0] commit_ptr[NUM_STREAMS];
  logic [PTR_W-1:0] alloc_count[NUM_STREAMS];
  logic [PTR_W-1:0] issue_ptr[NUM_STREAMS];
  logic [PTR_W-1:0] ring_size[NUM_STREAMS];
  logic ctx_apply;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      alloc_ptr[s]  = alloc_ptr_bus[s*PTR_W+:PTR_W];
      commit_ptr[s] = commit_ptr_bus[s*PTR_W+:PTR_W];
    end
    ctx_apply = s_ctx_wr_valid && stream_busy == '0 && !s_app_valid;
  end

  // Follow every tracker from its append to the pass of its entry
  logic watch_live[NUM_WT];
  logic [`TCB_STREAM_W-1:0] watch_stream[NUM_WT];
  logic [PTR_W-1:0] watch_pos[NUM_WT];
  logic watch_issued[NUM_WT];
  logic [WAIT_W-1:0] watch_wait[NUM_WT];
  logic watch_at_commit[NUM_WT];
  logic watch_at_issue[NUM_WT];
  logic watch_latency[NUM_WT];
  logic watch_urgent_seen[NUM_WT];

  // Streams holding a live latency-class entry
  logic [NUM_STREAMS-1:0] latency_held;

  always_comb begin
    latency_held = '0;
    for (int t = 0; t < NUM_WT; t++) begin
      if (watch_live[t] && watch_latency[t] && {1'b0, watch_stream[t]} < STREAM_LIMIT)
        latency_held[watch_stream[t][SIDX_W-1:0]] = 1'b1;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_WT; t++) begin
      watch_at_commit[t] = watch_live[t] && {1'b0, watch_stream[t]} < STREAM_LIMIT &&
          commit_ptr[watch_stream[t][SIDX_W-1:0]] == watch_pos[t];
      watch_at_issue[t] = watch_live[t] && {1'b0, watch_stream[t]} < STREAM_LIMIT &&
          issue_ptr[watch_stream[t][SIDX_W-1:0]] == watch_pos[t];
    end
  end

  // Step the trackers and the issue pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_WT; t++) begin
        watch_live[t] <= 1'b0;
        watch_issued[t] <= 1'b0;
        watch_wait[t] <= '0;
        watch_urgent_seen[t] <= 1'b0;
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        alloc_count[s] <= '0;
        issue_ptr[s]   <= '0;
        ring_size[s]   <= PTR_W'(1) << RESET_SIZE_LOG2;
      end
    end else begin
      for (int t = 0; t < NUM_WT; t++) begin
        if (s_app_valid && s_app_idx == IDX_W'(t)) begin
          watch_live[t] <= 1'b1;
          watch_stream[t] <= s_app_stream;
          watch_pos[t] <= alloc_ptr[s_app_stream[SIDX_W-1:0]];
          watch_issued[t] <= 1'b0;
          watch_latency[t] <= s_app_class == `TCB_CLASS_LATENCY;
        end else begin
          if (fence_vec[t]) watch_live[t] <= 1'b0;
          if (issue_vec[t] && issue_adv_vec[t]) watch_issued[t] <= 1'b1;
        end
        if (!watch_at_commit[t] || oldest_vec[t]) begin
          watch_wait[t] <= '0;
          watch_urgent_seen[t] <= 1'b0;
        end else begin
          if (watch_wait[t] <= WAIT_W'(URGENT_HEAD_BOUND)) watch_wait[t] <= watch_wait[t] + 1'b1;
          if (|latency_held) watch_urgent_seen[t] <= 1'b1;
        end

        // Move the issue pointer past an entry that is taken, or that the
        // commit pointer passes while the issue pointer is on it
        if (watch_at_issue[t] && ((issue_vec[t] && issue_adv_vec[t]) || fence_vec[t])) begin
          issue_ptr[watch_stream[t][SIDX_W-1:0]] <= issue_ptr[watch_stream[t][SIDX_W-1:0]] + 1'b1;
        end
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (s_app_valid && s_app_stream == `TCB_STREAM_W'(s))
          alloc_count[s] <= alloc_count[s] + 1'b1;
      end
      if (ctx_apply && {1'b0, s_ctx_wr_stream} < STREAM_LIMIT) begin
        alloc_count[s_ctx_wr_stream[SIDX_W-1:0]] <= '0;
        issue_ptr[s_ctx_wr_stream[SIDX_W-1:0]] <= '0;
        ring_size[s_ctx_wr_stream[SIDX_W-1:0]] <= PTR_W'(1) << ((s_ctx_wr_size_log2 > SIZE_W'(MAX_SIZE_LOG2)) ?
            SIZE_W'(MAX_SIZE_LOG2) : s_ctx_wr_size_log2);
      end
    end
  end

  // A tracker is appended only while none of its entries is live, so a
  // tracker index is never in two live ring entries
  a_append_free :
  assert property (s_app_valid |-> {1'b0, s_app_stream} < STREAM_LIMIT && !watch_live[s_app_idx]);

  // Per tracker
  genvar t;
  generate
    for (t = 0; t < NUM_WT; t = t + 1) begin : gen_tracker
      // The oldest flag and the fence name a tracker only while its own
      // entry is at the commit pointer, never from a stale entry
      a_oldest_own_entry :
      assert property (oldest_vec[t] |-> watch_at_commit[t]);
      a_fence_own_entry :
      assert property (fence_vec[t] |-> watch_at_commit[t]);

      // A live entry stays between the commit and allocate pointers, and the
      // commit pointer leaves it only with its fence
      a_entry_held :
      assert property (watch_live[t] |->
          PTR_W'(watch_pos[t] - commit_ptr[watch_stream[t][SIDX_W-1:0]]) <
          PTR_W'(alloc_ptr[watch_stream[t][SIDX_W-1:0]] - commit_ptr[watch_stream[t][SIDX_W-1:0]]));
      a_no_skip :
      assert property (watch_at_commit[t] && !fence_vec[t] |=> watch_at_commit[t]);

      // The entry at the commit pointer is shown as oldest within the bound,
      // which is longer while some stream is urgent
      a_oldest_bound :
      assert property (watch_wait[t] <= WAIT_W'(
          (watch_urgent_seen[t] || (|latency_held)) ? URGENT_HEAD_BOUND : HEAD_BOUND));

      // Issue offers the entry at the issue pointer, once, and in ordered mode
      // only at the commit pointer
      a_issue_in_order :
      assert property (issue_vec[t] |-> watch_at_issue[t] && !watch_issued[t] &&
          (!ordered_mode[watch_stream[t][SIDX_W-1:0]] || watch_at_commit[t]));
    end
  endgenerate

  // Per stream
  genvar s;
  generate
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin : gen_stream
      a_alloc_ptr :
      assert property (alloc_ptr[s] == alloc_count[s]);
      a_space :
      assert property (ring_space[s] == (PTR_W'(alloc_ptr[s] - commit_ptr[s]) < ring_size[s]));
      a_busy :
      assert property (stream_busy[s] == (alloc_ptr[s] != commit_ptr[s]));

      // Urgent exactly while a latency-class entry is between the pointers
      a_urgent :
      assert property (refill_urgent[s] == latency_held[s]);
    end
  endgenerate

  // A context write is applied only while every ring is empty
  a_ctx_rule :
  assert property (s_ctx_wr_ignored == (s_ctx_wr_valid && !ctx_apply));

endmodule

bind tcb_order tcb_order_prop_chk #(
    .NUM_WT(NUM_WT),
    .NUM_STREAMS(NUM_STREAMS),
    .RING_ENTRIES(RING_ENTRIES)
) u_tcb_order_prop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_app_valid(s_app_valid),
    .s_app_stream(s_app_stream),
    .s_app_idx(s_app_idx),
    .s_app_class(s_app_class),
    .ring_space(ring_space),
    .oldest_vec(oldest_vec),
    .fence_vec(fence_vec),
    .issue_vec(issue_vec),
    .issue_adv_vec(issue_adv_vec),
    .ordered_mode(ordered_mode),
    .s_ctx_wr_valid(s_ctx_wr_valid),
    .s_ctx_wr_stream(s_ctx_wr_stream),
    .s_ctx_wr_size_log2(s_ctx_wr_size_log2),
    .s_ctx_wr_ignored(s_ctx_wr_ignored),
    .stream_busy(stream_busy),
    .refill_urgent(refill_urgent),
    .alloc_ptr_bus(alloc_ptr_bus),
    .commit_ptr_bus(commit_ptr_bus)
);
