// Ring refill arbiter

module tcb_order_arb #(
    parameter WIDTH = 64,
    parameter URGENT_RUN = 3
) (
    input wire clk,
    input wire rst_n,

    input  wire [WIDTH-1:0] req,
    input  wire [WIDTH-1:0] urgent,
    output wire [WIDTH-1:0] grant
);

  // Round-robin masks, one per level: requesters above the level's last grant
  reg  [WIDTH-1:0] urgent_mask_reg;
  reg  [WIDTH-1:0] urgent_mask_next;
  reg  [WIDTH-1:0] plain_mask_reg;
  reg  [WIDTH-1:0] plain_mask_next;

  // After URGENT_RUN urgent grants in a row, one grant goes round robin over
  // every requester, so a stream that is not urgent still gets its turn.
  wire [WIDTH-1:0] urgent_req = req & urgent;
  wire             urgent_any = |urgent_req;
  wire             req_any = |req;
  wire             urgent_level;

  tcb_turn_count #(
      .RUN(URGENT_RUN)
  ) u_turn (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat_found (urgent_any),
      .bulk_found(req_any),
      .taken     (1'b1),
      .use_lat   (urgent_level)
  );

  wire    [WIDTH-1:0] level_req = urgent_level ? urgent_req : req;
  wire    [WIDTH-1:0] level_mask = urgent_level ? urgent_mask_reg : plain_mask_reg;
  wire    [WIDTH-1:0] masked_req = level_req & level_mask;

  // Mark every bit at or above the lowest request of each set. The prefix
  // OR is written as log2(WIDTH) shift steps to keep the depth logarithmic.
  reg     [WIDTH-1:0] masked_prefix;
  reg     [WIDTH-1:0] level_prefix;
  integer             step;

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

  // Move the mask of the level that granted
  always @(*) begin
    urgent_mask_next = urgent_mask_reg;
    plain_mask_next  = plain_mask_reg;
    if (urgent_level) begin
      urgent_mask_next = pick_above;
    end else if (req_any) begin
      plain_mask_next = pick_above;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      urgent_mask_reg <= {WIDTH{1'b1}};
      plain_mask_reg  <= {WIDTH{1'b1}};
    end else begin
      urgent_mask_reg <= urgent_mask_next;
      plain_mask_reg  <= plain_mask_next;
    end
  end

endmodule
