// Snoop handler netlist reset check

`timescale 1ns / 10ps
`include "tcb_defines.vh"

module tb_gate_snoop;

  localparam NUM_WT = 32;
  localparam NUM_RT = 32;
  localparam WT_IDX_W = $clog2(NUM_WT);
  localparam RT_IDX_W = $clog2(NUM_RT);
  localparam RESET_CYCLES = 4;
  localparam CHECK_CYCLES = 16;

  reg                         clk = 1'b0;
  reg                         rst_n = 1'b0;

  reg                         s_snp_valid = 1'b0;
  reg  [   `TCB_SNP_OP_W-1:0] s_snp_op = {`TCB_SNP_OP_W{1'b0}};
  reg  [   `TCB_SNP_ID_W-1:0] s_snp_id = {`TCB_SNP_ID_W{1'b0}};
  reg  [`TCB_LINE_ADDR_W-1:0] s_snp_addr = {`TCB_LINE_ADDR_W{1'b0}};
  reg  [          NUM_WT-1:0] cam_match_w = {NUM_WT{1'b0}};
  reg  [          NUM_RT-1:0] cam_match_r = {NUM_RT{1'b0}};
  reg  [          NUM_WT-1:0] head_w = {NUM_WT{1'b0}};
  reg  [          NUM_RT-1:0] head_r = {NUM_RT{1'b0}};
  reg                         m_wtrk_data = 1'b0;
  reg  [        WT_IDX_W-1:0] m_wtrk_slot = {WT_IDX_W{1'b0}};

  wire                        m_cam_valid;
  wire [`TCB_LINE_ADDR_W-1:0] m_cam_addr;
  wire                        m_wtrk_valid;
  wire [        WT_IDX_W-1:0] m_wtrk_idx;
  wire                        m_rtrk_valid;
  wire [        RT_IDX_W-1:0] m_rtrk_idx;
  wire                        m_lbrd_valid;
  wire [        WT_IDX_W-1:0] m_lbrd_slot;
  wire [   `TCB_SNP_ID_W-1:0] m_lbrd_id;
  wire                        m_snprsp_valid;
  wire [`TCB_SNPRSP_OP_W-1:0] m_snprsp_op;
  wire [   `TCB_SNP_ID_W-1:0] m_snprsp_id;
  wire                        ev_snoop;

  tcb_snoop dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_snp_valid   (s_snp_valid),
      .s_snp_op      (s_snp_op),
      .s_snp_id      (s_snp_id),
      .s_snp_addr    (s_snp_addr),
      .m_cam_valid   (m_cam_valid),
      .m_cam_addr    (m_cam_addr),
      .cam_match_w   (cam_match_w),
      .cam_match_r   (cam_match_r),
      .head_w        (head_w),
      .head_r        (head_r),
      .m_wtrk_valid  (m_wtrk_valid),
      .m_wtrk_idx    (m_wtrk_idx),
      .m_wtrk_data   (m_wtrk_data),
      .m_wtrk_slot   (m_wtrk_slot),
      .m_rtrk_valid  (m_rtrk_valid),
      .m_rtrk_idx    (m_rtrk_idx),
      .m_lbrd_valid  (m_lbrd_valid),
      .m_lbrd_slot   (m_lbrd_slot),
      .m_lbrd_id     (m_lbrd_id),
      .m_snprsp_valid(m_snprsp_valid),
      .m_snprsp_op   (m_snprsp_op),
      .m_snprsp_id   (m_snprsp_id),
      .ev_snoop      (ev_snoop)
  );

  always #1.11 clk = ~clk;

  // Valids and events, which must be known once reset is released
  wire [5:0] control = {
    m_cam_valid, m_wtrk_valid, m_rtrk_valid, m_lbrd_valid, m_snprsp_valid, ev_snoop
  };

  localparam SNOOP_ID = 8'h5a;
  localparam ANSWER_CYCLES = 8;

  integer cycle;
  integer errors = 0;
  integer answered = 0;

  initial begin
    // Hold reset with the inputs idle, from unknown state
    $display("gate: tcb_snoop netlist, reset for %0d cycles from X", RESET_CYCLES);
    #0.5 $display("gate: control outputs at start %b", control);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.2 rst_n = 1'b1;

    // Check the control outputs in every idle cycle after reset
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        $display("gate: cycle %0d after reset, control outputs %b", cycle, control);
        errors = errors + 1;
      end
    end
    $display("gate: %0d idle cycles checked after reset", CHECK_CYCLES);

    // Send one snoop that hits no tracker and wait for its answer
    s_snp_valid = 1'b1;
    s_snp_id = SNOOP_ID;
    s_snp_addr = 42'h123_4567_89ab;
    @(negedge clk);
    s_snp_valid = 1'b0;
    for (cycle = 1; cycle <= ANSWER_CYCLES && answered == 0; cycle = cycle + 1) begin
      if (^control === 1'bx) begin
        $display("gate: cycle %0d after the snoop, control outputs %b", cycle, control);
        errors = errors + 1;
      end
      if (m_snprsp_valid === 1'b1) begin
        answered = cycle;
        if (m_snprsp_id !== SNOOP_ID || m_snprsp_op !== `TCB_SNPRSP_I) begin
          $display("gate: answer id %h op %b, expected id %h without data", m_snprsp_id,
                   m_snprsp_op, SNOOP_ID);
          errors = errors + 1;
        end
      end
      @(negedge clk);
    end
    if (answered == 0) begin
      $display("gate: no answer within %0d cycles", ANSWER_CYCLES);
      errors = errors + 1;
    end else $display("gate: snoop answered after %0d cycles", answered);

    if (errors == 0) $display("gate: tcb_snoop PASS");
    else $display("gate: tcb_snoop FAIL, %0d errors", errors);
    $finish;
  end

endmodule
