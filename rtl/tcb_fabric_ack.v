// Fabric completion acknowledges

`include "tcb_defines.vh"

module tcb_fabric_ack #(
    parameter NUM_W   = 128,
    parameter NUM_R   = 128,
    parameter COUNT_W = 7,
    parameter LAT_RUN = 4
) (
    input wire clk,
    input wire rst_n,

    // CompAcks owed from this cycle on
    input wire [NUM_W-1:0] set_w,
    input wire [NUM_R-1:0] set_r,
    input wire [NUM_W-1:0] latency_w,

    // Owed write-side CompAcks raised to the latency level
    input wire [NUM_W-1:0] promote_w,

    // Write-side acknowledges on slot 0, read-side on slot 1
    output wire                      m_ack0_valid,
    output wire [    `TCB_TXN_W-1:0] m_ack0_txn,
    output wire                      m_ack1_valid,
    output wire [    `TCB_TXN_W-1:0] m_ack1_txn,
    input  wire [`TCB_CRD_ACK_W-1:0] credit_return,

    output wire [  NUM_W-1:0] owed_w,
    output wire [  NUM_W-1:0] owed_lat_w,
    output wire [  NUM_R-1:0] owed_r,
    output wire [COUNT_W-1:0] credits
);

  localparam W_IDX_W = $clog2(NUM_W);
  localparam R_IDX_W = $clog2(NUM_R);
  localparam W_PAD_W = `TCB_TXN_W - 1 - W_IDX_W;
  localparam R_PAD_W = `TCB_TXN_W - 1 - R_IDX_W;

  reg  [  NUM_W-1:0] owed_w_reg;
  reg  [  NUM_W-1:0] owed_w_next;
  reg  [  NUM_R-1:0] owed_r_reg;
  reg  [  NUM_R-1:0] owed_r_next;
  reg  [  NUM_W-1:0] owed_lat_reg;
  reg  [  NUM_W-1:0] owed_lat_next;
  reg  [W_IDX_W-1:0] pointer_w_reg;
  reg  [W_IDX_W-1:0] pointer_w_next;
  reg  [W_IDX_W-1:0] pointer_lat_reg;
  reg  [W_IDX_W-1:0] pointer_lat_next;
  reg  [R_IDX_W-1:0] pointer_r_reg;
  reg  [R_IDX_W-1:0] pointer_r_next;
  wire [  NUM_W-1:0] mask_w;
  wire [  NUM_W-1:0] mask_lat;
  wire [  NUM_W-1:0] owed_bulk;
  wire [  NUM_R-1:0] mask_r;
  reg                prefer_r_reg;
  reg                prefer_r_next;
  reg                ack0_valid_reg;
  reg                ack0_valid_next;
  reg  [W_IDX_W-1:0] ack0_idx_reg;
  reg  [W_IDX_W-1:0] ack0_idx_next;
  reg                ack1_valid_reg;
  reg                ack1_valid_next;
  reg  [R_IDX_W-1:0] ack1_idx_reg;
  reg  [R_IDX_W-1:0] ack1_idx_next;

  wire [COUNT_W-1:0] count;
  wire               want_w;
  wire               want_r;
  wire               two_credits;
  wire               one_credit;
  reg                send_w;
  reg                send_r;
  wire               want_lat;
  wire               want_bulk;
  wire               use_lat;
  wire [  NUM_W-1:0] pick_lat;
  wire [  NUM_W-1:0] pick_bulk;
  wire [W_IDX_W-1:0] pick_lat_idx;
  wire [W_IDX_W-1:0] pick_bulk_idx;
  wire [  NUM_W-1:0] pick_w;
  wire [  NUM_R-1:0] pick_r;
  wire [W_IDX_W-1:0] pick_w_idx;
  wire [R_IDX_W-1:0] pick_r_idx;
  // verilator lint_off UNUSEDSIGNAL
  // The pointers are kept as indices, so the picks' masks are not needed
  wire [  NUM_W-1:0] above_lat;
  wire [  NUM_W-1:0] above_w;
  wire [  NUM_R-1:0] above_r;
  // verilator lint_on UNUSEDSIGNAL
  wire [        1:0] use_count;
  wire [  NUM_W-1:0] clear_w;
  wire [  NUM_R-1:0] clear_r;

  // Expand the pointers into masks of the entries at or above them
  genvar i;

  generate
    for (i = 0; i < NUM_W; i = i + 1) begin : g_mask_w
      assign mask_w[i]   = (pointer_w_reg <= i);
      assign mask_lat[i] = (pointer_lat_reg <= i);
    end
    for (i = 0; i < NUM_R; i = i + 1) begin : g_mask_r
      assign mask_r[i] = (pointer_r_reg <= i);
    end
  endgenerate

  // Pick round robin per side, and on the write side per level
  assign owed_bulk = owed_w_reg & ~owed_lat_reg;

  tcb_rr_pick #(
      .NUM(NUM_W)
  ) u_pick_lat (
      .request(owed_lat_reg),
      .mask(mask_lat),
      .found(want_lat),
      .pick(pick_lat),
      .pick_idx(pick_lat_idx),
      .mask_next(above_lat)
  );

  tcb_rr_pick #(
      .NUM(NUM_W)
  ) u_pick_w (
      .request(owed_bulk),
      .mask(mask_w),
      .found(want_bulk),
      .pick(pick_bulk),
      .pick_idx(pick_bulk_idx),
      .mask_next(above_w)
  );

  // Latency first, but after LAT_RUN latency sends that passed over a bulk
  // CompAck the next send is bulk, so the bulk wait is bounded whatever the
  // latency load
  tcb_turn_count #(
      .RUN(LAT_RUN)
  ) u_turn (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat_found (want_lat),
      .bulk_found(want_bulk),
      .taken     (send_w),
      .use_lat   (use_lat)
  );

  assign want_w     = want_lat | want_bulk;
  assign pick_w     = use_lat ? pick_lat : pick_bulk;
  assign pick_w_idx = use_lat ? pick_lat_idx : pick_bulk_idx;

  tcb_rr_pick #(
      .NUM(NUM_R)
  ) u_pick_r (
      .request(owed_r_reg),
      .mask(mask_r),
      .found(want_r),
      .pick(pick_r),
      .pick_idx(pick_r_idx),
      .mask_next(above_r)
  );

  // Share the acknowledge credits between the slots
  assign two_credits = count >= 2;
  assign one_credit  = count == 1;

  always @(*) begin
    send_w = 1'b0;
    send_r = 1'b0;
    if (rst_n & two_credits) begin
      send_w = want_w;
      send_r = want_r;
    end else if (rst_n & one_credit) begin
      send_w = want_w & ~(want_r & prefer_r_reg);
      send_r = want_r & ~send_w;
    end
  end

  assign use_count = {1'b0, send_w} + {1'b0, send_r};

  tcb_credit_count #(
      .COUNT_W (COUNT_W),
      .RETURN_W(`TCB_CRD_ACK_W),
      .USE_W   (2)
  ) u_credits (
      .clk(clk),
      .rst_n(rst_n),
      .credit_return(credit_return),
      .credit_use(use_count),
      .count(count)
  );

  // Clear the sent entries
  assign clear_w = {NUM_W{send_w}} & pick_w;
  assign clear_r = {NUM_R{send_r}} & pick_r;

  always @(*) begin
    owed_w_next      = (owed_w_reg & ~clear_w) | set_w;
    owed_lat_next    = ((owed_lat_reg & ~clear_w) | (set_w & latency_w) | promote_w) &
        owed_w_next;
    owed_r_next      = (owed_r_reg & ~clear_r) | set_r;
    pointer_w_next   = (send_w & ~use_lat) ? pick_w_idx + 1'b1 : pointer_w_reg;
    pointer_lat_next = (send_w & use_lat) ? pick_w_idx + 1'b1 : pointer_lat_reg;
    pointer_r_next   = send_r ? pick_r_idx + 1'b1 : pointer_r_reg;
    prefer_r_next    = (want_w & want_r & one_credit) ? ~prefer_r_reg : prefer_r_reg;
    ack0_valid_next  = send_w;
    ack0_idx_next    = pick_w_idx;
    ack1_valid_next  = send_r;
    ack1_idx_next    = pick_r_idx;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_w_reg      <= {NUM_W{1'b0}};
      owed_lat_reg    <= {NUM_W{1'b0}};
      owed_r_reg      <= {NUM_R{1'b0}};
      pointer_w_reg   <= {W_IDX_W{1'b0}};
      pointer_lat_reg <= {W_IDX_W{1'b0}};
      pointer_r_reg   <= {R_IDX_W{1'b0}};
      prefer_r_reg    <= 1'b0;
      ack0_valid_reg  <= 1'b0;
      ack1_valid_reg  <= 1'b0;
    end else begin
      owed_w_reg      <= owed_w_next;
      owed_lat_reg    <= owed_lat_next;
      owed_r_reg      <= owed_r_next;
      pointer_w_reg   <= pointer_w_next;
      pointer_lat_reg <= pointer_lat_next;
      pointer_r_reg   <= pointer_r_next;
      prefer_r_reg    <= prefer_r_next;
      ack0_valid_reg  <= ack0_valid_next;
      ack1_valid_reg  <= ack1_valid_next;
    end
  end

  always @(posedge clk) begin
    ack0_idx_reg <= ack0_idx_next;
    ack1_idx_reg <= ack1_idx_next;
  end

  assign m_ack0_valid = ack0_valid_reg;
  assign m_ack0_txn   = {1'b0, {W_PAD_W{1'b0}}, ack0_idx_reg};
  assign m_ack1_valid = ack1_valid_reg;
  assign m_ack1_txn   = {1'b1, {R_PAD_W{1'b0}}, ack1_idx_reg};
  assign owed_w       = owed_w_reg;
  assign owed_lat_w   = owed_lat_reg;
  assign owed_r       = owed_r_reg;
  assign credits      = count;

endmodule
