// Progress monitor unit testbench

`include "tcb_defines.vh"

module tb_progress;

  localparam NUM_STREAMS = 64;
  localparam PTR_W = `TCB_RING_PTR_W;
  localparam THRESHOLD_W = `TCB_LOSS_THRESHOLD_W;
  localparam int CYCLES = 200000;
  localparam int PHASE_CYCLES = 2000;
  localparam int PROGRESS_CYCLES = 40000;
  localparam int MAX_REPORTS = 20;
  localparam int MAX_PENDING = 256;
  localparam int COUNT_MAX = (1 << THRESHOLD_W) - 1;

  logic                               clk;
  logic                               rst_n;
  logic                               s_loss_valid;
  logic [          `TCB_STREAM_W-1:0] s_loss_stream;
  logic [      NUM_STREAMS*PTR_W-1:0] alloc_ptr_bus;
  logic [      NUM_STREAMS*PTR_W-1:0] commit_ptr_bus;
  logic [            THRESHOLD_W-1:0] threshold;
  logic [            NUM_STREAMS-1:0] ordered_mode;
  logic                               ev_ordered;

  tcb_progress #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_loss_valid(s_loss_valid),
      .s_loss_stream(s_loss_stream),
      .alloc_ptr_bus(alloc_ptr_bus),
      .commit_ptr_bus(commit_ptr_bus),
      .threshold(threshold),
      .ordered_mode(ordered_mode),
      .ev_ordered(ev_ordered)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Ring stand-in: allocations and commits counted without wrapping, and
  // the count at the last pointer restart
  longint alloc_seq  [NUM_STREAMS];
  longint commit_seq [NUM_STREAMS];
  longint restart_seq[NUM_STREAMS];

  // Reference model in sequence numbers, so it never compares pointers
  int     model_count[NUM_STREAMS];
  bit     model_ordered[NUM_STREAMS];
  longint model_mark [NUM_STREAMS];
  bit     model_ev;

  // Stimulus knobs
  int     hot        [4];
  int     p_loss;
  int     p_alloc;
  int     p_commit;
  int     p_hot;
  int     p_restart;
  int     p_drain;
  bit     draining;

  // Results
  int     passed;
  int     failed;
  int     reports;
  int     cycle;
  int     resets;
  int     restarts;

  // Cover points
  int     cov_enter;
  int     cov_leave;
  int     cov_leave_busy;
  int     cov_clear_normal;
  int     cov_clear_restart;
  int     cov_loss_ordered;
  int     cov_loss_at_clear;
  int     cov_threshold_low;
  int     cov_threshold_high;
  int     cov_wrap;
  int     cov_reenter;

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  bit stop_on_fail = $test$plusargs("stop_on_fail");

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MAX_REPORTS) begin
        reports++;
        $display("progress: FAIL cycle %0d: %s", cycle, what);
      end
      if (stop_on_fail) $fatal(1, "progress: stopped at the first failed check");
    end
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      alloc_seq[s] = 0;
      commit_seq[s] = 0;
      restart_seq[s] = 0;
      model_count[s] = 0;
      model_ordered[s] = 0;
      model_mark[s] = 0;
    end
    model_ev = 0;
  endfunction

  function automatic void new_phase();
    int pick;
    for (int h = 0; h < 4; h++) hot[h] = $urandom_range(NUM_STREAMS - 1, 0);
    p_loss = $urandom_range(60, 5);
    p_alloc = $urandom_range(60, 10);
    p_commit = $urandom_range(60, 5);
    p_hot = $urandom_range(95, 50);
    p_restart = chance(50) ? 20 : 0;
    p_drain = chance(30) ? 2 : 0;
    pick = $urandom_range(9, 0);
    if (pick == 0) threshold = 0;
    else if (pick == 1) threshold = 1;
    else if (pick == 2) threshold = COUNT_MAX;
    else if (pick == 3) threshold = 8;
    else threshold = THRESHOLD_W'($urandom_range(12, 2));
  endfunction

  function automatic bit all_empty();
    for (int s = 0; s < NUM_STREAMS; s++) if (alloc_seq[s] != commit_seq[s]) return 0;
    return 1;
  endfunction

  // Present the pointers as the ordering engine does, modulo 512
  function automatic void drive_pointers();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      alloc_ptr_bus[s*PTR_W+:PTR_W]  = PTR_W'(alloc_seq[s] - restart_seq[s]);
      commit_ptr_bus[s*PTR_W+:PTR_W] = PTR_W'(commit_seq[s] - restart_seq[s]);
    end
  endfunction

  function automatic void drive_loss();
    int s;
    s_loss_valid = chance(p_loss);
    s = chance(p_hot) ? hot[$urandom_range(3, 0)] : $urandom_range(NUM_STREAMS - 1, 0);
    s_loss_stream = s[`TCB_STREAM_W-1:0];
  endfunction

  // Update the model with this cycle's inputs: clear at the mark, then count
  function automatic void model_step();
    model_ev = 0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      bit cleared;
      cleared = 0;
      if ((model_ordered[s] || model_count[s] != 0) && commit_seq[s] >= model_mark[s]) begin
        if (model_ordered[s]) begin
          cov_leave++;
          if (alloc_seq[s] != commit_seq[s]) cov_leave_busy++;
        end else begin
          cov_clear_normal++;
        end
        if (commit_seq[s] == restart_seq[s] && restart_seq[s] != 0) cov_clear_restart++;
        model_ordered[s] = 0;
        model_count[s] = 0;
        cleared = 1;
      end
      if (s_loss_valid && int'(s_loss_stream) == s) begin
        if (model_ordered[s]) begin
          cov_loss_ordered++;
        end else begin
          if (cleared) cov_loss_at_clear++;
          if (model_count[s] == 0) model_mark[s] = alloc_seq[s];
          if (model_count[s] != COUNT_MAX) model_count[s]++;
          if (model_count[s] >= threshold) begin
            model_ordered[s] = 1;
            model_mark[s] = alloc_seq[s];
            model_ev = 1;
            cov_enter++;
            if (cleared) cov_reenter++;
            if (threshold <= 1) cov_threshold_low++;
            if (threshold >= 12) cov_threshold_high++;
          end
        end
      end
    end
  endfunction

  // Move the rings after the edge
  function automatic void rings_step();
    bit restart;
    if (chance(p_drain)) draining = 1;
    restart = all_empty() && chance(p_restart);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (alloc_seq[s] > commit_seq[s] && (draining || chance(p_commit))) commit_seq[s]++;
      if (!draining && alloc_seq[s] - commit_seq[s] < MAX_PENDING && chance(p_alloc)) begin
        alloc_seq[s]++;
      end
      if ((alloc_seq[s] - restart_seq[s]) % 512 == 0 && alloc_seq[s] != restart_seq[s]) cov_wrap++;
    end
    if (all_empty()) draining = 0;

    // A context write restarts a stream's pointers while every ring is empty
    if (restart) begin
      int s;
      s = $urandom_range(NUM_STREAMS - 1, 0);

      // Often restart the stream that just counted a loss, so its mark
      // meets the restarted pointers
      if (s_loss_valid && chance(70)) s = int'(s_loss_stream);
      restart_seq[s] = alloc_seq[s];
      restarts++;
    end
  endfunction

  function automatic void check_outputs();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      check(ordered_mode[s] === model_ordered[s], $sformatf(
            "stream %0d ordered %b, expected %b (count %0d, mark %0d, commit %0d, alloc %0d)",
            s,
            ordered_mode[s],
            model_ordered[s],
            model_count[s],
            model_mark[s],
            commit_seq[s],
            alloc_seq[s]
            ));
    end
    check(ev_ordered === model_ev, $sformatf("ev_ordered %b, expected %b", ev_ordered, model_ev));
  endfunction

  function automatic void check_cover(string name, int count);
    $display("progress: cover %-24s %0d", name, count);
    check(count != 0, $sformatf("cover point %s never hit", name));
  endfunction

  initial begin
    $display("progress: %0d streams, %0d cycles", NUM_STREAMS, CYCLES);
    rst_n = 1'b0;
    s_loss_valid = 1'b0;
    s_loss_stream = '0;
    threshold = 8;
    draining = 0;
    model_reset();
    drive_pointers();
    repeat (3) @(negedge clk);

    // Reset value of the threshold: the eighth loss enters
    rst_n = 1'b1;
    for (int loss = 1; loss <= 8; loss++) begin
      s_loss_valid = 1'b1;
      s_loss_stream = 6'd5;
      alloc_seq[5] = 1;
      drive_pointers();
      model_step();
      @(negedge clk);
      cycle++;
      check_outputs();
      check(ordered_mode[5] === (loss == 8), $sformatf("stream 5 ordered after %0d losses", loss));
    end
    s_loss_valid = 1'b0;

    // Threshold of 12: the twelfth loss enters. Random phases rarely reach it.
    threshold = 12;
    alloc_seq[9] = 1;
    for (int loss = 1; loss <= 12; loss++) begin
      s_loss_valid = 1'b1;
      s_loss_stream = 6'd9;
      drive_pointers();
      model_step();
      @(negedge clk);
      cycle++;
      check_outputs();
      check(ordered_mode[9] === (loss == 12), $sformatf("stream 9 ordered after %0d losses", loss));
    end
    s_loss_valid = 1'b0;

    new_phase();
    for (; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) new_phase();

      // Reset in mid-traffic now and then
      if (cycle % 37000 == 36999) begin
        rst_n = 1'b0;
        model_reset();
        drive_pointers();
        s_loss_valid = 1'b0;
        @(negedge clk);
        check(ordered_mode === '0 && ev_ordered === 1'b0, "outputs clear in reset");
        rst_n = 1'b1;
        resets++;
        continue;
      end

      drive_pointers();
      drive_loss();
      model_step();
      @(negedge clk);
      check_outputs();
      rings_step();

      if (cycle % PROGRESS_CYCLES == 0 && cycle > 0) begin
        $display("progress: cycle %0d, %0d entries, %0d exits, %0d restarts, %0d passed, %0d failed",
                 cycle, cov_enter, cov_leave, restarts, passed, failed);
      end
    end

    check_cover("enter", cov_enter);
    check_cover("leave", cov_leave);
    check_cover("leave_with_writes_left", cov_leave_busy);
    check_cover("clear_in_normal_mode", cov_clear_normal);
    check_cover("clear_after_restart", cov_clear_restart);
    check_cover("loss_while_ordered", cov_loss_ordered);
    check_cover("loss_in_clear_cycle", cov_loss_at_clear);
    check_cover("reenter_in_clear_cycle", cov_reenter);
    check_cover("threshold_0_or_1", cov_threshold_low);
    check_cover("threshold_12_or_more", cov_threshold_high);
    check_cover("pointer_wrap", cov_wrap);
    check(resets > 0 && restarts > 0, "stimulus missed resets or restarts");

    $display("progress: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "progress: failed");
    $finish;
  end

endmodule
