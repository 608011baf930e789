// Write ingress

`include "tcb_defines.vh"

module tcb_ingress #(
    parameter NUM_WT = 128,
    parameter NUM_STREAMS = 64,
    parameter BURST_ENTRIES = 128
) (
    input wire clk,
    input wire rst_n,

    // AXI write address
    input  wire [   `TCB_AXI_ID_W-1:0] s_axi_awid,
    input  wire [ `TCB_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [  `TCB_AXI_LEN_W-1:0] s_axi_awlen,
    input  wire [ `TCB_AXI_SIZE_W-1:0] s_axi_awsize,
    input  wire [`TCB_AXI_BURST_W-1:0] s_axi_awburst,
    input  wire                        s_axi_awlock,
    input  wire [ `TCB_AXI_USER_W-1:0] s_axi_awuser,
    input  wire                        s_axi_awvalid,
    output wire                        s_axi_awready,

    // AXI write data
    input  wire [`TCB_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [`TCB_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                       s_axi_wlast,
    input  wire                       s_axi_wvalid,
    output wire                       s_axi_wready,

    // AXI write response
    output wire [  `TCB_AXI_ID_W-1:0] s_axi_bid,
    output wire [`TCB_AXI_RESP_W-1:0] s_axi_bresp,
    output wire                       s_axi_bvalid,
    input  wire                       s_axi_bready,

    // Stream map lookup
    output wire [`TCB_AXI_ID_W-1:0] m_map_id,
    input  wire [`TCB_STREAM_W-1:0] m_map_stream,

    // Write tracker allocation
    output wire                             m_alloc_valid,
    input  wire                             m_alloc_ready,
    input  wire [       $clog2(NUM_WT)-1:0] m_alloc_idx,
    output wire [        `TCB_STREAM_W-1:0] m_alloc_stream,
    output wire [         `TCB_CLASS_W-1:0] m_alloc_class,
    output wire                             m_alloc_relaxed,
    output wire                             m_alloc_nosnoop,
    output wire [          `TCB_ATOP_W-1:0] m_alloc_atop,
    output wire [        `TCB_AXI_ID_W-1:0] m_alloc_id,
    output wire [$clog2(BURST_ENTRIES)-1:0] m_alloc_tag,
    output wire [     `TCB_LINE_ADDR_W-1:0] m_alloc_addr,

    // Ring space per stream, from the ordering engine
    input wire [NUM_STREAMS-1:0] ring_space,

    // Line data complete, one cycle after the last beat was written
    output wire                      m_wdone_valid,
    output wire [$clog2(NUM_WT)-1:0] m_wdone_idx,
    output wire [   `TCB_MASK_W-1:0] m_wdone_mask,

    // W beats into the write-side line buffer
    output wire                       m_lbw_valid,
    input  wire                       m_lbw_ready,
    output wire [ $clog2(NUM_WT)-1:0] m_lbw_slot,
    output wire [`TCB_AXI_DATA_W-1:0] m_lbw_data,
    output wire [`TCB_AXI_STRB_W-1:0] m_lbw_strb,

    // Line op retirement from the write trackers
    input wire                             s_retire_valid,
    input wire [$clog2(BURST_ENTRIES)-1:0] s_retire_tag,
    input wire                             s_retire_err,

    // Refused bursts for the error log
    output wire                       m_err_valid,
    output wire [  `TCB_STREAM_W-1:0] m_err_stream,
    output wire [  `TCB_AXI_ID_W-1:0] m_err_id,
    output wire [`TCB_AXI_ADDR_W-1:0] m_err_addr,

    // Streams with an accepted AW that still has line ops to allocate
    output wire [NUM_STREAMS-1:0] aw_pending,

    output wire idle
);

endmodule
