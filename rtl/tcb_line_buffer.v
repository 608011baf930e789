// Line buffer

`include "tcb_defines.vh"

module tcb_line_buffer #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128,
    parameter FILL_DEPTH = `TCB_FILL_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // W beats from ingress
    input  wire                      s_w_valid,
    output wire                      s_w_ready,
    input  wire [$clog2(NUM_WT)-1:0] s_w_slot,
    input  wire [   `TCB_LINE_W-1:0] s_w_data,
    input  wire [   `TCB_MASK_W-1:0] s_w_strb,

    // Fabric data in, never refused, routed by transaction ID
    input wire                   s_fill_valid,
    input wire [ `TCB_TXN_W-1:0] s_fill_txn,
    input wire [`TCB_LINE_W-1:0] s_fill_data,

    // Byte mask of the write tracker being filled
    output wire [$clog2(NUM_WT)-1:0] fill_mask_idx,
    input  wire [   `TCB_MASK_W-1:0] fill_mask,

    // Fill landed, and fill buffer entry freed
    output wire                      m_fill_done_valid,
    output wire [$clog2(NUM_WT)-1:0] m_fill_done_idx,
    output wire                      m_rfill_done_valid,
    output wire [$clog2(NUM_RT)-1:0] m_rfill_done_idx,
    output wire                      fill_free,

    // Inheritance copy, landing a fixed latency after its read
    input  wire                      s_copy_valid,
    output wire                      s_copy_ready,
    input  wire [$clog2(NUM_WT)-1:0] s_copy_src,
    input  wire [$clog2(NUM_WT)-1:0] s_copy_dst,
    input  wire [   `TCB_MASK_W-1:0] s_copy_mask,
    output wire                      m_copy_done_valid,
    output wire [$clog2(NUM_WT)-1:0] m_copy_done_dst,

    // Snoop read, top priority
    input wire                      s_snprd_valid,
    input wire [$clog2(NUM_WT)-1:0] s_snprd_slot,
    input wire [ `TCB_SNP_ID_W-1:0] s_snprd_id,

    // WriteBack and WriteNoSnoop read, lowest priority
    input  wire                       s_relrd_valid,
    output wire                       s_relrd_ready,
    input  wire [ $clog2(NUM_WT)-1:0] s_relrd_slot,
    input  wire [`TCB_DAT_KIND_W-1:0] s_relrd_kind,
    input  wire [     `TCB_TXN_W-1:0] s_relrd_txn,
    input  wire [    `TCB_MASK_W-1:0] s_relrd_be,

    // Read data toward the data-out channel, one cycle after the read
    output wire                       m_rdat_valid,
    output wire [`TCB_DAT_KIND_W-1:0] m_rdat_kind,
    output wire [     `TCB_TXN_W-1:0] m_rdat_id,
    output wire [    `TCB_LINE_W-1:0] m_rdat_data,
    output wire [    `TCB_MASK_W-1:0] m_rdat_be,

    // R beat read on the read side, data one cycle later
    input  wire                      s_rbeat_valid,
    input  wire [$clog2(NUM_RT)-1:0] s_rbeat_slot,
    output wire                      m_rbeat_valid,
    output wire [   `TCB_LINE_W-1:0] m_rbeat_data
);

endmodule
