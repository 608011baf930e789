// Snoop handler

`include "tcb_defines.vh"

module tcb_snoop #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128
) (
    input wire clk,
    input wire rst_n,

    // Fabric snoop in, admitted by the credits the fabric interface returns
    input wire                        s_snp_valid,
    input wire [   `TCB_SNP_OP_W-1:0] s_snp_op,
    input wire [   `TCB_SNP_ID_W-1:0] s_snp_id,
    input wire [`TCB_LINE_ADDR_W-1:0] s_snp_addr,

    // CAM search
    output wire                        m_cam_valid,
    output wire [`TCB_LINE_ADDR_W-1:0] m_cam_addr,
    input  wire [          NUM_WT-1:0] cam_match_w,
    input  wire [          NUM_RT-1:0] cam_match_r,
    input  wire [          NUM_WT-1:0] head_w,
    input  wire [          NUM_RT-1:0] head_r,

    // Write tracker decision
    output wire                      m_wtrk_valid,
    output wire [$clog2(NUM_WT)-1:0] m_wtrk_idx,
    input  wire                      m_wtrk_data,
    input  wire [$clog2(NUM_WT)-1:0] m_wtrk_slot,

    // Read tracker invalidation
    output wire                      m_rtrk_valid,
    output wire [$clog2(NUM_RT)-1:0] m_rtrk_idx,

    // Slot read on the write-side read port, never refused
    output wire                      m_lbrd_valid,
    output wire [$clog2(NUM_WT)-1:0] m_lbrd_slot,
    output wire [ `TCB_SNP_ID_W-1:0] m_lbrd_id,

    // Response, one cycle before it leaves the fabric interface
    output wire                        m_snprsp_valid,
    output wire [`TCB_SNPRSP_OP_W-1:0] m_snprsp_op,
    output wire [   `TCB_SNP_ID_W-1:0] m_snprsp_id,

    output wire ev_snoop
);

endmodule
