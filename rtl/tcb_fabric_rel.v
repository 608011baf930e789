// Fabric releases and data out

`include "tcb_defines.vh"

module tcb_fabric_rel #(
    parameter NUM_WT   = 128,
    parameter NUM_RT   = 128,
    parameter CREDIT_W = 6
) (
    input wire clk,
    input wire rst_n,

    // Release flits
    output wire                        m_req_wrel_valid,
    output wire [   `TCB_REL_OP_W-1:0] m_req_wrel_op,
    output wire [      `TCB_TXN_W-1:0] m_req_wrel_txn,
    output wire [`TCB_LINE_ADDR_W-1:0] m_req_wrel_addr,
    output wire                        m_req_rrel_valid,
    output wire [   `TCB_REL_OP_W-1:0] m_req_rrel_op,
    output wire [      `TCB_TXN_W-1:0] m_req_rrel_txn,
    output wire [`TCB_LINE_ADDR_W-1:0] m_req_rrel_addr,
    input  wire [  `TCB_CRD_REL_W-1:0] m_req_rel_credit,

    // Snoop responses and data out
    output wire                         m_rsp_snp_valid,
    output wire [ `TCB_SNPRSP_OP_W-1:0] m_rsp_snp_op,
    output wire [    `TCB_SNP_ID_W-1:0] m_rsp_snp_id,
    input  wire [`TCB_CRD_SNPRSP_W-1:0] m_rsp_snp_credit,
    output wire                         m_dat_valid,
    output wire [  `TCB_DAT_KIND_W-1:0] m_dat_kind,
    output wire [       `TCB_TXN_W-1:0] m_dat_id,
    output wire [      `TCB_LINE_W-1:0] m_dat_data,
    output wire [      `TCB_MASK_W-1:0] m_dat_be,
    input  wire [   `TCB_CRD_DAT_W-1:0] m_dat_credit,
    output wire [   `TCB_CRD_SNP_W-1:0] s_snp_credit,

    // Releases from the trackers
    input  wire                        s_wrel_valid,
    output wire                        s_wrel_ready,
    input  wire [   `TCB_REL_OP_W-1:0] s_wrel_op,
    input  wire [  $clog2(NUM_WT)-1:0] s_wrel_idx,
    input  wire [`TCB_LINE_ADDR_W-1:0] s_wrel_addr,
    input  wire [     `TCB_MASK_W-1:0] s_wrel_be,
    input  wire                        s_rrel_valid,
    output wire                        s_rrel_ready,
    input  wire [   `TCB_REL_OP_W-1:0] s_rrel_op,
    input  wire [  $clog2(NUM_RT)-1:0] s_rrel_idx,
    input  wire [`TCB_LINE_ADDR_W-1:0] s_rrel_addr,

    // A CompAck is still owed for the releasing transaction
    input wire wrel_ack_block,
    input wire rrel_ack_block,

    // Line buffer release read and its data
    output wire                       m_relrd_valid,
    input  wire                       m_relrd_ready,
    output wire [ $clog2(NUM_WT)-1:0] m_relrd_slot,
    output wire [`TCB_DAT_KIND_W-1:0] m_relrd_kind,
    output wire [     `TCB_TXN_W-1:0] m_relrd_txn,
    output wire [    `TCB_MASK_W-1:0] m_relrd_be,
    input  wire                       s_rdat_valid,
    input  wire [`TCB_DAT_KIND_W-1:0] s_rdat_kind,
    input  wire [     `TCB_TXN_W-1:0] s_rdat_id,
    input  wire [    `TCB_LINE_W-1:0] s_rdat_data,
    input  wire [    `TCB_MASK_W-1:0] s_rdat_be,

    // Snoop response from the snoop handler
    input wire                        s_snprsp_valid,
    input wire [`TCB_SNPRSP_OP_W-1:0] s_snprsp_op,
    input wire [   `TCB_SNP_ID_W-1:0] s_snprsp_id,

    // Accepts, and credit state
    output wire                                  wrel_fire,
    output wire                                  wrel_data_fire,
    output wire                                  rrel_fire,
    output wire [                           1:0] rel_use,
    output wire [                  CREDIT_W-1:0] rel_count,
    output wire [                  CREDIT_W-1:0] dat_free,
    output wire [                  CREDIT_W-1:0] snprsp_free,
    output wire [$clog2(`TCB_SNP_CREDITS+1)-1:0] snp_out,
    output wire                                  snp_reserve
);

  localparam WT_IDX_W = $clog2(NUM_WT);
  localparam RT_IDX_W = $clog2(NUM_RT);
  localparam WT_PAD_W = `TCB_TXN_W - 1 - WT_IDX_W;
  localparam RT_PAD_W = `TCB_TXN_W - 1 - RT_IDX_W;
  localparam SNP_OUT_W = $clog2(`TCB_SNP_CREDITS + 1);
  localparam [SNP_OUT_W-1:0] SNP_OUT_MAX = `TCB_SNP_CREDITS;

  // Release accept
  wire                        rel_two;
  wire                        rel_one;
  wire                        wrel_needs_data;
  wire                        wrel_eligible;
  wire                        rrel_eligible;
  wire                        wrel_slot;
  wire                        dat_ok;
  reg                         rel_prefer_r_reg;
  reg                         rel_prefer_r_next;

  // Release flits
  reg                         wrel_valid_reg;
  reg                         wrel_valid_next;
  reg  [   `TCB_REL_OP_W-1:0] wrel_op_reg;
  reg  [   `TCB_REL_OP_W-1:0] wrel_op_next;
  reg  [        WT_IDX_W-1:0] wrel_idx_reg;
  reg  [        WT_IDX_W-1:0] wrel_idx_next;
  reg  [`TCB_LINE_ADDR_W-1:0] wrel_addr_reg;
  reg  [`TCB_LINE_ADDR_W-1:0] wrel_addr_next;
  reg                         rrel_valid_reg;
  reg                         rrel_valid_next;
  reg  [   `TCB_REL_OP_W-1:0] rrel_op_reg;
  reg  [   `TCB_REL_OP_W-1:0] rrel_op_next;
  reg  [        RT_IDX_W-1:0] rrel_idx_reg;
  reg  [        RT_IDX_W-1:0] rrel_idx_next;
  reg  [`TCB_LINE_ADDR_W-1:0] rrel_addr_reg;
  reg  [`TCB_LINE_ADDR_W-1:0] rrel_addr_next;

  // Data-out and snoop credits: each snoop credit handed out holds one
  // data-out and one snoop-response credit until its response leaves
  reg  [        CREDIT_W-1:0] dat_free_reg;
  reg  [        CREDIT_W-1:0] dat_free_next;
  reg  [        CREDIT_W-1:0] snprsp_free_reg;
  reg  [        CREDIT_W-1:0] snprsp_free_next;
  reg  [       SNP_OUT_W-1:0] snp_out_reg;
  reg  [       SNP_OUT_W-1:0] snp_out_next;
  reg                         snp_credit_reg;
  reg                         snp_credit_next;
  wire                        snp_unreserve;

  // Data out and snoop response, registered
  reg                         dat_valid_reg;
  reg                         dat_valid_next;
  reg  [ `TCB_DAT_KIND_W-1:0] dat_kind_reg;
  reg  [      `TCB_TXN_W-1:0] dat_id_reg;
  reg  [     `TCB_LINE_W-1:0] dat_data_reg;
  reg  [     `TCB_MASK_W-1:0] dat_be_reg;
  reg                         snprsp_valid_reg;
  reg                         snprsp_valid_next;
  reg  [`TCB_SNPRSP_OP_W-1:0] snprsp_op_reg;
  reg  [   `TCB_SNP_ID_W-1:0] snprsp_id_reg;

  // Accept releases: a data release also needs a data-out credit beyond the
  // snoop reserve and the line buffer read port, and no release passes a
  // CompAck still owed for its transaction
  assign rel_two = rel_count >= 2;
  assign rel_one = rel_count == 1;
  assign wrel_needs_data = (s_wrel_op != `TCB_REL_CLEAN_EVICT);
  assign wrel_eligible = s_wrel_valid & ~wrel_ack_block &
      (~wrel_needs_data | (dat_ok & m_relrd_ready));
  assign rrel_eligible = s_rrel_valid & ~rrel_ack_block;
  assign dat_ok = dat_free_reg > {{(CREDIT_W - 1) {1'b0}}, snp_reserve};
  assign wrel_slot = rst_n & (rel_two | (rel_one & ~(rel_prefer_r_reg & rrel_eligible)));

  assign m_relrd_valid = s_wrel_valid & wrel_needs_data & wrel_slot & ~wrel_ack_block & dat_ok;
  assign m_relrd_slot = s_wrel_idx;
  assign m_relrd_kind = (s_wrel_op == `TCB_REL_WRITE_BACK) ? `TCB_DAT_WRITE_BACK :
      `TCB_DAT_WRITE_NO_SNOOP;
  assign m_relrd_txn = {1'b0, {WT_PAD_W{1'b0}}, s_wrel_idx};
  assign m_relrd_be = s_wrel_be;

  assign s_wrel_ready = wrel_slot & ~wrel_ack_block & (~wrel_needs_data | (dat_ok & m_relrd_ready));
  assign wrel_fire = s_wrel_valid & s_wrel_ready;
  assign wrel_data_fire = wrel_fire & wrel_needs_data;
  assign s_rrel_ready = rst_n & ~rrel_ack_block & (rel_two | (rel_one & ~wrel_fire));
  assign rrel_fire = s_rrel_valid & s_rrel_ready;
  assign rel_use = {1'b0, wrel_fire} + {1'b0, rrel_fire};

  always @(*) begin
    rel_prefer_r_next = rel_prefer_r_reg;
    if (rel_one & wrel_eligible & rrel_eligible) begin
      rel_prefer_r_next = ~rel_prefer_r_reg;
    end
  end

  tcb_credit_count #(
      .COUNT_W (CREDIT_W),
      .RETURN_W(`TCB_CRD_REL_W),
      .USE_W   (2)
  ) u_rel_credit (
      .clk(clk),
      .rst_n(rst_n),
      .credit_return(m_req_rel_credit),
      .credit_use(rel_use),
      .count(rel_count)
  );

  always @(*) begin
    wrel_valid_next = wrel_fire;
    wrel_op_next    = s_wrel_op;
    wrel_idx_next   = s_wrel_idx;
    wrel_addr_next  = s_wrel_addr;
    rrel_valid_next = rrel_fire;
    rrel_op_next    = s_rrel_op;
    rrel_idx_next   = s_rrel_idx;
    rrel_addr_next  = s_rrel_addr;
  end

  // Set data-out and snoop-response credits aside for snoops
  assign snp_reserve = rst_n & (snp_out_reg < SNP_OUT_MAX) & (dat_free_reg != {CREDIT_W{1'b0}}) &
      (snprsp_free_reg != {CREDIT_W{1'b0}});
  assign snp_unreserve = s_snprsp_valid & (s_snprsp_op == `TCB_SNPRSP_I);

  always @(*) begin
    dat_free_next = dat_free_reg + {{(CREDIT_W - `TCB_CRD_DAT_W) {1'b0}}, m_dat_credit} -
        {{(CREDIT_W - 1) {1'b0}}, wrel_data_fire} - {{(CREDIT_W - 1) {1'b0}}, snp_reserve} +
        {{(CREDIT_W - 1) {1'b0}}, snp_unreserve};
    snprsp_free_next = snprsp_free_reg +
        {{(CREDIT_W - `TCB_CRD_SNPRSP_W) {1'b0}}, m_rsp_snp_credit} -
        {{(CREDIT_W - 1) {1'b0}}, snp_reserve};
    snp_out_next = snp_out_reg + {{(SNP_OUT_W - 1) {1'b0}}, snp_reserve} -
        {{(SNP_OUT_W - 1) {1'b0}}, s_snprsp_valid};
    snp_credit_next = snp_reserve;
  end

  // Forward line buffer data and snoop responses
  always @(*) begin
    dat_valid_next    = s_rdat_valid;
    snprsp_valid_next = s_snprsp_valid;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_prefer_r_reg <= 1'b0;
      wrel_valid_reg   <= 1'b0;
      rrel_valid_reg   <= 1'b0;
      dat_free_reg     <= {CREDIT_W{1'b0}};
      snprsp_free_reg  <= {CREDIT_W{1'b0}};
      snp_out_reg      <= {SNP_OUT_W{1'b0}};
      snp_credit_reg   <= 1'b0;
      dat_valid_reg    <= 1'b0;
      snprsp_valid_reg <= 1'b0;
    end else begin
      rel_prefer_r_reg <= rel_prefer_r_next;
      wrel_valid_reg   <= wrel_valid_next;
      rrel_valid_reg   <= rrel_valid_next;
      dat_free_reg     <= dat_free_next;
      snprsp_free_reg  <= snprsp_free_next;
      snp_out_reg      <= snp_out_next;
      snp_credit_reg   <= snp_credit_next;
      dat_valid_reg    <= dat_valid_next;
      snprsp_valid_reg <= snprsp_valid_next;
    end
  end

  always @(posedge clk) begin
    wrel_op_reg   <= wrel_op_next;
    wrel_idx_reg  <= wrel_idx_next;
    wrel_addr_reg <= wrel_addr_next;
    rrel_op_reg   <= rrel_op_next;
    rrel_idx_reg  <= rrel_idx_next;
    rrel_addr_reg <= rrel_addr_next;
    dat_kind_reg  <= s_rdat_kind;
    dat_id_reg    <= s_rdat_id;
    dat_data_reg  <= s_rdat_data;
    dat_be_reg    <= s_rdat_be;
    snprsp_op_reg <= s_snprsp_op;
    snprsp_id_reg <= s_snprsp_id;
  end

  assign m_req_wrel_valid = wrel_valid_reg;
  assign m_req_wrel_op = wrel_op_reg;
  assign m_req_wrel_txn = {1'b0, {WT_PAD_W{1'b0}}, wrel_idx_reg};
  assign m_req_wrel_addr = wrel_addr_reg;
  assign m_req_rrel_valid = rrel_valid_reg;
  assign m_req_rrel_op = rrel_op_reg;
  assign m_req_rrel_txn = {1'b1, {RT_PAD_W{1'b0}}, rrel_idx_reg};
  assign m_req_rrel_addr = rrel_addr_reg;
  assign m_rsp_snp_valid = snprsp_valid_reg;
  assign m_rsp_snp_op = snprsp_op_reg;
  assign m_rsp_snp_id = snprsp_id_reg;
  assign m_dat_valid = dat_valid_reg;
  assign m_dat_kind = dat_kind_reg;
  assign m_dat_id = dat_id_reg;
  assign m_dat_data = dat_data_reg;
  assign m_dat_be = dat_be_reg;
  assign s_snp_credit = snp_credit_reg;
  assign dat_free = dat_free_reg;
  assign snprsp_free = snprsp_free_reg;
  assign snp_out = snp_out_reg;

endmodule
