// Bridge cover points

`include "tcb_defines.vh"

module tcb_iocb_cover #(
    parameter NUM_WT = 128
) (
    input wire clk,
    input wire rst_n,

    input wire [`TCB_AXI_ID_W-1:0] s_axi_awid,
    input wire [`TCB_AXI_ADDR_W-1:0] s_axi_awaddr,
    input wire [`TCB_AXI_LEN_W-1:0] s_axi_awlen,
    input wire [`TCB_AXI_SIZE_W-1:0] s_axi_awsize,
    input wire [`TCB_AXI_BURST_W-1:0] s_axi_awburst,
    input wire [`TCB_AXI_USER_W-1:0] s_axi_awuser,
    input wire s_axi_awvalid,
    input wire s_axi_awready,
    input wire [`TCB_AXI_RESP_W-1:0] s_axi_bresp,
    input wire s_axi_bvalid,
    input wire s_axi_bready,
    input wire [`TCB_AXI_ID_W-1:0] s_axi_arid,
    input wire [`TCB_AXI_BURST_W-1:0] s_axi_arburst,
    input wire [`TCB_AXI_SIZE_W-1:0] s_axi_arsize,
    input wire s_axi_arvalid,
    input wire s_axi_arready,
    input wire [`TCB_AXI_RESP_W-1:0] s_axi_rresp,
    input wire s_axi_rvalid,
    input wire s_axi_rready,
    input wire s_apb_psel,
    input wire s_apb_penable,

    input wire                        m_req_wacq_valid,
    input wire [   `TCB_ACQ_OP_W-1:0] m_req_wacq_op,
    input wire                        m_req_racq_valid,
    input wire [   `TCB_ACQ_OP_W-1:0] m_req_racq_op,
    input wire                        m_req_wrel_valid,
    input wire [   `TCB_REL_OP_W-1:0] m_req_wrel_op,
    input wire [      `TCB_TXN_W-1:0] m_req_wrel_txn,
    input wire [`TCB_LINE_ADDR_W-1:0] m_req_wrel_addr,
    input wire                        m_req_rrel_valid,
    input wire [   `TCB_REL_OP_W-1:0] m_req_rrel_op,
    input wire [  `TCB_CRD_ACQ_W-1:0] m_req_acq_credit,
    input wire                        m_rsp_snp_valid,
    input wire [`TCB_SNPRSP_OP_W-1:0] m_rsp_snp_op,
    input wire                        s_snp_valid,
    input wire [`TCB_LINE_ADDR_W-1:0] s_snp_addr,
    input wire                        s_rsp0_valid,
    input wire [   `TCB_RSP_OP_W-1:0] s_rsp0_op,
    input wire [      `TCB_TXN_W-1:0] s_rsp0_txn,
    input wire                        s_rsp1_valid,
    input wire [   `TCB_RSP_OP_W-1:0] s_rsp1_op,
    input wire [      `TCB_TXN_W-1:0] s_rsp1_txn,
    input wire                        s_dat_valid,
    input wire                        s_dat_status,
    input wire                        irq,

    input wire                        alloc_valid,
    input wire                        alloc_ready,
    input wire [$clog2(NUM_WT+1)-1:0] wt_free_count,
    input wire                        wt_idle,
    input wire                        drain,
    input wire                        wacq_valid,
    input wire                        wacq_ready,
    input wire                        wacq_latency,
    input wire                        copy_valid,
    input wire                        copy_ready,
    input wire                        aexe_valid,
    input wire [  $clog2(NUM_WT)-1:0] aexe_idx,
    input wire                        snp_wtrk_valid,
    input wire [  $clog2(NUM_WT)-1:0] snp_wtrk_idx,
    input wire                        snp_wtrk_data,
    input wire                        loss_valid,
    input wire                        ev_replay,
    input wire                        ev_ordered,
    input wire                        err_set_valid,
    input wire                        wtmo_valid,
    input wire                        rtmo_valid,
    input wire                        ctx_wr_ignored
);

  localparam TXNS = 1 << `TCB_TXN_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Decode the AW handshake
  wire aw_fire = s_axi_awvalid && s_axi_awready;
  wire ar_fire = s_axi_arvalid && s_axi_arready;
  wire [`TCB_ATOP_W-1:0] aw_atop = s_axi_awuser[`TCB_USER_ATOP_MSB:`TCB_USER_ATOP_LSB];
  wire [`TCB_CLASS_W-1:0] aw_class = s_axi_awuser[`TCB_USER_CLASS_MSB:`TCB_USER_CLASS_LSB];
  wire aw_atomic = aw_atop != `TCB_ATOP_NONE;
  wire [`TCB_AXI_ADDR_W-1:0] aw_first = (s_axi_awaddr >> s_axi_awsize) << s_axi_awsize;
  wire [`TCB_AXI_ADDR_W-1:0] aw_last = aw_first + ((`TCB_AXI_ADDR_W'(s_axi_awlen) + 1) << s_axi_awsize) - 1;
  wire aw_malformed = aw_atop > `TCB_ATOP_CAS || s_axi_awuser[`TCB_USER_NOSNOOP] || s_axi_awlen != 0;

  // Track acquire credits held by the bridge
  logic [5:0] acq_credits;

  always_ff @(posedge clk) begin
    if (!rst_n) acq_credits <= '0;
    else
      acq_credits <= acq_credits + 6'(m_req_acq_credit) - 6'(m_req_wacq_valid) - 6'(m_req_racq_valid);
  end

  // Track WriteBacks that wait for their WbAck
  logic [TXNS-1:0] wb_pending;
  logic [`TCB_LINE_ADDR_W-1:0] wb_addr[TXNS];

  always_ff @(posedge clk) begin
    if (!rst_n) wb_pending <= '0;
    else begin
      if (s_rsp0_valid && s_rsp0_op == `TCB_RSP_WB_ACK) wb_pending[s_rsp0_txn] <= 1'b0;
      if (s_rsp1_valid && s_rsp1_op == `TCB_RSP_WB_ACK) wb_pending[s_rsp1_txn] <= 1'b0;
      if (m_req_wrel_valid && m_req_wrel_op == `TCB_REL_WRITE_BACK) begin
        wb_pending[m_req_wrel_txn] <= 1'b1;
        wb_addr[m_req_wrel_txn] <= m_req_wrel_addr;
      end
    end
  end

  logic snoop_hits_wb;

  always_comb begin
    snoop_hits_wb = 1'b0;
    for (int i = 0; i < TXNS; i++) begin
      if (wb_pending[i] && wb_addr[i] == s_snp_addr) snoop_hits_wb = 1'b1;
    end
  end

  // Remember the tracker of an atomic until its result lands
  logic [2:0] aexe_age;
  logic [$clog2(NUM_WT)-1:0] aexe_last;

  always_ff @(posedge clk) begin
    if (!rst_n) aexe_age <= '0;
    else if (aexe_valid) aexe_age <= 3'b001;
    else aexe_age <= aexe_age << 1;
    if (aexe_valid) aexe_last <= aexe_idx;
  end

  // AXI write bursts
  cov_aw_incr_cross_4k :
  cover property (aw_fire && s_axi_awburst == `TCB_BURST_INCR && aw_first[47:12] != aw_last[47:12]);
  cov_aw_wrap :
  cover property (aw_fire && s_axi_awburst == `TCB_BURST_WRAP && s_axi_awlen != 0);
  cov_aw_fixed :
  cover property (aw_fire && s_axi_awburst == `TCB_BURST_FIXED && s_axi_awlen != 0);
  cov_aw_narrow :
  cover property (aw_fire && s_axi_awsize < 3'd6 && s_axi_awlen != 0 && !aw_atomic);
  cov_aw_relaxed :
  cover property (aw_fire && s_axi_awuser[`TCB_USER_RELAXED] && !aw_atomic);
  cov_aw_latency_class :
  cover property (aw_fire && aw_class == `TCB_CLASS_LATENCY);
  cov_aw_refused_burst :
  cover property (aw_fire && s_axi_awburst == 2'b11);
  cov_aw_backpressure :
  cover property (s_axi_awvalid && !s_axi_awready);
  cov_b_slverr :
  cover property (s_axi_bvalid && s_axi_bready && s_axi_bresp == `TCB_RESP_SLVERR);

  // Write trackers
  cov_acq_claim_unique :
  cover property (m_req_wacq_valid && m_req_wacq_op == `TCB_ACQ_CLAIM_UNIQUE);
  cov_acq_read_unique :
  cover property (m_req_wacq_valid && m_req_wacq_op == `TCB_ACQ_READ_UNIQUE);
  cov_acq_latency :
  cover property (wacq_valid && wacq_ready && wacq_latency);
  cov_wt_all_busy :
  cover property (wt_free_count == 0);
  cov_alloc_class_refused :
  cover property (alloc_valid && !alloc_ready && wt_free_count != 0);
  cov_inherit_copy :
  cover property (copy_valid && copy_ready);
  cov_rel_writeback :
  cover property (m_req_wrel_valid && m_req_wrel_op == `TCB_REL_WRITE_BACK);
  cov_rel_write_no_snoop :
  cover property (m_req_wrel_valid && m_req_wrel_op == `TCB_REL_WRITE_NO_SNOOP);
  cov_rel_write_clean_evict :
  cover property (m_req_wrel_valid && m_req_wrel_op == `TCB_REL_CLEAN_EVICT);
  cov_drain_busy :
  cover property (drain && !wt_idle);

  // Read path
  cov_acq_read_shared :
  cover property (m_req_racq_valid && m_req_racq_op == `TCB_ACQ_READ_SHARED);
  cov_acq_read_no_snoop :
  cover property (m_req_racq_valid && m_req_racq_op == `TCB_ACQ_READ_NO_SNOOP);
  cov_rel_read_clean_evict :
  cover property (m_req_rrel_valid && m_req_rrel_op == `TCB_REL_CLEAN_EVICT);
  cov_read_replay :
  cover property (ev_replay);
  cov_ar_refused :
  cover property (ar_fire && (s_axi_arburst == 2'b11 || s_axi_arsize == 3'd7));
  cov_r_slverr :
  cover property (s_axi_rvalid && s_axi_rready && s_axi_rresp == `TCB_RESP_SLVERR);
  cov_r_backpressure :
  cover property (s_axi_rvalid && !s_axi_rready);
  cov_atomic_and_ar_one_id :
  cover property (aw_fire && aw_atomic && ar_fire && s_axi_awid == s_axi_arid);

  // Atomics
  cov_atomic_fetch_add :
  cover property (aw_fire && aw_atop == `TCB_ATOP_FETCH_ADD && !aw_malformed);
  cov_atomic_swap :
  cover property (aw_fire && aw_atop == `TCB_ATOP_SWAP && !aw_malformed);
  cov_atomic_cas_16 :
  cover property (aw_fire && aw_atop == `TCB_ATOP_CAS && s_axi_awsize == 3'd5 && !aw_malformed);
  cov_atomic_malformed :
  cover property (aw_fire && aw_atomic && aw_malformed);
  cov_atomic_execute :
  cover property (aexe_valid);
  cov_atomic_snooped_in_flight :
  cover property (snp_wtrk_valid && snp_wtrk_data && aexe_age != 0 && snp_wtrk_idx == aexe_last);

  // Snoops
  cov_snoop_resp_data :
  cover property (m_rsp_snp_valid && m_rsp_snp_op == `TCB_SNPRSP_DATA);
  cov_snoop_resp_inv :
  cover property (m_rsp_snp_valid && m_rsp_snp_op == `TCB_SNPRSP_I);
  cov_snoop_loss :
  cover property (loss_valid);
  cov_snoop_writeback_pending :
  cover property (s_snp_valid && snoop_hits_wb);
  cov_snoop_no_acquire_credit :
  cover property (s_snp_valid && acq_credits == 0);

  // Fabric responses and errors
  cov_rsp_retry :
  cover property (s_rsp0_valid && s_rsp0_op == `TCB_RSP_RETRY || s_rsp1_valid && s_rsp1_op == `TCB_RSP_RETRY);
  cov_rsp_error :
  cover property (s_rsp0_valid && s_rsp0_op == `TCB_RSP_ERROR || s_rsp1_valid && s_rsp1_op == `TCB_RSP_ERROR);
  cov_rsp_two :
  cover property (s_rsp0_valid && s_rsp1_valid);
  cov_dat_error :
  cover property (s_dat_valid && s_dat_status == `TCB_DAT_STATUS_ERROR);
  cov_write_timeout :
  cover property (wtmo_valid);
  cov_read_timeout :
  cover property (rtmo_valid);
  cov_stream_error :
  cover property (err_set_valid);
  cov_ordered_mode :
  cover property (ev_ordered);

  // Registers and interrupt
  cov_ctx_write_ignored :
  cover property (ctx_wr_ignored);
  cov_irq_rise :
  cover property (!irq ##1 irq);

  // Reset under load and the first cycle after it
  cov_reset_all_busy :
  cover property (disable iff (1'b0) rst_n && wt_free_count == 0 ##1 !rst_n);
  cov_reset_mid_traffic :
  cover property (disable iff (1'b0) rst_n && !wt_idle ##1 !rst_n);
  cov_first_cycle_aw :
  cover property (disable iff (1'b0) !rst_n ##1 aw_fire);
  cov_first_cycle_ar :
  cover property (disable iff (1'b0) !rst_n ##1 ar_fire);
  cov_first_cycle_apb :
  cover property (disable iff (1'b0) !rst_n ##1 rst_n && s_apb_psel && s_apb_penable);

endmodule

bind tcb_iocb tcb_iocb_cover #(.NUM_WT(NUM_WT)) u_tcb_iocb_cover (.*);
