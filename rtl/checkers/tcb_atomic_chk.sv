// Atomic unit checker

`include "tcb_defines.vh"

module tcb_atomic_chk #(
    parameter NUM_WT = 128
) (
    input wire clk,
    input wire rst_n,

    input wire                          s_aop_valid,
    input wire                          s_aop_ready,
    input wire [       `TCB_OPND_W-1:0] s_aop_idx,
    input wire [       `TCB_ATOP_W-1:0] s_aop_atop,
    input wire [   `TCB_AXI_SIZE_W-1:0] s_aop_size,
    input wire [`TCB_LINE_OFFSET_W-1:0] s_aop_offset,
    input wire                          s_aopw_valid,
    input wire [       `TCB_OPND_W-1:0] s_aopw_idx,
    input wire                          s_aexe_valid,
    input wire                          s_aexe_ready,
    input wire [    $clog2(NUM_WT)-1:0] s_aexe_idx,
    input wire [       `TCB_OPND_W-1:0] s_aexe_opnd,
    input wire                          s_aexe_armed,
    input wire                          m_aexe_done_valid,
    input wire [    $clog2(NUM_WT)-1:0] m_aexe_done_idx,
    input wire                          s_afail_valid,
    input wire [       `TCB_OPND_W-1:0] s_afail_opnd,
    input wire                          m_arw_valid,
    input wire                          m_arw_ready,
    input wire [    $clog2(NUM_WT)-1:0] m_arw_slot,
    input wire                          m_arw_armed,
    input wire [ `TCB_OPND_ENTRIES-1:0] aret_ready_vec,
    input wire                          s_aret_done_valid,
    input wire [       `TCB_OPND_W-1:0] s_aret_done_idx,
    input wire                          idle,

    // Internal
    input wire [`TCB_OPND_ENTRIES-1:0] busy_reg,
    input wire [`TCB_OPND_ENTRIES-1:0] operand_reg,
    input wire [`TCB_OPND_ENTRIES-1:0] done_reg,
    input wire [`TCB_OPND_ENTRIES-1:0] fail_reg,
    input wire [`TCB_OPND_ENTRIES-1:0] returned_reg,
    input wire                         hold_valid_reg,
    input wire                         exec_fire,
    input wire                         alu_equal
);

  localparam ENTRIES = `TCB_OPND_ENTRIES;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Entries between execution and landing
  logic [ENTRIES-1:0] executing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      executing <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (s_aexe_valid && s_aexe_opnd == e) executing[e] <= 1'b1;
        else if (done_reg[e] || !busy_reg[e]) executing[e] <= 1'b0;
      end
    end
  end

  wire alloc_fire = s_aop_valid && s_aop_ready;
  wire cas = s_aop_atop == `TCB_ATOP_CAS;
  wire [6:0] window_bytes = 7'd1 << s_aop_size;

  // Ingress allocates only well-formed atomics
  a_alloc_opcode :
  assert property (alloc_fire |-> s_aop_atop inside {`TCB_ATOP_FETCH_ADD, `TCB_ATOP_SWAP,
                                                     `TCB_ATOP_CAS});
  a_alloc_size :
  assert property (alloc_fire |-> cas ? s_aop_size inside {3'd3, 3'd4, 3'd5} :
                                        s_aop_size inside {3'd2, 3'd3});
  a_alloc_aligned :
  assert property (alloc_fire |-> (s_aop_offset & (window_bytes[5:0] - 6'd1)) == 6'd0);
  a_alloc_free_entry :
  assert property (alloc_fire |-> !busy_reg[s_aop_idx]);
  a_ready_when_free :
  assert property (s_aop_ready == (busy_reg != '1));

  // One W beat per entry, before its execution
  a_operand_once :
  assert property (s_aopw_valid |-> busy_reg[s_aopw_idx] && !operand_reg[s_aopw_idx]);

  // The write tracker executes once, after the W beat
  a_exec_entry :
  assert property (s_aexe_valid |-> busy_reg[s_aexe_opnd] && operand_reg[s_aexe_opnd] &&
      !executing[s_aexe_opnd] && !done_reg[s_aexe_opnd] && !fail_reg[s_aexe_opnd]);
  a_exec_offers_read :
  assert property (s_aexe_valid |-> m_arw_valid);

  // An execution refused for a snoop read is held and read later. A new one
  // offered meanwhile shares a snoop read of its slot and never waits.
  a_hold_on_refusal :
  assert property (m_arw_valid && !m_arw_ready |=> hold_valid_reg);
  a_hold_only_after_refusal :
  assert property (hold_valid_reg |-> $past(m_arw_valid && !m_arw_ready) || $past(hold_valid_reg));
  a_hold_offers_read :
  assert property (hold_valid_reg |-> m_arw_valid);
  a_exec_armed :
  assert property (s_aexe_valid |-> s_aexe_armed);
  a_read_armed :
  assert property (m_arw_armed == (hold_valid_reg || s_aexe_armed));
  a_hold_one_waits :
  assert property (hold_valid_reg && s_aexe_valid |-> m_arw_ready);
  a_fail_entry :
  assert property (s_afail_valid |-> busy_reg[s_afail_opnd] && !executing[s_afail_opnd] &&
      !done_reg[s_afail_opnd] && !fail_reg[s_afail_opnd]);
  a_fail_not_exec :
  assert property (!(s_afail_valid && s_aexe_valid && s_afail_opnd == s_aexe_opnd));

  // Landing two cycles after the read, on the slot read
  a_landing :
  assert property (exec_fire |-> ##2 m_aexe_done_valid && m_aexe_done_idx == $past(m_arw_slot, 2));
  a_landing_only_after_exec :
  assert property (m_aexe_done_valid |-> $past(exec_fire, 2));

  // Old value served once, and only after landing or failure
  a_return_ready :
  assert property (s_aret_done_valid |-> aret_ready_vec[s_aret_done_idx]);
  a_ready_vec :
  assert property (aret_ready_vec == (busy_reg & (done_reg | fail_reg) & ~returned_reg));
  a_idle :
  assert property (idle == (busy_reg == '0));

  // Compare outcomes, for coverage
  c_compare_equal :
  cover property ($past(exec_fire) && alu_equal);
  c_compare_differs :
  cover property ($past(exec_fire) && !alu_equal);

endmodule

bind tcb_atomic tcb_atomic_chk #(.NUM_WT(NUM_WT)) u_tcb_atomic_chk (.*);
