// Progress monitor

`include "tcb_defines.vh"

module tcb_progress #(
    parameter NUM_STREAMS = 64
) (
    input wire clk,
    input wire rst_n,

    // Ownership loss of an uncommitted write
    input wire                     s_loss_valid,
    input wire [`TCB_STREAM_W-1:0] s_loss_stream,

    // Stream pointers from the ordering engine
    input wire [NUM_STREAMS*`TCB_RING_PTR_W-1:0] alloc_ptr_bus,
    input wire [NUM_STREAMS*`TCB_RING_PTR_W-1:0] commit_ptr_bus,

    // Losses that put a stream in ordered mode
    input wire [`TCB_LOSS_THRESHOLD_W-1:0] threshold,

    output wire [NUM_STREAMS-1:0] ordered_mode,
    output wire                   ev_ordered
);

  localparam PTR_W = `TCB_RING_PTR_W;
  localparam COUNT_W = `TCB_LOSS_THRESHOLD_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] ONE = 1;

  reg  [        NUM_STREAMS-1:0] ordered_reg;
  wire [        NUM_STREAMS-1:0] ordered_next;
  reg  [NUM_STREAMS*COUNT_W-1:0] count_reg;
  wire [NUM_STREAMS*COUNT_W-1:0] count_next;
  reg  [  NUM_STREAMS*PTR_W-1:0] mark_reg;
  wire [  NUM_STREAMS*PTR_W-1:0] mark_next;
  reg                            ev_ordered_reg;
  wire                           ev_ordered_next;

  wire [        NUM_STREAMS-1:0] mark_passed;
  wire [        NUM_STREAMS-1:0] enter;

  // Update each stream: clear at the mark, then count the loss
  // The mark counts as passed whenever it lies outside the entries still
  // uncommitted, so a ring context write that restarts the pointers at zero
  // also ends a stale mark instead of leaving the stream waiting for ever.
  // The threshold test is made on the count before the clear and chosen by
  // the clear afterwards, to keep the pointer compare off the adder.
  genvar s;
  generate
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin : g_stream
      localparam [`TCB_STREAM_W-1:0] STREAM = s;

      wire [  PTR_W-1:0] alloc_ptr = alloc_ptr_bus[s*PTR_W+:PTR_W];
      wire [  PTR_W-1:0] commit_ptr = commit_ptr_bus[s*PTR_W+:PTR_W];
      wire [  PTR_W-1:0] mark = mark_reg[s*PTR_W+:PTR_W];
      wire [COUNT_W-1:0] count = count_reg[s*COUNT_W+:COUNT_W];
      wire [  PTR_W-1:0] pending = alloc_ptr - commit_ptr;
      wire [  PTR_W-1:0] to_mark = mark - commit_ptr;
      wire [  COUNT_W:0] count_plus = {1'b0, count} + 1'b1;
      wire               reach_counted = count_plus >= {1'b0, threshold};
      wire               reach_first = threshold <= ONE;
      wire               loss_hit = s_loss_valid & (s_loss_stream == STREAM);
      wire               ordered_kept;
      wire               counting;
      wire               reach;
      wire               first;

      assign mark_passed[s] = (to_mark == {PTR_W{1'b0}}) | (to_mark > pending);
      assign ordered_kept = ordered_reg[s] & ~mark_passed[s];
      assign reach = mark_passed[s] ? reach_first : reach_counted;
      assign first = mark_passed[s] | (count == {COUNT_W{1'b0}});
      assign counting = loss_hit & ~ordered_kept;
      assign enter[s] = counting & reach;
      assign ordered_next[s] = ordered_kept | enter[s];

      assign count_next[s*COUNT_W+:COUNT_W] = counting ?
          (mark_passed[s] ? ONE : (count == COUNT_MAX) ? COUNT_MAX : count_plus[COUNT_W-1:0]) :
          (mark_passed[s] ? {COUNT_W{1'b0}} : count);
      assign mark_next[s*PTR_W+:PTR_W] = (counting & (first | reach)) ? alloc_ptr : mark;
    end
  endgenerate

  assign ev_ordered_next = |enter;

  // Reset the marks too. They are qualified by a nonzero count or the ordered
  // bit, but the synthesized compare lets an unknown mark reach the ordered bits
  // in a simulation of the netlist from unknown state.
  always @(posedge clk) begin
    if (!rst_n) begin
      ordered_reg <= {NUM_STREAMS{1'b0}};
      count_reg <= {NUM_STREAMS * COUNT_W{1'b0}};
      mark_reg <= {NUM_STREAMS * PTR_W{1'b0}};
      ev_ordered_reg <= 1'b0;
    end else begin
      ordered_reg <= ordered_next;
      count_reg <= count_next;
      mark_reg <= mark_next;
      ev_ordered_reg <= ev_ordered_next;
    end
  end

  assign ordered_mode = ordered_reg;
  assign ev_ordered   = ev_ordered_reg;

endmodule
