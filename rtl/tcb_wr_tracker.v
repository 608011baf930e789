// Write trackers

`include "tcb_defines.vh"

module tcb_wr_tracker #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128,
    parameter NUM_STREAMS = 64,
    parameter BURST_ENTRIES = 128
) (
    input wire clk,
    input wire rst_n,

    // Allocation from ingress
    input  wire                             s_alloc_valid,
    output wire                             s_alloc_ready,
    output wire [       $clog2(NUM_WT)-1:0] s_alloc_idx,
    input  wire [        `TCB_STREAM_W-1:0] s_alloc_stream,
    input  wire [         `TCB_CLASS_W-1:0] s_alloc_class,
    input  wire                             s_alloc_relaxed,
    input  wire                             s_alloc_nosnoop,
    input  wire [          `TCB_ATOP_W-1:0] s_alloc_atop,
    input  wire [        `TCB_AXI_ID_W-1:0] s_alloc_id,
    input  wire [$clog2(BURST_ENTRIES)-1:0] s_alloc_tag,
    input  wire [     `TCB_LINE_ADDR_W-1:0] s_alloc_addr,
    output wire [     $clog2(NUM_WT+1)-1:0] free_count,

    // Line data complete from ingress
    input wire                      s_wdone_valid,
    input wire [$clog2(NUM_WT)-1:0] s_wdone_idx,
    input wire [   `TCB_MASK_W-1:0] s_wdone_mask,

    // Retirement to the burst table
    output wire                             m_retire_valid,
    output wire [$clog2(BURST_ENTRIES)-1:0] m_retire_tag,
    output wire                             m_retire_err,

    // Chain links from the CAM: a new write entry, and a new read entry
    // whose predecessor may be a write tracker
    input wire                        s_wlink_valid,
    input wire [  $clog2(NUM_WT)-1:0] s_wlink_idx,
    input wire                        s_wlink_head,
    input wire [$clog2(NUM_WT)+1-1:0] s_wlink_pred,
    input wire                        s_rlink_valid,
    input wire                        s_rlink_head,
    input wire [$clog2(NUM_WT)+1-1:0] s_rlink_pred,

    // Chain heads and removal
    input  wire [        NUM_WT-1:0] head_vec,
    output wire                      m_leave_valid,
    output wire [$clog2(NUM_WT)-1:0] m_leave_idx,

    // Ordering engine
    input  wire [NUM_WT-1:0] oldest_vec,
    output wire [NUM_WT-1:0] pass_vec,
    input  wire [NUM_WT-1:0] fence_vec,
    input  wire [NUM_WT-1:0] issue_vec,
    output wire [NUM_WT-1:0] issue_adv_vec,

    // Acquire to the fabric interface
    output wire                        m_acq_valid,
    input  wire                        m_acq_ready,
    output wire [   `TCB_ACQ_OP_W-1:0] m_acq_op,
    output wire [  $clog2(NUM_WT)-1:0] m_acq_idx,
    output wire [`TCB_LINE_ADDR_W-1:0] m_acq_addr,
    output wire                        m_acq_latency,

    // Release to the fabric interface
    output wire                        m_rel_valid,
    input  wire                        m_rel_ready,
    output wire [   `TCB_REL_OP_W-1:0] m_rel_op,
    output wire [  $clog2(NUM_WT)-1:0] m_rel_idx,
    output wire [`TCB_LINE_ADDR_W-1:0] m_rel_addr,
    output wire [     `TCB_MASK_W-1:0] m_rel_be,

    // Responses from the fabric interface (Retry never reaches here)
    input wire                      s_rsp0_valid,
    input wire [ `TCB_RSP_OP_W-1:0] s_rsp0_op,
    input wire [$clog2(NUM_WT)-1:0] s_rsp0_idx,
    input wire                      s_rsp1_valid,
    input wire [ `TCB_RSP_OP_W-1:0] s_rsp1_op,
    input wire [$clog2(NUM_WT)-1:0] s_rsp1_idx,

    // Coherent data arrival, before it lands in the slot
    input wire                      s_dat_valid,
    input wire [$clog2(NUM_WT)-1:0] s_dat_idx,
    input wire                      s_dat_err,

    // Request timeout
    input wire                      s_tmo_valid,
    input wire [$clog2(NUM_WT)-1:0] s_tmo_idx,

    // Fill landed in the slot
    input wire                      s_fill_done_valid,
    input wire [$clog2(NUM_WT)-1:0] s_fill_done_idx,

    // Byte mask lookup for the fill write
    input  wire [$clog2(NUM_WT)-1:0] fill_mask_idx,
    output wire [   `TCB_MASK_W-1:0] fill_mask,

    // Inheritance copy through the line buffer
    output wire                      m_copy_valid,
    input  wire                      m_copy_ready,
    output wire [$clog2(NUM_WT)-1:0] m_copy_src,
    output wire [$clog2(NUM_WT)-1:0] m_copy_dst,
    output wire [   `TCB_MASK_W-1:0] m_copy_mask,
    input  wire                      s_copy_done_valid,
    input  wire [$clog2(NUM_WT)-1:0] s_copy_done_dst,

    // Snoop decision, same cycle
    input  wire                      s_snp_valid,
    input  wire [$clog2(NUM_WT)-1:0] s_snp_idx,
    output wire                      s_snp_data,
    output wire [$clog2(NUM_WT)-1:0] s_snp_slot,

    // Ownership loss of an uncommitted write
    output wire                     m_loss_valid,
    output wire [`TCB_STREAM_W-1:0] m_loss_stream,

    // Control
    input wire [`TCB_WINDOW_W-1:0] window,
    input wire                     drain,
    input wire [  NUM_STREAMS-1:0] stream_err,
    input wire [  NUM_STREAMS-1:0] ordered_mode,

    // Stream error set, when a failed write retires
    output wire                     m_err_set_valid,
    output wire [`TCB_STREAM_W-1:0] m_err_set_stream,

    // Error log
    output wire                        m_err_valid,
    output wire [ `TCB_ERR_TYPE_W-1:0] m_err_type,
    output wire [   `TCB_STREAM_W-1:0] m_err_stream,
    output wire [   `TCB_AXI_ID_W-1:0] m_err_id,
    output wire [`TCB_LINE_ADDR_W-1:0] m_err_addr,

    // Event counts
    output wire ev_writeback,

    output wire idle
);

endmodule
