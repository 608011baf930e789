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

  tcb_rr_pick #(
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

  // Drop entries that stopped requesting and append, both with and without the
  // pick's entry. The take arrives late from the fabric interface through the
  // trackers' hold registers, so it only selects between the two results.
  reg [AGE_DEPTH-1:0] keep_stay;
  integer age_pos;

  always @(*) begin
    for (age_pos = 0; age_pos < AGE_DEPTH; age_pos = age_pos + 1) begin
      keep_stay[age_pos] = age_valid_reg[age_pos] & req[age_idx_reg[age_pos*IDX_W+:IDX_W]];
    end
  end

  wire [AGE_DEPTH-1:0] stay_valid_next;
  wire [AGE_DEPTH*IDX_W-1:0] stay_idx_next;
  wire [AGE_DEPTH*STREAM_W-1:0] stay_stream_next;
  wire stay_push;
  wire [AGE_DEPTH-1:0] taken_valid_next;
  wire [AGE_DEPTH*IDX_W-1:0] taken_idx_next;
  wire [AGE_DEPTH*STREAM_W-1:0] taken_stream_next;
  wire taken_push;

  tcb_qos_arb_compact #(
      .AGE_DEPTH(AGE_DEPTH),
      .IDX_W(IDX_W),
      .STREAM_W(STREAM_W)
  ) u_stay (
      .keep(keep_stay),
      .age_idx(age_idx_reg),
      .age_stream(age_stream_reg),
      .push_found(push_found),
      .push_idx(push_idx),
      .push_stream(push_stream),
      .valid_next(stay_valid_next),
      .idx_next(stay_idx_next),
      .stream_next(stay_stream_next),
      .push(stay_push)
  );

  tcb_qos_arb_compact #(
      .AGE_DEPTH(AGE_DEPTH),
      .IDX_W(IDX_W),
      .STREAM_W(STREAM_W)
  ) u_taken (
      .keep(keep_stay & ~pick_pos),
      .age_idx(age_idx_reg),
      .age_stream(age_stream_reg),
      .push_found(push_found),
      .push_idx(push_idx),
      .push_stream(push_stream),
      .valid_next(taken_valid_next),
      .idx_next(taken_idx_next),
      .stream_next(taken_stream_next),
      .push(taken_push)
  );

  // Select by the take
  reg [NUM-1:0] pick_onehot;
  wire push = take ? taken_push : stay_push;

  always @(*) begin
    age_valid_next = take ? taken_valid_next : stay_valid_next;
    age_idx_next = take ? taken_idx_next : stay_idx_next;
    age_stream_next = take ? taken_stream_next : stay_stream_next;
    pick_onehot = {NUM{1'b0}};
    pick_onehot[pick_idx_mux] = pick_valid;
    queued_next = (queued_reg & req & ~(pick_onehot & {NUM{take}})) |
        (push ? push_onehot : {NUM{1'b0}});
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
