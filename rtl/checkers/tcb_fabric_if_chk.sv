// Fabric interface checker

`include "tcb_defines.vh"

module tcb_fabric_if_chk #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128
) (
    input wire clk,
    input wire rst_n,

    input wire                         m_req_wacq_valid,
    input wire [       `TCB_TXN_W-1:0] m_req_wacq_txn,
    input wire                         m_req_racq_valid,
    input wire [       `TCB_TXN_W-1:0] m_req_racq_txn,
    input wire                         m_req_wrel_valid,
    input wire                         m_req_rrel_valid,
    input wire [   `TCB_CRD_ACQ_W-1:0] m_req_acq_credit,
    input wire [   `TCB_CRD_REL_W-1:0] m_req_rel_credit,
    input wire [   `TCB_CRD_ACK_W-1:0] m_rsp_ack_credit,
    input wire [`TCB_CRD_SNPRSP_W-1:0] m_rsp_snp_credit,
    input wire [   `TCB_CRD_DAT_W-1:0] m_dat_credit,
    input wire                         m_rsp_ack0_valid,
    input wire [       `TCB_TXN_W-1:0] m_rsp_ack0_txn,
    input wire                         m_rsp_ack1_valid,
    input wire [       `TCB_TXN_W-1:0] m_rsp_ack1_txn,
    input wire                         m_rsp_snp_valid,
    input wire [ `TCB_SNPRSP_OP_W-1:0] m_rsp_snp_op,
    input wire [    `TCB_SNP_ID_W-1:0] m_rsp_snp_id,
    input wire                         m_dat_valid,
    input wire [  `TCB_DAT_KIND_W-1:0] m_dat_kind,
    input wire [       `TCB_TXN_W-1:0] m_dat_id,
    input wire                         s_snp_valid,
    input wire [   `TCB_CRD_SNP_W-1:0] s_snp_credit,
    input wire                         s_rsp0_valid,
    input wire                         s_rsp1_valid,
    input wire [   `TCB_CRD_RSP_W-1:0] s_rsp_credit,
    input wire                         s_dat_valid,
    input wire [ `TCB_CRD_DATIN_W-1:0] s_dat_credit,
    input wire                         s_wacq_valid,
    input wire                         s_wacq_ready,
    input wire [    `TCB_ACQ_OP_W-1:0] s_wacq_op,
    input wire [   $clog2(NUM_WT)-1:0] s_wacq_idx,
    input wire                         s_racq_valid,
    input wire                         s_racq_ready,
    input wire [    `TCB_ACQ_OP_W-1:0] s_racq_op,
    input wire [   $clog2(NUM_RT)-1:0] s_racq_idx,
    input wire                         s_wrel_valid,
    input wire                         s_wrel_ready,
    input wire [    `TCB_REL_OP_W-1:0] s_wrel_op,
    input wire [   $clog2(NUM_WT)-1:0] s_wrel_idx,
    input wire                         s_rrel_valid,
    input wire                         s_rrel_ready,
    input wire [    `TCB_REL_OP_W-1:0] s_rrel_op,
    input wire [   $clog2(NUM_RT)-1:0] s_rrel_idx,
    input wire                         m_relrd_valid,
    input wire                         m_relrd_ready,
    input wire                         s_snprsp_valid,
    input wire [ `TCB_SNPRSP_OP_W-1:0] s_snprsp_op,
    input wire                         s_rdat_valid,
    input wire                         fill_free,
    input wire                         m_wrsp0_valid,
    input wire [    `TCB_RSP_OP_W-1:0] m_wrsp0_op,
    input wire                         m_wrsp1_valid,
    input wire [    `TCB_RSP_OP_W-1:0] m_wrsp1_op,
    input wire                         m_rrsp0_valid,
    input wire [    `TCB_RSP_OP_W-1:0] m_rrsp0_op,
    input wire                         m_rrsp1_valid,
    input wire [    `TCB_RSP_OP_W-1:0] m_rrsp1_op,
    input wire                         m_wtmo_valid,
    input wire [   $clog2(NUM_WT)-1:0] m_wtmo_idx,
    input wire                         m_rtmo_valid,
    input wire [   $clog2(NUM_RT)-1:0] m_rtmo_idx,
    input wire [                  3:0] credit_reserve,

    // Internal
    input wire [                           5:0] acq_count,
    input wire [                           1:0] acq_use,
    input wire [                           5:0] rel_count,
    input wire [                           1:0] rel_use,
    input wire [                           5:0] ack_count,
    input wire [                           5:0] dat_free,
    input wire [                           5:0] snprsp_free,
    input wire [$clog2(`TCB_SNP_CREDITS+1)-1:0] snp_out,
    input wire                                  snp_reserve,
    input wire                                  wrel_fire,
    input wire                                  wrel_data_fire,
    input wire                                  rrel_fire,
    input wire                                  w_send,
    input wire                                  r_send,
    input wire                                  w_cand_valid,
    input wire                                  r_cand_valid,
    input wire                                  w_cand_latency,
    input wire                                  r_cand_latency,
    input wire [                    NUM_WT-1:0] w_busy,
    input wire [                    NUM_RT-1:0] r_busy,
    input wire [                    NUM_WT-1:0] w_reported,
    input wire [                    NUM_RT-1:0] r_reported,
    input wire [                    NUM_WT-1:0] ack_set_w,
    input wire [                    NUM_RT-1:0] ack_set_r,
    input wire [                    NUM_WT-1:0] ack_owed_w,
    input wire [                    NUM_RT-1:0] ack_owed_r,
    input wire [                    NUM_WT-1:0] ack_owed_lat_w,
    input wire                                  s_wacq_latency,
    input wire                                  resend0,
    input wire                                  resend1,
    input wire                                  side0,
    input wire                                  side1,
    input wire [            $clog2(NUM_WT)-1:0] widx0,
    input wire [            $clog2(NUM_WT)-1:0] widx1,
    input wire [            $clog2(NUM_RT)-1:0] ridx0,
    input wire [            $clog2(NUM_RT)-1:0] ridx1,
    input wire [             `TCB_RSP_OP_W-1:0] rin0_op_reg,
    input wire [             `TCB_RSP_OP_W-1:0] rin1_op_reg,
    input wire                                  final0,
    input wire                                  final1,
    input wire                                  din_valid_reg,
    input wire                                  dside,
    input wire [            $clog2(NUM_WT)-1:0] dwidx,
    input wire [            $clog2(NUM_RT)-1:0] dridx
);

  localparam CREDIT_MAX = 63;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Credits the home handed out and the bridge holds, counted here
  int home_snp;
  int home_rsp;
  int home_dat;
  int dat_out_held;

  // Credits the home gave the bridge minus flits sent, counted from the ports
  int shadow_acq;
  int shadow_rel;
  int shadow_ack;
  int shadow_snprsp;
  int shadow_dat;

  always @(posedge clk) begin
    if (!rst_n) begin
      home_snp <= 0;
      home_rsp <= 0;
      home_dat <= 0;
      shadow_acq <= 0;
      shadow_rel <= 0;
      shadow_ack <= 0;
      shadow_snprsp <= 0;
      shadow_dat <= 0;
    end else begin
      shadow_acq <= shadow_acq + int'(m_req_acq_credit) - int'(m_req_wacq_valid) -
          int'(m_req_racq_valid);
      shadow_rel <= shadow_rel + int'(m_req_rel_credit) - int'(m_req_wrel_valid) -
          int'(m_req_rrel_valid);
      shadow_ack <= shadow_ack + int'(m_rsp_ack_credit) - int'(m_rsp_ack0_valid) -
          int'(m_rsp_ack1_valid);
      shadow_snprsp <= shadow_snprsp + int'(m_rsp_snp_credit) - int'(m_rsp_snp_valid);
      shadow_dat <= shadow_dat + int'(m_dat_credit) - int'(m_dat_valid);
      home_snp <= home_snp + int'(s_snp_credit) - int'(s_snp_valid);
      home_rsp <= home_rsp + int'(s_rsp_credit) - int'(s_rsp0_valid) - int'(s_rsp1_valid);
      home_dat <= home_dat + int'(s_dat_credit) - int'(s_dat_valid);
    end
  end

  assign dat_out_held = int'(dat_free) + int'(snp_out);

  // Every flit had a credit
  a_flits_have_credits :
  assert property (shadow_acq >= 0 && shadow_rel >= 0 && shadow_ack >= 0 && shadow_snprsp >= 0 &&
      shadow_dat >= 0);

  // Sender credits never go negative or past the counter
  a_acq_credit_use :
  assert property (int'(acq_use) <= int'(acq_count));
  a_acq_credit_max :
  assert property (int'(acq_count) + int'(m_req_acq_credit) <= CREDIT_MAX);
  a_rel_credit_use :
  assert property (int'(rel_use) <= int'(rel_count));
  a_rel_credit_max :
  assert property (int'(rel_count) + int'(m_req_rel_credit) <= CREDIT_MAX);
  a_ack_credit_max :
  assert property (int'(ack_count) + int'(m_rsp_ack_credit) <= CREDIT_MAX);
  a_dat_credit_use :
  assert property (int'(wrel_data_fire) + int'(snp_reserve) <= int'(dat_free));
  a_dat_credit_max :
  assert property (dat_out_held + int'(m_dat_credit) <= CREDIT_MAX);
  a_snprsp_credit_use :
  assert property (int'(snp_reserve) <= int'(snprsp_free));
  a_snprsp_credit_max :
  assert property (int'(snprsp_free) + int'(snp_out) + int'(m_rsp_snp_credit) <= CREDIT_MAX);

  // Bulk acquires leave the latency reserve behind
  a_bulk_reserve :
  assert property ((w_send && !w_cand_latency) || (r_send && !r_cand_latency) |->
      int'(acq_count) - int'(acq_use) >= int'(credit_reserve));

  // An offered acquire waits only for credits, and a bulk acquire never
  // leaves while the other side's latency-class acquire waits
  int w_need;
  int r_need;

  assign w_need = w_cand_latency ? 0 : int'(credit_reserve);
  assign r_need = r_cand_latency ? 0 : int'(credit_reserve);

  a_wacq_offer_sends :
  assert property (w_cand_valid && int'(acq_count) - int'(r_send) > w_need |-> w_send);
  a_racq_offer_sends :
  assert property (r_cand_valid && int'(acq_count) - int'(w_send) > r_need |-> r_send);
  a_acq_latency_ahead :
  assert property (!(w_send && !w_cand_latency && r_cand_valid && r_cand_latency && !r_send) &&
      !(r_send && !r_cand_latency && w_cand_valid && w_cand_latency && !w_send));

  // Turns for the last shared credit. A pair of slots is contested when both
  // could send and one credit is left for them. Exactly one of them sends
  // then, and never the winner of the pair's last contest.
  logic acq_contest;
  logic acq_seen;
  logic acq_last_r;
  int   acq_sendable;
  logic wrel_could;
  logic rrel_could;
  logic rel_contest;
  logic rel_seen;
  logic rel_last_r;
  logic ack_contest;
  logic ack_contest_q;
  logic ack_seen;
  logic ack_last_r;

  assign acq_sendable = w_cand_latency ? int'(acq_count) : int'(acq_count) - int'(credit_reserve);
  assign acq_contest = w_cand_valid && r_cand_valid && w_cand_latency == r_cand_latency &&
      acq_sendable == 1;
  assign wrel_could = s_wrel_valid && !ack_owed_w[s_wrel_idx] && !ack_set_w[s_wrel_idx] &&
      (s_wrel_op == `TCB_REL_CLEAN_EVICT || (int'(dat_free) > int'(snp_reserve) && m_relrd_ready));
  assign rrel_could = s_rrel_valid && !ack_owed_r[s_rrel_idx] && !ack_set_r[s_rrel_idx];
  assign rel_contest = wrel_could && rrel_could && rel_count == 1;
  assign ack_contest = |ack_owed_w && |ack_owed_r && ack_count == 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq_seen <= 1'b0;
      rel_seen <= 1'b0;
      ack_seen <= 1'b0;
      ack_contest_q <= 1'b0;
    end else begin
      if (acq_contest) begin
        acq_seen   <= 1'b1;
        acq_last_r <= r_send;
      end
      if (rel_contest) begin
        rel_seen   <= 1'b1;
        rel_last_r <= rrel_fire;
      end
      if (ack_contest_q) begin
        ack_seen   <= 1'b1;
        ack_last_r <= m_rsp_ack1_valid;
      end
      ack_contest_q <= ack_contest;
    end
  end

  a_acq_contest_one :
  assert property (acq_contest |-> w_send != r_send);
  a_acq_turns :
  assert property (acq_contest && acq_seen |-> r_send != acq_last_r);
  a_rel_contest_one :
  assert property (rel_contest |-> wrel_fire != rrel_fire);
  a_rel_turns :
  assert property (rel_contest && rel_seen |-> rrel_fire != rel_last_r);
  a_ack_contest_one :
  assert property (ack_contest_q |-> m_rsp_ack0_valid != m_rsp_ack1_valid);
  a_ack_turns :
  assert property (ack_contest_q && ack_seen |-> m_rsp_ack1_valid != ack_last_r);

  // Snoop credits only while a data-out and a snoop-response credit are set aside
  a_snp_out_max :
  assert property (snp_out <= `TCB_SNP_CREDITS);
  a_snp_credit_reserved :
  assert property (s_snp_credit |-> $past(snp_reserve));
  a_snprsp_has_snoop :
  assert property (s_snprsp_valid |-> snp_out != 0);
  a_home_snp_credit :
  assert property (home_snp >= 0 && home_snp <= `TCB_SNP_CREDITS);
  a_home_rsp_credit :
  assert property (home_rsp >= 0 && home_rsp <= `TCB_RSP_CREDITS);
  a_home_dat_credit :
  assert property (home_dat >= 0 && home_dat <= `TCB_FILL_DEPTH);

  // Snoop data and its response leave together
  a_snoop_data_with_response :
  assert property (m_dat_valid && m_dat_kind == `TCB_DAT_SNOOP |-> m_rsp_snp_valid &&
      m_rsp_snp_op == `TCB_SNPRSP_DATA && m_rsp_snp_id == m_dat_id);
  a_snoop_response_with_data :
  assert property (m_rsp_snp_valid && m_rsp_snp_op == `TCB_SNPRSP_DATA |-> m_dat_valid &&
      m_dat_kind == `TCB_DAT_SNOOP);
  a_snoop_input_data :
  assert property (s_snprsp_valid && s_snprsp_op == `TCB_SNPRSP_DATA |-> s_rdat_valid);

  // Release handshake with the line buffer and the flit a cycle later
  a_relrd_handshake :
  assert property (wrel_data_fire == (m_relrd_valid && m_relrd_ready));
  a_wrel_flit :
  assert property (wrel_fire |=> m_req_wrel_valid);
  a_wrel_flit_only_after_accept :
  assert property (m_req_wrel_valid |-> $past(wrel_fire));
  a_rrel_flit :
  assert property (rrel_fire == (s_rrel_valid && s_rrel_ready));
  a_rrel_flit_follows :
  assert property (m_req_rrel_valid == $past(rrel_fire));
  a_rrel_clean_evict :
  assert property (s_rrel_valid |-> s_rrel_op == `TCB_REL_CLEAN_EVICT);
  a_release_after_ack_w :
  assert property (wrel_fire |-> !ack_owed_w[s_wrel_idx]);
  a_release_after_ack_r :
  assert property (rrel_fire |-> !ack_owed_r[s_rrel_idx]);

  // A new acquire of a transaction waits for the CompAck of its last Grant
  a_acquire_after_ack_w :
  assert property (s_wacq_valid && s_wacq_ready |-> !ack_owed_w[s_wacq_idx] &&
      !ack_set_w[s_wacq_idx]);
  a_acquire_after_ack_r :
  assert property (s_racq_valid && s_racq_ready |-> !ack_owed_r[s_racq_idx] &&
      !ack_set_r[s_racq_idx]);
  a_acquire_flit_after_ack_w :
  assert property (m_req_wacq_valid |-> !ack_owed_w[m_req_wacq_txn[$clog2(NUM_WT)-1:0]]);
  a_acquire_flit_after_ack_r :
  assert property (m_req_racq_valid |-> !ack_owed_r[m_req_racq_txn[$clog2(NUM_RT)-1:0]]);

  // One request per transaction; a new one may start in the cycle the last
  // one is answered
  function automatic bit w_final_for(input logic [$clog2(NUM_WT)-1:0] idx);
    return (final0 && !side0 && widx0 == idx) || (final1 && !side1 && widx1 == idx) ||
        (din_valid_reg && !dside && dwidx == idx);
  endfunction

  function automatic bit r_final_for(input logic [$clog2(NUM_RT)-1:0] idx);
    return (final0 && side0 && ridx0 == idx) || (final1 && side1 && ridx1 == idx) ||
        (din_valid_reg && dside && dridx == idx);
  endfunction

  a_wacq_not_busy :
  assert property (s_wacq_valid && s_wacq_ready |-> !w_busy[s_wacq_idx] || w_final_for(s_wacq_idx));
  a_racq_not_busy :
  assert property (s_racq_valid && s_racq_ready |-> !r_busy[s_racq_idx] || r_final_for(s_racq_idx));
  a_wrel_not_busy :
  assert property (wrel_data_fire |-> !w_busy[s_wrel_idx] || w_final_for(s_wrel_idx));
  a_same_cycle_acq_rel :
  assert property (s_wacq_valid && s_wacq_ready && wrel_data_fire |-> s_wacq_idx != s_wrel_idx);
  a_ack_once_w :
  assert property ((ack_set_w & ack_owed_w) == 0);
  a_ack_once_r :
  assert property ((ack_set_r & ack_owed_r) == 0);

  // Answers only for outstanding requests; Retry never reaches a tracker
  a_rsp0_busy :
  assert property (final0 || resend0 |-> (side0 ? r_busy[ridx0] : w_busy[widx0]));
  a_rsp1_busy :
  assert property (final1 || resend1 |-> (side1 ? r_busy[ridx1] : w_busy[widx1]));
  a_dat_busy :
  assert property (din_valid_reg |-> (dside ? r_busy[dridx] : w_busy[dwidx]));
  a_same_txn_twice :
  assert property (final0 && final1 |-> side0 != side1 || (side0 ? ridx0 != ridx1 : widx0 != widx1));
  a_no_retry_w :
  assert property (!(m_wrsp0_valid && m_wrsp0_op == `TCB_RSP_RETRY) &&
      !(m_wrsp1_valid && m_wrsp1_op == `TCB_RSP_RETRY));
  a_no_retry_r :
  assert property (!(m_rrsp0_valid && m_rrsp0_op == `TCB_RSP_RETRY) &&
      !(m_rrsp1_valid && m_rrsp1_op == `TCB_RSP_RETRY));
  a_resend_is_retry :
  assert property ((!resend0 || rin0_op_reg == `TCB_RSP_RETRY) &&
      (!resend1 || rin1_op_reg == `TCB_RSP_RETRY));

  // Each side acquires with its own opcodes and is acknowledged on its slot
  a_racq_op :
  assert property (s_racq_valid |-> s_racq_op == `TCB_ACQ_READ_SHARED ||
      s_racq_op == `TCB_ACQ_READ_NO_SNOOP);
  a_wacq_op :
  assert property (s_wacq_valid |-> s_wacq_op == `TCB_ACQ_READ_UNIQUE ||
      s_wacq_op == `TCB_ACQ_CLAIM_UNIQUE);
  a_ack0_write_side :
  assert property (m_rsp_ack0_valid |-> !m_rsp_ack0_txn[`TCB_TXN_READ_BIT]);
  // Write-side CompAcks: latency level first, and a bulk CompAck passed
  // over by at most ACK_LAT_RUN latency CompAcks in a row. A CompAck is at the
  // level of its acquire, or at the latency level once a latency-class
  // acquire waits on its transaction.
  localparam ACK_LAT_RUN = 4;
  logic [NUM_WT-1:0] shadow_lat_w;
  logic [NUM_WT-1:0] owed_lat_past;
  logic [NUM_WT-1:0] owed_bulk_past;
  int ack_lat_run;
  logic ack_sent_lat;
  logic ack_bulk_waited;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_lat_w <= '0;
    end else if (s_wacq_valid && s_wacq_ready) begin
      shadow_lat_w[s_wacq_idx] <= s_wacq_latency;
    end else if (s_wacq_valid && s_wacq_latency &&
                 (ack_owed_w[s_wacq_idx] || ack_set_w[s_wacq_idx])) begin
      shadow_lat_w[s_wacq_idx] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    owed_lat_past  <= ack_owed_w & shadow_lat_w;
    owed_bulk_past <= ack_owed_w & ~shadow_lat_w;
  end

  assign ack_sent_lat = owed_lat_past[m_rsp_ack0_txn[$clog2(NUM_WT)-1:0]];
  assign ack_bulk_waited = |owed_bulk_past;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_lat_run <= 0;
    end else if (m_rsp_ack0_valid) begin
      if (ack_sent_lat && ack_bulk_waited) begin
        ack_lat_run <= ack_lat_run + 1;
      end else if (!ack_sent_lat) begin
        ack_lat_run <= 0;
      end
    end
  end

  a_ack_latency_level :
  assert property (ack_owed_lat_w == (ack_owed_w & shadow_lat_w));
  a_ack_latency_first :
  assert property (m_rsp_ack0_valid && |owed_lat_past &&
      (ack_lat_run < ACK_LAT_RUN || !ack_bulk_waited) |-> ack_sent_lat);
  a_ack_bulk_bound :
  assert property (m_rsp_ack0_valid && ack_lat_run == ACK_LAT_RUN && ack_bulk_waited
      |-> !ack_sent_lat);

  a_ack1_read_side :
  assert property (m_rsp_ack1_valid |-> m_rsp_ack1_txn[`TCB_TXN_READ_BIT]);
  a_racq_read_side :
  assert property (m_req_racq_valid |-> m_req_racq_txn[`TCB_TXN_READ_BIT]);

  // Timeouts: one per cycle, once per request
  a_one_timeout :
  assert property (!(m_wtmo_valid && m_rtmo_valid));
  a_wtmo_once :
  assert property (m_wtmo_valid |-> w_busy[m_wtmo_idx] && !w_reported[m_wtmo_idx]);
  a_rtmo_once :
  assert property (m_rtmo_valid |-> r_busy[m_rtmo_idx] && !r_reported[m_rtmo_idx]);

endmodule

bind tcb_fabric_if tcb_fabric_if_chk #(
    .NUM_WT(NUM_WT),
    .NUM_RT(NUM_RT)
) u_tcb_fabric_if_chk (.*);
