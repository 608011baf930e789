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
  reg [WIDTH-1:0] mask_reg;
  reg [WIDTH-1:0] mask_next;

  wire [WIDTH-1:0] urgent_req = req & urgent;
  wire [WIDTH-1:0] level_req = (|urgent_req) ? urgent_req : req;
  wire [WIDTH-1:0] masked_req = level_req & mask_reg;

  // Mark every bit at or above the lowest request of each set. The prefix
  // OR is written as log2(WIDTH) shift steps to keep the depth logarithmic.
  reg [WIDTH-1:0] masked_prefix;
  reg [WIDTH-1:0] level_prefix;
  integer step;

  always @(*) begin
    masked_prefix = masked_req;
    level_prefix  = level_req;
    for (step = 1; step < WIDTH; step = step * 2) begin
      masked_prefix = masked_prefix | (masked_prefix << step);
      level_prefix  = level_prefix | (level_prefix << step);
    end
  end

  // Take the lowest set bit, from the masked set when it has one
  wire             masked_any = masked_prefix[WIDTH-1];
  wire [WIDTH-1:0] masked_above = masked_prefix << 1;
  wire [WIDTH-1:0] level_above = level_prefix << 1;
  wire [WIDTH-1:0] pick_above = masked_any ? masked_above : level_above;
  wire [WIDTH-1:0] pick_from = masked_any ? masked_req : level_req;

  assign grant = pick_from & ~pick_above;

  always @(*) begin
    mask_next = mask_reg;
    if (|level_req) begin
      mask_next = pick_above;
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
