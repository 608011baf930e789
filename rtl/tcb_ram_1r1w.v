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

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_BITS_MAX = 4096;
  localparam MACRO_WIDTH = 64;

  // Pick the smallest register file macro that holds the array. Up to 64
  // words the 64x64 macro is used, because its footprint is 8.36 x 28.0 um
  // against 33.6 um for the 128x64 macro, and fewer of its rows stay unused.
  localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : 0;
  localparam MACRO_ADDR_W = (MACRO_DEPTH == 64) ? 6 : 7;
  localparam USE_MACRO = DEPTH * WIDTH > FLOP_BITS_MAX;
  localparam MACRO_FITS = (MACRO_DEPTH != 0) && (WIDTH % MACRO_WIDTH == 0);

  generate
    if (USE_MACRO && !MACRO_FITS) begin : g_no_macro
      // Stop elaboration rather than build a large array from flops. The
      // module below does not exist, so every tool names it in its error.
      tcb_ram_no_macro_fits u_stop ();
    end else if (USE_MACRO) begin : g_macro
      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [MACRO_ADDR_W-1:0] macro_rd_addr;
      genvar column;

      // Leave the upper rows unused
      assign macro_wr_addr[ADDR_W-1:0] = wr_addr;
      assign macro_rd_addr[ADDR_W-1:0] = rd_addr;
      if (ADDR_W < MACRO_ADDR_W) begin : g_pad
        assign macro_wr_addr[MACRO_ADDR_W-1:ADDR_W] = {(MACRO_ADDR_W - ADDR_W) {1'b0}};
        assign macro_rd_addr[MACRO_ADDR_W-1:ADDR_W] = {(MACRO_ADDR_W - ADDR_W) {1'b0}};
      end

      // Place one 64-bit register file per column
      for (column = 0; column < WIDTH / MACRO_WIDTH; column = column + 1) begin : g_column
        if (MACRO_DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .rdata_out(rd_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in(wr_en),
              .ren_in(rd_en),
              .raddr_in(macro_rd_addr),
              .waddr_in(macro_wr_addr),
              .wdata_in(wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in(wr_mask[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .rdata_out(rd_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in(wr_en),
              .ren_in(rd_en),
              .raddr_in(macro_rd_addr),
              .waddr_in(macro_wr_addr),
              .wdata_in(wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in(wr_mask[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end else begin : g_array
      // Small arrays are flops, and behave like the macro on a same-address access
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
