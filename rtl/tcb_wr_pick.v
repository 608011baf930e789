// Round-robin picker

module tcb_wr_pick #(
    parameter N = 128
) (
    input wire clk,
    input wire rst_n,

    input  wire [        N-1:0] req,
    input  wire                 advance,
    output wire                 found,
    output wire [$clog2(N)-1:0] idx
);

  localparam W = $clog2(N);

  // Entries above the last pick go first
  reg  [N-1:0] upper_reg;
  reg  [N-1:0] upper_next;

  wire         upper_found;
  wire [W-1:0] upper_idx;
  wire         any_found;
  wire [W-1:0] any_idx;

  tcb_find_first #(
      .N(N)
  ) u_upper (
      .req  (req & upper_reg),
      .found(upper_found),
      .idx  (upper_idx)
  );

  tcb_find_first #(
      .N(N)
  ) u_any (
      .req  (req),
      .found(any_found),
      .idx  (any_idx)
  );

  assign found = any_found;
  assign idx   = upper_found ? upper_idx : any_idx;

  // Move the priority past the pick
  integer k;
  always @(*) begin
    upper_next = upper_reg;
    if (advance & any_found) begin
      for (k = 0; k < N; k = k + 1) begin
        upper_next[k] = (k > idx);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      upper_reg <= {N{1'b0}};
    end else begin
      upper_reg <= upper_next;
    end
  end

endmodule
