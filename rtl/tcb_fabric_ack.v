// Fabric completion acknowledges

`include "tcb_defines.vh"

module tcb_fabric_ack #(
    parameter NUM = 128,
    parameter COUNT_W = 7
) (
    input wire clk,
    input wire rst_n,

    // CompAcks owed from this cycle on
    input wire [NUM-1:0] set_w,
    input wire [NUM-1:0] set_r,

    // Write-side acknowledges on slot 0, read-side on slot 1
    output wire                      m_ack0_valid,
    output wire [    `TCB_TXN_W-1:0] m_ack0_txn,
    output wire                      m_ack1_valid,
    output wire [    `TCB_TXN_W-1:0] m_ack1_txn,
    input  wire [`TCB_CRD_ACK_W-1:0] credit_return,

    output wire [    NUM-1:0] owed_w,
    output wire [    NUM-1:0] owed_r,
    output wire [COUNT_W-1:0] credits
);

  localparam IDX_W = $clog2(NUM);
  localparam PAD_W = `TCB_TXN_W - 1 - IDX_W;

  reg  [    NUM-1:0] owed_w_reg;
  reg  [    NUM-1:0] owed_w_next;
  reg  [    NUM-1:0] owed_r_reg;
  reg  [    NUM-1:0] owed_r_next;
  reg  [    NUM-1:0] mask_w_reg;
  reg  [    NUM-1:0] mask_w_next;
  reg  [    NUM-1:0] mask_r_reg;
  reg  [    NUM-1:0] mask_r_next;
  reg                prefer_r_reg;
  reg                prefer_r_next;
  reg                ack0_valid_reg;
  reg                ack0_valid_next;
  reg  [  IDX_W-1:0] ack0_idx_reg;
  reg  [  IDX_W-1:0] ack0_idx_next;
  reg                ack1_valid_reg;
  reg                ack1_valid_next;
  reg  [  IDX_W-1:0] ack1_idx_reg;
  reg  [  IDX_W-1:0] ack1_idx_next;

  wire [COUNT_W-1:0] count;
  wire               want_w;
  wire               want_r;
  wire               two_credits;
  wire               one_credit;
  reg                send_w;
  reg                send_r;
  wire [    NUM-1:0] pick_w;
  wire [    NUM-1:0] pick_r;
  wire [  IDX_W-1:0] pick_w_idx;
  wire [  IDX_W-1:0] pick_r_idx;
  wire [    NUM-1:0] above_w;
  wire [    NUM-1:0] above_r;
  wire [        1:0] use_count;
  wire [    NUM-1:0] clear_w;
  wire [    NUM-1:0] clear_r;

  // Round-robin pick per side, the pointer kept as a mask of the entries
  // at or above it
  tcb_fabric_rr_pick #(
      .NUM(NUM)
  ) u_pick_w (
      .request(owed_w_reg),
      .mask(mask_w_reg),
      .found(want_w),
      .pick(pick_w),
      .pick_idx(pick_w_idx),
      .mask_next(above_w)
  );

  tcb_fabric_rr_pick #(
      .NUM(NUM)
  ) u_pick_r (
      .request(owed_r_reg),
      .mask(mask_r_reg),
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
  assign clear_w = {NUM{send_w}} & pick_w;
  assign clear_r = {NUM{send_r}} & pick_r;

  always @(*) begin
    owed_w_next     = (owed_w_reg & ~clear_w) | set_w;
    owed_r_next     = (owed_r_reg & ~clear_r) | set_r;
    mask_w_next     = send_w ? above_w : mask_w_reg;
    mask_r_next     = send_r ? above_r : mask_r_reg;
    prefer_r_next   = (want_w & want_r & one_credit) ? ~prefer_r_reg : prefer_r_reg;
    ack0_valid_next = send_w;
    ack0_idx_next   = pick_w_idx;
    ack1_valid_next = send_r;
    ack1_idx_next   = pick_r_idx;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_w_reg     <= {NUM{1'b0}};
      owed_r_reg     <= {NUM{1'b0}};
      mask_w_reg     <= {NUM{1'b1}};
      mask_r_reg     <= {NUM{1'b1}};
      prefer_r_reg   <= 1'b0;
      ack0_valid_reg <= 1'b0;
      ack1_valid_reg <= 1'b0;
    end else begin
      owed_w_reg     <= owed_w_next;
      owed_r_reg     <= owed_r_next;
      mask_w_reg     <= mask_w_next;
      mask_r_reg     <= mask_r_next;
      prefer_r_reg   <= prefer_r_next;
      ack0_valid_reg <= ack0_valid_next;
      ack1_valid_reg <= ack1_valid_next;
    end
  end

  always @(posedge clk) begin
    ack0_idx_reg <= ack0_idx_next;
    ack1_idx_reg <= ack1_idx_next;
  end

  assign m_ack0_valid = ack0_valid_reg;
  assign m_ack0_txn   = {1'b0, {PAD_W{1'b0}}, ack0_idx_reg};
  assign m_ack1_valid = ack1_valid_reg;
  assign m_ack1_txn   = {1'b1, {PAD_W{1'b0}}, ack1_idx_reg};
  assign owed_w       = owed_w_reg;
  assign owed_r       = owed_r_reg;
  assign credits      = count;

endmodule
