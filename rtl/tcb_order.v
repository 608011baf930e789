// Ordering engine

`include "tcb_defines.vh"

module tcb_order #(
    parameter NUM_WT = 128,
    parameter NUM_STREAMS = 64,
    parameter RING_ENTRIES = 512
) (
    input wire clk,
    input wire rst_n,

    // Ring append at allocation
    input  wire                      s_app_valid,
    input  wire [ `TCB_STREAM_W-1:0] s_app_stream,
    input  wire [$clog2(NUM_WT)-1:0] s_app_idx,
    output wire [   NUM_STREAMS-1:0] ring_space,

    // Commit side
    output wire [NUM_WT-1:0] oldest_vec,
    input  wire [NUM_WT-1:0] pass_vec,
    output wire [NUM_WT-1:0] fence_vec,

    // Issue side
    output wire [NUM_WT-1:0] issue_vec,
    input  wire [NUM_WT-1:0] issue_adv_vec,

    // Ordered mode per stream
    input wire [NUM_STREAMS-1:0] ordered_mode,

    // Ring context write and read-back
    input  wire                             s_ctx_wr_valid,
    input  wire [        `TCB_STREAM_W-1:0] s_ctx_wr_stream,
    input  wire [ $clog2(RING_ENTRIES)-1:0] s_ctx_wr_base,
    input  wire [`TCB_RING_SIZE_LOG2_W-1:0] s_ctx_wr_size_log2,
    output wire                             s_ctx_wr_ignored,
    input  wire [        `TCB_STREAM_W-1:0] ctx_rd_stream,
    output wire [ $clog2(RING_ENTRIES)-1:0] ctx_rd_base,
    output wire [`TCB_RING_SIZE_LOG2_W-1:0] ctx_rd_size_log2,

    // Streams with an uncommitted write
    output wire [NUM_STREAMS-1:0] stream_busy
);

endmodule
