// Latency-class acquire pick

`include "tcb_defines.vh"

module tcb_qos_arb_lat #(
    parameter NUM = 128,
    parameter AGE_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // Latency-class requests and their streams
    input wire [              NUM-1:0] req,
    input wire [NUM*`TCB_STREAM_W-1:0] stream_bus,

    // Current slot of the slot table
    input wire                     slot_valid,
    input wire [`TCB_STREAM_W-1:0] slot_stream,

    // Pick, and whether the tracker took it
    output wire                   pick_valid,
    output wire [$clog2(NUM)-1:0] pick_idx,
    input  wire                   take
);

  localparam IDX_W = $clog2(NUM);
  localparam STREAM_W = `TCB_STREAM_W;
  localparam RANK_W = $clog2(AGE_DEPTH + 1);
  localparam POS_W = (AGE_DEPTH > 1) ? $clog2(AGE_DEPTH) : 1;

  // Age queue, oldest first and packed.
  // It holds 8 trackers so that the slot search stays small. Class 3 holds at
  // most its reservation, so more latency requests rarely wait at once, and
  // any extra ones wait outside the queue until it drains.
  reg [AGE_DEPTH-1:0] age_valid_reg;
  reg [AGE_DEPTH-1:0] age_valid_next;
  reg [AGE_DEPTH*IDX_W-1:0] age_idx_reg;
  reg [AGE_DEPTH*IDX_W-1:0] age_idx_next;
  reg [AGE_DEPTH*STREAM_W-1:0] age_stream_reg;
  reg [AGE_DEPTH*STREAM_W-1:0] age_stream_next;
  reg [NUM-1:0] queued_reg;
  reg [NUM-1:0] queued_next;

  // Pick the oldest entry of the slot's stream, else the oldest entry
  reg [AGE_DEPTH-1:0] slot_match;
  reg [AGE_DEPTH-1:0] pick_pos;
  reg [IDX_W-1:0] pick_idx_mux;
  reg found_match;
  integer pos;

  always @(*) begin
    for (pos = 0; pos < AGE_DEPTH; pos = pos + 1) begin
      slot_match[pos] = age_valid_reg[pos] & slot_valid &
          (age_stream_reg[pos*STREAM_W+:STREAM_W] == slot_stream);
    end
    pick_pos = {AGE_DEPTH{1'b0}};
    found_match = 1'b0;
    for (pos = 0; pos < AGE_DEPTH; pos = pos + 1) begin
      if (slot_match[pos] && !found_match) begin
        pick_pos[pos] = 1'b1;
        found_match   = 1'b1;
      end
    end
    if (!found_match) pick_pos[0] = age_valid_reg[0];
    pick_idx_mux = {IDX_W{1'b0}};
    for (pos = 0; pos < AGE_DEPTH; pos = pos + 1) begin
      pick_idx_mux = pick_idx_mux | ({IDX_W{pick_pos[pos]}} & age_idx_reg[pos*IDX_W+:IDX_W]);
    end
  end

  assign pick_valid = age_valid_reg[0];
  assign pick_idx   = pick_idx_mux;

  // Find the next request to queue, lowest index first
  wire [NUM-1:0] waiting = req & ~queued_reg;
  wire push_found;
  wire [NUM-1:0] push_onehot;
  wire [IDX_W-1:0] push_idx;
  // verilator lint_off UNUSEDSIGNAL
  // A plain find-first, so the round-robin mask is not kept
  wire [NUM-1:0] push_above;
  // verilator lint_on UNUSEDSIGNAL
  reg [STREAM_W-1:0] push_stream;
  integer k;

  tcb_fabric_rr_pick #(
      .NUM(NUM)
  ) u_push (
      .request  (waiting),
      .mask     ({NUM{1'b0}}),
      .found    (push_found),
      .pick     (push_onehot),
      .pick_idx (push_idx),
      .mask_next(push_above)
  );

  always @(*) begin
    push_stream = {STREAM_W{1'b0}};
    for (k = 0; k < NUM; k = k + 1) begin
      push_stream = push_stream | ({STREAM_W{push_onehot[k]}} & stream_bus[k*STREAM_W+:STREAM_W]);
    end
  end

  // Drop taken entries and entries that stopped requesting, then append
  reg [AGE_DEPTH-1:0] keep;
  integer age_pos;
  reg [RANK_W-1:0] rank;
  reg [POS_W-1:0] rank_pos;
  reg push;
  reg [NUM-1:0] take_onehot;

  always @(*) begin
    for (age_pos = 0; age_pos < AGE_DEPTH; age_pos = age_pos + 1) begin
      keep[age_pos] = age_valid_reg[age_pos] & req[age_idx_reg[age_pos*IDX_W+:IDX_W]] & ~(take & pick_pos[age_pos]);
    end

    age_valid_next = {AGE_DEPTH{1'b0}};
    age_idx_next = {(AGE_DEPTH * IDX_W) {1'b0}};
    age_stream_next = {(AGE_DEPTH * STREAM_W) {1'b0}};
    rank = {RANK_W{1'b0}};
    for (age_pos = 0; age_pos < AGE_DEPTH; age_pos = age_pos + 1) begin
      rank_pos = rank[POS_W-1:0];
      if (keep[age_pos]) begin
        age_valid_next[rank_pos] = 1'b1;
        age_idx_next[rank_pos*IDX_W+:IDX_W] = age_idx_reg[age_pos*IDX_W+:IDX_W];
        age_stream_next[rank_pos*STREAM_W+:STREAM_W] = age_stream_reg[age_pos*STREAM_W+:STREAM_W];
        rank = rank + 1'b1;
      end
    end
    rank_pos = rank[POS_W-1:0];
    push = push_found && (rank < AGE_DEPTH);
    if (push) begin
      age_valid_next[rank_pos] = 1'b1;
      age_idx_next[rank_pos*IDX_W+:IDX_W] = push_idx;
      age_stream_next[rank_pos*STREAM_W+:STREAM_W] = push_stream;
    end

    take_onehot = {NUM{1'b0}};
    take_onehot[pick_idx_mux] = take & pick_valid;
    queued_next = (queued_reg & req & ~take_onehot) | (push ? push_onehot : {NUM{1'b0}});
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      age_valid_reg <= {AGE_DEPTH{1'b0}};
      queued_reg <= {NUM{1'b0}};
    end else begin
      age_valid_reg <= age_valid_next;
      queued_reg <= queued_next;
    end
  end

  always @(posedge clk) begin
    age_idx_reg <= age_idx_next;
    age_stream_reg <= age_stream_next;
  end

endmodule
