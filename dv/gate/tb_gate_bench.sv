// Unit bench on a unit netlist

module tb_gate_bench #(
    parameter NUM = 32,
    parameter CYCLES = 40000,
    parameter string NAME = "unit"
);

  localparam WATCHDOG = 400000;

  logic clk;
  logic done;
  int   passed;
  int   failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  `GATE_BENCH #(
      .NUM(NUM),
      .CYCLES(CYCLES),
      .NAME(NAME)
  ) u_bench (
      .clk(clk),
      .done(done),
      .passed(passed),
      .failed(failed)
  );

  // Report when the bench finishes
  initial begin
    int cycle;
    cycle = 0;
    @(posedge clk);
    while (done !== 1'b1 && cycle < WATCHDOG) begin
      @(posedge clk);
      cycle++;
    end
    if (cycle >= WATCHDOG) begin
      $display("%0s: watchdog expired after %0d cycles", NAME, cycle);
      $display("%0s: %0d passed, %0d failed", NAME, passed, failed + 1);
      $fatal(1);
    end
    $display("%0s: %0d passed, %0d failed", NAME, passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
