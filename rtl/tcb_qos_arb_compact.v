// Latency age queue compaction

module tcb_qos_arb_compact #(
    parameter AGE_DEPTH = 8,
    parameter IDX_W = 7,
    parameter STREAM_W = 6
) (
    // Entries that stay, oldest first
    input wire [         AGE_DEPTH-1:0] keep,
    input wire [   AGE_DEPTH*IDX_W-1:0] age_idx,
    input wire [AGE_DEPTH*STREAM_W-1:0] age_stream,

    // Request to append behind them
    input wire                push_found,
    input wire [   IDX_W-1:0] push_idx,
    input wire [STREAM_W-1:0] push_stream,

    // Packed queue and whether the request was appended
    output reg [         AGE_DEPTH-1:0] valid_next,
    output reg [   AGE_DEPTH*IDX_W-1:0] idx_next,
    output reg [AGE_DEPTH*STREAM_W-1:0] stream_next,
    output reg                          push
);

  localparam RANK_W = $clog2(AGE_DEPTH + 1);
  localparam POS_W = (AGE_DEPTH > 1) ? $clog2(AGE_DEPTH) : 1;

  reg [RANK_W-1:0] rank;
  reg [POS_W-1:0] rank_pos;
  integer age_pos;

  // Pack the kept entries, then append
  always @(*) begin
    valid_next = {AGE_DEPTH{1'b0}};
    idx_next = {(AGE_DEPTH * IDX_W) {1'b0}};
    stream_next = {(AGE_DEPTH * STREAM_W) {1'b0}};
    rank = {RANK_W{1'b0}};
    for (age_pos = 0; age_pos < AGE_DEPTH; age_pos = age_pos + 1) begin
      rank_pos = rank[POS_W-1:0];
      if (keep[age_pos]) begin
        valid_next[rank_pos] = 1'b1;
        idx_next[rank_pos*IDX_W+:IDX_W] = age_idx[age_pos*IDX_W+:IDX_W];
        stream_next[rank_pos*STREAM_W+:STREAM_W] = age_stream[age_pos*STREAM_W+:STREAM_W];
        rank = rank + 1'b1;
      end
    end
    rank_pos = rank[POS_W-1:0];
    push = push_found && (rank < AGE_DEPTH);
    if (push) begin
      valid_next[rank_pos] = 1'b1;
      idx_next[rank_pos*IDX_W+:IDX_W] = push_idx;
      stream_next[rank_pos*STREAM_W+:STREAM_W] = push_stream;
    end
  end

endmodule
