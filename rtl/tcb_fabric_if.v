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

    // Event counts
    output wire [1:0] ev_retry,
    output wire       ev_timeout
);

endmodule
