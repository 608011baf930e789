// Snoop handler

`include "tcb_defines.vh"

module tcb_snoop #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128
) (
    input wire clk,
    input wire rst_n,

    // Fabric snoop in, admitted by the credits the fabric interface returns
    input wire                        s_snp_valid,
    input wire [   `TCB_SNP_OP_W-1:0] s_snp_op,
    input wire [   `TCB_SNP_ID_W-1:0] s_snp_id,
    input wire [`TCB_LINE_ADDR_W-1:0] s_snp_addr,

    // CAM search
    output wire                        m_cam_valid,
    output wire [`TCB_LINE_ADDR_W-1:0] m_cam_addr,
    input  wire [          NUM_WT-1:0] cam_match_w,
    input  wire [          NUM_RT-1:0] cam_match_r,
    input  wire [          NUM_WT-1:0] head_w,
    input  wire [          NUM_RT-1:0] head_r,

    // Write tracker decision
    output wire                      m_wtrk_valid,
    output wire [$clog2(NUM_WT)-1:0] m_wtrk_idx,
    input  wire                      m_wtrk_data,
    input  wire [$clog2(NUM_WT)-1:0] m_wtrk_slot,

    // Read tracker invalidation
    output wire                      m_rtrk_valid,
    output wire [$clog2(NUM_RT)-1:0] m_rtrk_idx,

    // Slot read on the write-side read port, never refused
    output wire                      m_lbrd_valid,
    output wire [$clog2(NUM_WT)-1:0] m_lbrd_slot,
    output wire [ `TCB_SNP_ID_W-1:0] m_lbrd_id,

    // Response, one cycle before it leaves the fabric interface, with the
    // slot data that the line buffer hands over in the same cycle
    output wire                        m_snprsp_valid,
    output wire [`TCB_SNPRSP_OP_W-1:0] m_snprsp_op,
    output wire [   `TCB_SNP_ID_W-1:0] m_snprsp_id,

    output wire ev_snoop
);

  localparam WT_IDX_W = $clog2(NUM_WT);
  localparam RT_IDX_W = $clog2(NUM_RT);
  localparam ADDR_W = `TCB_LINE_ADDR_W;
  localparam ID_W = `TCB_SNP_ID_W;

  // SnpInv is the only snoop opcode, so the opcode selects nothing.
  // verilator lint_off UNUSEDSIGNAL
  wire [`TCB_SNP_OP_W-1:0] snp_op_unused = s_snp_op;
  // verilator lint_on UNUSEDSIGNAL

  // Capture stage
  reg                      capture_valid_reg;
  reg                      capture_valid_next;
  reg  [         ID_W-1:0] capture_id_reg;
  reg  [         ID_W-1:0] capture_id_next;
  reg  [       ADDR_W-1:0] capture_addr_reg;
  reg  [       ADDR_W-1:0] capture_addr_next;

  // Compare stage
  reg                      compare_valid_reg;
  reg                      compare_valid_next;
  reg  [         ID_W-1:0] compare_id_reg;
  reg  [         ID_W-1:0] compare_id_next;
  reg  [       ADDR_W-1:0] compare_addr_reg;
  reg  [       ADDR_W-1:0] compare_addr_next;

  // Decide stage
  reg                      decide_valid_reg;
  reg                      decide_valid_next;
  reg  [         ID_W-1:0] decide_id_reg;
  reg  [         ID_W-1:0] decide_id_next;

  // Read stage
  reg                      read_valid_reg;
  reg                      read_valid_next;
  reg                      read_data_reg;
  reg                      read_data_next;
  reg  [     WT_IDX_W-1:0] read_slot_reg;
  reg  [     WT_IDX_W-1:0] read_slot_next;
  reg  [         ID_W-1:0] read_id_reg;
  reg  [         ID_W-1:0] read_id_next;

  // Data stage
  reg                      respond_valid_reg;
  reg                      respond_valid_next;
  reg                      respond_data_reg;
  reg                      respond_data_next;
  reg  [         ID_W-1:0] respond_id_reg;
  reg  [         ID_W-1:0] respond_id_next;

  // Answer stage
  reg                      answer_valid_reg;
  reg                      answer_valid_next;
  reg                      answer_data_reg;
  reg                      answer_data_next;
  reg  [         ID_W-1:0] answer_id_reg;
  reg  [         ID_W-1:0] answer_id_next;

  // Find the head among the matches
  // The match vector is exact only in the decide cycle, so it is combined
  // with the head bits of that same cycle and never registered here.
  wire [       NUM_WT-1:0] target_w = cam_match_w & head_w & {NUM_WT{decide_valid_reg}};
  wire [       NUM_RT-1:0] target_r = cam_match_r & head_r & {NUM_RT{decide_valid_reg}};
  wire                     target_w_any;
  wire                     target_r_any;
  wire [     WT_IDX_W-1:0] target_w_idx;
  wire [     RT_IDX_W-1:0] target_r_idx;

  tcb_cam_encode #(
      .ENTRIES(NUM_WT),
      .INDEX_W(WT_IDX_W)
  ) u_target_w_encode (
      .onehot(target_w),
      .any(target_w_any),
      .index(target_w_idx)
  );

  tcb_cam_encode #(
      .ENTRIES(NUM_RT),
      .INDEX_W(RT_IDX_W)
  ) u_target_r_encode (
      .onehot(target_r),
      .any(target_r_any),
      .index(target_r_idx)
  );

  // Advance the pipeline
  always @(*) begin
    capture_valid_next = s_snp_valid;
    capture_id_next = s_snp_id;
    capture_addr_next = s_snp_addr;

    compare_valid_next = capture_valid_reg;
    compare_id_next = capture_id_reg;
    compare_addr_next = capture_addr_reg;

    decide_valid_next = compare_valid_reg;
    decide_id_next = compare_id_reg;

    read_valid_next = decide_valid_reg;
    read_data_next = target_w_any & m_wtrk_data;
    read_slot_next = m_wtrk_slot;
    read_id_next = decide_id_reg;

    respond_valid_next = read_valid_reg;
    respond_data_next = read_data_reg;
    respond_id_next = read_id_reg;

    answer_valid_next = respond_valid_reg;
    answer_data_next = respond_data_reg;
    answer_id_next = respond_id_reg;
  end

  // Stage valids
  always @(posedge clk) begin
    if (!rst_n) begin
      capture_valid_reg <= 1'b0;
      compare_valid_reg <= 1'b0;
      decide_valid_reg  <= 1'b0;
      read_valid_reg    <= 1'b0;
      respond_valid_reg <= 1'b0;
      answer_valid_reg  <= 1'b0;
    end else begin
      capture_valid_reg <= capture_valid_next;
      compare_valid_reg <= compare_valid_next;
      decide_valid_reg  <= decide_valid_next;
      read_valid_reg    <= read_valid_next;
      respond_valid_reg <= respond_valid_next;
      answer_valid_reg  <= answer_valid_next;
    end
  end

  // Stage contents
  always @(posedge clk) begin
    capture_id_reg   <= capture_id_next;
    capture_addr_reg <= capture_addr_next;
    compare_id_reg   <= compare_id_next;
    compare_addr_reg <= compare_addr_next;
    decide_id_reg    <= decide_id_next;
    read_data_reg    <= read_data_next;
    read_slot_reg    <= read_slot_next;
    read_id_reg      <= read_id_next;
    respond_data_reg <= respond_data_next;
    respond_id_reg   <= respond_id_next;
    answer_data_reg  <= answer_data_next;
    answer_id_reg    <= answer_id_next;
  end

  // Drive outputs
  assign m_cam_valid = compare_valid_reg;
  assign m_cam_addr = compare_addr_reg;

  assign m_wtrk_valid = target_w_any;
  assign m_wtrk_idx = target_w_idx;
  assign m_rtrk_valid = target_r_any;
  assign m_rtrk_idx = target_r_idx;

  assign m_lbrd_valid = read_valid_reg & read_data_reg;
  assign m_lbrd_slot = read_slot_reg;
  assign m_lbrd_id = read_id_reg;

  assign m_snprsp_valid = answer_valid_reg;
  assign m_snprsp_op = answer_data_reg ? `TCB_SNPRSP_DATA : `TCB_SNPRSP_I;
  assign m_snprsp_id = answer_id_reg;

  assign ev_snoop = capture_valid_reg;

endmodule
