// Snoop handler checker

`include "tcb_defines.vh"

module tcb_snoop_chk #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128
) (
    input wire clk,
    input wire rst_n,

    input wire                        s_snp_valid,
    input wire [   `TCB_SNP_OP_W-1:0] s_snp_op,
    input wire [   `TCB_SNP_ID_W-1:0] s_snp_id,
    input wire [`TCB_LINE_ADDR_W-1:0] s_snp_addr,
    input wire                        m_cam_valid,
    input wire [`TCB_LINE_ADDR_W-1:0] m_cam_addr,
    input wire [          NUM_WT-1:0] cam_match_w,
    input wire [          NUM_RT-1:0] cam_match_r,
    input wire [          NUM_WT-1:0] head_w,
    input wire [          NUM_RT-1:0] head_r,
    input wire                        m_wtrk_valid,
    input wire [  $clog2(NUM_WT)-1:0] m_wtrk_idx,
    input wire                        m_wtrk_data,
    input wire [  $clog2(NUM_WT)-1:0] m_wtrk_slot,
    input wire                        m_rtrk_valid,
    input wire [  $clog2(NUM_RT)-1:0] m_rtrk_idx,
    input wire                        m_lbrd_valid,
    input wire [  $clog2(NUM_WT)-1:0] m_lbrd_slot,
    input wire [   `TCB_SNP_ID_W-1:0] m_lbrd_id,
    input wire                        m_snprsp_valid,
    input wire [`TCB_SNPRSP_OP_W-1:0] m_snprsp_op,
    input wire [   `TCB_SNP_ID_W-1:0] m_snprsp_id,
    input wire                        ev_snoop,

    // Internal
    input wire decide_valid_reg
);

  localparam CAM_STAGE = 2;
  localparam DECIDE_STAGE = 3;
  localparam READ_STAGE = 4;
  localparam ANSWER_STAGE = 6;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire data_decision = m_wtrk_valid && m_wtrk_data;

  // Count cycles out of reset, saturating, so that a stage is known to hold
  // only snoops taken after reset
  logic [2:0] live_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) live_cycles <= '0;
    else if (live_cycles != 3'd7) live_cycles <= live_cycles + 3'd1;
  end

  // Snoop opcodes
  a_snoop_op :
  assert property (s_snp_valid |-> s_snp_op == `TCB_SNP_INV);

  // One event per snoop, in the cycle after it arrives
  a_event_per_snoop :
  assert property (s_snp_valid |=> ev_snoop);
  a_event_only_for_snoop :
  assert property (ev_snoop |-> live_cycles >= 3'd1 && $past(s_snp_valid));

  // CAM search from the compare stage
  a_cam_search :
  assert property (s_snp_valid |-> ##CAM_STAGE m_cam_valid && m_cam_addr == $past(
      s_snp_addr, CAM_STAGE
  ));
  a_cam_only_for_snoop :
  assert property (m_cam_valid |-> live_cycles >= CAM_STAGE && $past(s_snp_valid, CAM_STAGE));

  // At most one head per line, and the decision names it
  a_target_onehot :
  assert property (decide_valid_reg |-> $onehot0({cam_match_r & head_r, cam_match_w & head_w}));
  a_decide_only_for_snoop :
  assert property (m_wtrk_valid || m_rtrk_valid |-> live_cycles >= DECIDE_STAGE && $past(
      s_snp_valid, DECIDE_STAGE
  ));
  a_write_target :
  assert property (m_wtrk_valid |-> cam_match_w[m_wtrk_idx] && head_w[m_wtrk_idx]);
  a_read_target :
  assert property (m_rtrk_valid |-> cam_match_r[m_rtrk_idx] && head_r[m_rtrk_idx]);
  a_write_head_taken :
  assert property (decide_valid_reg && (cam_match_w & head_w) != '0 |-> m_wtrk_valid);
  a_read_head_taken :
  assert property (decide_valid_reg && (cam_match_r & head_r) != '0 |-> m_rtrk_valid);

  // Slot read one cycle after a data decision, and only then
  a_read_after_data :
  assert property (data_decision |=> m_lbrd_valid && m_lbrd_slot == $past(
      m_wtrk_slot
  ) && m_lbrd_id == $past(
      s_snp_id, READ_STAGE
  ));
  a_read_only_for_data :
  assert property (m_lbrd_valid |-> live_cycles >= READ_STAGE && $past(data_decision));

  // Exactly one answer per snoop, in arrival order, six cycles after it
  a_answer_per_snoop :
  assert property (s_snp_valid |-> ##ANSWER_STAGE m_snprsp_valid && m_snprsp_id == $past(
      s_snp_id, ANSWER_STAGE
  ));
  a_answer_only_for_snoop :
  assert property (m_snprsp_valid |-> live_cycles >= ANSWER_STAGE && $past(
      s_snp_valid, ANSWER_STAGE
  ));

  // Data answer exactly when the slot was read, two cycles before
  a_answer_op :
  assert property (m_snprsp_valid |-> (m_snprsp_op == `TCB_SNPRSP_DATA) == $past(m_lbrd_valid, 2));
  a_answer_data_id :
  assert property (m_snprsp_valid && m_snprsp_op == `TCB_SNPRSP_DATA |-> m_snprsp_id == $past(
      m_lbrd_id, 2
  ));

endmodule

bind tcb_snoop tcb_snoop_chk #(
    .NUM_WT(NUM_WT),
    .NUM_RT(NUM_RT)
) u_tcb_snoop_chk (.*);
