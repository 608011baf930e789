// Line buffer checker

`include "tcb_defines.vh"

module tcb_line_buffer_chk #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128,
    parameter FILL_DEPTH = `TCB_FILL_DEPTH
) (
    input wire clk,
    input wire rst_n,

    input wire                       s_w_valid,
    input wire                       s_w_ready,
    input wire                       s_fill_valid,
    input wire [     `TCB_TXN_W-1:0] s_fill_txn,
    input wire                       m_fill_done_valid,
    input wire [ $clog2(NUM_WT)-1:0] m_fill_done_idx,
    input wire                       m_rfill_done_valid,
    input wire [ $clog2(NUM_RT)-1:0] m_rfill_done_idx,
    input wire                       fill_free,
    input wire                       s_copy_valid,
    input wire                       s_copy_ready,
    input wire [ $clog2(NUM_WT)-1:0] s_copy_dst,
    input wire                       m_copy_done_valid,
    input wire [ $clog2(NUM_WT)-1:0] m_copy_done_dst,
    input wire                       s_arw_valid,
    input wire                       s_arw_ready,
    input wire [ $clog2(NUM_WT)-1:0] s_arw_slot,
    input wire                       s_arw_armed,
    input wire                       s_snprd_valid,
    input wire [ $clog2(NUM_WT)-1:0] s_snprd_slot,
    input wire [  `TCB_SNP_ID_W-1:0] s_snprd_id,
    input wire                       s_relrd_valid,
    input wire                       s_relrd_ready,
    input wire [`TCB_DAT_KIND_W-1:0] s_relrd_kind,
    input wire [     `TCB_TXN_W-1:0] s_relrd_txn,
    input wire                       m_rdat_valid,
    input wire [`TCB_DAT_KIND_W-1:0] m_rdat_kind,
    input wire [     `TCB_TXN_W-1:0] m_rdat_id,
    input wire                       s_rbeat_valid,
    input wire                       m_rbeat_valid,

    // Internal
    input wire                            copy_write,
    input wire                            fill_write,
    input wire                            copy_fire,
    input wire                            arw_fire,
    input wire                            relrd_fire,
    input wire                            arw_wait_reg,
    input wire [      $clog2(NUM_WT)-1:0] arw_wait_slot_reg,
    input wire                            rdat_valid_reg,
    input wire                            snoop_data_valid_reg,
    input wire                            snoop_out_valid_reg,
    input wire                            copy_write_atomic_reg,
    input wire                            bypass_land_next,
    input wire                            fill_push,
    input wire [$clog2(FILL_DEPTH+1)-1:0] fill_count,
    input wire [      $clog2(NUM_WT)-1:0] fill_head_idx,
    input wire                            wram_wr_en,
    input wire [      $clog2(NUM_WT)-1:0] wram_wr_addr,
    input wire                            wram_rd_en,
    input wire [      $clog2(NUM_WT)-1:0] wram_rd_addr,
    input wire                            rram_wr_en,
    input wire [      $clog2(NUM_RT)-1:0] s_rbeat_slot
);

  localparam WT_IDX_W = $clog2(NUM_WT);
  localparam RT_IDX_W = $clog2(NUM_RT);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Fill buffer: data-in credits keep it from overflowing
  a_fill_no_overflow :
  assert property (fill_push |-> fill_count < FILL_DEPTH);
  a_fill_count_range :
  assert property (fill_count <= FILL_DEPTH);
  a_fill_free_follows_write :
  assert property (fill_write |=> fill_free && m_fill_done_valid && m_fill_done_idx == $past(
      fill_head_idx
  ));
  a_fill_free_only_after_write :
  assert property (fill_free |-> $past(fill_write));
  a_rfill_done :
  assert property (s_fill_valid && s_fill_txn[`TCB_TXN_READ_BIT] |=> m_rfill_done_valid &&
      m_rfill_done_idx == $past(
      s_fill_txn[RT_IDX_W-1:0]
  ));
  a_rfill_done_only_after_fill :
  assert property (m_rfill_done_valid |-> $past(s_fill_valid && s_fill_txn[`TCB_TXN_READ_BIT]));
  a_fill_txn_padding :
  assert property (s_fill_valid |-> (s_fill_txn[`TCB_TXN_READ_BIT-1:0] >> WT_IDX_W) == 0);

  // Write-side write port: copy first, one write per cycle
  a_copy_write_wins :
  assert property (copy_write |-> !fill_write && !(s_w_valid && s_w_ready));
  a_fill_w_exclusive :
  assert property (!(fill_write && s_w_valid && s_w_ready));
  a_w_wait_bound :
  assert property (s_w_valid && !s_w_ready && !copy_write |=> s_w_ready || copy_write);
  a_fill_not_starved :
  assert property (fill_count != 0 && !copy_write && !fill_write |=> fill_write || copy_write);

  // Write-side read port: snoop, copy, release
  a_arw_ready_rule :
  assert property (s_arw_ready == (!s_snprd_valid || s_snprd_slot == s_arw_slot));
  a_copy_ready_rule :
  assert property (s_copy_ready == (!arw_wait_reg && !(s_copy_valid && s_snprd_valid)));
  a_copy_or_atomic :
  assert property (!(s_arw_valid && s_copy_valid && !arw_wait_reg));
  a_arw_armed :
  assert property (s_arw_valid |-> s_arw_armed);
  a_relrd_ready_rule :
  assert property (s_relrd_ready == (!s_snprd_valid && !snoop_data_valid_reg && !s_arw_armed &&
      !(s_copy_valid && s_copy_ready)));
  a_one_copy_port_read :
  assert property (!(arw_fire && copy_fire));

  // A snoop read never holds off an atomic's commit, which is taken on the
  // copy ready while no copy is offered
  a_atomic_commit_not_held_by_snoop :
  assert property (!s_copy_valid && !arw_wait_reg |-> s_copy_ready);

  // An atomic refused for a snoop read is offered again, unchanged, until it
  // is read, and no copy is taken meanwhile. Only an atomic whose slot the
  // snoop reads in the same cycle can go ahead of it.
  a_atomic_wait_offered :
  assert property (arw_wait_reg |-> s_arw_valid);
  a_atomic_wait_slot :
  assert property (arw_wait_reg && $past(
      arw_wait_reg
  ) |-> arw_wait_slot_reg == $past(
      arw_wait_slot_reg
  ));
  a_atomic_wait_ahead_shared :
  assert property (arw_wait_reg && s_arw_slot != arw_wait_slot_reg |-> s_snprd_valid &&
      s_snprd_slot == s_arw_slot);
  a_atomic_wait_alone :
  assert property (arw_wait_reg |-> !copy_fire);
  a_atomic_wait_only_after_refusal :
  assert property (arw_wait_reg |-> $past(arw_wait_reg || (s_arw_valid && !s_arw_ready)));

  // A snoop read of an atomic's slot is also its read
  a_atomic_shared_read :
  assert property (s_arw_valid && s_snprd_valid && s_snprd_slot == s_arw_slot |-> arw_fire);

  // Atomic result lands two cycles after its read, on its own slot
  a_atomic_write_latency :
  assert property (arw_fire |-> ##2 copy_write && copy_write_atomic_reg && wram_wr_en &&
      wram_wr_addr == $past(
      s_arw_slot, 2
  ));
  a_atomic_write_only_after_read :
  assert property (copy_write && copy_write_atomic_reg |-> $past(arw_fire, 2));
  a_atomic_no_copy_done :
  assert property (copy_write && copy_write_atomic_reg |-> !m_copy_done_valid);
  a_copy_done_latency :
  assert property (copy_fire |-> ##2 m_copy_done_valid && m_copy_done_dst == $past(s_copy_dst, 2));
  a_copy_done_only_after_copy :
  assert property (m_copy_done_valid |-> $past(copy_fire, 2));
  a_snoop_data :
  assert property (s_snprd_valid |-> ##2 m_rdat_valid && m_rdat_kind == `TCB_DAT_SNOOP &&
      m_rdat_id == $past(
      s_snprd_id, 2
  ));
  a_rdat_one_source :
  assert property (!(rdat_valid_reg && snoop_out_valid_reg));
  a_release_data :
  assert property (s_relrd_valid && s_relrd_ready |=> m_rdat_valid && m_rdat_kind == $past(
      s_relrd_kind
  ) && m_rdat_id == $past(
      s_relrd_txn
  ));
  a_rdat_only_after_read :
  assert property (m_rdat_valid |-> $past(s_snprd_valid, 2) || $past(relrd_fire));
  // A beat requested in the cycle of a one-cycle reset must be dropped. The
  // read return stage is still live in that cycle, so its request can be high.
  a_rbeat_latency :
  assert property (m_rbeat_valid == ($past(rst_n) && $past(s_rbeat_valid)));

  // The line buffer never reads a slot in the cycle it writes it, except a
  // read in an atomic's landing cycle, which takes the result by bypass
  a_write_array_no_same_slot :
  assert property (wram_wr_en && wram_rd_en && wram_wr_addr == wram_rd_addr |->
      copy_write && copy_write_atomic_reg && bypass_land_next);
  a_read_array_no_same_slot :
  assert property (rram_wr_en && s_rbeat_valid |-> s_fill_txn[RT_IDX_W-1:0] != s_rbeat_slot);

endmodule

bind tcb_line_buffer tcb_line_buffer_chk #(
    .NUM_WT(NUM_WT),
    .NUM_RT(NUM_RT),
    .FILL_DEPTH(FILL_DEPTH)
) u_tcb_line_buffer_chk (.*);
