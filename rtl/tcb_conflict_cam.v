// Conflict CAM and line chains

`include "tcb_defines.vh"

module tcb_conflict_cam #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128
) (
    input wire clk,
    input wire rst_n,

    // Write ingress insert
    input wire                        s_wins_valid,
    input wire [  $clog2(NUM_WT)-1:0] s_wins_idx,
    input wire [`TCB_LINE_ADDR_W-1:0] s_wins_addr,

    // Read ingress insert, ordered after a same-cycle write insert
    input wire                        s_rins_valid,
    input wire [  $clog2(NUM_RT)-1:0] s_rins_idx,
    input wire [`TCB_LINE_ADDR_W-1:0] s_rins_addr,

    // Link results, {read, index} predecessor
    output wire                        m_wlink_valid,
    output wire [  $clog2(NUM_WT)-1:0] m_wlink_idx,
    output wire                        m_wlink_head,
    output wire [$clog2(NUM_WT)+1-1:0] m_wlink_pred,
    output wire                        m_rlink_valid,
    output wire [  $clog2(NUM_RT)-1:0] m_rlink_idx,
    output wire                        m_rlink_head,
    output wire [$clog2(NUM_WT)+1-1:0] m_rlink_pred,

    // Chain heads
    output wire [NUM_WT-1:0] head_w,
    output wire [NUM_RT-1:0] head_r,

    // Head removal
    input wire                      s_wleave_valid,
    input wire [$clog2(NUM_WT)-1:0] s_wleave_idx,
    input wire                      s_rleave_valid,
    input wire [$clog2(NUM_RT)-1:0] s_rleave_idx,

    // Snoop search, match vector one cycle later
    input  wire                        s_snp_valid,
    input  wire [`TCB_LINE_ADDR_W-1:0] s_snp_addr,
    output wire [          NUM_WT-1:0] snp_match_w,
    output wire [          NUM_RT-1:0] snp_match_r
);

endmodule
