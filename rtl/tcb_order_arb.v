// Ring refill arbiter

module tcb_order_arb #(
    parameter WIDTH = 64
) (
    input wire clk,
    input wire rst_n,

    input  wire [WIDTH-1:0] req,
    input  wire [WIDTH-1:0] urgent,
    output wire [WIDTH-1:0] grant
);

  // Round-robin mask: requesters above the last grant
  reg  [WIDTH-1:0] mask_reg;
  reg  [WIDTH-1:0] mask_next;

  wire [WIDTH-1:0] urgent_req = req & urgent;
  wire [WIDTH-1:0] level_req = (|urgent_req) ? urgent_req : req;
  wire [WIDTH-1:0] masked_req = level_req & mask_reg;
  wire [WIDTH-1:0] pick_from = (|masked_req) ? masked_req : level_req;

  // Take the lowest set bit
  assign grant = pick_from & (~pick_from + {{(WIDTH - 1) {1'b0}}, 1'b1});

  always @(*) begin
    mask_next = mask_reg;
    if (|grant) begin
      mask_next = ~((grant << 1) -{{(WIDTH - 1) {1'b0}}, 1'b1});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {WIDTH{1'b1}};
    end else begin
      mask_reg <= mask_next;
    end
  end

endmodule
