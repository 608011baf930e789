// Snoop answer bound proof

`include "tcb_defines.vh"

module tcb_snoop_fv #(
    parameter NUM_WT = 4,
    parameter NUM_RT = 4
) (
    input logic clk,
    input logic rst_n,

    // Fabric snoops and the credits the home returns
    input logic                         s_snp_valid,
    input logic [    `TCB_SNP_OP_W-1:0] s_snp_op,
    input logic [    `TCB_SNP_ID_W-1:0] s_snp_id,
    input logic [ `TCB_LINE_ADDR_W-1:0] s_snp_addr,
    input logic [`TCB_CRD_SNPRSP_W-1:0] m_rsp_snp_credit,
    input logic [   `TCB_CRD_DAT_W-1:0] m_dat_credit,
    input logic [   `TCB_CRD_REL_W-1:0] m_req_rel_credit,

    // Conflict CAM and write tracker answers, unconstrained
    input logic [        NUM_WT-1:0] cam_match_w,
    input logic [        NUM_RT-1:0] cam_match_r,
    input logic [        NUM_WT-1:0] head_w,
    input logic [        NUM_RT-1:0] head_r,
    input logic                      wtrk_data,
    input logic [$clog2(NUM_WT)-1:0] wtrk_slot,

    // Releases from the trackers, any pattern
    input logic                      s_wrel_valid,
    input logic [ `TCB_REL_OP_W-1:0] s_wrel_op,
    input logic [$clog2(NUM_WT)-1:0] s_wrel_idx,
    input logic                      s_rrel_valid,
    input logic [ `TCB_REL_OP_W-1:0] s_rrel_op,
    input logic [$clog2(NUM_RT)-1:0] s_rrel_idx,
    input logic                      wrel_ack_block,
    input logic                      rrel_ack_block,

    // Other line buffer traffic, any pattern
    input logic                      s_w_valid,
    input logic [$clog2(NUM_WT)-1:0] s_w_slot,
    input logic                      s_fill_valid,
    input logic [    `TCB_TXN_W-1:0] s_fill_txn,
    input logic                      s_copy_valid,
    input logic [$clog2(NUM_WT)-1:0] s_copy_src,
    input logic [$clog2(NUM_WT)-1:0] s_copy_dst,
    input logic                      s_arw_valid,
    input logic [$clog2(NUM_WT)-1:0] s_arw_slot,
    input logic                      s_arw_armed,
    input logic                      s_rbeat_valid,
    input logic [$clog2(NUM_RT)-1:0] s_rbeat_slot,

    // Snoop to watch, held for the whole run
    input logic [`TCB_SNP_ID_W-1:0] watch_id
);

  localparam CREDIT_W = 6;
  localparam CREDIT_MAX = 63;
  localparam ANSWER_BOUND = 8;
  localparam AGE_W = 4;
  localparam COUNT_W = 8;

  // Snoop handler
  logic                        cam_valid;
  logic [`TCB_LINE_ADDR_W-1:0] cam_addr;
  logic                        wtrk_valid;
  logic [  $clog2(NUM_WT)-1:0] wtrk_idx;
  logic                        rtrk_valid;
  logic [  $clog2(NUM_RT)-1:0] rtrk_idx;
  logic                        lbrd_valid;
  logic [  $clog2(NUM_WT)-1:0] lbrd_slot;
  logic [   `TCB_SNP_ID_W-1:0] lbrd_id;
  logic                        snprsp_valid;
  logic [`TCB_SNPRSP_OP_W-1:0] snprsp_op;
  logic [   `TCB_SNP_ID_W-1:0] snprsp_id;
  logic                        ev_snoop;

  tcb_snoop #(
      .NUM_WT(NUM_WT),
      .NUM_RT(NUM_RT)
  ) u_snoop (
      .clk(clk),
      .rst_n(rst_n),
      .s_snp_valid(s_snp_valid),
      .s_snp_op(s_snp_op),
      .s_snp_id(s_snp_id),
      .s_snp_addr(s_snp_addr),
      .m_cam_valid(cam_valid),
      .m_cam_addr(cam_addr),
      .cam_match_w(cam_match_w),
      .cam_match_r(cam_match_r),
      .head_w(head_w),
      .head_r(head_r),
      .m_wtrk_valid(wtrk_valid),
      .m_wtrk_idx(wtrk_idx),
      .m_wtrk_data(wtrk_data),
      .m_wtrk_slot(wtrk_slot),
      .m_rtrk_valid(rtrk_valid),
      .m_rtrk_idx(rtrk_idx),
      .m_lbrd_valid(lbrd_valid),
      .m_lbrd_slot(lbrd_slot),
      .m_lbrd_id(lbrd_id),
      .m_snprsp_valid(snprsp_valid),
      .m_snprsp_op(snprsp_op),
      .m_snprsp_id(snprsp_id),
      .ev_snoop(ev_snoop)
  );

  // Line buffer, for its write-side read port
  logic                       relrd_valid;
  logic                       relrd_ready;
  logic [ $clog2(NUM_WT)-1:0] relrd_slot;
  logic [`TCB_DAT_KIND_W-1:0] relrd_kind;
  logic [     `TCB_TXN_W-1:0] relrd_txn;
  logic [    `TCB_MASK_W-1:0] relrd_be;
  logic                       rdat_valid;
  logic [`TCB_DAT_KIND_W-1:0] rdat_kind;
  logic [     `TCB_TXN_W-1:0] rdat_id;
  logic [    `TCB_LINE_W-1:0] rdat_data;
  logic [    `TCB_MASK_W-1:0] rdat_be;
  logic [ $clog2(NUM_WT)-1:0] fill_mask_idx;
  logic                       w_ready;
  logic                       fill_done_valid;
  logic [ $clog2(NUM_WT)-1:0] fill_done_idx;
  logic                       rfill_done_valid;
  logic [ $clog2(NUM_RT)-1:0] rfill_done_idx;
  logic                       fill_free;
  logic                       copy_ready;
  logic                       copy_done_valid;
  logic [ $clog2(NUM_WT)-1:0] copy_done_dst;
  logic                       arw_ready;
  logic [    `TCB_LINE_W-1:0] ard_data;
  logic                       rbeat_valid;
  logic [    `TCB_LINE_W-1:0] rbeat_data;

  tcb_line_buffer #(
      .NUM_WT(NUM_WT),
      .NUM_RT(NUM_RT)
  ) u_line_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .s_w_valid(s_w_valid),
      .s_w_ready(w_ready),
      .s_w_slot(s_w_slot),
      .s_w_data('0),
      .s_w_strb('0),
      .s_fill_valid(s_fill_valid),
      .s_fill_txn(s_fill_txn),
      .s_fill_data('0),
      .fill_mask_idx(fill_mask_idx),
      .fill_mask('0),
      .m_fill_done_valid(fill_done_valid),
      .m_fill_done_idx(fill_done_idx),
      .m_rfill_done_valid(rfill_done_valid),
      .m_rfill_done_idx(rfill_done_idx),
      .fill_free(fill_free),
      .s_copy_valid(s_copy_valid),
      .s_copy_ready(copy_ready),
      .s_copy_src(s_copy_src),
      .s_copy_dst(s_copy_dst),
      .s_copy_mask('0),
      .m_copy_done_valid(copy_done_valid),
      .m_copy_done_dst(copy_done_dst),
      .s_arw_valid(s_arw_valid),
      .s_arw_ready(arw_ready),
      .s_arw_slot(s_arw_slot),
      .s_arw_armed(s_arw_armed),
      .m_ard_data(ard_data),
      .s_awr_data('0),
      .s_awr_mask('0),
      .s_snprd_valid(lbrd_valid),
      .s_snprd_slot(lbrd_slot),
      .s_snprd_id(lbrd_id),
      .s_relrd_valid(relrd_valid),
      .s_relrd_ready(relrd_ready),
      .s_relrd_slot(relrd_slot),
      .s_relrd_kind(relrd_kind),
      .s_relrd_txn(relrd_txn),
      .s_relrd_be(relrd_be),
      .m_rdat_valid(rdat_valid),
      .m_rdat_kind(rdat_kind),
      .m_rdat_id(rdat_id),
      .m_rdat_data(rdat_data),
      .m_rdat_be(rdat_be),
      .s_rbeat_valid(s_rbeat_valid),
      .s_rbeat_slot(s_rbeat_slot),
      .m_rbeat_valid(rbeat_valid),
      .m_rbeat_data(rbeat_data)
  );

  // Releases, data out and snoop credits
  logic                                  m_req_wrel_valid;
  logic [             `TCB_REL_OP_W-1:0] m_req_wrel_op;
  logic [                `TCB_TXN_W-1:0] m_req_wrel_txn;
  logic [          `TCB_LINE_ADDR_W-1:0] m_req_wrel_addr;
  logic                                  m_req_rrel_valid;
  logic [             `TCB_REL_OP_W-1:0] m_req_rrel_op;
  logic [                `TCB_TXN_W-1:0] m_req_rrel_txn;
  logic [          `TCB_LINE_ADDR_W-1:0] m_req_rrel_addr;
  logic                                  m_rsp_snp_valid;
  logic [          `TCB_SNPRSP_OP_W-1:0] m_rsp_snp_op;
  logic [             `TCB_SNP_ID_W-1:0] m_rsp_snp_id;
  logic                                  m_dat_valid;
  logic [           `TCB_DAT_KIND_W-1:0] m_dat_kind;
  logic [                `TCB_TXN_W-1:0] m_dat_id;
  logic [               `TCB_LINE_W-1:0] m_dat_data;
  logic [               `TCB_MASK_W-1:0] m_dat_be;
  logic [            `TCB_CRD_SNP_W-1:0] s_snp_credit;
  logic                                  s_wrel_ready;
  logic                                  s_rrel_ready;
  logic                                  wrel_fire;
  logic                                  wrel_data_fire;
  logic                                  rrel_fire;
  logic [                           1:0] rel_use;
  logic [                  CREDIT_W-1:0] rel_count;
  logic [                  CREDIT_W-1:0] dat_free;
  logic [                  CREDIT_W-1:0] snprsp_free;
  logic [$clog2(`TCB_SNP_CREDITS+1)-1:0] snp_out;
  logic                                  snp_reserve;

  tcb_fabric_rel #(
      .NUM_WT  (NUM_WT),
      .NUM_RT  (NUM_RT),
      .CREDIT_W(CREDIT_W)
  ) u_rel (
      .clk(clk),
      .rst_n(rst_n),
      .m_req_wrel_valid(m_req_wrel_valid),
      .m_req_wrel_op(m_req_wrel_op),
      .m_req_wrel_txn(m_req_wrel_txn),
      .m_req_wrel_addr(m_req_wrel_addr),
      .m_req_rrel_valid(m_req_rrel_valid),
      .m_req_rrel_op(m_req_rrel_op),
      .m_req_rrel_txn(m_req_rrel_txn),
      .m_req_rrel_addr(m_req_rrel_addr),
      .m_req_rel_credit(m_req_rel_credit),
      .m_rsp_snp_valid(m_rsp_snp_valid),
      .m_rsp_snp_op(m_rsp_snp_op),
      .m_rsp_snp_id(m_rsp_snp_id),
      .m_rsp_snp_credit(m_rsp_snp_credit),
      .m_dat_valid(m_dat_valid),
      .m_dat_kind(m_dat_kind),
      .m_dat_id(m_dat_id),
      .m_dat_data(m_dat_data),
      .m_dat_be(m_dat_be),
      .m_dat_credit(m_dat_credit),
      .s_snp_credit(s_snp_credit),
      .s_wrel_valid(s_wrel_valid),
      .s_wrel_ready(s_wrel_ready),
      .s_wrel_op(s_wrel_op),
      .s_wrel_idx(s_wrel_idx),
      .s_wrel_addr('0),
      .s_wrel_be('0),
      .s_rrel_valid(s_rrel_valid),
      .s_rrel_ready(s_rrel_ready),
      .s_rrel_op(s_rrel_op),
      .s_rrel_idx(s_rrel_idx),
      .s_rrel_addr('0),
      .wrel_ack_block(wrel_ack_block),
      .rrel_ack_block(rrel_ack_block),
      .m_relrd_valid(relrd_valid),
      .m_relrd_ready(relrd_ready),
      .m_relrd_slot(relrd_slot),
      .m_relrd_kind(relrd_kind),
      .m_relrd_txn(relrd_txn),
      .m_relrd_be(relrd_be),
      .s_rdat_valid(rdat_valid),
      .s_rdat_kind(rdat_kind),
      .s_rdat_id(rdat_id),
      .s_rdat_data(rdat_data),
      .s_rdat_be(rdat_be),
      .s_snprsp_valid(snprsp_valid),
      .s_snprsp_op(snprsp_op),
      .s_snprsp_id(snprsp_id),
      .wrel_fire(wrel_fire),
      .wrel_data_fire(wrel_data_fire),
      .rrel_fire(rrel_fire),
      .rel_use(rel_use),
      .rel_count(rel_count),
      .dat_free(dat_free),
      .snprsp_free(snprsp_free),
      .snp_out(snp_out),
      .snp_reserve(snp_reserve)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!rst_n);

  // Hold the watched snoop ID
  logic [`TCB_SNP_ID_W-1:0] watch_id_q;

  always_ff @(posedge clk) watch_id_q <= watch_id;

  always_comb if (started) assume (watch_id == watch_id_q);

  // Credits as the home counts them: snoop credits it holds, and the
  // snoop-response, data-out and release credits the bridge holds
  logic [COUNT_W-1:0] home_snp_q;
  logic [COUNT_W-1:0] snp_out_q;
  logic [COUNT_W-1:0] bridge_snprsp_q;
  logic [COUNT_W-1:0] bridge_dat_q;
  logic [COUNT_W-1:0] bridge_rel_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      home_snp_q <= '0;
      snp_out_q <= '0;
      bridge_snprsp_q <= '0;
      bridge_dat_q <= '0;
      bridge_rel_q <= '0;
    end else begin
      home_snp_q <= home_snp_q + COUNT_W'(s_snp_credit) - COUNT_W'(s_snp_valid);
      snp_out_q <= snp_out_q + COUNT_W'(s_snp_credit) - COUNT_W'(m_rsp_snp_valid);
      bridge_snprsp_q <= bridge_snprsp_q + COUNT_W'(m_rsp_snp_credit) - COUNT_W'(m_rsp_snp_valid);
      bridge_dat_q <= bridge_dat_q + COUNT_W'(m_dat_credit) - COUNT_W'(m_dat_valid);
      bridge_rel_q <= bridge_rel_q + COUNT_W'(m_req_rel_credit) -
          COUNT_W'(m_req_wrel_valid) - COUNT_W'(m_req_rrel_valid);
    end
  end

  logic watch_arrives;
  logic watch_answered;

  assign watch_arrives  = rst_n && s_snp_valid && s_snp_id == watch_id;
  assign watch_answered = m_rsp_snp_valid && m_rsp_snp_id == watch_id;

  // Environment: the home sends a snoop only on a credit, with an ID of its
  // own, and never gives the bridge more than 63 credits of a class. The
  // write tracker offers at most one of a copy and an atomic per cycle, and
  // arms every atomic read.
  logic watch_pending_q;

  always_comb begin
    if (started) begin
      if (!rst_n) begin
        assume (!s_snp_valid);
        assume (m_rsp_snp_credit == '0 && m_dat_credit == '0 && m_req_rel_credit == '0);
      end else begin
        if (s_snp_valid) assume (home_snp_q != '0);
        if (s_snp_valid && s_snp_id == watch_id) assume (!watch_pending_q);
        assume (bridge_snprsp_q + COUNT_W'(m_rsp_snp_credit) <= CREDIT_MAX);
        assume (bridge_dat_q + COUNT_W'(m_dat_credit) <= CREDIT_MAX);
        assume (bridge_rel_q + COUNT_W'(m_req_rel_credit) <= CREDIT_MAX);
      end
      assume (!(s_copy_valid && s_arw_valid));
      assume (!s_arw_valid || s_arw_armed);
    end
  end

  // Age of the watched snoop
  logic [AGE_W-1:0] watch_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n || watch_answered) begin
      watch_pending_q <= 1'b0;
      watch_age_q <= '0;
    end else if (watch_arrives) begin
      watch_pending_q <= 1'b1;
      watch_age_q <= AGE_W'(1);
    end else if (watch_pending_q && watch_age_q != '1) begin
      watch_age_q <= watch_age_q + 1'b1;
    end
  end

  // Snoops and data releases in flight. The induction helpers below use the
  // port latency of the snoop path, so change ANSWER_DELAY with the pipeline.
  localparam ANSWER_DELAY = 7;
  logic [ANSWER_DELAY-1:0] snoop_history_q;
  logic [ANSWER_DELAY-1:0] watch_history_q;
  logic release_data_q;
  logic [COUNT_W-1:0] snoops_in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_history_q <= '0;
      watch_history_q <= '0;
      release_data_q  <= 1'b0;
    end else begin
      snoop_history_q <= {snoop_history_q[ANSWER_DELAY-2:0], s_snp_valid};
      watch_history_q <= {watch_history_q[ANSWER_DELAY-2:0], watch_arrives};
      release_data_q  <= wrel_data_fire;
    end
  end

  always_comb begin
    snoops_in_flight = '0;
    for (int k = 0; k < ANSWER_DELAY; k++) snoops_in_flight += COUNT_W'(snoop_history_q[k]);
  end

`ifndef TCB_FV_NO_HELPERS
  // Induction helpers: the credit counts of the bridge against the home's
  always_comb begin
    if (started && rst_n) begin
      h_snprsp_count :
      assert (bridge_snprsp_q == COUNT_W'(snprsp_free) + COUNT_W'(snp_out) + COUNT_W'(m_rsp_snp_valid));
      h_dat_count :
      assert (bridge_dat_q == COUNT_W'(dat_free) + COUNT_W'(snp_out) + COUNT_W'(m_dat_valid) +
              COUNT_W'(release_data_q));
      h_snp_count :
      assert (snp_out_q + COUNT_W'(s_snp_credit) == COUNT_W'(snp_out) + COUNT_W'(m_rsp_snp_valid));
      h_home_count : assert (snp_out_q == home_snp_q + snoops_in_flight);
      h_credit_range :
      assert (bridge_snprsp_q <= CREDIT_MAX && bridge_dat_q <= CREDIT_MAX &&
              snp_out <= `TCB_SNP_CREDITS && home_snp_q <= `TCB_SNP_CREDITS);
      h_answer_time : assert (m_rsp_snp_valid == snoop_history_q[ANSWER_DELAY-1]);
      h_watch_time : assert (watch_answered == watch_history_q[ANSWER_DELAY-1]);
      h_watch_pending : assert (watch_pending_q == (watch_history_q != '0));
    end
  end
`endif

  // Properties
  always_comb begin
    if (started && rst_n) begin
      // Every accepted snoop is answered within the bound
      a_answer_bound : assert (!watch_pending_q || watch_age_q < ANSWER_BOUND || watch_answered);

      // An answer belongs to a snoop that is waiting for it, so none is
      // answered twice or without being sent
      a_answer_once : assert (!watch_answered || watch_pending_q);

      // Snoop data leaves in the cycle of its SnpRespData, and only then
      a_data_with_answer :
      assert ((m_rsp_snp_valid && m_rsp_snp_op == `TCB_SNPRSP_DATA) ==
              (m_dat_valid && m_dat_kind == `TCB_DAT_SNOOP));
      a_data_id :
      assert (!(m_rsp_snp_valid && m_dat_valid && m_dat_kind == `TCB_DAT_SNOOP) ||
                          m_dat_id == m_rsp_snp_id);

      // The bridge sends no flit without a credit, and holds at most 8
      // snoop credits out
      a_snprsp_credit : assert (!m_rsp_snp_valid || bridge_snprsp_q != '0);
      a_dat_credit : assert (!m_dat_valid || bridge_dat_q != '0);
      a_snp_credits_out : assert (snp_out_q <= `TCB_SNP_CREDITS);
    end
  end

endmodule
