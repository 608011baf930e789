// Bulk acquire pick

`include "tcb_defines.vh"

module tcb_qos_arb_bulk #(
    parameter NUM = 128,
    parameter NUM_STREAMS = 64
) (
    input wire clk,
    input wire rst_n,

    // Bulk requests and their streams
    input wire [              NUM-1:0] req,
    input wire [NUM*`TCB_STREAM_W-1:0] stream_bus,

    // Candidate, and whether the tracker took it
    output wire                   cand_valid,
    output wire [$clog2(NUM)-1:0] cand_idx,
    input  wire                   take
);

  localparam IDX_W = $clog2(NUM);
  localparam STREAM_W = `TCB_STREAM_W;
  localparam STREAM_SPAN = 1 << STREAM_W;

  reg cand_valid_reg;
  reg [IDX_W-1:0] cand_idx_reg;
  reg [NUM_STREAMS-1:0] stream_mask_reg;
  reg [NUM_STREAMS-1:0] stream_mask_prev_reg;
  reg [NUM-1:0] entry_mask_reg;
  reg [NUM_STREAMS-1:0] stream_req_reg;

  reg [NUM-1:0] cand_onehot;

  always @(*) begin
    cand_onehot = {NUM{1'b0}};
    cand_onehot[cand_idx_reg] = cand_valid_reg;
  end

  // Mark the streams with a bulk request other than the candidate.
  // The stream choice below uses this register, one cycle old, to meet timing
  // at 128 trackers. A stream whose requests have gone gives no candidate for
  // that one cycle.
  localparam [STREAM_SPAN-1:0] STREAM_ONE = {{(STREAM_SPAN - 1) {1'b0}}, 1'b1};
  wire [NUM-1:0] open_req = req & ~cand_onehot;
  reg [STREAM_SPAN-1:0] stream_req_all;
  integer k;

  always @(*) begin
    stream_req_all = {STREAM_SPAN{1'b0}};
    for (k = 0; k < NUM; k = k + 1) begin
      stream_req_all = stream_req_all |
          ({STREAM_SPAN{open_req[k]}} & (STREAM_ONE << stream_bus[k*STREAM_W+:STREAM_W]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_req_reg <= {NUM_STREAMS{1'b0}};
    end else begin
      stream_req_reg <= stream_req_all[NUM_STREAMS-1:0];
    end
  end

  // Choose the next stream after the last one served.
  // Restart from the mask that chose a candidate whose request dropped, because that stream
  // was never served and keeps its turn if it has another request. A take of a dropped
  // candidate is a stale pick that the hold register discards, so the take is left out.
  // Whether the candidate dropped is known late, so the stream and its trackers are
  // chosen from both masks and the drop only selects.
  wire cand_dropped = cand_valid_reg & ~req[cand_idx_reg];
  wire [NUM_STREAMS-1:0] stream_mask = cand_dropped ? stream_mask_prev_reg : stream_mask_reg;
  wire stream_found_cur;
  wire stream_found_prev;
  wire [NUM_STREAMS-1:0] stream_mask_next_cur;
  wire [NUM_STREAMS-1:0] stream_mask_next_prev;
  wire [$clog2(NUM_STREAMS)-1:0] stream_idx_cur;
  wire [$clog2(NUM_STREAMS)-1:0] stream_idx_prev;
  // verilator lint_off UNUSEDSIGNAL
  // The stream and the tracker are used as indices
  wire [NUM_STREAMS-1:0] stream_onehot_cur;
  wire [NUM_STREAMS-1:0] stream_onehot_prev;
  wire [NUM-1:0] entry_onehot;
  // verilator lint_on UNUSEDSIGNAL

  tcb_rr_pick #(
      .NUM(NUM_STREAMS)
  ) u_stream (
      .request  (stream_req_reg),
      .mask     (stream_mask_reg),
      .found    (stream_found_cur),
      .pick     (stream_onehot_cur),
      .pick_idx (stream_idx_cur),
      .mask_next(stream_mask_next_cur)
  );

  tcb_rr_pick #(
      .NUM(NUM_STREAMS)
  ) u_stream_prev (
      .request  (stream_req_reg),
      .mask     (stream_mask_prev_reg),
      .found    (stream_found_prev),
      .pick     (stream_onehot_prev),
      .pick_idx (stream_idx_prev),
      .mask_next(stream_mask_next_prev)
  );

  wire stream_found = cand_dropped ? stream_found_prev : stream_found_cur;
  wire [NUM_STREAMS-1:0] stream_mask_next =
      cand_dropped ? stream_mask_next_prev : stream_mask_next_cur;

  // Choose its next tracker after the last one served. Each tracker compares
  // its stream with the picked stream's index rather than looking itself up in
  // the one-hot pick, which takes a 64-input mux per tracker.
  reg [STREAM_W-1:0] stream_pick_cur;
  reg [STREAM_W-1:0] stream_pick_prev;
  reg [NUM-1:0] in_stream_cur;
  reg [NUM-1:0] in_stream_prev;
  integer member;

  always @(*) begin
    stream_pick_cur = {STREAM_W{1'b0}};
    stream_pick_prev = {STREAM_W{1'b0}};
    stream_pick_cur[$clog2(NUM_STREAMS)-1:0] = stream_idx_cur;
    stream_pick_prev[$clog2(NUM_STREAMS)-1:0] = stream_idx_prev;
    for (member = 0; member < NUM; member = member + 1) begin
      in_stream_cur[member] = stream_found_cur &
          (stream_bus[member*STREAM_W+:STREAM_W] == stream_pick_cur);
      in_stream_prev[member] = stream_found_prev &
          (stream_bus[member*STREAM_W+:STREAM_W] == stream_pick_prev);
    end
  end

  wire [NUM-1:0] in_stream = cand_dropped ? in_stream_prev : in_stream_cur;

  wire entry_found;
  wire [IDX_W-1:0] entry_idx;
  wire [NUM-1:0] entry_mask_next;

  tcb_rr_pick #(
      .NUM(NUM)
  ) u_entry (
      .request  (open_req & in_stream),
      .mask     (entry_mask_reg),
      .found    (entry_found),
      .pick     (entry_onehot),
      .pick_idx (entry_idx),
      .mask_next(entry_mask_next)
  );

  // Keep the candidate until it is taken or stops requesting
  wire reload = ~cand_valid_reg | take | ~req[cand_idx_reg];
  wire advance = reload & stream_found & entry_found;

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg <= 1'b0;
      stream_mask_reg <= {NUM_STREAMS{1'b0}};
      stream_mask_prev_reg <= {NUM_STREAMS{1'b0}};
      entry_mask_reg <= {NUM{1'b0}};
    end else begin
      if (reload) cand_valid_reg <= advance;
      if (advance) begin
        stream_mask_reg <= stream_mask_next;
        stream_mask_prev_reg <= stream_mask;
        entry_mask_reg <= entry_mask_next;
      end
    end
  end

  always @(posedge clk) begin
    if (advance) cand_idx_reg <= entry_idx;
  end

  assign cand_valid = cand_valid_reg;
  assign cand_idx   = cand_idx_reg;

endmodule
