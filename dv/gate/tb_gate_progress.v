// Progress monitor netlist reset check

`timescale 1ns / 10ps
`include "tcb_defines.vh"

module tb_gate_progress;

  localparam NUM_STREAMS = 64;
  localparam PTR_W = `TCB_RING_PTR_W;
  localparam RESET_CYCLES = 4;
  localparam CHECK_CYCLES = 16;
  localparam STREAM = 5;

  reg                              clk = 1'b0;
  reg                              rst_n = 1'b0;

  reg                              s_loss_valid = 1'b0;
  reg  [        `TCB_STREAM_W-1:0] s_loss_stream = {`TCB_STREAM_W{1'b0}};
  reg  [    NUM_STREAMS*PTR_W-1:0] alloc_ptr_bus = {NUM_STREAMS * PTR_W{1'b0}};
  reg  [    NUM_STREAMS*PTR_W-1:0] commit_ptr_bus = {NUM_STREAMS * PTR_W{1'b0}};
  reg  [`TCB_LOSS_THRESHOLD_W-1:0] threshold = 8'd2;

  wire [          NUM_STREAMS-1:0] ordered_mode;
  wire                             ev_ordered;

  tcb_progress dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_loss_valid  (s_loss_valid),
      .s_loss_stream (s_loss_stream),
      .alloc_ptr_bus (alloc_ptr_bus),
      .commit_ptr_bus(commit_ptr_bus),
      .threshold     (threshold),
      .ordered_mode  (ordered_mode),
      .ev_ordered    (ev_ordered)
  );

  always #1.11 clk = ~clk;

  integer cycle;
  integer errors = 0;

  task check_known(input [8*24-1:0] phase);
    if (^{ordered_mode, ev_ordered} === 1'bx) begin
      $display("gate: %0s, ordered_mode %h ev_ordered %b", phase, ordered_mode, ev_ordered);
      errors = errors + 1;
    end
  endtask

  task expect_outputs(input [NUM_STREAMS-1:0] mode, input event_bit, input [8*24-1:0] phase);
    if (ordered_mode !== mode || ev_ordered !== event_bit) begin
      $display("gate: %0s, ordered_mode %h ev_ordered %b, expected %h %b", phase, ordered_mode,
               ev_ordered, mode, event_bit);
      errors = errors + 1;
    end
  endtask

  task lose_line;
    begin
      s_loss_valid  = 1'b1;
      s_loss_stream = STREAM;
      @(negedge clk);
      s_loss_valid = 1'b0;
    end
  endtask

  initial begin
    // Hold reset with the inputs idle, from unknown state
    $display("gate: tcb_progress netlist, reset for %0d cycles from X", RESET_CYCLES);
    #0.5 $display("gate: outputs at start %h %b", ordered_mode, ev_ordered);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.2 rst_n = 1'b1;

    // Check the outputs in every idle cycle after reset
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("idle after reset");
      expect_outputs({NUM_STREAMS{1'b0}}, 1'b0, "idle after reset");
    end
    $display("gate: %0d idle cycles checked after reset", CHECK_CYCLES);

    // Lose two lines of a stream with 8 writes pending, at a threshold of 2
    alloc_ptr_bus[STREAM*PTR_W+:PTR_W] = 9'd8;
    @(negedge clk);
    lose_line;
    check_known("after the first loss");
    expect_outputs({NUM_STREAMS{1'b0}}, 1'b0, "after the first loss");
    lose_line;
    check_known("after the second loss");
    expect_outputs({{NUM_STREAMS - 1{1'b0}}, 1'b1} << STREAM, 1'b1, "after the second loss");
    $display("gate: stream %0d in ordered mode after 2 losses", STREAM);

    // Commit up to the mark, which ends ordered mode
    commit_ptr_bus[STREAM*PTR_W+:PTR_W] = 9'd8;
    @(negedge clk);
    @(negedge clk);
    check_known("after the commits");
    expect_outputs({NUM_STREAMS{1'b0}}, 1'b0, "after the commits");
    $display("gate: stream %0d left ordered mode at its mark", STREAM);

    if (errors == 0) $display("gate: tcb_progress PASS");
    else $display("gate: tcb_progress FAIL, %0d errors", errors);
    $finish;
  end

endmodule
