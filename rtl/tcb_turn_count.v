// Latency-first turn counter

module tcb_turn_count #(
    parameter RUN = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire lat_found,
    input  wire bulk_found,
    input  wire taken,
    output wire use_lat
);

  localparam RUN_W = $clog2(RUN + 1);
  localparam [RUN_W-1:0] RUN_LAST = RUN;
  localparam [RUN_W-1:0] RUN_ONE = 1;

  // Latency picks taken over a waiting bulk request since the last bulk pick
  reg  [RUN_W-1:0] run_reg;
  reg  [RUN_W-1:0] run_next;

  // Pick latency first unless RUN latency picks have passed over the bulk level
  wire             bulk_turn = run_reg == RUN_LAST;

  assign use_lat = lat_found & ~(bulk_turn & bulk_found);

  // Count the latency picks over a waiting bulk request, clear on a bulk pick
  always @(*) begin
    run_next = run_reg;
    if (taken & bulk_found) begin
      run_next = use_lat ? run_reg + RUN_ONE : {RUN_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= {RUN_W{1'b0}};
    end else begin
      run_reg <= run_next;
    end
  end

endmodule
