// Receiver credit return

module tcb_credit_return #(
    parameter OWED_W   = 5,
    parameter ADD_W    = 2,
    parameter RETURN_W = 2,
    parameter INITIAL  = 16
) (
    input wire clk,
    input wire rst_n,

    // Credits freed this cycle
    input wire [ADD_W-1:0] credit_add,

    // Credits handed back to the sender, from the first cycle after reset
    output wire [RETURN_W-1:0] credit_return,

    output wire [OWED_W-1:0] owed
);

  localparam [OWED_W-1:0] RETURN_MAX = {{(OWED_W - RETURN_W) {1'b0}}, {RETURN_W{1'b1}}};
  localparam [OWED_W-1:0] OWED_INITIAL = INITIAL[OWED_W-1:0];

  reg  [OWED_W-1:0] owed_reg;
  reg  [OWED_W-1:0] owed_next;
  wire [OWED_W-1:0] return_now;

  // Return as many as the field holds, none in reset
  assign return_now = !rst_n ? {OWED_W{1'b0}} : (owed_reg > RETURN_MAX) ? RETURN_MAX : owed_reg;

  always @(*) begin
    owed_next = owed_reg + {{(OWED_W - ADD_W) {1'b0}}, credit_add} - return_now;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= OWED_INITIAL;
    end else begin
      owed_reg <= owed_next;
    end
  end

  assign credit_return = return_now[RETURN_W-1:0];
  assign owed = owed_reg;

endmodule
