// Control and status registers

`include "tcb_defines.vh"

module tcb_csr #(
    parameter NUM_STREAMS  = 64,
    parameter RING_ENTRIES = 512
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`TCB_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`TCB_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire [`TCB_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // Stream map lookups for AW and AR
    input  wire [`TCB_AXI_ID_W-1:0] wmap_id,
    output wire [`TCB_STREAM_W-1:0] wmap_stream,
    input  wire [`TCB_AXI_ID_W-1:0] rmap_id,
    output wire [`TCB_STREAM_W-1:0] rmap_stream,

    // Ring contexts
    output wire                             m_ctx_wr_valid,
    output wire [        `TCB_STREAM_W-1:0] m_ctx_wr_stream,
    output wire [ $clog2(RING_ENTRIES)-1:0] m_ctx_wr_base,
    output wire [`TCB_RING_SIZE_LOG2_W-1:0] m_ctx_wr_size_log2,
    input  wire                             m_ctx_wr_ignored,
    output wire [        `TCB_STREAM_W-1:0] ctx_rd_stream,
    input  wire [ $clog2(RING_ENTRIES)-1:0] ctx_rd_base,
    input  wire [`TCB_RING_SIZE_LOG2_W-1:0] ctx_rd_size_log2,

    // Control outputs
    output wire                      drain,
    output wire [ `TCB_WINDOW_W-1:0] window,
    output wire [`TCB_TIMEOUT_W-1:0] timeout,
    output wire [`TCB_BACKOFF_W-1:0] backoff,
    output wire [               3:0] credit_reserve,
    output wire [   NUM_STREAMS-1:0] stream_err,
    output wire                      irq,

    // Stream error set by a retiring failed write
    input wire                     s_err_set_valid,
    input wire [`TCB_STREAM_W-1:0] s_err_set_stream,

    // Error reports: write trackers, ingress, ordering engine
    input wire                       s_trk_err_valid,
    input wire [`TCB_ERR_TYPE_W-1:0] s_trk_err_type,
    input wire [  `TCB_STREAM_W-1:0] s_trk_err_stream,
    input wire [  `TCB_AXI_ID_W-1:0] s_trk_err_id,
    input wire [`TCB_AXI_ADDR_W-1:0] s_trk_err_addr,
    input wire                       s_ing_err_valid,
    input wire [  `TCB_STREAM_W-1:0] s_ing_err_stream,
    input wire [  `TCB_AXI_ID_W-1:0] s_ing_err_id,
    input wire [`TCB_AXI_ADDR_W-1:0] s_ing_err_addr,

    // Status inputs
    input wire                   bridge_idle,
    input wire [NUM_STREAMS-1:0] ordered_mode,

    // Event counts
    input wire       ev_commit,
    input wire       ev_writeback,
    input wire       ev_snoop,
    input wire       ev_loss,
    input wire       ev_replay,
    input wire [1:0] ev_retry,
    input wire       ev_timeout
);

endmodule
