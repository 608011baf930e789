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
`ifdef TCB_FV_BOUND_COVER
    input logic [$clog2(NUM_WT)-1:0] watch_younger,

    // Schedule of the cover, held for the whole run
    input logic [1:0] schedule
`else
    input logic [$clog2(NUM_WT)-1:0] watch_younger
`endif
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
  // Helper invariants, proved together with the head bound by induction
  localparam LAT_W = $clog2(NUM_WT + 1);
  localparam URGENT_RUN = 3;
  localparam TURN = URGENT_RUN + 1;

  // Tap the stream contexts, the commit refill arbiter and the ring pool
  logic [NUM_STREAMS-1:0][POOL_W-1:0] base;
  logic [NUM_STREAMS-1:0][SIZE_W-1:0] size_log2;
  logic [NUM_STREAMS-1:0][1:0] cmt_count;
  logic [NUM_STREAMS-1:0][2:0][IDX_W:0] cmt_buf;
  logic [NUM_STREAMS-1:0] cmt_land;
  logic [NUM_STREAMS-1:0][PTR_W-1:0] cmt_fetch;
  logic [NUM_STREAMS-1:0] cmt_req;
  logic [NUM_STREAMS-1:0] cmt_grant;
  logic [NUM_STREAMS-1:0][LAT_W-1:0] lat_count;
  logic [NUM_STREAMS-1:0] urgent;
  logic [NUM_STREAMS-1:0] plain_mask;
  logic [1:0] run;
  logic [POOL_W-1:0] cmt_rd_addr;
  logic [RING_ENTRIES-1:0][IDX_W:0] ring;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_tap
    assign base[s] = dut.gen_stream[s].u_stream.base_reg;
    assign size_log2[s] = dut.gen_stream[s].u_stream.size_log2_reg;
    assign cmt_count[s] = dut.gen_stream[s].u_stream.cmt_count_reg;
    assign cmt_buf[s][0] = dut.gen_stream[s].u_stream.cmt_head_reg;
    assign cmt_buf[s][1] = dut.gen_stream[s].u_stream.cmt_second_reg;
    assign cmt_buf[s][2] = dut.gen_stream[s].u_stream.cmt_third_reg;
    assign cmt_land[s] = dut.gen_stream[s].u_stream.cmt_land_reg;
    assign cmt_fetch[s] = dut.gen_stream[s].u_stream.cmt_fetch_reg;
    assign lat_count[s] = dut.gen_stream[s].u_stream.lat_count_reg;
    assign urgent[s] = dut.gen_stream[s].u_stream.urgent_reg;
  end

  assign cmt_req = dut.cmt_req;
  assign cmt_grant = dut.cmt_grant;
  assign plain_mask = dut.u_cmt_arb.plain_mask_reg;
  assign run = dut.u_cmt_arb.u_turn.run_reg;
  assign cmt_rd_addr = dut.cmt_rd_addr_reg;

  always_comb begin
    for (int a = 0; a < RING_ENTRIES; a++) ring[a] = dut.u_ring.entry_reg[a];
  end

  // Pool address of a ring position
  function automatic logic [POOL_W-1:0] pool_addr(input logic [POOL_W-1:0] ring_base,
                                                  input logic [SIZE_W-1:0] ring_size_log2,
                                                  input logic [PTR_W-1:0] position);
    logic [POOL_W-1:0] offset_mask;
    offset_mask = ~({POOL_W{1'b1}} << ring_size_log2);
    return POOL_W'(ring_base + (position[POOL_W-1:0] & offset_mask));
  endfunction

  // Count the cycles each refill request has waited for its grant
  logic [NUM_STREAMS-1:0][WAIT_W-1:0] req_age_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!rst_n || !cmt_req[s] || cmt_grant[s]) req_age_q[s] <= '0;
      else if (req_age_q[s] <= URGENT_HEAD_BOUND) req_age_q[s] <= req_age_q[s] + 1'b1;
    end
  end

  // Round-robin grants that may go to other streams first. The plain mask
  // holds the streams above the last round-robin grant, and all or none of
  // them when the next grant starts from stream 0.
  logic [STREAM_IDX_W-1:0] plain_next;
  logic [NUM_STREAMS-1:0][STREAM_IDX_W-1:0] rank;

  always_comb begin
    plain_next = '0;
    for (int s = NUM_STREAMS - 1; s >= 0; s--) if (plain_mask[s]) plain_next = STREAM_IDX_W'(s);
    for (int s = 0; s < NUM_STREAMS; s++) rank[s] = STREAM_IDX_W'(s) - plain_next;
  end

  // Ring measures
  logic [NUM_STREAMS-1:0][PTR_W-1:0] occupancy;
  logic [NUM_STREAMS-1:0][PTR_W-1:0] cmt_ahead;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      occupancy[s] = alloc_ptr[s] - commit_ptr[s];
      cmt_ahead[s] = cmt_fetch[s] - commit_ptr[s];
    end
  end

  // Copy the class of every appended entry, and count the latency-class
  // entries each stream holds
  logic [RING_ENTRIES-1:0] class_latency_q;
  logic [STREAM_IDX_W-1:0] app_stream;
  logic [NUM_STREAMS-1:0][LAT_W-1:0] latency_entries;
  logic [NUM_STREAMS-1:0] latency_held;

  assign app_stream = s_app_stream[STREAM_IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (s_app_valid && s_app_stream < NUM_STREAMS) begin
      class_latency_q[pool_addr(base[app_stream], size_log2[app_stream], alloc_ptr[app_stream])] <=
          s_app_class == `TCB_CLASS_LATENCY;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      latency_entries[s] = '0;
      latency_held[s] = 1'b0;
      for (int d = 0; d < SHARE; d++) begin
        if (PTR_W'(d) < occupancy[s] && class_latency_q[pool_addr(
                base[s], size_log2[s], commit_ptr[s]+PTR_W'(d)
            )]) begin
          latency_entries[s] = latency_entries[s] + 1'b1;
          latency_held[s] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      a_plain_mask : assert ((NUM_STREAMS'(plain_mask << 1) & ~plain_mask) == '0);
    end
  end

  // Per stream: ring region, commit head buffer, urgency and refill wait
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_stream
    always_comb begin
      if (started && rst_n) begin
        a_ring_share :
        assert (size_log2[s] <= SIZE_W'(SHARE_LOG2) &&
                base[s][POOL_W-1:SHARE_LOG2] == (POOL_W - SHARE_LOG2)'(s) &&
                {1'b0, base[s][SHARE_LOG2-1:0]} + (SPAN_W'(1) << size_log2[s]) <= SPAN_W'(SHARE));
        a_occupancy : assert (occupancy[s] <= (PTR_W'(1) << size_log2[s]));
        a_space : assert (ring_space[s] == (occupancy[s] < (PTR_W'(1) << size_log2[s])));
        a_cmt_fetch : assert (cmt_ahead[s] <= occupancy[s]);
        a_cmt_count : assert (PTR_W'(cmt_count[s]) + PTR_W'(cmt_land[s]) == cmt_ahead[s]);
        a_cmt_room : assert (cmt_ahead[s] <= PTR_W'(3));
        a_cmt_req :
        assert (cmt_req[s] == (cmt_ahead[s] != occupancy[s] && cmt_count[s] != 2'd3 &&
                               !(cmt_count[s] == 2'd2 && cmt_land[s])));
        a_cmt_land_addr :
        assert (!cmt_land[s] || cmt_rd_addr == pool_addr(
            base[s], size_log2[s], cmt_fetch[s] - 1'b1
        ));
        // A request rises with an entry landing or two buffered, so an
        // empty buffer has waited at least two cycles for its grant
        a_req_fresh :
        assert (!cmt_req[s] || req_age_q[s] >= WAIT_W'(2) || cmt_land[s] ||
                cmt_count[s] >= (req_age_q[s] == '0 ? 2'd2 : 2'd1));
        a_no_urgent : assert (latency_seen_q || (lat_count[s] == '0 && !urgent[s]));
        a_lat_count : assert (lat_count[s] == latency_entries[s]);
        a_urgent_count : assert (urgent[s] == (lat_count[s] != '0));

        // A round-robin grant comes at least every TURN grants, and at most
        // rank[s] round-robin grants go to other streams first
        a_req_turn :
        assert (!cmt_req[s] || int'(req_age_q[s]) + TURN * int'(rank[s]) <=
                TURN * (NUM_STREAMS - 1) + int'(run));
        a_req_plain :
        assert (latency_seen_q || !cmt_req[s] ||
                int'(req_age_q[s]) + int'(rank[s]) <= NUM_STREAMS - 1);
      end
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_buf
    for (genvar b = 0; b < 3; b++) begin : gen_slot
      always_comb begin
        if (started && rst_n) begin
          a_cmt_buf :
          assert (cmt_count[s] <= 2'(b) || cmt_buf[s][b] == ring[pool_addr(
              base[s], size_log2[s], commit_ptr[s]+PTR_W'(b)
          )]);
        end
      end
    end
  end

  // Entries appended before any latency-class write are plain, and the
  // class copy matches the latency bit of every entry in a window
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_window
    for (genvar d = 0; d < SHARE; d++) begin : gen_position
      always_comb begin
        if (started && rst_n) begin
          a_window_plain :
          assert (latency_seen_q || PTR_W'(d) >= occupancy[s] || !ring[pool_addr(
              base[s], size_log2[s], commit_ptr[s]+PTR_W'(d)
          )][IDX_W]);
          a_class_copy :
          assert (PTR_W'(d) >= occupancy[s] || class_latency_q[pool_addr(
              base[s], size_log2[s], commit_ptr[s]+PTR_W'(d)
          )] == ring[pool_addr(
              base[s], size_log2[s], commit_ptr[s]+PTR_W'(d)
          )][IDX_W]);
        end
      end
    end
  end

  // Note any cycle of the wait in which a stream holds a latency-class entry
  logic [1:0] urgent_seen_q;

  always_ff @(posedge clk) begin
    for (int w = 0; w < 2; w++) begin
      if (!rst_n || !watch_at_commit[w] || oldest_vec[watch[w]]) urgent_seen_q[w] <= 1'b0;
      else if (latency_held != '0) urgent_seen_q[w] <= 1'b1;
    end
  end

  // Per watched tracker: its ring entry, and its wait against the request
  for (genvar w = 0; w < 2; w++) begin : gen_watch_inv
    logic [STREAM_IDX_W-1:0] stream;
    logic empty;
    logic urgent_wait;

    assign urgent_wait = urgent_seen_q[w] || latency_held != '0;
    assign stream = watch_stream_q[w][STREAM_IDX_W-1:0];
    assign empty = watch_at_commit[w] && cmt_count[stream] == 2'd0;

    always_comb begin
      if (started && rst_n) begin
        a_watch_held :
        assert (!watch_live_q[w] || (watch_pos_q[w] - watch_commit[w]) < occupancy[stream]);
        a_watch_entry :
        assert (!watch_live_q[w] || ring[pool_addr(
            base[stream], size_log2[stream], watch_pos_q[w]
        )][IDX_W-1:0] == watch[w]);
        a_wait_idle : assert (watch_at_commit[w] || watch_wait_q[w] == '0);
        a_wait_fetch :
        assert (!empty || cmt_land[stream] ||
                (cmt_req[stream] && int'(watch_wait_q[w]) + 2 <= int'(req_age_q[stream])));
        a_wait_land :
        assert (!empty || !cmt_land[stream] ||
                int'(watch_wait_q[w]) < (latency_seen_q ? TURN * NUM_STREAMS - 1 : NUM_STREAMS - 1));
        a_wait_most :
        assert (int'(watch_wait_q[w]) < (latency_seen_q ? TURN * NUM_STREAMS : NUM_STREAMS));

        // Without a latency-class entry held during the wait, every grant is
        // a round-robin grant
        a_wait_turn :
        assert (!empty || cmt_land[stream] || urgent_seen_q[w] ||
                int'(watch_wait_q[w]) + int'(rank[stream]) <= NUM_STREAMS - 1);
        a_wait_land_plain :
        assert (!empty || !cmt_land[stream] || urgent_seen_q[w] ||
                int'(watch_wait_q[w]) <= NUM_STREAMS);
        a_wait_most_plain : assert (urgent_seen_q[w] || int'(watch_wait_q[w]) <= NUM_STREAMS + 1);

        // Show the entry as oldest within the bound of the refill rules,
        // the shorter one in a wait without a latency-class entry held
        a_oldest_urgent_bound :
        assert (watch_wait_q[w] <= (urgent_wait ? URGENT_HEAD_BOUND : HEAD_BOUND));
      end
    end
  end

`ifdef TCB_FV_BOUND_COVER
  // Reach the longest waits that the helper invariants allow, at 4 trackers,
  // 4 streams and 8-entry rings. The inputs follow a fixed schedule, because
  // a free search does not reach these depths in reasonable time.
  localparam [1:0] SCHEDULE_PLAIN = 2'd0;
  localparam [1:0] SCHEDULE_DRAINED = 2'd1;
  localparam [1:0] SCHEDULE_URGENT = 2'd2;

  logic [1:0] schedule_q;
  logic [7:0] step_q = 8'd0;
  logic [7:0] fill_last;
  logic pass_turn;
  logic urgent_run;

  always_ff @(posedge clk) begin
    schedule_q <= schedule;
    if (step_q != 8'hff) step_q <= step_q + 1'b1;
  end

  assign urgent_run = schedule == SCHEDULE_URGENT;
  assign fill_last  = urgent_run ? 8'd19 : (schedule == SCHEDULE_DRAINED) ? 8'd18 : 8'd16;
  assign pass_turn  = step_q > fill_last && step_q <= fill_last + 8'd3;

  always_comb begin
    assume (schedule <= SCHEDULE_URGENT);
    if (started) assume (schedule == schedule_q);
    assume (rst_n == (step_q != 8'd0));
    assume (!s_ctx_wr_valid);
    assume (watch_older == IDX_W'(0) && watch_younger == IDX_W'(1));

    // Fill streams 1 to 3 with three buffered entries and one more each,
    // the watched tracker last
    if (step_q >= 8'd1 && step_q <= 8'd12) begin
      assume (s_app_valid && s_app_class == 2'd0);
      assume (s_app_stream == `TCB_STREAM_W'((step_q + 8'd3) / 8'd4));
      assume (s_app_idx == ((step_q == 8'd12) ? IDX_W'(0) : IDX_W'(2)));
    end

    // Fill stream 0 the same way, or with three latency-class entries
    // buffered and three plain ones, or with seven latency-class entries.
    // The harness lets unwatched trackers be appended again while live, and
    // an eighth would wrap the stream's 3-bit latency count.
    if (step_q >= 8'd13 && step_q <= fill_last) begin
      assume (s_app_valid && s_app_stream == '0);
      assume (s_app_idx == (urgent_run ? IDX_W'(3) : IDX_W'(2)));
      if (schedule == SCHEDULE_PLAIN) assume (s_app_class == 2'd0);
      if (schedule == SCHEDULE_DRAINED) assume (s_app_class == ((step_q <= 8'd15) ? 2'd3 : 2'd0));
      if (urgent_run) assume (s_app_class == 2'd3);
    end

    // Pass three heads of every stream, so that all four request together
    // and stream 3 waits for the other three
    assume (pass_vec[2:0] == (pass_turn ? 3'b100 : 3'b000));

    // Keep stream 0 urgent and requesting in the urgent case, so it takes
    // every urgent turn and the first round-robin turn
    if (step_q > fill_last) begin
      assume (s_app_valid == (urgent_run && occupancy[0] < PTR_W'(7)));
      if (s_app_valid) assume (s_app_stream == '0 && s_app_idx == IDX_W'(3) && s_app_class == 2'd3);
    end
    assume (pass_vec[3] == (urgent_run && step_q > fill_last));
  end

  always_comb begin
    if (started && rst_n) begin
      c_wait_plain : cover (!latency_seen_q && int'(watch_wait_q[0]) == NUM_STREAMS - 1);
      c_wait_drained :
      cover (latency_seen_q && !urgent_seen_q[0] && latency_held == '0 &&
             int'(watch_wait_q[0]) == NUM_STREAMS + 1);
      c_wait_urgent : cover (int'(watch_wait_q[0]) == TURN * NUM_STREAMS - 1);
    end
  end
`endif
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
