// Conflict CAM unit testbench

module tb_conflict_cam #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam ENTRY_W = IDX_W + 1;
  localparam NUM_ENTRIES = NUM_WT + NUM_RT;
  localparam ADDR_W = 42;
  localparam int LINK_LATENCY = 3;
  localparam int CYCLES = 120000;
  localparam int WATCHDOG_CYCLES = CYCLES + 2000;
  localparam int PROGRESS_CYCLES = 20000;
  localparam int PHASE_CYCLES = 1500;
  localparam int MAX_HOT = 8;
  localparam int NEVER = 32'h3fff_ffff;
  localparam int MAX_REPORTS = 20;

  typedef logic [ADDR_W-1:0] line_t;
  typedef logic [NUM_ENTRIES-1:0] vec_t;

  // Device under test
  logic                clk;
  logic                rst_n;
  logic                s_wins_valid;
  logic  [  IDX_W-1:0] s_wins_idx;
  line_t               s_wins_addr;
  logic                s_rins_valid;
  logic  [  IDX_W-1:0] s_rins_idx;
  line_t               s_rins_addr;
  logic                m_wlink_valid;
  logic  [  IDX_W-1:0] m_wlink_idx;
  logic                m_wlink_head;
  logic  [ENTRY_W-1:0] m_wlink_pred;
  logic                m_rlink_valid;
  logic  [  IDX_W-1:0] m_rlink_idx;
  logic                m_rlink_head;
  logic  [ENTRY_W-1:0] m_rlink_pred;
  logic  [ NUM_WT-1:0] head_w;
  logic  [ NUM_RT-1:0] head_r;
  logic  [ NUM_WT-1:0] insert_match_w;
  logic  [ NUM_RT-1:0] insert_match_r;
  logic                s_wleave_valid;
  logic  [  IDX_W-1:0] s_wleave_idx;
  logic                s_rleave_valid;
  logic  [  IDX_W-1:0] s_rleave_idx;
  logic                s_snp_valid;
  line_t               s_snp_addr;
  logic  [ NUM_WT-1:0] snp_match_w;
  logic  [ NUM_RT-1:0] snp_match_r;

  tcb_conflict_cam #(
      .NUM_WT(NUM_WT),
      .NUM_RT(NUM_RT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_wins_valid(s_wins_valid),
      .s_wins_idx(s_wins_idx),
      .s_wins_addr(s_wins_addr),
      .s_rins_valid(s_rins_valid),
      .s_rins_idx(s_rins_idx),
      .s_rins_addr(s_rins_addr),
      .m_wlink_valid(m_wlink_valid),
      .m_wlink_idx(m_wlink_idx),
      .m_wlink_head(m_wlink_head),
      .m_wlink_pred(m_wlink_pred),
      .m_rlink_valid(m_rlink_valid),
      .m_rlink_idx(m_rlink_idx),
      .m_rlink_head(m_rlink_head),
      .m_rlink_pred(m_rlink_pred),
      .head_w(head_w),
      .head_r(head_r),
      .insert_match_w(insert_match_w),
      .insert_match_r(insert_match_r),
      .s_wleave_valid(s_wleave_valid),
      .s_wleave_idx(s_wleave_idx),
      .s_rleave_valid(s_rleave_valid),
      .s_rleave_idx(s_rleave_idx),
      .s_snp_valid(s_snp_valid),
      .s_snp_addr(s_snp_addr),
      .snp_match_w(snp_match_w),
      .snp_match_r(snp_match_r)
  );

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference model
  // Each line keeps its entries in allocation order. An entry is named
  // {is_read, index}, which is also its slot in these arrays.
  bit    present                [NUM_ENTRIES];
  line_t line_of                [NUM_ENTRIES];
  int    inserted_at            [NUM_ENTRIES];
  int    left_at                [NUM_ENTRIES];
  int    ahead                  [NUM_ENTRIES];
  int    ahead_left_at          [NUM_ENTRIES];
  int    behind                 [NUM_ENTRIES];
  int    head_from              [NUM_ENTRIES];
  int    line_tail              [     line_t];
  int    wlink_due              [          $];
  int    rlink_due              [          $];
  line_t insert_lines           [          $];
  vec_t  line_hits              [          2];
  bit    snp_pending;
  line_t snp_pending_addr;

  // Traffic knobs
  line_t hot_lines              [    MAX_HOT];
  int    hot_count;
  int    wins_pct;
  int    rins_pct;
  int    leave_pct;
  int    snoop_pct;
  int    same_line_pct;
  int    cold_pct;

  // Results
  int    passed;
  int    failed;
  int    reports;
  int    cycle;
  int    reset_cycles_left;
  int    next_reset;
  bit    after_reset;
  int    inserts;
  int    leaves;
  int    snoops;
  int    resets;

  // Cover points
  int    cov_same_cycle_line;
  int    cov_back_to_back;
  int    cov_left_in_flight;
  int    cov_left_at_resolve;
  int    cov_leave_on_rise;
  int    cov_two_leaves;
  int    cov_reinsert_next;
  int    cov_write_behind_read;
  int    cov_read_behind_write;
  int    cov_snoop_hit;
  int    cov_snoop_in_flight;
  int    cov_snoop_resolving;
  int    cov_snoop_leave;
  int    cov_insert_after_reset;
  int    cov_insert_match;

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic line_t random_line();
    return line_t'({$urandom(), $urandom()});
  endfunction

  function automatic int max_of(int a, int b);
    return a > b ? a : b;
  endfunction

  bit stop_on_fail = $test$plusargs("stop_on_fail");

  function automatic void fail(string what);
    failed++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("conflict_cam: FAIL cycle %0d: %s", cycle, what);
    end
    if (stop_on_fail) $fatal(1, "conflict_cam: stopped at the first failed check");
  endfunction

  function automatic void model_reset();
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      present[e] = 1'b0;
      left_at[e] = -NEVER;
      behind[e] = -1;
      ahead[e] = -1;
      head_from[e] = NEVER;
    end
    line_tail.delete();
    wlink_due.delete();
    rlink_due.delete();
    insert_lines.delete();
    line_hits[0] = '0;
    line_hits[1] = '0;
    snp_pending  = 1'b0;
  endfunction

  function automatic bit model_head(int entry);
    return entry < NUM_ENTRIES && present[entry] && cycle >= head_from[entry];
  endfunction

  function automatic void model_leave(int entry);
    int successor = behind[entry];
    if (entry >= NUM_ENTRIES) $fatal(1, "conflict_cam: bad entry %0d", entry);
    leaves++;
    if (cycle == head_from[entry]) cov_leave_on_rise++;
    present[entry] = 1'b0;
    left_at[entry] = cycle;
    if (successor >= 0) begin
      ahead_left_at[successor] = cycle;
      head_from[successor] = max_of(cycle + 1, inserted_at[successor] + LINK_LATENCY);
      if (cycle < inserted_at[successor] + LINK_LATENCY) cov_left_in_flight++;
      if (cycle == inserted_at[successor] + LINK_LATENCY - 1) cov_left_at_resolve++;
    end else begin
      line_tail.delete(line_of[entry]);
    end
  endfunction

  function automatic void model_insert(int entry, line_t line);
    inserts++;
    if (left_at[entry] == cycle - 1) cov_reinsert_next++;
    if (after_reset) cov_insert_after_reset++;
    present[entry] = 1'b1;
    line_of[entry] = line;
    inserted_at[entry] = cycle;
    behind[entry] = -1;
    ahead_left_at[entry] = NEVER;
    if (line_tail.exists(line)) begin
      ahead[entry] = line_tail[line];
      behind[ahead[entry]] = entry;
      head_from[entry] = NEVER;
      if (inserted_at[ahead[entry]] == cycle - 1) cov_back_to_back++;
      if (entry >= NUM_WT && ahead[entry] < NUM_WT) cov_read_behind_write++;
      if (entry < NUM_WT && ahead[entry] >= NUM_WT) cov_write_behind_read++;
    end else begin
      ahead[entry] = -1;
      head_from[entry] = cycle + LINK_LATENCY;
    end
    line_tail[line] = entry;
    insert_lines.push_back(line);
    if (entry < NUM_WT) wlink_due.push_back(entry);
    else rlink_due.push_back(entry);
  endfunction

  function automatic line_t pick_line();
    if (chance(cold_pct)) return random_line();
    return hot_lines[$urandom_range(hot_count-1, 0)];
  endfunction

  function automatic int pick_free(int first, int count);
    int free_list[$];
    for (int e = first; e < first + count; e++) begin
      if (!present[e] && left_at[e] < cycle) free_list.push_back(e);
    end
    if (free_list.size() == 0) return -1;
    return free_list[$urandom_range(free_list.size()-1, 0)];
  endfunction

  function automatic int pick_head(int first, int count);
    int head_list[$];
    for (int e = first; e < first + count; e++) begin
      if (model_head(e)) head_list.push_back(e);
    end
    if (head_list.size() == 0) return -1;
    return head_list[$urandom_range(head_list.size()-1, 0)];
  endfunction

  // Start a traffic phase
  // Some hot lines differ from another in a single bit, to catch a compare
  // that ignores part of the address.
  function automatic void new_phase();
    hot_count = $urandom_range(MAX_HOT, 1);
    for (int i = 0; i < MAX_HOT; i++) begin
      if (i > 0 && chance(50)) begin
        hot_lines[i] = hot_lines[$urandom_range(i-1, 0)] ^
            (line_t'(1) << $urandom_range(ADDR_W - 1, 0));
      end else begin
        hot_lines[i] = random_line();
      end
    end
    wins_pct = $urandom_range(100, 10);
    rins_pct = $urandom_range(100, 10);
    leave_pct = $urandom_range(100, 10);
    snoop_pct = $urandom_range(100, 20);
    same_line_pct = $urandom_range(80, 0);
    cold_pct = chance(30) ? $urandom_range(60, 0) : 0;
  endfunction

  // Compare one link result
  function automatic void check_link(bit is_read);
    string               side = is_read ? "read" : "write";
    logic                valid = is_read ? m_rlink_valid : m_wlink_valid;
    logic  [  IDX_W-1:0] idx = is_read ? m_rlink_idx : m_wlink_idx;
    logic                head = is_read ? m_rlink_head : m_wlink_head;
    logic  [ENTRY_W-1:0] pred = is_read ? m_rlink_pred : m_wlink_pred;
    int                  due = -1;
    logic                expect_head;
    int                  expect_pred;
    if (is_read && rlink_due.size() != 0) due = rlink_due[0];
    if (!is_read && wlink_due.size() != 0) due = wlink_due[0];
    if (due < 0 || inserted_at[due] + LINK_LATENCY != cycle) begin
      if (valid) fail($sformatf("%s link pulse without an insert", side));
      else passed++;
      return;
    end
    if (is_read) void'(rlink_due.pop_front());
    else void'(wlink_due.pop_front());
    expect_head = ahead[due] < 0 || ahead_left_at[due] < cycle;
    expect_pred = expect_head ? 0 : ahead[due];
    if (!valid || int'(idx) != due % NUM_WT || head != expect_head || int'(pred) != expect_pred) begin
      fail($sformatf(
           "%s link entry %0d: got valid %0d idx %0d head %0d pred %0d, expected head %0d pred %0d",
           side,
           due,
           valid,
           idx,
           head,
           pred,
           expect_head,
           expect_pred
           ));
    end else begin
      passed++;
    end
  endfunction

  // Compare the outputs of this cycle
  task automatic check_outputs();
    logic [NUM_ENTRIES-1:0] expect_head;
    logic [NUM_ENTRIES-1:0] expect_match;
    logic [NUM_ENTRIES-1:0] expect_lines;
    logic [NUM_ENTRIES-1:0] hits;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      expect_head[e] = model_head(e);
      expect_match[e] = snp_pending && present[e] &&
                        inserted_at[e] + LINK_LATENCY <= cycle && line_of[e] == snp_pending_addr;
    end

    if (head_w !== expect_head[NUM_WT-1:0]) begin
      fail($sformatf("head_w %h, expected %h", head_w, expect_head[NUM_WT-1:0]));
    end else begin
      passed++;
    end
    if (head_r !== expect_head[NUM_ENTRIES-1:NUM_WT]) begin
      fail($sformatf("head_r %h, expected %h", head_r, expect_head[NUM_ENTRIES-1:NUM_WT]));
    end else begin
      passed++;
    end

    check_link(1'b0);
    check_link(1'b1);

    // An insert two or three cycles ago still has its link to come. It flags the
    // entries of its line that were in the table in the cycle after the insert.
    expect_lines = line_hits[0] | line_hits[1];
    if ({insert_match_r, insert_match_w} !== expect_lines) begin
      fail($sformatf("insert match %h, expected %h", {insert_match_r, insert_match_w}, expect_lines
           ));
    end else begin
      passed++;
    end
    if (expect_lines != '0) cov_insert_match++;

    // Find the table entries on the lines of last cycle's inserts
    hits = '0;
    foreach (insert_lines[k]) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (present[e] && inserted_at[e] + LINK_LATENCY <= cycle && line_of[e] == insert_lines[k])
          hits[e] = 1'b1;
      end
    end
    insert_lines.delete();
    line_hits[1] = line_hits[0];
    line_hits[0] = hits;

    if ({snp_match_r, snp_match_w} !== expect_match) begin
      fail($sformatf("snoop match %h, expected %h", {snp_match_r, snp_match_w}, expect_match));
    end else begin
      passed++;
    end
    if (snp_pending && expect_match != '0) cov_snoop_hit++;
  endtask

  // Drive idle or random inputs
  task automatic drive_idle();
    s_wins_valid = 1'b0;
    s_rins_valid = 1'b0;
    s_wleave_valid = 1'b0;
    s_rleave_valid = 1'b0;
    s_snp_valid = 1'b0;
  endtask

  task automatic drive_junk();
    s_wins_valid = 1'($urandom());
    s_wins_idx = IDX_W'($urandom());
    s_wins_addr = pick_line();
    s_rins_valid = 1'($urandom());
    s_rins_idx = IDX_W'($urandom());
    s_rins_addr = pick_line();
    s_wleave_valid = 1'($urandom());
    s_wleave_idx = IDX_W'($urandom());
    s_rleave_valid = 1'($urandom());
    s_rleave_idx = IDX_W'($urandom());
    s_snp_valid = 1'($urandom());
    s_snp_addr = pick_line();
  endtask

  // Drive one cycle of traffic and update the model
  task automatic drive_traffic();
    int    wleave;
    int    rleave;
    int    wentry;
    int    rentry;
    line_t wline;
    line_t rline;
    drive_idle();

    // Leave from heads only
    wleave = chance(leave_pct) ? pick_head(0, NUM_WT) : -1;
    rleave = chance(leave_pct) ? pick_head(NUM_WT, NUM_RT) : -1;
    if (wleave >= 0) begin
      s_wleave_valid = 1'b1;
      s_wleave_idx   = IDX_W'(wleave);
    end
    if (rleave >= 0) begin
      s_rleave_valid = 1'b1;
      s_rleave_idx   = IDX_W'(rleave - NUM_WT);
    end
    if (wleave >= 0 && rleave >= 0) cov_two_leaves++;

    // Snoop before the model moves, so that leaves of this cycle are seen
    snp_pending = 1'b0;
    if (chance(snoop_pct)) begin
      s_snp_valid = 1'b1;
      s_snp_addr = pick_line();
      snp_pending = 1'b1;
      snp_pending_addr = s_snp_addr;
      snoops++;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (present[e] && line_of[e] == s_snp_addr) begin
          if (inserted_at[e] >= cycle - 1) cov_snoop_in_flight++;
          if (inserted_at[e] == cycle - 2) cov_snoop_resolving++;
          if (e == wleave || e == rleave) cov_snoop_leave++;
        end
      end
    end

    if (wleave >= 0) model_leave(wleave);
    if (rleave >= 0) model_leave(rleave);

    // Insert, write before read
    wentry = (after_reset || chance(wins_pct)) ? pick_free(0, NUM_WT) : -1;
    rentry = (after_reset || chance(rins_pct)) ? pick_free(NUM_WT, NUM_RT) : -1;
    wline  = pick_line();
    rline  = (wentry >= 0 && chance(same_line_pct)) ? wline : pick_line();
    if (wentry >= 0) begin
      s_wins_valid = 1'b1;
      s_wins_idx   = IDX_W'(wentry);
      s_wins_addr  = wline;
      model_insert(wentry, wline);
    end
    if (rentry >= 0) begin
      s_rins_valid = 1'b1;
      s_rins_idx   = IDX_W'(rentry - NUM_WT);
      s_rins_addr  = rline;
      model_insert(rentry, rline);
    end
    if (wentry >= 0 && rentry >= 0 && wline == rline) cov_same_cycle_line++;
  endtask

  // Require every cover point
  function automatic void check_cover(string name, int count);
    $display("conflict_cam: cover %-22s %0d", name, count);
    if (count == 0) fail($sformatf("cover point %s never hit", name));
    else passed++;
  endfunction

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("conflict_cam: watchdog expired at cycle %0d", cycle);
    $display("conflict_cam: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "conflict_cam: watchdog");
  end

  // Main loop
  initial begin
    $display("conflict_cam: NUM_WT %0d, NUM_RT %0d, %0d cycles", NUM_WT, NUM_RT, CYCLES);
    rst_n = 1'b0;
    drive_idle();
    model_reset();
    new_phase();
    reset_cycles_left = 4;
    next_reset = $urandom_range(25000, 8000);
    after_reset = 1'b0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      check_outputs();

      if (cycle % PHASE_CYCLES == 0) new_phase();
      if (cycle == next_reset) begin
        reset_cycles_left = $urandom_range(3, 1);
        next_reset = cycle + $urandom_range(25000, 8000);
        resets++;
      end

      // Reset in mid-traffic, with junk on every input
      if (reset_cycles_left > 0) begin
        reset_cycles_left--;
        rst_n = 1'b0;
        drive_junk();
        model_reset();
        after_reset = 1'b1;
      end else begin
        rst_n = 1'b1;
        drive_traffic();
        after_reset = 1'b0;
      end

      if (cycle % PROGRESS_CYCLES == 0 && cycle > 0) begin
        $display(
            "conflict_cam: cycle %0d, %0d inserts, %0d leaves, %0d snoops, %0d resets, %0d passed, %0d failed",
            cycle, inserts, leaves, snoops, resets, passed, failed);
      end
    end

    check_cover("same_cycle_line", cov_same_cycle_line);
    check_cover("back_to_back", cov_back_to_back);
    check_cover("left_in_flight", cov_left_in_flight);
    check_cover("left_at_resolve", cov_left_at_resolve);
    check_cover("leave_on_rise", cov_leave_on_rise);
    check_cover("two_leaves", cov_two_leaves);
    check_cover("reinsert_next", cov_reinsert_next);
    check_cover("write_behind_read", cov_write_behind_read);
    check_cover("read_behind_write", cov_read_behind_write);
    check_cover("snoop_hit", cov_snoop_hit);
    check_cover("snoop_in_flight", cov_snoop_in_flight);
    check_cover("snoop_resolving", cov_snoop_resolving);
    check_cover("snoop_leave", cov_snoop_leave);
    check_cover("insert_after_reset", cov_insert_after_reset);
    check_cover("insert_match", cov_insert_match);

    $display("conflict_cam: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "conflict_cam: failed");
    $finish;
  end

endmodule
