// Round-robin pick into a hold register

module tcb_wr_hold_pick #(
    parameter N = 128,
    parameter PAYLOAD_W = 8
) (
    input wire clk,
    input wire rst_n,

    // Requests and the payload of the current pick
    input  wire [        N-1:0] req,
    output wire [$clog2(N)-1:0] pick_idx,
    input  wire [PAYLOAD_W-1:0] pick_payload,

    // Held request; live says its entry still wants it
    input  wire                 live,
    input  wire                 fire,
    output wire                 valid,
    output wire [$clog2(N)-1:0] hold_idx,
    output wire [PAYLOAD_W-1:0] hold_payload
);

  localparam W = $clog2(N);

  reg hold_valid_reg;
  reg hold_valid_next;
  reg [W-1:0] hold_idx_reg;
  reg [W-1:0] hold_idx_next;
  reg [PAYLOAD_W-1:0] hold_payload_reg;
  reg [PAYLOAD_W-1:0] hold_payload_next;

  wire found;
  wire load = ~valid | fire;

  // Leave the held entry out of the next pick. The valid is ANDed in after the shift,
  // because the index has no reset.
  wire [N-1:0] hold_onehot = {N{hold_valid_reg}} & ({{(N - 1) {1'b0}}, 1'b1} << hold_idx_reg);

  tcb_wr_pick #(
      .N(N)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req & ~hold_onehot),
      .advance(load),
      .found  (found),
      .idx    (pick_idx)
  );

  always @(*) begin
    hold_valid_next   = hold_valid_reg;
    hold_idx_next     = hold_idx_reg;
    hold_payload_next = hold_payload_reg;
    if (load) begin
      hold_valid_next   = found;
      hold_idx_next     = pick_idx;
      hold_payload_next = pick_payload;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= hold_valid_next;
    end
  end

  always @(posedge clk) begin
    hold_idx_reg     <= hold_idx_next;
    hold_payload_reg <= hold_payload_next;
  end

  assign valid = hold_valid_reg & live;
  assign hold_idx = hold_idx_reg;
  assign hold_payload = hold_payload_reg;

endmodule
