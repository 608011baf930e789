// Fabric interface

`include "tcb_defines.vh"

module tcb_fabric_if #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128
) (
    input wire clk,
    input wire rst_n,

    // Fabric request out
    output wire                        m_req_wacq_valid,
    output wire [   `TCB_ACQ_OP_W-1:0] m_req_wacq_op,
    output wire [      `TCB_TXN_W-1:0] m_req_wacq_txn,
    output wire [`TCB_LINE_ADDR_W-1:0] m_req_wacq_addr,
    output wire                        m_req_racq_valid,
    output wire [   `TCB_ACQ_OP_W-1:0] m_req_racq_op,
    output wire [      `TCB_TXN_W-1:0] m_req_racq_txn,
    output wire [`TCB_LINE_ADDR_W-1:0] m_req_racq_addr,
    output wire                        m_req_wrel_valid,
    output wire [   `TCB_REL_OP_W-1:0] m_req_wrel_op,
    output wire [      `TCB_TXN_W-1:0] m_req_wrel_txn,
    output wire [`TCB_LINE_ADDR_W-1:0] m_req_wrel_addr,
    output wire                        m_req_rrel_valid,
    output wire [   `TCB_REL_OP_W-1:0] m_req_rrel_op,
    output wire [      `TCB_TXN_W-1:0] m_req_rrel_txn,
    output wire [`TCB_LINE_ADDR_W-1:0] m_req_rrel_addr,
    input  wire [  `TCB_CRD_ACQ_W-1:0] m_req_acq_credit,
    input  wire [  `TCB_CRD_REL_W-1:0] m_req_rel_credit,

    // Fabric response out
    output wire                         m_rsp_ack0_valid,
    output wire [       `TCB_TXN_W-1:0] m_rsp_ack0_txn,
    output wire                         m_rsp_ack1_valid,
    output wire [       `TCB_TXN_W-1:0] m_rsp_ack1_txn,
    output wire                         m_rsp_snp_valid,
    output wire [ `TCB_SNPRSP_OP_W-1:0] m_rsp_snp_op,
    output wire [    `TCB_SNP_ID_W-1:0] m_rsp_snp_id,
    input  wire [   `TCB_CRD_ACK_W-1:0] m_rsp_ack_credit,
    input  wire [`TCB_CRD_SNPRSP_W-1:0] m_rsp_snp_credit,

    // Fabric data out
    output wire                       m_dat_valid,
    output wire [`TCB_DAT_KIND_W-1:0] m_dat_kind,
    output wire [     `TCB_TXN_W-1:0] m_dat_id,
    output wire [    `TCB_LINE_W-1:0] m_dat_data,
    output wire [    `TCB_MASK_W-1:0] m_dat_be,
    input  wire [ `TCB_CRD_DAT_W-1:0] m_dat_credit,

    // Fabric snoop in, credit side only
    input  wire                      s_snp_valid,
    output wire [`TCB_CRD_SNP_W-1:0] s_snp_credit,

    // Fabric response in
    input  wire                      s_rsp0_valid,
    input  wire [ `TCB_RSP_OP_W-1:0] s_rsp0_op,
    input  wire [    `TCB_TXN_W-1:0] s_rsp0_txn,
    input  wire                      s_rsp1_valid,
    input  wire [ `TCB_RSP_OP_W-1:0] s_rsp1_op,
    input  wire [    `TCB_TXN_W-1:0] s_rsp1_txn,
    output wire [`TCB_CRD_RSP_W-1:0] s_rsp_credit,

    // Fabric data in
    input  wire                        s_dat_valid,
    input  wire [      `TCB_TXN_W-1:0] s_dat_txn,
    input  wire                        s_dat_status,
    input  wire [     `TCB_LINE_W-1:0] s_dat_data,
    output wire [`TCB_CRD_DATIN_W-1:0] s_dat_credit,

    // Write-side acquire
    input  wire                        s_wacq_valid,
    output wire                        s_wacq_ready,
    input  wire [   `TCB_ACQ_OP_W-1:0] s_wacq_op,
    input  wire [  $clog2(NUM_WT)-1:0] s_wacq_idx,
    input  wire [`TCB_LINE_ADDR_W-1:0] s_wacq_addr,
    input  wire                        s_wacq_latency,

    // Read-side acquire
    input  wire                        s_racq_valid,
    output wire                        s_racq_ready,
    input  wire [   `TCB_ACQ_OP_W-1:0] s_racq_op,
    input  wire [  $clog2(NUM_RT)-1:0] s_racq_idx,
    input  wire [`TCB_LINE_ADDR_W-1:0] s_racq_addr,
    input  wire                        s_racq_latency,

    // Write-side release, with data read from the slot for WriteBack and
    // WriteNoSnoop
    input  wire                        s_wrel_valid,
    output wire                        s_wrel_ready,
    input  wire [   `TCB_REL_OP_W-1:0] s_wrel_op,
    input  wire [  $clog2(NUM_WT)-1:0] s_wrel_idx,
    input  wire [`TCB_LINE_ADDR_W-1:0] s_wrel_addr,
    input  wire [     `TCB_MASK_W-1:0] s_wrel_be,

    // Read-side release
    input  wire                        s_rrel_valid,
    output wire                        s_rrel_ready,
    input  wire [   `TCB_REL_OP_W-1:0] s_rrel_op,
    input  wire [  $clog2(NUM_RT)-1:0] s_rrel_idx,
    input  wire [`TCB_LINE_ADDR_W-1:0] s_rrel_addr,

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

    // Data in toward the line buffer
    output wire                   m_fill_valid,
    output wire [ `TCB_TXN_W-1:0] m_fill_txn,
    output wire [`TCB_LINE_W-1:0] m_fill_data,
    input  wire                   fill_free,

    // Responses to the write trackers
    output wire                      m_wrsp0_valid,
    output wire [ `TCB_RSP_OP_W-1:0] m_wrsp0_op,
    output wire [$clog2(NUM_WT)-1:0] m_wrsp0_idx,
    output wire                      m_wrsp1_valid,
    output wire [ `TCB_RSP_OP_W-1:0] m_wrsp1_op,
    output wire [$clog2(NUM_WT)-1:0] m_wrsp1_idx,
    output wire                      m_wdat_valid,
    output wire [$clog2(NUM_WT)-1:0] m_wdat_idx,
    output wire                      m_wdat_err,
    output wire                      m_wtmo_valid,
    output wire [$clog2(NUM_WT)-1:0] m_wtmo_idx,

    // Responses to the read trackers
    output wire                      m_rrsp0_valid,
    output wire [ `TCB_RSP_OP_W-1:0] m_rrsp0_op,
    output wire [$clog2(NUM_RT)-1:0] m_rrsp0_idx,
    output wire                      m_rrsp1_valid,
    output wire [ `TCB_RSP_OP_W-1:0] m_rrsp1_op,
    output wire [$clog2(NUM_RT)-1:0] m_rrsp1_idx,
    output wire                      m_rdat_evt_valid,
    output wire [$clog2(NUM_RT)-1:0] m_rdat_evt_idx,
    output wire                      m_rdat_evt_err,
    output wire                      m_rtmo_valid,
    output wire [$clog2(NUM_RT)-1:0] m_rtmo_idx,

    // Control
    input wire [`TCB_TIMEOUT_W-1:0] timeout,
    input wire [`TCB_BACKOFF_W-1:0] backoff,
    input wire [               3:0] credit_reserve,

    // Write transactions that owe a CompAck, for the write tracker allocation
    output wire [NUM_WT-1:0] ack_due_w,

    // Event counts
    output wire [1:0] ev_retry,
    output wire       ev_timeout
);


  localparam WT_IDX_W = $clog2(NUM_WT);
  localparam RT_IDX_W = $clog2(NUM_RT);
  localparam WT_PAD_W = `TCB_TXN_W - 1 - WT_IDX_W;
  localparam RT_PAD_W = `TCB_TXN_W - 1 - RT_IDX_W;
  localparam CREDIT_W = 6;
  localparam AGE_W = 4;
  localparam PERIOD_W = `TCB_TIMEOUT_W - AGE_W + 1;
  localparam SNP_OUT_W = $clog2(`TCB_SNP_CREDITS + 1);
  localparam RSP_OWED_W = $clog2(`TCB_RSP_CREDITS + 1) + 1;
  localparam DAT_OWED_W = $clog2(`TCB_FILL_DEPTH + 1) + 1;

  // Reset the timeout clock to the CSR's TIMEOUT reset value of 4096 cycles. With a
  // one-cycle reset, the CSR register is still unknown at the reset edge.
  localparam [`TCB_TIMEOUT_W-1:0] TIMEOUT_RESET = 4096;
  localparam [PERIOD_W-1:0] PERIOD_LAST_RESET = TIMEOUT_RESET[`TCB_TIMEOUT_W-1:AGE_W-1] - 1;

  // Response and data inputs, registered
  reg                         rin0_valid_reg;
  reg  [   `TCB_RSP_OP_W-1:0] rin0_op_reg;
  reg  [      `TCB_TXN_W-1:0] rin0_txn_reg;
  reg                         rin0_reported_reg;
  wire                        rin0_reported_next;
  reg                         rin1_valid_reg;
  reg  [   `TCB_RSP_OP_W-1:0] rin1_op_reg;
  reg  [      `TCB_TXN_W-1:0] rin1_txn_reg;
  reg                         rin1_reported_reg;
  wire                        rin1_reported_next;
  reg                         din_valid_reg;
  reg  [      `TCB_TXN_W-1:0] din_txn_reg;
  reg                         din_status_reg;
  reg  [     `TCB_LINE_W-1:0] din_data_reg;

  // Response routing
  wire                        side0;
  wire                        side1;
  wire                        dside;
  wire [        WT_IDX_W-1:0] widx0;
  wire [        WT_IDX_W-1:0] widx1;
  wire [        WT_IDX_W-1:0] dwidx;
  wire [        RT_IDX_W-1:0] ridx0;
  wire [        RT_IDX_W-1:0] ridx1;
  wire [        RT_IDX_W-1:0] dridx;
  wire                        retry0;
  wire                        retry1;
  wire                        resend0;
  wire                        resend1;
  wire                        final0;
  wire                        final1;
  wire                        grant0;
  wire                        grant1;
  wire [   `TCB_RSP_OP_W-1:0] op_out0;
  wire [   `TCB_RSP_OP_W-1:0] op_out1;
  wire                        data_coherent;
  wire                        data_ack;

  // Per-side request state
  // verilator lint_off UNUSEDSIGNAL
  // Busy and reported vectors and the acknowledge credit count are read by
  // the bound checker only
  wire [          NUM_WT-1:0] w_busy;
  wire [          NUM_RT-1:0] r_busy;
  wire [          NUM_WT-1:0] w_reported;
  wire [          NUM_RT-1:0] r_reported;
  wire [        CREDIT_W-1:0] ack_count;
  // verilator lint_on UNUSEDSIGNAL
  wire [          NUM_WT-1:0] w_coherent;
  wire [          NUM_RT-1:0] r_coherent;
  wire                        w_tmo_valid;
  wire [        WT_IDX_W-1:0] w_tmo_idx;
  wire                        r_tmo_valid;
  wire [        RT_IDX_W-1:0] r_tmo_idx;
  wire                        w_tmo_grant;
  wire                        r_tmo_grant;
  wire                        w_lookup0_reported;
  wire                        w_lookup1_reported;
  wire                        r_lookup0_reported;
  wire                        r_lookup1_reported;

  // Timeout clock
  reg  [        PERIOD_W-1:0] tick_count_reg;
  reg  [        PERIOD_W-1:0] tick_count_next;
  reg  [        PERIOD_W-1:0] period_last_reg;
  reg  [        PERIOD_W-1:0] period_last_next;
  reg                         timeout_on_reg;
  reg                         timeout_on_next;
  wire                        tick;

  // Timeout pulse, cancelled by a final answer in the same cycle
  reg                         tmo_valid_reg;
  reg                         tmo_valid_next;
  reg                         tmo_side_reg;
  reg                         tmo_side_next;
  reg  [        WT_IDX_W-1:0] tmo_widx_reg;
  reg  [        WT_IDX_W-1:0] tmo_widx_next;
  reg  [        RT_IDX_W-1:0] tmo_ridx_reg;
  reg  [        RT_IDX_W-1:0] tmo_ridx_next;
  reg                         tmo_prefer_r_reg;
  reg                         tmo_prefer_r_next;
  wire                        w_final_at_tmo;
  wire                        r_final_at_tmo;

  // Acquire sides and send arbitration
  wire                        w_cand_valid;
  wire                        w_cand_latency;
  wire                        w_cand_fresh;
  wire [   `TCB_ACQ_OP_W-1:0] w_cand_op;
  wire [        WT_IDX_W-1:0] w_cand_idx;
  wire [`TCB_LINE_ADDR_W-1:0] w_cand_addr;
  wire                        r_cand_valid;
  wire                        r_cand_latency;
  wire                        r_cand_fresh;
  wire [   `TCB_ACQ_OP_W-1:0] r_cand_op;
  wire [        RT_IDX_W-1:0] r_cand_idx;
  wire [`TCB_LINE_ADDR_W-1:0] r_cand_addr;
  wire [        CREDIT_W-1:0] acq_count;
  wire [        CREDIT_W-1:0] acq_reserve;
  reg                         acq_first_r;
  reg                         send_first;
  reg                         send_second;
  reg                         w_send;
  reg                         r_send;
  reg                         acq_prefer_r_reg;
  reg                         acq_prefer_r_next;
  wire [                 1:0] acq_use;
  wire                        wacq_first;
  wire                        racq_first;

  // Request flits
  reg                         wacq_valid_reg;
  reg                         wacq_valid_next;
  reg  [   `TCB_ACQ_OP_W-1:0] wacq_op_reg;
  reg  [   `TCB_ACQ_OP_W-1:0] wacq_op_next;
  reg  [        WT_IDX_W-1:0] wacq_idx_reg;
  reg  [        WT_IDX_W-1:0] wacq_idx_next;
  reg                         wacq_latency_reg;
  reg                         wacq_latency_next;
  reg  [`TCB_LINE_ADDR_W-1:0] wacq_addr_reg;
  reg  [`TCB_LINE_ADDR_W-1:0] wacq_addr_next;
  reg                         racq_valid_reg;
  reg                         racq_valid_next;
  reg  [   `TCB_ACQ_OP_W-1:0] racq_op_reg;
  reg  [   `TCB_ACQ_OP_W-1:0] racq_op_next;
  reg  [        RT_IDX_W-1:0] racq_idx_reg;
  reg  [        RT_IDX_W-1:0] racq_idx_next;
  reg  [`TCB_LINE_ADDR_W-1:0] racq_addr_reg;
  reg  [`TCB_LINE_ADDR_W-1:0] racq_addr_next;

  // Requests held while their transaction owes a CompAck
  wire                        wacq_ack_block;
  wire                        racq_ack_block;
  wire                        wrel_ack_block;
  wire                        rrel_ack_block;

  // Releases, data out and snoop credits
  wire                        wrel_data_fire;
  // verilator lint_off UNUSEDSIGNAL
  // Release and credit state for the bound checker
  wire                        wrel_fire;
  wire                        rrel_fire;
  wire [                 1:0] rel_use;
  wire [        CREDIT_W-1:0] rel_count;
  wire [        CREDIT_W-1:0] dat_free;
  wire [        CREDIT_W-1:0] snprsp_free;
  wire [       SNP_OUT_W-1:0] snp_out;
  wire                        snp_reserve;
  // verilator lint_on UNUSEDSIGNAL

  // Acknowledges
  wire [          NUM_WT-1:0] ack_set_w;
  wire [          NUM_RT-1:0] ack_set_r;
  wire [          NUM_WT-1:0] ack_owed_w;
  wire [          NUM_RT-1:0] ack_owed_r;
  wire [          NUM_RT-1:0] ack_due_r;
  reg  [          NUM_WT-1:0] ack_latency_w_reg;
  reg  [          NUM_WT-1:0] ack_latency_w_next;
  wire [          NUM_WT-1:0] ack_promote_w;
  // verilator lint_off UNUSEDSIGNAL
  // The latency level of the owed CompAcks is read by the bound checker only
  wire [          NUM_WT-1:0] ack_owed_lat_w;
  // verilator lint_on UNUSEDSIGNAL

  // Receiver credits
  wire [                 1:0] rsp_consumed;
  wire [                 1:0] dat_consumed;
  wire [      RSP_OWED_W-1:0] rsp_owed;
  wire [      DAT_OWED_W-1:0] dat_owed;

  // verilator lint_off UNUSEDSIGNAL
  // Snoops are admitted by the credits alone; the snoop handler takes the
  // flit, and transaction bits between the index and the side bit are zero
  wire                        snp_valid_unused;
  wire [      `TCB_TXN_W-1:0] txn_unused;
  wire [      RSP_OWED_W-1:0] rsp_owed_unused;
  wire [      DAT_OWED_W-1:0] dat_owed_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign snp_valid_unused = s_snp_valid;
  assign txn_unused = rin0_txn_reg | rin1_txn_reg | din_txn_reg;
  assign rsp_owed_unused = rsp_owed;
  assign dat_owed_unused = dat_owed;

  // Register fabric inputs
  always @(posedge clk) begin
    if (!rst_n) begin
      rin0_valid_reg <= 1'b0;
      rin1_valid_reg <= 1'b0;
      din_valid_reg  <= 1'b0;
    end else begin
      rin0_valid_reg <= s_rsp0_valid;
      rin1_valid_reg <= s_rsp1_valid;
      din_valid_reg  <= s_dat_valid;
    end
  end

  // Look up the reported bit of an arriving response as it will be when
  // the response is handled, so the Retry check needs no lookup
  assign rin0_reported_next = s_rsp0_txn[`TCB_TXN_READ_BIT] ? r_lookup0_reported :
      w_lookup0_reported;
  assign rin1_reported_next = s_rsp1_txn[`TCB_TXN_READ_BIT] ? r_lookup1_reported :
      w_lookup1_reported;

  always @(posedge clk) begin
    rin0_op_reg       <= s_rsp0_op;
    rin0_txn_reg      <= s_rsp0_txn;
    rin0_reported_reg <= rin0_reported_next;
    rin1_op_reg       <= s_rsp1_op;
    rin1_txn_reg      <= s_rsp1_txn;
    rin1_reported_reg <= rin1_reported_next;
    din_txn_reg       <= s_dat_txn;
    din_status_reg    <= s_dat_status;
    din_data_reg      <= s_dat_data;
  end

  // Split by side
  assign side0 = rin0_txn_reg[`TCB_TXN_READ_BIT];
  assign side1 = rin1_txn_reg[`TCB_TXN_READ_BIT];
  assign dside = din_txn_reg[`TCB_TXN_READ_BIT];
  assign widx0 = rin0_txn_reg[WT_IDX_W-1:0];
  assign widx1 = rin1_txn_reg[WT_IDX_W-1:0];
  assign dwidx = din_txn_reg[WT_IDX_W-1:0];
  assign ridx0 = rin0_txn_reg[RT_IDX_W-1:0];
  assign ridx1 = rin1_txn_reg[RT_IDX_W-1:0];
  assign dridx = din_txn_reg[RT_IDX_W-1:0];

  // Resend a Retry unless its timeout was reported; then it ends the
  // quarantine and reaches the tracker as Error
  assign retry0 = rin0_valid_reg & (rin0_op_reg == `TCB_RSP_RETRY);
  assign retry1 = rin1_valid_reg & (rin1_op_reg == `TCB_RSP_RETRY);
  assign resend0 = retry0 & ~rin0_reported_reg;
  assign resend1 = retry1 & ~rin1_reported_reg;
  assign final0 = rin0_valid_reg & ~resend0;
  assign final1 = rin1_valid_reg & ~resend1;
  assign op_out0 = retry0 ? `TCB_RSP_ERROR : rin0_op_reg;
  assign op_out1 = retry1 ? `TCB_RSP_ERROR : rin1_op_reg;
  assign grant0 = rin0_valid_reg & (rin0_op_reg == `TCB_RSP_GRANT);
  assign grant1 = rin1_valid_reg & (rin1_op_reg == `TCB_RSP_GRANT);

  // Acknowledge coherent data that arrived without error
  assign data_coherent = dside ? r_coherent[dridx] : w_coherent[dwidx];
  assign data_ack = din_valid_reg & (din_status_reg == `TCB_DAT_STATUS_OK) & data_coherent;

  // Route to the trackers
  assign m_wrsp0_valid = final0 & ~side0;
  assign m_wrsp0_op = op_out0;
  assign m_wrsp0_idx = widx0;
  assign m_wrsp1_valid = final1 & ~side1;
  assign m_wrsp1_op = op_out1;
  assign m_wrsp1_idx = widx1;
  assign m_rrsp0_valid = final0 & side0;
  assign m_rrsp0_op = op_out0;
  assign m_rrsp0_idx = ridx0;
  assign m_rrsp1_valid = final1 & side1;
  assign m_rrsp1_op = op_out1;
  assign m_rrsp1_idx = ridx1;
  assign m_wdat_valid = din_valid_reg & ~dside;
  assign m_wdat_idx = dwidx;
  assign m_wdat_err = din_status_reg;
  assign m_rdat_evt_valid = din_valid_reg & dside;
  assign m_rdat_evt_idx = dridx;
  assign m_rdat_evt_err = din_status_reg;
  assign m_fill_valid = din_valid_reg;
  assign m_fill_txn = din_txn_reg;
  assign m_fill_data = din_data_reg;
  assign ev_retry = {1'b0, retry0} + {1'b0, retry1};

  // Hand out response-in and data-in credits
  assign rsp_consumed = {1'b0, rin0_valid_reg} + {1'b0, rin1_valid_reg};
  assign dat_consumed = {1'b0, din_valid_reg & dside} + {1'b0, fill_free};

  tcb_credit_return #(
      .OWED_W  (RSP_OWED_W),
      .ADD_W   (2),
      .RETURN_W(`TCB_CRD_RSP_W),
      .INITIAL (`TCB_RSP_CREDITS)
  ) u_rsp_credit (
      .clk(clk),
      .rst_n(rst_n),
      .credit_add(rsp_consumed),
      .credit_return(s_rsp_credit),
      .owed(rsp_owed)
  );

  tcb_credit_return #(
      .OWED_W  (DAT_OWED_W),
      .ADD_W   (2),
      .RETURN_W(`TCB_CRD_DATIN_W),
      .INITIAL (`TCB_FILL_DEPTH)
  ) u_dat_credit (
      .clk(clk),
      .rst_n(rst_n),
      .credit_add(dat_consumed),
      .credit_return(s_dat_credit),
      .owed(dat_owed)
  );

  // Acquires
  tcb_fabric_acq #(
      .NUM(NUM_WT)
  ) u_wacq (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_wacq_valid),
      .s_ready(s_wacq_ready),
      .s_op(s_wacq_op),
      .s_idx(s_wacq_idx),
      .s_addr(s_wacq_addr),
      .s_latency(s_wacq_latency),
      .ack_block(wacq_ack_block),
      .retry0_valid(resend0 & ~side0),
      .retry0_idx(widx0),
      .retry1_valid(resend1 & ~side1),
      .retry1_idx(widx1),
      .cand_valid(w_cand_valid),
      .cand_latency(w_cand_latency),
      .cand_fresh(w_cand_fresh),
      .cand_op(w_cand_op),
      .cand_idx(w_cand_idx),
      .cand_addr(w_cand_addr),
      .send(w_send),
      .backoff(backoff)
  );

  tcb_fabric_acq #(
      .NUM(NUM_RT)
  ) u_racq (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_racq_valid),
      .s_ready(s_racq_ready),
      .s_op(s_racq_op),
      .s_idx(s_racq_idx),
      .s_addr(s_racq_addr),
      .s_latency(s_racq_latency),
      .ack_block(racq_ack_block),
      .retry0_valid(resend0 & side0),
      .retry0_idx(ridx0),
      .retry1_valid(resend1 & side1),
      .retry1_idx(ridx1),
      .cand_valid(r_cand_valid),
      .cand_latency(r_cand_latency),
      .cand_fresh(r_cand_fresh),
      .cand_op(r_cand_op),
      .cand_idx(r_cand_idx),
      .cand_addr(r_cand_addr),
      .send(r_send),
      .backoff(backoff)
  );

  // Share acquire credits: latency before bulk, and a bulk acquire leaves
  // credit_reserve credits behind
  assign acq_reserve = {{(CREDIT_W - 4) {1'b0}}, credit_reserve};

  always @(*) begin
    acq_first_r = 1'b0;
    if (w_cand_valid & r_cand_valid) begin
      if (w_cand_latency != r_cand_latency) begin
        acq_first_r = r_cand_latency;
      end else begin
        acq_first_r = acq_prefer_r_reg;
      end
    end else begin
      acq_first_r = r_cand_valid;
    end
  end

  always @(*) begin
    send_first  = 1'b0;
    send_second = 1'b0;
    if (acq_first_r) begin
      send_first = r_cand_valid & (r_cand_latency ? (acq_count != {CREDIT_W{1'b0}}) :
          (acq_count > acq_reserve));
      send_second = w_cand_valid & (w_cand_latency ? (acq_count > {{(CREDIT_W - 1) {1'b0}}, send_first}) :
          (acq_count > acq_reserve + {{(CREDIT_W - 1) {1'b0}}, send_first}));
      r_send = rst_n & send_first;
      w_send = rst_n & send_second;
    end else begin
      send_first = w_cand_valid & (w_cand_latency ? (acq_count != {CREDIT_W{1'b0}}) :
          (acq_count > acq_reserve));
      send_second = r_cand_valid & (r_cand_latency ? (acq_count > {{(CREDIT_W - 1) {1'b0}}, send_first}) :
          (acq_count > acq_reserve + {{(CREDIT_W - 1) {1'b0}}, send_first}));
      w_send = rst_n & send_first;
      r_send = rst_n & send_second;
    end

    // Pass the turn only when exactly one of two same-class candidates leaves,
    // so that the cycles between credit returns do not pick the winner
    acq_prefer_r_next = acq_prefer_r_reg;
    if (w_cand_valid & r_cand_valid & (w_cand_latency == r_cand_latency) & (w_send ^ r_send)) begin
      acq_prefer_r_next = ~acq_prefer_r_reg;
    end
  end

  assign acq_use = {1'b0, w_send} + {1'b0, r_send};

  tcb_credit_count #(
      .COUNT_W (CREDIT_W),
      .RETURN_W(`TCB_CRD_ACQ_W),
      .USE_W   (2)
  ) u_acq_credit (
      .clk(clk),
      .rst_n(rst_n),
      .credit_return(m_req_acq_credit),
      .credit_use(acq_use),
      .count(acq_count)
  );

  always @(*) begin
    wacq_valid_next = w_send;
    wacq_op_next    = w_cand_op;
    wacq_idx_next   = w_cand_idx;
    wacq_latency_next = w_cand_latency;
    wacq_addr_next  = w_cand_addr;
    racq_valid_next = r_send;
    racq_op_next    = r_cand_op;
    racq_idx_next   = r_cand_idx;
    racq_addr_next  = r_cand_addr;
  end

  // Transactions that owe a CompAck, counting answers taken this cycle. The
  // write tracker allocation reads the write side too, so that it passes over
  // every tracker whose next acquire would be held here.
  assign ack_due_w = ack_owed_w | ack_set_w;
  assign ack_due_r = ack_owed_r | ack_set_r;

  // Hold an acquire or a release back while its transaction owes a CompAck.
  // A tracker that handed its line over without a fabric message is freed
  // before its CompAck leaves, and a second Grant would merge into the owed
  // bit and lose an acknowledge.
  assign wacq_ack_block = ack_due_w[s_wacq_idx];
  assign racq_ack_block = ack_due_r[s_racq_idx];
  assign wrel_ack_block = ack_due_w[s_wrel_idx];
  assign rrel_ack_block = ack_due_r[s_rrel_idx];

  // Releases, data out and snoop credits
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
      .s_wrel_addr(s_wrel_addr),
      .s_wrel_be(s_wrel_be),
      .s_rrel_valid(s_rrel_valid),
      .s_rrel_ready(s_rrel_ready),
      .s_rrel_op(s_rrel_op),
      .s_rrel_idx(s_rrel_idx),
      .s_rrel_addr(s_rrel_addr),
      .wrel_ack_block(wrel_ack_block),
      .rrel_ack_block(rrel_ack_block),
      .m_relrd_valid(m_relrd_valid),
      .m_relrd_ready(m_relrd_ready),
      .m_relrd_slot(m_relrd_slot),
      .m_relrd_kind(m_relrd_kind),
      .m_relrd_txn(m_relrd_txn),
      .m_relrd_be(m_relrd_be),
      .s_rdat_valid(s_rdat_valid),
      .s_rdat_kind(s_rdat_kind),
      .s_rdat_id(s_rdat_id),
      .s_rdat_data(s_rdat_data),
      .s_rdat_be(s_rdat_be),
      .s_snprsp_valid(s_snprsp_valid),
      .s_snprsp_op(s_snprsp_op),
      .s_snprsp_id(s_snprsp_id),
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

  // Acknowledge every Grant and coherent data
  genvar i;

  generate
    for (i = 0; i < NUM_WT; i = i + 1) begin : g_ack_w
      assign ack_set_w[i] = (grant0 & ~side0 & (widx0 == i)) | (grant1 & ~side1 & (widx1 == i)) |
          (data_ack & ~dside & (dwidx == i));
    end
    for (i = 0; i < NUM_RT; i = i + 1) begin : g_ack_r
      assign ack_set_r[i] = (grant0 & side0 & (ridx0 == i)) | (grant1 & side1 & (ridx1 == i)) |
          (data_ack & dside & (dridx == i));
    end
  endgenerate

  // Raise an owed CompAck to the latency level while a latency-class acquire
  // waits on its transaction. The acknowledge unit keeps only the bits that
  // stay owed, so an acquire that is not held changes nothing.
  generate
    for (i = 0; i < NUM_WT; i = i + 1) begin : g_promote_w
      assign ack_promote_w[i] = s_wacq_valid & s_wacq_latency & (s_wacq_idx == i);
    end
  endgenerate

  // Record the class level of every write-side acquire as it is sent. The
  // tracker's own bit is not used, because a tracker can be freed and taken
  // by another class before its CompAck leaves.
  always @(*) begin
    ack_latency_w_next = ack_latency_w_reg;
    if (wacq_valid_reg) begin
      ack_latency_w_next[wacq_idx_reg] = wacq_latency_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_latency_w_reg <= {NUM_WT{1'b0}};
    end else begin
      ack_latency_w_reg <= ack_latency_w_next;
    end
  end

  tcb_fabric_ack #(
      .NUM_W  (NUM_WT),
      .NUM_R  (NUM_RT),
      .COUNT_W(CREDIT_W)
  ) u_ack (
      .clk(clk),
      .rst_n(rst_n),
      .set_w(ack_set_w),
      .set_r(ack_set_r),
      .latency_w(ack_latency_w_reg),
      .promote_w(ack_promote_w),
      .m_ack0_valid(m_rsp_ack0_valid),
      .m_ack0_txn(m_rsp_ack0_txn),
      .m_ack1_valid(m_rsp_ack1_valid),
      .m_ack1_txn(m_rsp_ack1_txn),
      .credit_return(m_rsp_ack_credit),
      .owed_w(ack_owed_w),
      .owed_lat_w(ack_owed_lat_w),
      .owed_r(ack_owed_r),
      .credits(ack_count)
  );

  // Tick every ceil(timeout / 8) cycles, so that eight whole periods cover the
  // timeout. The count restarts whenever it reaches the period, which also
  // takes a shorter period at once after a write of the register.
  assign tick = (tick_count_reg >= period_last_reg);

  always @(*) begin
    tick_count_next = tick ? {PERIOD_W{1'b0}} : tick_count_reg + 1'b1;
    period_last_next = timeout[`TCB_TIMEOUT_W-1:AGE_W-1] -
        {{(PERIOD_W - 1) {1'b0}}, ~|timeout[AGE_W-2:0]};
    timeout_on_next = |timeout;
  end

  assign wacq_first = w_send & w_cand_fresh;
  assign racq_first = r_send & r_cand_fresh;

  tcb_fabric_age #(
      .NUM  (NUM_WT),
      .AGE_W(AGE_W)
  ) u_wage (
      .clk(clk),
      .rst_n(rst_n),
      .start0_valid(wacq_first),
      .start0_idx(w_cand_idx),
      .start0_coherent(w_cand_op != `TCB_ACQ_CLAIM_UNIQUE && w_cand_op != `TCB_ACQ_READ_NO_SNOOP),
      .start1_valid(wrel_data_fire),
      .start1_idx(s_wrel_idx),
      .start1_coherent(1'b0),
      .final0_valid(final0 & ~side0),
      .final0_idx(widx0),
      .final1_valid(final1 & ~side1),
      .final1_idx(widx1),
      .final2_valid(din_valid_reg & ~dside),
      .final2_idx(dwidx),
      .tick(tick),
      .enable(timeout_on_reg),
      .tmo_valid(w_tmo_valid),
      .tmo_idx(w_tmo_idx),
      .tmo_grant(w_tmo_grant),
      .reported_valid(m_wtmo_valid),
      .reported_idx(tmo_widx_reg),
      .lookup0_idx(s_rsp0_txn[WT_IDX_W-1:0]),
      .lookup0_reported(w_lookup0_reported),
      .lookup1_idx(s_rsp1_txn[WT_IDX_W-1:0]),
      .lookup1_reported(w_lookup1_reported),
      .busy(w_busy),
      .coherent(w_coherent),
      .reported(w_reported)
  );

  tcb_fabric_age #(
      .NUM  (NUM_RT),
      .AGE_W(AGE_W)
  ) u_rage (
      .clk(clk),
      .rst_n(rst_n),
      .start0_valid(racq_first),
      .start0_idx(r_cand_idx),
      .start0_coherent(r_cand_op != `TCB_ACQ_CLAIM_UNIQUE && r_cand_op != `TCB_ACQ_READ_NO_SNOOP),
      .start1_valid(1'b0),
      .start1_idx({RT_IDX_W{1'b0}}),
      .start1_coherent(1'b0),
      .final0_valid(final0 & side0),
      .final0_idx(ridx0),
      .final1_valid(final1 & side1),
      .final1_idx(ridx1),
      .final2_valid(din_valid_reg & dside),
      .final2_idx(dridx),
      .tick(tick),
      .enable(timeout_on_reg),
      .tmo_valid(r_tmo_valid),
      .tmo_idx(r_tmo_idx),
      .tmo_grant(r_tmo_grant),
      .reported_valid(m_rtmo_valid),
      .reported_idx(tmo_ridx_reg),
      .lookup0_idx(s_rsp0_txn[RT_IDX_W-1:0]),
      .lookup0_reported(r_lookup0_reported),
      .lookup1_idx(s_rsp1_txn[RT_IDX_W-1:0]),
      .lookup1_reported(r_lookup1_reported),
      .busy(r_busy),
      .coherent(r_coherent),
      .reported(r_reported)
  );

  // One timeout pulse per cycle, sides taking turns
  assign r_tmo_grant = rst_n & r_tmo_valid & (~w_tmo_valid | tmo_prefer_r_reg);
  assign w_tmo_grant = rst_n & w_tmo_valid & ~r_tmo_grant;

  always @(*) begin
    tmo_valid_next    = w_tmo_grant | r_tmo_grant;
    tmo_side_next     = r_tmo_grant;
    tmo_widx_next     = w_tmo_idx;
    tmo_ridx_next     = r_tmo_idx;
    tmo_prefer_r_next = (w_tmo_valid & r_tmo_valid) ? ~tmo_prefer_r_reg : tmo_prefer_r_reg;
  end

  assign w_final_at_tmo = (final0 & ~side0 & (widx0 == tmo_widx_reg)) |
      (final1 & ~side1 & (widx1 == tmo_widx_reg)) | (din_valid_reg & ~dside & (dwidx == tmo_widx_reg));
  assign r_final_at_tmo = (final0 & side0 & (ridx0 == tmo_ridx_reg)) |
      (final1 & side1 & (ridx1 == tmo_ridx_reg)) | (din_valid_reg & dside & (dridx == tmo_ridx_reg));

  assign m_wtmo_valid = tmo_valid_reg & ~tmo_side_reg & ~w_final_at_tmo;
  assign m_wtmo_idx = tmo_widx_reg;
  assign m_rtmo_valid = tmo_valid_reg & tmo_side_reg & ~r_final_at_tmo;
  assign m_rtmo_idx = tmo_ridx_reg;
  assign ev_timeout = m_wtmo_valid | m_rtmo_valid;

  // Control state
  always @(posedge clk) begin
    if (!rst_n) begin
      tick_count_reg   <= {PERIOD_W{1'b0}};
      period_last_reg  <= PERIOD_LAST_RESET;
      timeout_on_reg   <= 1'b1;
      tmo_valid_reg    <= 1'b0;
      tmo_prefer_r_reg <= 1'b0;
      acq_prefer_r_reg <= 1'b0;
      wacq_valid_reg   <= 1'b0;
      racq_valid_reg   <= 1'b0;
    end else begin
      tick_count_reg   <= tick_count_next;
      period_last_reg  <= period_last_next;
      timeout_on_reg   <= timeout_on_next;
      tmo_valid_reg    <= tmo_valid_next;
      tmo_prefer_r_reg <= tmo_prefer_r_next;
      acq_prefer_r_reg <= acq_prefer_r_next;
      wacq_valid_reg   <= wacq_valid_next;
      racq_valid_reg   <= racq_valid_next;
    end
  end

  // Flit fields
  always @(posedge clk) begin
    tmo_side_reg   <= tmo_side_next;
    tmo_widx_reg   <= tmo_widx_next;
    tmo_ridx_reg   <= tmo_ridx_next;
    wacq_op_reg    <= wacq_op_next;
    wacq_idx_reg   <= wacq_idx_next;
    wacq_latency_reg <= wacq_latency_next;
    wacq_addr_reg  <= wacq_addr_next;
    racq_op_reg    <= racq_op_next;
    racq_idx_reg   <= racq_idx_next;
    racq_addr_reg  <= racq_addr_next;
  end

  assign m_req_wacq_valid = wacq_valid_reg;
  assign m_req_wacq_op = wacq_op_reg;
  assign m_req_wacq_txn = {1'b0, {WT_PAD_W{1'b0}}, wacq_idx_reg};
  assign m_req_wacq_addr = wacq_addr_reg;
  assign m_req_racq_valid = racq_valid_reg;
  assign m_req_racq_op = racq_op_reg;
  assign m_req_racq_txn = {1'b1, {RT_PAD_W{1'b0}}, racq_idx_reg};
  assign m_req_racq_addr = racq_addr_reg;

endmodule
