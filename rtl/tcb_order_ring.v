// Ring pool, one write port and two read ports

module tcb_order_ring #(
    parameter ENTRIES = 512,
    parameter WIDTH   = 7
) (
    input wire clk,

    input wire                       wr_en,
    input wire [$clog2(ENTRIES)-1:0] wr_addr,
    input wire [          WIDTH-1:0] wr_data,

    input  wire [$clog2(ENTRIES)-1:0] rd0_addr,
    output wire [          WIDTH-1:0] rd0_data,
    input  wire [$clog2(ENTRIES)-1:0] rd1_addr,
    output wire [          WIDTH-1:0] rd1_data
);

  // Entries are data only and need no reset
  reg [WIDTH-1:0] entry_reg[0:ENTRIES-1];

  always @(posedge clk) begin
    if (wr_en) begin
      entry_reg[wr_addr] <= wr_data;
    end
  end

  assign rd0_data = entry_reg[rd0_addr];
  assign rd1_data = entry_reg[rd1_addr];

endmodule
