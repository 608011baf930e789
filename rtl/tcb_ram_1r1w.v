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

  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam USE_MACRO = (DEPTH == MACRO_DEPTH) && (WIDTH % MACRO_WIDTH == 0);

  generate
    if (USE_MACRO) begin : g_macro
      genvar column;

      // Place one 64-bit register file per column
      for (column = 0; column < WIDTH / MACRO_WIDTH; column = column + 1) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .rdata_out(rd_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in(wr_en),
            .ren_in(rd_en),
            .raddr_in(rd_addr),
            .waddr_in(wr_addr),
            .wdata_in(wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in(wr_mask[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end else begin : g_array
      // No macro of this size exists in the platform, so the array is
      // behavioural and behaves like the macro on a same-address access.
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // Write under bit mask
      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        end
      end

      // Read old data
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
