// Sender credit counter

module tcb_credit_count #(
    parameter COUNT_W  = 7,
    parameter RETURN_W = 2,
    parameter USE_W    = 2
) (
    input wire clk,
    input wire rst_n,

    input  wire [RETURN_W-1:0] credit_return,
    input  wire [   USE_W-1:0] credit_use,
    output wire [ COUNT_W-1:0] count
);

  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;

  // Add returns, remove uses
  always @(*) begin
    count_next = count_reg + {{(COUNT_W - RETURN_W) {1'b0}}, credit_return} -
        {{(COUNT_W - USE_W) {1'b0}}, credit_use};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  assign count = count_reg;

endmodule
