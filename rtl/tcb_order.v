// Ordering engine

`include "tcb_defines.vh"

module tcb_order #(
    parameter NUM_WT = 128,
    parameter NUM_STREAMS = 64,
    parameter RING_ENTRIES = 512
) (
    input wire clk,
    input wire rst_n,

    // Ring append at allocation
    input  wire                      s_app_valid,
    input  wire [ `TCB_STREAM_W-1:0] s_app_stream,
    input  wire [$clog2(NUM_WT)-1:0] s_app_idx,
    input  wire [  `TCB_CLASS_W-1:0] s_app_class,
    output wire [   NUM_STREAMS-1:0] ring_space,

    // Commit side
    output wire [NUM_WT-1:0] oldest_vec,
    input  wire [NUM_WT-1:0] pass_vec,
    output wire [NUM_WT-1:0] fence_vec,

    // Issue side
    output wire [NUM_WT-1:0] issue_vec,
    input  wire [NUM_WT-1:0] issue_adv_vec,

    // Ordered mode per stream
    input wire [NUM_STREAMS-1:0] ordered_mode,

    // Ring context write and read-back
    input  wire                             s_ctx_wr_valid,
    input  wire [        `TCB_STREAM_W-1:0] s_ctx_wr_stream,
    input  wire [ $clog2(RING_ENTRIES)-1:0] s_ctx_wr_base,
    input  wire [`TCB_RING_SIZE_LOG2_W-1:0] s_ctx_wr_size_log2,
    output wire                             s_ctx_wr_ignored,
    input  wire [        `TCB_STREAM_W-1:0] ctx_rd_stream,
    output wire [ $clog2(RING_ENTRIES)-1:0] ctx_rd_base,
    output wire [`TCB_RING_SIZE_LOG2_W-1:0] ctx_rd_size_log2,

    // Streams with an uncommitted write
    output wire [NUM_STREAMS-1:0] stream_busy,

    // Allocate and commit pointers per stream, for the progress monitor
    output wire [NUM_STREAMS*`TCB_RING_PTR_W-1:0] alloc_ptr_bus,
    output wire [NUM_STREAMS*`TCB_RING_PTR_W-1:0] commit_ptr_bus
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam POOL_W = $clog2(RING_ENTRIES);
  localparam SIZE_W = `TCB_RING_SIZE_LOG2_W;
  localparam PTR_W = `TCB_RING_PTR_W;

  // Largest ring: 256 entries, or the whole pool when it is smaller
  localparam MAX_SIZE_LOG2 = (POOL_W < 8) ? POOL_W : 8;

  // Reset layout: equal shares of the pool, at most 8 entries each
  localparam SHARE = (RING_ENTRIES >= NUM_STREAMS) ? RING_ENTRIES / NUM_STREAMS : 1;
  localparam SHARE_LOG2 = $clog2(SHARE + 1) - 1;
  localparam RESET_SIZE_LOG2 = (SHARE_LOG2 < 3) ? SHARE_LOG2 : 3;

  // Per-stream state
  wire [NUM_STREAMS-1:0] app_match;
  wire [NUM_STREAMS-1:0] app_hit;
  wire [NUM_STREAMS-1:0] space;
  wire [NUM_STREAMS-1:0] busy;
  wire [NUM_STREAMS-1:0] cmt_head_valid;
  wire [NUM_STREAMS-1:0] cmt_req;
  wire [NUM_STREAMS-1:0] cmt_grant;
  wire [NUM_STREAMS-1:0] iss_offer;
  wire [NUM_STREAMS-1:0] iss_req;
  wire [NUM_STREAMS-1:0] iss_grant;
  wire [NUM_STREAMS-1:0] refill_urgent;
  wire [NUM_STREAMS*IDX_W-1:0] cmt_head_idx;
  wire [NUM_STREAMS*IDX_W-1:0] iss_head_idx;
  wire [NUM_STREAMS*POOL_W-1:0] app_addr;
  wire [NUM_STREAMS*POOL_W-1:0] cmt_fetch_addr;
  wire [NUM_STREAMS*POOL_W-1:0] iss_fetch_addr;
  wire [NUM_STREAMS*POOL_W-1:0] ctx_base;
  wire [NUM_STREAMS*SIZE_W-1:0] ctx_size_log2;
  wire [IDX_W:0] cmt_rd_data;
  // verilator lint_off UNUSEDSIGNAL
  // The issue side has no use for the latency bit of an entry
  wire [IDX_W:0] iss_rd_data;
  // verilator lint_on UNUSEDSIGNAL

  // Ring entries carry the latency-class bit beside the tracker index
  wire app_latency = s_app_class == `TCB_CLASS_LATENCY;

  // Accept a context write only while every ring is empty and nothing is appended
  wire ctx_wr_accept = s_ctx_wr_valid & ~(|busy) & ~s_app_valid;
  wire [SIZE_W-1:0] ctx_wr_size_log2 =
      (s_ctx_wr_size_log2 > MAX_SIZE_LOG2[SIZE_W-1:0]) ? MAX_SIZE_LOG2[SIZE_W-1:0] :
      s_ctx_wr_size_log2;

  assign s_ctx_wr_ignored = s_ctx_wr_valid & ~ctx_wr_accept;

  genvar s;
  generate
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin : gen_stream
      localparam [`TCB_STREAM_W-1:0] STREAM = s;
      localparam RESET_BASE = (s * SHARE) % RING_ENTRIES;

      assign app_match[s] = (s_app_stream == STREAM);
      assign app_hit[s]   = s_app_valid & app_match[s];

      tcb_order_stream #(
          .NUM_WT(NUM_WT),
          .RING_ENTRIES(RING_ENTRIES),
          .RESET_SIZE_LOG2(RESET_SIZE_LOG2)
      ) u_stream (
          .clk(clk),
          .rst_n(rst_n),
          .app_valid(app_hit[s]),
          .app_idx(s_app_idx),
          .app_latency(app_latency),
          .app_addr(app_addr[s*POOL_W+:POOL_W]),
          .space(space[s]),
          .busy(busy[s]),
          .alloc_ptr(alloc_ptr_bus[s*PTR_W+:PTR_W]),
          .commit_ptr(commit_ptr_bus[s*PTR_W+:PTR_W]),
          .pass_vec(pass_vec),
          .cmt_head_valid(cmt_head_valid[s]),
          .cmt_head_idx(cmt_head_idx[s*IDX_W+:IDX_W]),
          .cmt_req(cmt_req[s]),
          .cmt_fetch_addr(cmt_fetch_addr[s*POOL_W+:POOL_W]),
          .cmt_grant(cmt_grant[s]),
          .cmt_fetch_entry(cmt_rd_data),
          .urgent(refill_urgent[s]),
          .issue_adv_vec(issue_adv_vec),
          .ordered(ordered_mode[s]),
          .iss_offer(iss_offer[s]),
          .iss_head_idx(iss_head_idx[s*IDX_W+:IDX_W]),
          .iss_req(iss_req[s]),
          .iss_fetch_addr(iss_fetch_addr[s*POOL_W+:POOL_W]),
          .iss_grant(iss_grant[s]),
          .iss_fetch_idx(iss_rd_data[IDX_W-1:0]),
          .reset_base(RESET_BASE[POOL_W-1:0]),
          .ctx_wr(ctx_wr_accept & (s_ctx_wr_stream == STREAM)),
          .ctx_wr_base(s_ctx_wr_base),
          .ctx_wr_size_log2(ctx_wr_size_log2),
          .base(ctx_base[s*POOL_W+:POOL_W]),
          .size_log2(ctx_size_log2[s*SIZE_W+:SIZE_W])
      );
    end
  endgenerate

  // Arbitrate refills, one grant per read port. Streams holding an
  // uncommitted latency-class write are urgent and go first.
  tcb_order_arb #(
      .WIDTH(NUM_STREAMS)
  ) u_cmt_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(cmt_req),
      .urgent(refill_urgent),
      .grant(cmt_grant)
  );

  tcb_order_arb #(
      .WIDTH(NUM_STREAMS)
  ) u_iss_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(iss_req),
      .urgent(refill_urgent),
      .grant(iss_grant)
  );

  // Select the append and refill addresses. The refill addresses are
  // registered with the grants and the ring is read in the next cycle. The
  // append address is selected by the stream alone and the append valid
  // enables the write, so the valid stays off the address select.
  reg [POOL_W-1:0] app_wr_addr;
  reg [POOL_W-1:0] cmt_rd_addr_reg;
  reg [POOL_W-1:0] cmt_rd_addr_next;
  reg [POOL_W-1:0] iss_rd_addr_reg;
  reg [POOL_W-1:0] iss_rd_addr_next;
  integer select_k;

  always @(*) begin
    app_wr_addr = {POOL_W{1'b0}};
    cmt_rd_addr_next = {POOL_W{1'b0}};
    iss_rd_addr_next = {POOL_W{1'b0}};
    for (select_k = 0; select_k < NUM_STREAMS; select_k = select_k + 1) begin
      app_wr_addr = app_wr_addr | (app_addr[select_k*POOL_W+:POOL_W] & {POOL_W{app_match[select_k]}});
      cmt_rd_addr_next = cmt_rd_addr_next |
          (cmt_fetch_addr[select_k*POOL_W+:POOL_W] & {POOL_W{cmt_grant[select_k]}});
      iss_rd_addr_next = iss_rd_addr_next |
          (iss_fetch_addr[select_k*POOL_W+:POOL_W] & {POOL_W{iss_grant[select_k]}});
    end
  end

  // Read addresses are data, qualified by each stream's landing flag
  always @(posedge clk) begin
    cmt_rd_addr_reg <= cmt_rd_addr_next;
    iss_rd_addr_reg <= iss_rd_addr_next;
  end

  // Ring pool
  tcb_order_ring #(
      .ENTRIES(RING_ENTRIES),
      .WIDTH  (IDX_W + 1)
  ) u_ring (
      .clk(clk),
      .wr_en(s_app_valid & (|app_match)),
      .wr_addr(app_wr_addr),
      .wr_data({app_latency, s_app_idx}),
      .rd0_addr(iss_rd_addr_reg),
      .rd0_data(iss_rd_data),
      .rd1_addr(cmt_rd_addr_reg),
      .rd1_data(cmt_rd_data)
  );

  // Decode the head registers into tracker vectors
  reg [NUM_WT-1:0] oldest;
  reg [NUM_WT-1:0] issue;
  integer decode_k;

  always @(*) begin
    oldest = {NUM_WT{1'b0}};
    issue  = {NUM_WT{1'b0}};
    for (decode_k = 0; decode_k < NUM_STREAMS; decode_k = decode_k + 1) begin
      if (cmt_head_valid[decode_k]) oldest[cmt_head_idx[decode_k*IDX_W+:IDX_W]] = 1'b1;
      if (iss_offer[decode_k]) issue[iss_head_idx[decode_k*IDX_W+:IDX_W]] = 1'b1;
    end
  end

  assign oldest_vec  = oldest;
  assign issue_vec   = issue;
  assign fence_vec   = oldest & pass_vec;

  // Refuse appends while in reset
  assign ring_space  = space & {NUM_STREAMS{rst_n}};
  assign stream_busy = busy;

  // Read back a context
  reg [POOL_W-1:0] rd_base;
  reg [SIZE_W-1:0] rd_size_log2;
  integer read_k;

  always @(*) begin
    rd_base = {POOL_W{1'b0}};
    rd_size_log2 = {SIZE_W{1'b0}};
    for (read_k = 0; read_k < NUM_STREAMS; read_k = read_k + 1) begin
      if (ctx_rd_stream == read_k[`TCB_STREAM_W-1:0]) begin
        rd_base = ctx_base[read_k*POOL_W+:POOL_W];
        rd_size_log2 = ctx_size_log2[read_k*SIZE_W+:SIZE_W];
      end
    end
  end

  assign ctx_rd_base = rd_base;
  assign ctx_rd_size_log2 = rd_size_log2;

endmodule
