// 1R1W RAM wrapper

module tcb_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 512
) (
    input wire clk,

    // Write port, bit mask
    input wire                     wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire [        WIDTH-1:0] wr_data,
    input wire [        WIDTH-1:0] wr_mask,

    // Read port, data one cycle later
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

endmodule
