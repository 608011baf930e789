// Ring refill arbiter checker

module tcb_order_arb_chk #(
    parameter WIDTH = 64,
    parameter URGENT_RUN = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [WIDTH-1:0] req,
    input logic [WIDTH-1:0] urgent,
    input logic [WIDTH-1:0] grant
);

  // Any request waits at most URGENT_RUN + 1 grants per round-robin turn
  localparam ANY_BOUND = (URGENT_RUN + 1) * WIDTH;
  localparam WAIT_W = $clog2(ANY_BOUND + 1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [WIDTH-1:0] urgent_req;
  assign urgent_req = req & urgent;

  // One grant, to a requester, whenever there is one
  a_grant_one :
  assert property ($onehot0(grant) && (grant & ~req) == '0 && ((|req) == (|grant)));

  // Per requester: cycles waited so far, and the other urgent requesters seen
  // while waiting urgent
  logic [WAIT_W-1:0] wait_reg[WIDTH];
  logic [WAIT_W-1:0] urgent_wait_reg[WIDTH];
  logic [WIDTH-1:0] urgent_seen_reg[WIDTH];
  logic [WIDTH-1:0] urgent_seen_now[WIDTH];
  logic [WIDTH-1:0] any_urgent_reg;

  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      urgent_seen_now[s] = urgent_seen_reg[s] | (urgent_req & ~(WIDTH'(1) << s));
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < WIDTH; s++) begin
      if (!rst_n || !req[s] || grant[s]) begin
        wait_reg[s] <= '0;
        any_urgent_reg[s] <= 1'b0;
      end else begin
        if (wait_reg[s] < WAIT_W'(ANY_BOUND)) wait_reg[s] <= wait_reg[s] + 1'b1;
        if (|urgent_req) any_urgent_reg[s] <= 1'b1;
      end
      if (!rst_n || !urgent_req[s] || grant[s]) begin
        urgent_wait_reg[s] <= '0;
        urgent_seen_reg[s] <= '0;
      end else begin
        if (urgent_wait_reg[s] < WAIT_W'(ANY_BOUND))
          urgent_wait_reg[s] <= urgent_wait_reg[s] + 1'b1;
        urgent_seen_reg[s] <= urgent_seen_now[s];
      end
    end
  end

  genvar r;
  generate
    for (r = 0; r < WIDTH; r = r + 1) begin : gen_req
      // Any request is granted within the bound, and within one round while
      // no request is urgent
      a_any_bound :
      assert property (req[r] && wait_reg[r] >= WAIT_W'(ANY_BOUND - 1) |-> grant[r]);

      a_plain_bound :
      assert property (req[r] && !any_urgent_reg[r] && !(|urgent_req) &&
          wait_reg[r] >= WAIT_W'(WIDTH - 1) |-> grant[r]);

      // An urgent request is granted within 2 cycles while no other request
      // is urgent, and within 3 while the same one other request is urgent
      a_urgent_alone :
      assert property (urgent_req[r] && urgent_seen_now[r] == '0 && urgent_wait_reg[r] >= 1 |->
          grant[r]);

      a_urgent_pair :
      assert property (urgent_req[r] && $countones(
          urgent_seen_now[r]
      ) <= 1 && urgent_wait_reg[r] >= 2 |-> grant[r]);
    end
  endgenerate

endmodule

bind tcb_order_arb tcb_order_arb_chk #(
    .WIDTH(WIDTH),
    .URGENT_RUN(URGENT_RUN)
) u_tcb_order_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .urgent(urgent),
    .grant(grant)
);
