// Latency-first turn counter checker

module tcb_turn_count_chk #(
    parameter RUN = 4
) (
    input logic clk,
    input logic rst_n,
    input logic lat_found,
    input logic bulk_found,
    input logic taken,
    input logic use_lat
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Count the latency picks taken over a waiting bulk request since the last
  // bulk pick
  int passed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_reg <= 0;
    end else if (taken && bulk_found) begin
      passed_reg <= use_lat ? passed_reg + 1 : 0;
    end
  end

  // Pick latency only when a latency request waits
  a_lat_found :
  assert property (use_lat |-> lat_found);

  // Latency first while fewer than RUN latency picks have passed over the
  // waiting bulk request
  a_latency_first :
  assert property (lat_found && (passed_reg < RUN || !bulk_found) |-> use_lat);

  // Bulk bound: no more than RUN latency picks in a row over a waiting bulk
  // request
  a_bulk_bound :
  assert property (bulk_found && passed_reg >= RUN |-> !use_lat);

endmodule

bind tcb_turn_count tcb_turn_count_chk #(
    .RUN(RUN)
) u_tcb_turn_count_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lat_found(lat_found),
    .bulk_found(bulk_found),
    .taken(taken),
    .use_lat(use_lat)
);
