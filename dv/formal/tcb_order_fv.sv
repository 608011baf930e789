// Ordering engine commit order proof

`include "tcb_defines.vh"

module tcb_order_fv #(
    parameter NUM_WT = 4,
    parameter NUM_STREAMS = 4,
    parameter RING_ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                             s_app_valid,
    input logic [        `TCB_STREAM_W-1:0] s_app_stream,
    input logic [       $clog2(NUM_WT)-1:0] s_app_idx,
    input logic [         `TCB_CLASS_W-1:0] s_app_class,
    input logic [               NUM_WT-1:0] pass_vec,
    input logic [               NUM_WT-1:0] issue_adv_vec,
    input logic [          NUM_STREAMS-1:0] ordered_mode,
    input logic                             s_ctx_wr_valid,
    input logic [        `TCB_STREAM_W-1:0] s_ctx_wr_stream,
    input logic [ $clog2(RING_ENTRIES)-1:0] s_ctx_wr_base,
    input logic [`TCB_RING_SIZE_LOG2_W-1:0] s_ctx_wr_size_log2,
    input logic [        `TCB_STREAM_W-1:0] ctx_rd_stream,

    // Two trackers to watch, held for the whole run
    input logic [$clog2(NUM_WT)-1:0] watch_older,
    input logic [$clog2(NUM_WT)-1:0] watch_younger
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam POOL_W = $clog2(RING_ENTRIES);
  localparam PTR_W = `TCB_RING_PTR_W;
  localparam SIZE_W = `TCB_RING_SIZE_LOG2_W;

  localparam SHARE = RING_ENTRIES / NUM_STREAMS;
  localparam SHARE_LOG2 = $clog2(SHARE);
  localparam SPAN_W = SHARE_LOG2 + 1;
  localparam STREAM_IDX_W = $clog2(NUM_STREAMS);
  // One round of the refill arbiter, the request register and the two-cycle
  // refill. Once a latency-class write has been appended, a round-robin grant
  // comes at least every fourth grant.
  localparam HEAD_BOUND = NUM_STREAMS + 3;
  localparam URGENT_HEAD_BOUND = 4 * NUM_STREAMS + 3;
  localparam WAIT_W = $clog2(URGENT_HEAD_BOUND + 2);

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
      .s_app_class(s_app_class),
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

  // Hold the watched trackers
  logic [IDX_W-1:0] watch_older_q;
  logic [IDX_W-1:0] watch_younger_q;

  always_ff @(posedge clk) begin
    watch_older_q   <= watch_older;
    watch_younger_q <= watch_younger;
  end

  always_comb begin
    assume (watch_older != watch_younger);
    if (started) assume (watch_older == watch_older_q && watch_younger == watch_younger_q);
  end

  // Pointers and ring sizes as the specification gives them
  logic [NUM_STREAMS-1:0][PTR_W-1:0] alloc_ptr;
  logic [NUM_STREAMS-1:0][PTR_W-1:0] commit_ptr;
  logic [NUM_STREAMS-1:0][PTR_W-1:0] alloc_q;
  logic [NUM_STREAMS-1:0][SPAN_W-1:0] size_q;
  logic [NUM_STREAMS-1:0] app_hit;
  logic ctx_apply;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      alloc_ptr[s] = alloc_ptr_bus[s*PTR_W+:PTR_W];
      commit_ptr[s] = commit_ptr_bus[s*PTR_W+:PTR_W];
      app_hit[s] = s_app_valid && s_app_stream == s;
    end
    ctx_apply = s_ctx_wr_valid && stream_busy == '0 && !s_app_valid;
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!rst_n) begin
        alloc_q[s] <= '0;
        size_q[s]  <= SPAN_W'(SHARE);
      end else if (ctx_apply && s_ctx_wr_stream == s) begin
        alloc_q[s] <= '0;
        size_q[s]  <= SPAN_W'(1) << s_ctx_wr_size_log2;
      end else if (app_hit[s]) begin
        alloc_q[s] <= alloc_q[s] + 1'b1;
      end
    end
  end

  // Follow each watched tracker from its append to the pass of its entry
  logic [1:0][IDX_W-1:0] watch;
  logic [1:0] watch_live_q;
  logic [1:0][`TCB_STREAM_W-1:0] watch_stream_q;
  logic [1:0][PTR_W-1:0] watch_pos_q;
  logic [1:0] watch_issued_q;
  logic [1:0][WAIT_W-1:0] watch_wait_q;
  logic [1:0] watch_stay_q;
  logic [1:0][PTR_W-1:0] watch_commit;
  logic [1:0][PTR_W-1:0] watch_alloc;
  logic [1:0] watch_at_commit;
  logic [1:0] watch_appended;

  always_comb begin
    watch[0] = watch_older;
    watch[1] = watch_younger;
    for (int w = 0; w < 2; w++) begin
      watch_commit[w] = commit_ptr[watch_stream_q[w][STREAM_IDX_W-1:0]];
      watch_alloc[w] = alloc_ptr[watch_stream_q[w][STREAM_IDX_W-1:0]];
      watch_at_commit[w] = watch_live_q[w] && watch_commit[w] == watch_pos_q[w];
      watch_appended[w] = s_app_valid && s_app_idx == watch[w];
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < 2; w++) begin
      if (!rst_n) begin
        watch_live_q[w] <= 1'b0;
      end else if (watch_appended[w]) begin
        watch_live_q[w] <= 1'b1;
        watch_stream_q[w] <= s_app_stream;
        watch_pos_q[w] <= alloc_ptr[s_app_stream[STREAM_IDX_W-1:0]];
        watch_issued_q[w] <= 1'b0;
      end else begin
        if (fence_vec[watch[w]]) watch_live_q[w] <= 1'b0;
        if (issue_vec[watch[w]] && issue_adv_vec[watch[w]]) watch_issued_q[w] <= 1'b1;
      end
      if (!rst_n || !watch_at_commit[w] || oldest_vec[watch[w]]) watch_wait_q[w] <= '0;
      else if (watch_wait_q[w] <= URGENT_HEAD_BOUND) watch_wait_q[w] <= watch_wait_q[w] + 1'b1;
      watch_stay_q[w] <= rst_n && watch_at_commit[w] && !fence_vec[watch[w]];
    end
  end

  // Any latency-class append since reset, which lets streams be urgent
  logic latency_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) latency_seen_q <= 1'b0;
    else if (s_app_valid && s_app_class == `TCB_CLASS_LATENCY) latency_seen_q <= 1'b1;
  end

  // Environment: the tracker array appends only free trackers to a ring
  // with space, and software keeps every ring inside its own share
  always_comb begin
    if (started && rst_n) begin
      if (s_app_valid) begin
        assume (s_app_stream < NUM_STREAMS);
        assume (ring_space[s_app_stream]);
        if (s_app_idx == watch_older) assume (!watch_live_q[0]);
        if (s_app_idx == watch_younger) assume (!watch_live_q[1]);
      end
      if (s_ctx_wr_valid && s_ctx_wr_stream < NUM_STREAMS) begin
        assume (s_ctx_wr_size_log2 <= SHARE_LOG2);
        assume (s_ctx_wr_base[POOL_W-1:SHARE_LOG2] == s_ctx_wr_stream[POOL_W-SHARE_LOG2-1:0]);
        assume ({1'b0, s_ctx_wr_base[SHARE_LOG2-1:0]} + (SPAN_W'(1) << s_ctx_wr_size_log2) <=
                SPAN_W'(SHARE));
      end
    end
  end

  // Order of the two watched entries when they share a stream
  logic both_live;
  logic older_first;

  always_comb begin
    both_live   = watch_live_q[0] && watch_live_q[1] && watch_stream_q[0] == watch_stream_q[1];
    older_first = (watch_pos_q[0] - watch_commit[0]) < (watch_pos_q[1] - watch_commit[0]);
  end

  // Per watched tracker
  for (genvar w = 0; w < 2; w++) begin : gen_watch
    always_comb begin
      if (started && rst_n) begin
`ifdef TCB_FV_BOUND
        // The entry at the commit pointer is shown as oldest within the bound
        a_oldest_bound :
        assert (watch_wait_q[w] <= (latency_seen_q ? URGENT_HEAD_BOUND : HEAD_BOUND));
`elsif TCB_FV_ISSUE
        // Issue offers a live entry once, and in ordered mode only at the
        // commit pointer
        a_issue_live :
        assert (!issue_vec[watch[w]] || (watch_live_q[w] && !watch_issued_q[w] &&
            (!ordered_mode[watch_stream_q[w][STREAM_IDX_W-1:0]] || watch_at_commit[w])));
`else
        // The oldest flag and the fence name a tracker only while its own
        // entry is at the commit pointer, never from a stale entry
        a_oldest_own_entry : assert (!oldest_vec[watch[w]] || watch_at_commit[w]);
        a_fence_own_entry : assert (!fence_vec[watch[w]] || watch_at_commit[w]);

        // A live entry stays between the commit and allocate pointers, so
        // the commit pointer never skips it
        a_entry_held :
        assert (!watch_live_q[w] ||
                (watch_pos_q[w] - watch_commit[w]) < (watch_alloc[w] - watch_commit[w]));
        a_no_skip : assert (!watch_stay_q[w] || watch_at_commit[w]);
`endif
      end
    end
  end

`ifdef TCB_FV_ISSUE
  always_comb begin
    if (started && rst_n) begin
      // Within a stream, entries are offered for issue in allocation order
      a_issue_order :
      assert (!(both_live && older_first && !watch_issued_q[0] && issue_vec[watch_younger]));
    end
  end
`elsif TCB_FV_BOUND
`else
  // Per stream
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_stream
    always_comb begin
      if (started && rst_n) begin
        a_alloc_ptr : assert (alloc_ptr[s] == alloc_q[s]);
        a_space : assert (ring_space[s] == ((alloc_ptr[s] - commit_ptr[s]) < PTR_W'(size_q[s])));
        a_busy : assert (stream_busy[s] == (alloc_ptr[s] != commit_ptr[s]));
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      // Within a stream, entries pass in allocation order
      a_commit_order : assert (!(both_live && older_first && fence_vec[watch_younger]));

      // A context write is applied only while every ring is empty
      a_ctx_rule : assert (s_ctx_wr_ignored == (s_ctx_wr_valid && !ctx_apply));
    end
  end
`endif

endmodule
