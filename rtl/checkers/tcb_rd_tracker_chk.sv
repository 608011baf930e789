// Read tracker checker

`include "tcb_defines.vh"

module tcb_rd_tracker_chk #(
    parameter NUM_RT = 128
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [                 NUM_RT-1:0] valid_vec,
    input logic [                 NUM_RT-1:0] holds_vec,
    input logic [                 NUM_RT-1:0] head_vec,
    input logic [NUM_RT*`TCB_LINE_ADDR_W-1:0] addr_bus,
    input logic                               s_alloc_valid,
    input logic                               s_alloc_ready,
    input logic [         $clog2(NUM_RT)-1:0] s_alloc_idx,
    input logic                               quarantined,
    input logic                               m_acq_valid,
    input logic                               m_acq_ready,
    input logic [         $clog2(NUM_RT)-1:0] m_acq_idx,
    input logic [          `TCB_ACQ_OP_W-1:0] m_acq_op,
    input logic [       `TCB_LINE_ADDR_W-1:0] m_acq_addr,
    input logic                               m_acq_latency,
    input logic                               m_rel_valid,
    input logic                               m_rel_ready,
    input logic [         $clog2(NUM_RT)-1:0] m_rel_idx,
    input logic [          `TCB_REL_OP_W-1:0] m_rel_op,
    input logic [       `TCB_LINE_ADDR_W-1:0] m_rel_addr,
    input logic                               m_leave_valid,
    input logic [         $clog2(NUM_RT)-1:0] m_leave_idx,
    input logic                               s_rsp0_valid,
    input logic [          `TCB_RSP_OP_W-1:0] s_rsp0_op,
    input logic                               s_rsp1_valid,
    input logic [          `TCB_RSP_OP_W-1:0] s_rsp1_op,
    input logic                               s_dat_valid,
    input logic [         $clog2(NUM_RT)-1:0] s_dat_idx,
    input logic                               s_fill_done_valid,
    input logic [         $clog2(NUM_RT)-1:0] s_fill_done_idx,
    input logic                               s_snp_valid,
    input logic [         $clog2(NUM_RT)-1:0] s_snp_idx,
    input logic [                 NUM_RT-1:0] ret_ready_vec,
    input logic                               s_ret_done_valid,
    input logic [         $clog2(NUM_RT)-1:0] s_ret_done_idx,
    input logic [                 NUM_RT-1:0] insert_match_vec,
    input logic                               poison_found
);

  localparam ADDR_W = `TCB_LINE_ADDR_W;

  // Allocation takes a free tracker
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_alloc_valid && s_alloc_ready |-> !valid_vec[s_alloc_idx]);

  // An offered acquire stays until it is taken
  // A refused bulk acquire may give way to a latency-class acquire
  a_acq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_acq_valid && !m_acq_ready |=> m_acq_valid && ($stable(
      m_acq_idx
  ) && $stable(
      m_acq_op
  ) && $stable(
      m_acq_addr
  ) && $stable(
      m_acq_latency
  ) || !$past(
      m_acq_latency
  ) && m_acq_latency));

  // A CleanEvict is withdrawn only when a snoop took its line
  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rel_valid && !m_rel_ready && !(s_snp_valid && s_snp_idx == m_rel_idx) |=>
      m_rel_valid && $stable(
      m_rel_idx
  ) && $stable(
      m_rel_addr
  ));

  a_rel_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rel_valid |-> m_rel_op == `TCB_REL_CLEAN_EVICT && valid_vec[m_rel_idx] &&
      holds_vec[m_rel_idx] && m_rel_addr == addr_bus[m_rel_idx*ADDR_W+:ADDR_W]);

  // Acquires come from heads that hold nothing, with their own address
  a_acq_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_acq_valid |-> valid_vec[m_acq_idx] && head_vec[m_acq_idx] && !holds_vec[m_acq_idx] &&
      m_acq_addr == addr_bus[m_acq_idx*ADDR_W+:ADDR_W]);

  a_leave_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_leave_valid |-> valid_vec[m_leave_idx] && head_vec[m_leave_idx] && !holds_vec[m_leave_idx]);

  // Only Error answers a read on the response channel
  a_rsp_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_rsp0_valid |-> s_rsp0_op == `TCB_RSP_ERROR) and
      (s_rsp1_valid |-> s_rsp1_op == `TCB_RSP_ERROR));

  // Data and snoops name live trackers
  a_dat_valid :
  assert property (@(posedge clk) disable iff (!rst_n) s_dat_valid |-> valid_vec[s_dat_idx]);

  a_fill_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fill_done_valid |-> valid_vec[s_fill_done_idx]);

  a_snoop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) s_snp_valid |-> valid_vec[s_snp_idx]);

  // R done only for a line op that R may return
  a_ret_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ret_done_valid |-> ret_ready_vec[s_ret_done_idx]);

  // Flag the trackers held by a quarantine in their own cycle
  logic [NUM_RT-1:0] held_vec;
  for (genvar i = 0; i < NUM_RT; i++) begin : g_held
    assign held_vec[i] = g_entry[i].u_entry.valid_reg && (g_entry[i].u_entry.quarantined_reg ||
        g_entry[i].u_entry.poisoned_reg && !g_entry[i].u_entry.left_reg);
  end

  a_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n) quarantined == |held_vec);

  // Leave bound of the chain-failed trackers
  // Count as on the write side, which alone has landings. Read data that ends a quarantine
  // holds the tracker for one more cycle until its fill done, within the 2 cycles.
  localparam logic [1:0] OWN_NONE = 2'd0;
  localparam logic [1:0] OWN_HELD = 2'd2;
  localparam int LEAVE_AFTER_ANSWER = 2;
  localparam int LEAVE_AFTER_RELEASE = 1;
  localparam int LEAVE_AFTER_HEAD = 1;

  for (genvar i = 0; i < NUM_RT; i++) begin : g_leave_bound
    logic chain_failed;
    logic leaving;
    logic start_answer;
    logic start_release;
    logic start_head;
    logic quarantined_q;
    logic held_q;
    logic head_q;
    logic armed;
    int   excused;
    int   slack;
    int   slack_q;

    always_comb begin
      chain_failed = g_entry[i].u_entry.valid_reg && !g_entry[i].u_entry.left_reg &&
          (g_entry[i].u_entry.timed_out_reg || g_entry[i].u_entry.poisoned_reg);
      leaving = m_leave_valid && m_leave_idx == i;
      start_answer = chain_failed && quarantined_q && !g_entry[i].u_entry.quarantined_reg &&
          g_entry[i].u_entry.own_reg == OWN_NONE;
      start_release = chain_failed && held_q && !quarantined_q &&
          g_entry[i].u_entry.own_reg == OWN_NONE;
      start_head = chain_failed && g_entry[i].u_entry.poisoned_reg && head_vec[i] && !head_q;
      excused = int'(m_leave_valid && !leaving) +
          int'(insert_match_vec[i] && !g_entry[i].u_entry.succ_valid_reg) +
          int'(poison_found && g_entry[i].u_entry.succ_valid_reg &&
               !g_entry[i].u_entry.poison_sent_reg);
      if (armed) slack = slack_q + excused;
      else if (start_answer) slack = LEAVE_AFTER_ANSWER + excused;
      else if (start_release) slack = LEAVE_AFTER_RELEASE + excused;
      else slack = LEAVE_AFTER_HEAD + excused;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        quarantined_q <= 1'b0;
        held_q <= 1'b0;
        head_q <= 1'b0;
        armed <= 1'b0;
        slack_q <= 0;
      end else begin
        quarantined_q <= g_entry[i].u_entry.quarantined_reg;
        held_q <= g_entry[i].u_entry.own_reg == OWN_HELD;
        head_q <= head_vec[i];
        armed <= chain_failed && !leaving && (armed || start_answer || start_release || start_head);
        slack_q <= slack - 1;
      end
    end

    always @(posedge clk) begin
      if (rst_n && (armed || start_answer || start_release || start_head) && !leaving) begin
        a_leave_bound :
        assert (slack > 0)
        else $error("chain-failed read tracker %0d has not left its chain in its bound", i);
      end
    end
  end

  // Never two read trackers requesting or holding one line
  always @(posedge clk) begin
    if (rst_n && m_acq_valid && m_acq_ready) begin
      for (int j = 0; j < NUM_RT; j++) begin
        a_acq_single :
        assert (!(holds_vec[j] && addr_bus[j*ADDR_W+:ADDR_W] == m_acq_addr))
        else $error("acquire of tracker %0d while tracker %0d holds its line", m_acq_idx, j);
      end
    end
  end

endmodule

bind tcb_rd_tracker tcb_rd_tracker_chk #(
    .NUM_RT(NUM_RT)
) u_tcb_rd_tracker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid_vec(valid_vec),
    .holds_vec(holds_vec),
    .head_vec(head_vec),
    .addr_bus(addr_bus),
    .s_alloc_valid(s_alloc_valid),
    .s_alloc_ready(s_alloc_ready),
    .s_alloc_idx(s_alloc_idx),
    .quarantined(quarantined),
    .m_acq_valid(m_acq_valid),
    .m_acq_ready(m_acq_ready),
    .m_acq_idx(m_acq_idx),
    .m_acq_op(m_acq_op),
    .m_acq_addr(m_acq_addr),
    .m_acq_latency(m_acq_latency),
    .m_rel_valid(m_rel_valid),
    .m_rel_ready(m_rel_ready),
    .m_rel_idx(m_rel_idx),
    .m_rel_op(m_rel_op),
    .m_rel_addr(m_rel_addr),
    .m_leave_valid(m_leave_valid),
    .m_leave_idx(m_leave_idx),
    .s_rsp0_valid(s_rsp0_valid),
    .s_rsp0_op(s_rsp0_op),
    .s_rsp1_valid(s_rsp1_valid),
    .s_rsp1_op(s_rsp1_op),
    .s_dat_valid(s_dat_valid),
    .s_dat_idx(s_dat_idx),
    .s_fill_done_valid(s_fill_done_valid),
    .s_fill_done_idx(s_fill_done_idx),
    .s_snp_valid(s_snp_valid),
    .s_snp_idx(s_snp_idx),
    .ret_ready_vec(ret_ready_vec),
    .s_ret_done_valid(s_ret_done_valid),
    .s_ret_done_idx(s_ret_done_idx),
    .insert_match_vec(insert_match_vec),
    .poison_found(poison_found)
);
