// Progress monitor checker

`include "tcb_defines.vh"

module tcb_progress_chk #(
    parameter NUM_STREAMS = 64
) (
    input wire clk,
    input wire rst_n,

    input wire                                   s_loss_valid,
    input wire [              `TCB_STREAM_W-1:0] s_loss_stream,
    input wire [NUM_STREAMS*`TCB_RING_PTR_W-1:0] alloc_ptr_bus,
    input wire [NUM_STREAMS*`TCB_RING_PTR_W-1:0] commit_ptr_bus,
    input wire [      `TCB_LOSS_THRESHOLD_W-1:0] threshold,
    input wire [                NUM_STREAMS-1:0] ordered_mode,
    input wire                                   ev_ordered,

    // Internal
    input wire [NUM_STREAMS-1:0] mark_passed
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Count cycles out of reset so that $past never looks into reset
  logic live;

  always_ff @(posedge clk) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  wire [NUM_STREAMS-1:0] entered = ordered_mode & ~$past(ordered_mode);
  wire [NUM_STREAMS-1:0] left = ~ordered_mode & $past(ordered_mode);
  wire [NUM_STREAMS-1:0] loss_onehot = s_loss_valid ? NUM_STREAMS'(1) << s_loss_stream : '0;

  // Losses name a stream that exists
  a_loss_stream :
  assert property (s_loss_valid |-> s_loss_stream < NUM_STREAMS);

  // A stream enters only on its own loss, and each entry is counted once
  a_entry_counted :
  assert property (live && entered != '0 |-> ev_ordered);
  a_entry_by_loss :
  assert property (live && ev_ordered |-> $past(
      s_loss_valid
  ) && ordered_mode[$past(
      s_loss_stream
  )]);
  a_entry_one_stream :
  assert property (live |-> $onehot0(entered));
  a_entry_is_loss_stream :
  assert property (live && entered != '0 |-> entered[$past(s_loss_stream)]);

  // A stream leaves only when its commit pointer has reached the mark
  a_leave_at_mark :
  assert property (live |-> (left & ~$past(mark_passed)) == '0);
  a_stay_unless_mark :
  assert property (live |-> ($past(
      ordered_mode & mark_passed
  ) & ordered_mode & ~(ev_ordered ? $past(
      loss_onehot
  ) : '0)) == '0);

endmodule

bind tcb_progress tcb_progress_chk #(.NUM_STREAMS(NUM_STREAMS)) u_tcb_progress_chk (.*);
