// Ordering engine state invariants

`include "tcb_defines.vh"

module tcb_order_inv_chk #(
    parameter NUM_WT = 128,
    parameter NUM_STREAMS = 64,
    parameter RING_ENTRIES = 512
) (
    input logic clk,
    input logic rst_n,

    input logic                            s_app_valid,
    input logic [       `TCB_STREAM_W-1:0] s_app_stream,
    input logic [      $clog2(NUM_WT)-1:0] s_app_idx,
    input logic [              NUM_WT-1:0] oldest_vec,
    input logic [              NUM_WT-1:0] fence_vec,
    input logic [              NUM_WT-1:0] issue_vec,
    input logic [              NUM_WT-1:0] issue_adv_vec,
    input logic [$clog2(RING_ENTRIES)-1:0] cmt_rd_addr_reg,
    input logic [$clog2(RING_ENTRIES)-1:0] iss_rd_addr_reg
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam POOL_W = $clog2(RING_ENTRIES);
  localparam PTR_W = `TCB_RING_PTR_W;
  localparam SIZE_W = `TCB_RING_SIZE_LOG2_W;
  localparam MAX_SIZE_LOG2 = (POOL_W < 8) ? POOL_W : 8;
  localparam MAX_SIZE = 1 << MAX_SIZE_LOG2;
  localparam WINDOW_MAX = (NUM_WT < MAX_SIZE) ? NUM_WT : MAX_SIZE;
  localparam SIDX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam [`TCB_STREAM_W:0] STREAM_LIMIT = NUM_STREAMS[`TCB_STREAM_W:0];

  // Stream state from the stream contexts
  logic [NUM_STREAMS-1:0][POOL_W-1:0] base;
  logic [NUM_STREAMS-1:0][SIZE_W-1:0] size_log2;
  logic [NUM_STREAMS-1:0][PTR_W-1:0] alloc_ptr;
  logic [NUM_STREAMS-1:0][PTR_W-1:0] issue_ptr;
  logic [NUM_STREAMS-1:0][PTR_W-1:0] commit_ptr;
  logic [NUM_STREAMS-1:0][1:0] cmt_count;
  logic [NUM_STREAMS-1:0][2:0][IDX_W-1:0] cmt_buf;
  logic [NUM_STREAMS-1:0] cmt_land;
  logic [NUM_STREAMS-1:0][PTR_W-1:0] cmt_fetch;
  logic [NUM_STREAMS-1:0] cmt_req;
  logic [NUM_STREAMS-1:0][1:0] iss_count;
  logic [NUM_STREAMS-1:0][2:0][IDX_W-1:0] iss_buf;
  logic [NUM_STREAMS-1:0] iss_land;
  logic [NUM_STREAMS-1:0][PTR_W-1:0] iss_fetch;
  logic [NUM_STREAMS-1:0] iss_req;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_tap
    assign base[s] = gen_stream[s].u_stream.base_reg;
    assign size_log2[s] = gen_stream[s].u_stream.size_log2_reg;
    assign alloc_ptr[s] = gen_stream[s].u_stream.alloc_reg;
    assign issue_ptr[s] = gen_stream[s].u_stream.issue_reg;
    assign commit_ptr[s] = gen_stream[s].u_stream.commit_reg;
    assign cmt_count[s] = gen_stream[s].u_stream.cmt_count_reg;
    assign cmt_buf[s][0] = gen_stream[s].u_stream.cmt_head_reg;
    assign cmt_buf[s][1] = gen_stream[s].u_stream.cmt_second_reg;
    assign cmt_buf[s][2] = gen_stream[s].u_stream.cmt_third_reg;
    assign cmt_land[s] = gen_stream[s].u_stream.cmt_land_reg;
    assign cmt_fetch[s] = gen_stream[s].u_stream.cmt_fetch_reg;
    assign cmt_req[s] = gen_stream[s].u_stream.cmt_req_reg;
    assign iss_count[s] = gen_stream[s].u_stream.iss_count_reg;
    assign iss_buf[s][0] = gen_stream[s].u_stream.iss_head_reg;
    assign iss_buf[s][1] = gen_stream[s].u_stream.iss_second_reg;
    assign iss_buf[s][2] = gen_stream[s].u_stream.iss_third_reg;
    assign iss_land[s] = gen_stream[s].u_stream.iss_land_reg;
    assign iss_fetch[s] = gen_stream[s].u_stream.iss_fetch_reg;
    assign iss_req[s] = gen_stream[s].u_stream.iss_req_reg;
  end

  // Ring pool contents
  logic [RING_ENTRIES-1:0][IDX_W-1:0] ring;

  always_comb begin
    for (int a = 0; a < RING_ENTRIES; a++) ring[a] = u_ring.entry_reg[a];
  end

  // Pool address of a ring position
  function automatic logic [POOL_W-1:0] pool_addr(input logic [POOL_W-1:0] ring_base,
                                                  input logic [SIZE_W-1:0] ring_size_log2,
                                                  input logic [PTR_W-1:0] position);
    logic [POOL_W-1:0] offset_mask;
    offset_mask = ~({POOL_W{1'b1}} << ring_size_log2);
    return POOL_W'(ring_base + (position[POOL_W-1:0] & offset_mask));
  endfunction

  // Follow every tracker from its append to the pass of its entry
  logic [NUM_WT-1:0] watch_live;
  logic [NUM_WT-1:0][SIDX_W-1:0] watch_stream;
  logic [NUM_WT-1:0][PTR_W-1:0] watch_pos;
  logic [NUM_WT-1:0] watch_issued;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_WT; t++) begin
      if (!rst_n) begin
        watch_live[t]   <= 1'b0;
        watch_issued[t] <= 1'b0;
      end else if (s_app_valid && s_app_idx == IDX_W'(t)) begin
        watch_live[t]   <= 1'b1;
        watch_stream[t] <= s_app_stream[SIDX_W-1:0];
        watch_pos[t]    <= alloc_ptr[s_app_stream[SIDX_W-1:0]];
        watch_issued[t] <= 1'b0;
      end else begin
        if (fence_vec[t]) watch_live[t] <= 1'b0;
        if (issue_vec[t] && issue_adv_vec[t]) watch_issued[t] <= 1'b1;
      end
    end
  end

  // Distance of a live entry from the commit pointer, and its pool address
  logic [NUM_WT-1:0][ PTR_W-1:0] watch_dist;
  logic [NUM_WT-1:0][ PTR_W-1:0] watch_issue_dist;
  logic [NUM_WT-1:0][POOL_W-1:0] watch_addr;

  always_comb begin
    for (int t = 0; t < NUM_WT; t++) begin
      watch_dist[t] = PTR_W'(watch_pos[t] - commit_ptr[watch_stream[t]]);
      watch_issue_dist[t] = PTR_W'(issue_ptr[watch_stream[t]] - commit_ptr[watch_stream[t]]);
      watch_addr[t] = pool_addr(base[watch_stream[t]], size_log2[watch_stream[t]], watch_pos[t]);
    end
  end

  // An append lands on a pool entry that no live entry of another stream
  // holds, which the specification asks of software's ring regions
  logic app_clash;

  always_comb begin
    app_clash = 1'b0;
    for (int t = 0; t < NUM_WT; t++) begin
      if (s_app_valid && watch_live[t] && watch_stream[t] != s_app_stream[SIDX_W-1:0] &&
          watch_addr[t] == pool_addr(
              base[s_app_stream[SIDX_W-1:0]],
              size_log2[s_app_stream[SIDX_W-1:0]],
              alloc_ptr[s_app_stream[SIDX_W-1:0]]
          ))
        app_clash = 1'b1;
    end
  end

  // Environment of the engine
  a_app_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s_app_valid || {1'b0, s_app_stream} < STREAM_LIMIT);
  a_app_free :
  assert property (@(posedge clk) disable iff (!rst_n) !s_app_valid || !watch_live[s_app_idx]);
  a_app_own_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !app_clash);

  // Per stream: pointers, head buffers and the reads in flight
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_stream_inv
    logic [PTR_W-1:0] occupancy;
    logic [PTR_W-1:0] cmt_ahead;
    logic [PTR_W-1:0] iss_ahead;
    logic [PTR_W-1:0] iss_lead;

    assign occupancy = PTR_W'(alloc_ptr[s] - commit_ptr[s]);
    assign cmt_ahead = PTR_W'(cmt_fetch[s] - commit_ptr[s]);
    assign iss_lead  = PTR_W'(issue_ptr[s] - commit_ptr[s]);
    assign iss_ahead = PTR_W'(iss_fetch[s] - issue_ptr[s]);

    a_size :
    assert property (@(posedge clk) disable iff (!rst_n) size_log2[s] <= SIZE_W'(MAX_SIZE_LOG2));
    a_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n) occupancy <= (PTR_W'(1) << size_log2[s]));

    // Commit side
    a_cmt_fetch :
    assert property (@(posedge clk) disable iff (!rst_n) cmt_ahead <= occupancy);
    a_cmt_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        PTR_W'(cmt_count[s]) + PTR_W'(cmt_land[s]) == cmt_ahead);
    a_cmt_room :
    assert property (@(posedge clk) disable iff (!rst_n) cmt_ahead <= 3);
    a_cmt_req :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cmt_req[s] || (cmt_ahead < occupancy && PTR_W'(cmt_count[s]) + PTR_W'(cmt_land[s]) <= 2));
    a_cmt_land_addr :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cmt_land[s] || cmt_rd_addr_reg == pool_addr(
        base[s], size_log2[s], cmt_fetch[s] - 1'b1
    ));
    for (genvar b = 0; b < 3; b++) begin : gen_cmt_buf
      a_cmt_buf :
      assert property (@(posedge clk) disable iff (!rst_n)
          cmt_count[s] <= 2'(b) ||
          cmt_buf[s][b] == ring[pool_addr(
          base[s], size_log2[s], commit_ptr[s]+PTR_W'(b)
      )]);
    end

    // Issue side
    a_iss_lead :
    assert property (@(posedge clk) disable iff (!rst_n) iss_lead <= occupancy);
    a_iss_fetch :
    assert property (@(posedge clk) disable iff (!rst_n) iss_ahead <= PTR_W'(occupancy - iss_lead));
    a_iss_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        PTR_W'(iss_count[s]) + PTR_W'(iss_land[s]) == iss_ahead);
    a_iss_room :
    assert property (@(posedge clk) disable iff (!rst_n) iss_ahead <= 3);
    a_iss_req :
    assert property (@(posedge clk) disable iff (!rst_n)
        !iss_req[s] || (iss_ahead < PTR_W'(occupancy - iss_lead) &&
        PTR_W'(iss_count[s]) + PTR_W'(iss_land[s]) <= 2));
    a_iss_land_addr :
    assert property (@(posedge clk) disable iff (!rst_n)
        !iss_land[s] || iss_rd_addr_reg == pool_addr(
        base[s], size_log2[s], iss_fetch[s] - 1'b1
    ));
    for (genvar b = 0; b < 3; b++) begin : gen_iss_buf
      a_iss_buf :
      assert property (@(posedge clk) disable iff (!rst_n)
          iss_count[s] <= 2'(b) ||
          iss_buf[s][b] == ring[pool_addr(
          base[s], size_log2[s], issue_ptr[s]+PTR_W'(b)
      )]);
    end
  end

  // One ring read per port lands at a time
  a_cmt_land_one :
  assert property (@(posedge clk) disable iff (!rst_n) (cmt_land & (cmt_land - 1'b1)) == '0);
  a_iss_land_one :
  assert property (@(posedge clk) disable iff (!rst_n) (iss_land & (iss_land - 1'b1)) == '0);

  // Per tracker: a live entry sits between the commit and allocate pointers,
  // its pool entry names it, and it has been issued exactly when the issue
  // pointer is past it
  for (genvar t = 0; t < NUM_WT; t++) begin : gen_tracker_inv
    a_live_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        !watch_live[t] || watch_dist[t] < PTR_W'(alloc_ptr[watch_stream[t]] - commit_ptr[watch_stream[t]]));
    a_oldest_at_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        !oldest_vec[t] || (watch_live[t] && watch_dist[t] == '0));
    a_fence_at_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        !fence_vec[t] || (watch_live[t] && watch_dist[t] == '0));
    a_live_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        !watch_live[t] || ring[watch_addr[t]] == IDX_W'(t));
    a_live_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        !watch_live[t] || watch_issued[t] == (watch_dist[t] < watch_issue_dist[t]));
  end

  // Every position between the commit and allocate pointers names the live
  // tracker whose entry it is. Each names a different tracker, so a ring
  // never holds more entries than there are trackers. The bound is compared
  // one bit wider, because NUM_WT can equal the pointer range.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_window_inv
    a_window_trackers :
    assert property (@(posedge clk) disable iff (!rst_n)
        (PTR_W + 1)'(PTR_W'(alloc_ptr[s] - commit_ptr[s])) <= (PTR_W + 1)'(NUM_WT));
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        for (int d = 0; d < WINDOW_MAX; d++) begin
          if (PTR_W'(d) < PTR_W'(alloc_ptr[s] - commit_ptr[s])) begin
            assert (watch_live[ring[pool_addr(
                base[s], size_log2[s], PTR_W'(commit_ptr[s]+PTR_W'(d))
            )]] && watch_stream[ring[pool_addr(
                base[s], size_log2[s], PTR_W'(commit_ptr[s]+PTR_W'(d))
            )]] == SIDX_W'(s) && watch_pos[ring[pool_addr(
                base[s], size_log2[s], PTR_W'(commit_ptr[s]+PTR_W'(d))
            )]] == PTR_W'(commit_ptr[s] + PTR_W'(d)))
            else $error("stream %0d position %0d names a tracker without that entry", s, d);
          end
        end
      end
    end
  end

endmodule

bind tcb_order tcb_order_inv_chk #(
    .NUM_WT(NUM_WT),
    .NUM_STREAMS(NUM_STREAMS),
    .RING_ENTRIES(RING_ENTRIES)
) u_tcb_order_inv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_app_valid(s_app_valid),
    .s_app_stream(s_app_stream),
    .s_app_idx(s_app_idx),
    .oldest_vec(oldest_vec),
    .fence_vec(fence_vec),
    .issue_vec(issue_vec),
    .issue_adv_vec(issue_adv_vec),
    .cmt_rd_addr_reg(cmt_rd_addr_reg),
    .iss_rd_addr_reg(iss_rd_addr_reg)
);
