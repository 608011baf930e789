// Snoop handler unit testbench

`include "tcb_defines.vh"

module tb_snoop #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128
);

  localparam WT_IDX_W = $clog2(NUM_WT);
  localparam RT_IDX_W = $clog2(NUM_RT);
  localparam NUM_ENTRIES = NUM_WT + NUM_RT;
  localparam ADDR_W = `TCB_LINE_ADDR_W;
  localparam ID_W = `TCB_SNP_ID_W;
  localparam int CYCLES = 100000;
  localparam int WATCHDOG_CYCLES = CYCLES + 2000;
  localparam int PROGRESS_CYCLES = 20000;
  localparam int PHASE_CYCLES = 1000;
  localparam int MAX_HOT = 6;
  localparam int MAX_REPORTS = 20;
  localparam int NEVER = 32'h3fff_ffff;

  // Pipeline timing, counted from the cycle s_snp is presented
  localparam int EVENT_AGE = 1;
  localparam int CAM_AGE = 2;
  localparam int DECIDE_AGE = 3;
  localparam int READ_AGE = 4;
  localparam int ANSWER_AGE = 6;
  localparam int FABRIC_DELAY = 1;
  localparam int ANSWER_BOUND = 8;

  typedef logic [ADDR_W-1:0] line_t;

  typedef struct {
    int                  at;
    logic [ID_W-1:0]     id;
    line_t               addr;
    int                  compare_head;
    bit                  data;
    logic [WT_IDX_W-1:0] slot;
  } snoop_t;

  // Device under test
  logic                         clk;
  logic                         rst_n;
  logic                         s_snp_valid;
  logic  [   `TCB_SNP_OP_W-1:0] s_snp_op;
  logic  [            ID_W-1:0] s_snp_id;
  line_t                        s_snp_addr;
  logic                         m_cam_valid;
  line_t                        m_cam_addr;
  logic  [          NUM_WT-1:0] cam_match_w;
  logic  [          NUM_RT-1:0] cam_match_r;
  logic  [          NUM_WT-1:0] head_w;
  logic  [          NUM_RT-1:0] head_r;
  logic                         m_wtrk_valid;
  logic  [        WT_IDX_W-1:0] m_wtrk_idx;
  logic                         m_wtrk_data;
  logic  [        WT_IDX_W-1:0] m_wtrk_slot;
  logic                         m_rtrk_valid;
  logic  [        RT_IDX_W-1:0] m_rtrk_idx;
  logic                         m_lbrd_valid;
  logic  [        WT_IDX_W-1:0] m_lbrd_slot;
  logic  [            ID_W-1:0] m_lbrd_id;
  logic                         m_snprsp_valid;
  logic  [`TCB_SNPRSP_OP_W-1:0] m_snprsp_op;
  logic  [            ID_W-1:0] m_snprsp_id;
  logic                         ev_snoop;

  tcb_snoop #(
      .NUM_WT(NUM_WT),
      .NUM_RT(NUM_RT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_snp_valid(s_snp_valid),
      .s_snp_op(s_snp_op),
      .s_snp_id(s_snp_id),
      .s_snp_addr(s_snp_addr),
      .m_cam_valid(m_cam_valid),
      .m_cam_addr(m_cam_addr),
      .cam_match_w(cam_match_w),
      .cam_match_r(cam_match_r),
      .head_w(head_w),
      .head_r(head_r),
      .m_wtrk_valid(m_wtrk_valid),
      .m_wtrk_idx(m_wtrk_idx),
      .m_wtrk_data(m_wtrk_data),
      .m_wtrk_slot(m_wtrk_slot),
      .m_rtrk_valid(m_rtrk_valid),
      .m_rtrk_idx(m_rtrk_idx),
      .m_lbrd_valid(m_lbrd_valid),
      .m_lbrd_slot(m_lbrd_slot),
      .m_lbrd_id(m_lbrd_id),
      .m_snprsp_valid(m_snprsp_valid),
      .m_snprsp_op(m_snprsp_op),
      .m_snprsp_id(m_snprsp_id),
      .ev_snoop(ev_snoop)
  );

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Line chain model
  // Entry e is {is_read, index}. A line's chain runs from first_of[line]
  // through behind[]; the first entry shows its head bit from shown_from[].
  bit                    present               [NUM_ENTRIES];
  line_t                 line_of               [NUM_ENTRIES];
  int                    behind                [NUM_ENTRIES];
  int                    shown_from            [NUM_ENTRIES];
  int                    first_of              [     line_t];
  int                    last_of               [     line_t];

  // CAM search seen in the previous cycle
  bit                    cam_search_valid;
  line_t                 cam_search_addr;

  // Write tracker stand-in
  bit                    tracker_data          [     NUM_WT];
  logic   [WT_IDX_W-1:0] tracker_slot          [     NUM_WT];

  // Snoops in flight, oldest first
  snoop_t                inflight              [          $];

  // Traffic knobs
  line_t                 hot_lines             [    MAX_HOT];
  int                    hot_count;
  int                    snoop_pct;
  int                    insert_pct;
  int                    leave_pct;
  int                    churn_pct;
  int                    redirect_pct;
  int                    cold_pct;

  // Results
  int                    passed;
  int                    failed;
  int                    reports;
  int                    cycle;
  int                    reset_cycles_left;
  int                    next_reset;
  bit                    in_reset;
  bit                    was_in_reset;
  bit                    first_after_reset;
  int                    snoops;
  int                    answers;
  int                    resets;
  int                    max_latency;
  int                    last_data_decide;

  // Cover points
  int                    cov_data;
  int                    cov_write_i;
  int                    cov_read_head;
  int                    cov_no_head;
  int                    cov_head_changed;
  int                    cov_head_gone;
  int                    cov_chain_match;
  int                    cov_redirect;
  int                    cov_back_to_back_data;
  int                    cov_full_pipeline;
  int                    cov_snoop_after_reset;
  int                    cov_dropped;
  int                    cov_snoop_in_reset;

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic line_t random_line();
    return line_t'({$urandom(), $urandom()});
  endfunction

  bit stop_on_fail = $test$plusargs("stop_on_fail");

  function automatic void fail(string what);
    failed++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("snoop: FAIL cycle %0d: %s", cycle, what);
    end
    if (stop_on_fail) $fatal(1, "snoop: stopped at the first failed check");
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else fail(what);
  endfunction

  // Reset the line chains, as the CAM does
  function automatic void chains_reset();
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      present[e] = 1'b0;
      behind[e] = -1;
      shown_from[e] = NEVER;
    end
    first_of.delete();
    last_of.delete();
    cam_search_valid = 1'b0;
  endfunction

  // Name the entry whose head bit is up for a line, or -1
  function automatic int head_of(line_t line);
    int entry;
    if (!first_of.exists(line)) return -1;
    entry = first_of[line];
    return cycle >= shown_from[entry] ? entry : -1;
  endfunction

  function automatic bit is_head(int entry);
    return present[entry] && first_of[line_of[entry]] == entry && cycle >= shown_from[entry];
  endfunction

  // Remove a head and promote its successor
  // The successor may show its head bit in the same cycle or one later.
  function automatic void leave(int entry);
    line_t line = line_of[entry];
    int successor = behind[entry];
    present[entry] = 1'b0;
    if (successor < 0) begin
      first_of.delete(line);
      last_of.delete(line);
    end else begin
      first_of[line] = successor;
      shown_from[successor] = cycle + (chance(70) ? 0 : 1);
    end
  endfunction

  // Append an entry to its line's chain
  // A lone entry shows its head bit after a random link delay.
  function automatic void insert(int entry, line_t line);
    present[entry] = 1'b1;
    line_of[entry] = line;
    behind[entry]  = -1;
    if (last_of.exists(line)) begin
      behind[last_of[line]] = entry;
      shown_from[entry] = NEVER;
    end else begin
      first_of[line] = entry;
      shown_from[entry] = cycle + $urandom_range(3, 0);
    end
    last_of[line] = entry;
  endfunction

  function automatic line_t pick_line();
    if (chance(cold_pct)) return random_line();
    return hot_lines[$urandom_range(hot_count-1, 0)];
  endfunction

  // Snoop lines: mostly hot, some one bit away from a hot line, some cold
  function automatic line_t pick_snoop_line();
    int pick = $urandom_range(99, 0);
    line_t hot = hot_lines[$urandom_range(hot_count-1, 0)];
    if (pick < 80) return hot;
    if (pick < 90) return hot ^ (line_t'(1) << $urandom_range(ADDR_W - 1, 0));
    return random_line();
  endfunction

  function automatic int pick_free();
    int entry;
    for (int attempt = 0; attempt < 4; attempt++) begin
      entry = $urandom_range(NUM_ENTRIES - 1, 0);
      if (!present[entry]) return entry;
    end
    return -1;
  endfunction

  // Move the chains for this cycle
  function automatic void chains_step();
    int entry;
    int line_heads;
    line_t line;

    // Leave from a hot line, so head_bits change under snoops in flight
    for (int leave_count = 0; leave_count < 2; leave_count++) begin
      if (chance(leave_pct)) begin
        line  = hot_lines[$urandom_range(hot_count-1, 0)];
        entry = head_of(line);
        if (entry >= 0) leave(entry);
      end
    end

    // Leave from anywhere, so cold lines drain
    entry = $urandom_range(NUM_ENTRIES - 1, 0);
    if (chance(leave_pct) && present[entry] && is_head(entry)) leave(entry);

    // Insert
    for (int insert_count = 0; insert_count < 2; insert_count++) begin
      if (chance(insert_pct)) begin
        entry = pick_free();
        if (entry >= 0) insert(entry, pick_line());
      end
    end
  endfunction

  // Change the tracker answers
  // An answer may name another slot, as in an inheritance landing cycle.
  function automatic void tracker_step();
    for (int index = 0; index < NUM_WT; index++) begin
      if (chance(churn_pct)) begin
        tracker_data[index] = 1'($urandom());
        tracker_slot[index] = chance(redirect_pct) ? WT_IDX_W'($urandom()) : WT_IDX_W'(index);
      end
    end
  endfunction

  // Present head bits and the match vector of last cycle's search
  function automatic void drive_cam();
    logic [NUM_ENTRIES-1:0] head_bits;
    logic [NUM_ENTRIES-1:0] match_bits;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      head_bits[e]  = is_head(e);
      match_bits[e] = cam_search_valid && present[e] && line_of[e] == cam_search_addr;
    end
    head_w = head_bits[NUM_WT-1:0];
    head_r = head_bits[NUM_ENTRIES-1:NUM_WT];
    cam_match_w = match_bits[NUM_WT-1:0];
    cam_match_r = match_bits[NUM_ENTRIES-1:NUM_WT];
  endfunction

  // Start a traffic phase
  function automatic void new_phase();
    hot_count = $urandom_range(MAX_HOT, 1);
    for (int i = 0; i < MAX_HOT; i++) hot_lines[i] = random_line();
    snoop_pct = chance(40) ? 100 : $urandom_range(100, 20);
    insert_pct = $urandom_range(90, 20);
    leave_pct = $urandom_range(90, 20);
    churn_pct = $urandom_range(60, 10);
    redirect_pct = $urandom_range(40, 0);
    cold_pct = chance(30) ? $urandom_range(50, 0) : 0;
  endfunction

  function automatic bit id_in_flight(logic [ID_W-1:0] id);
    foreach (inflight[i]) if (inflight[i].id == id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [ID_W-1:0] free_id();
    logic [ID_W-1:0] id;
    do id = ID_W'($urandom()); while (id_in_flight(id));
    return id;
  endfunction

  // Drive every input with junk, as in reset
  task automatic drive_junk();
    s_snp_valid = 1'($urandom());
    s_snp_op = `TCB_SNP_OP_W'($urandom());
    s_snp_id = ID_W'($urandom());
    s_snp_addr = random_line();
    for (int i = 0; i < NUM_WT; i++) begin
      cam_match_w[i] = 1'($urandom());
      head_w[i] = 1'($urandom());
    end
    for (int i = 0; i < NUM_RT; i++) begin
      cam_match_r[i] = 1'($urandom());
      head_r[i] = 1'($urandom());
    end
  endtask

  // Offer a snoop
  task automatic drive_snoop();
    snoop_t snoop;
    s_snp_valid = 1'b0;
    s_snp_op = `TCB_SNP_INV;
    s_snp_id = ID_W'($urandom());
    s_snp_addr = random_line();
    if (first_after_reset || chance(snoop_pct)) begin
      snoop.at = cycle;
      snoop.id = free_id();
      snoop.addr = pick_snoop_line();
      snoop.compare_head = -1;
      snoop.data = 1'b0;
      snoop.slot = '0;
      s_snp_valid = 1'b1;
      s_snp_id = snoop.id;
      s_snp_addr = snoop.addr;
      inflight.push_back(snoop);
      snoops++;
      if (first_after_reset) cov_snoop_after_reset++;
    end
  endtask

  // Answer the write tracker decision in the same cycle
  task automatic drive_tracker();
    if (m_wtrk_valid === 1'b1) begin
      m_wtrk_data = tracker_data[m_wtrk_idx];
      m_wtrk_slot = tracker_slot[m_wtrk_idx];
    end else begin
      m_wtrk_data = 1'($urandom());
      m_wtrk_slot = WT_IDX_W'($urandom());
    end
  endtask

  function automatic int find_age(int age);
    foreach (inflight[i]) if (cycle - inflight[i].at == age) return i;
    return -1;
  endfunction

  // Compare the outputs of a cycle out of reset with the model
  task automatic check_outputs();
    int event_i = find_age(EVENT_AGE);
    int cam_i = find_age(CAM_AGE);
    int decide_i = find_age(DECIDE_AGE);
    int read_i = find_age(READ_AGE);
    int answer_i = find_age(ANSWER_AGE);
    int head;
    snoop_t snoop;

    if (inflight.size() >= ANSWER_AGE) cov_full_pipeline++;

    // Snoop event at capture
    check(ev_snoop === (event_i >= 0), $sformatf("ev_snoop %b, expected %b", ev_snoop, event_i >= 0
          ));

    // CAM search
    if (cam_i >= 0) begin
      check(m_cam_valid === 1'b1 && m_cam_addr === inflight[cam_i].addr, $sformatf(
            "CAM search valid %b addr %h, expected line %h",
            m_cam_valid,
            m_cam_addr,
            inflight[cam_i].addr
            ));
      inflight[cam_i].compare_head = head_of(inflight[cam_i].addr);
    end else begin
      check(m_cam_valid === 1'b0, "CAM search without a snoop");
    end

    // Decision against the head of this cycle
    if (decide_i >= 0) begin
      head = head_of(inflight[decide_i].addr);
      if (head != inflight[decide_i].compare_head) cov_head_changed++;
      if (head < 0 && inflight[decide_i].compare_head >= 0) cov_head_gone++;
      if (head >= 0 && behind[head] >= 0) cov_chain_match++;
      if (head < 0) begin
        cov_no_head++;
        check(m_wtrk_valid === 1'b0 && m_rtrk_valid === 1'b0, $sformatf(
              "snoop %0d decided on write %b/%0d read %b/%0d, line has no head",
              inflight[decide_i].id,
              m_wtrk_valid,
              m_wtrk_idx,
              m_rtrk_valid,
              m_rtrk_idx
              ));
      end else if (head < NUM_WT) begin
        inflight[decide_i].data = tracker_data[head];
        inflight[decide_i].slot = tracker_slot[head];
        if (tracker_data[head]) begin
          cov_data++;
          if (tracker_slot[head] != WT_IDX_W'(head)) cov_redirect++;
          if (last_data_decide == cycle - 1) cov_back_to_back_data++;
          last_data_decide = cycle;
        end else begin
          cov_write_i++;
        end
        check(m_wtrk_valid === 1'b1 && int'(m_wtrk_idx) == head && m_rtrk_valid === 1'b0, $sformatf(
              "snoop %0d decided on write %b/%0d read %b, expected write %0d",
              inflight[decide_i].id,
              m_wtrk_valid,
              m_wtrk_idx,
              m_rtrk_valid,
              head
              ));
      end else begin
        cov_read_head++;
        check(m_rtrk_valid === 1'b1 && int'(m_rtrk_idx) == head - NUM_WT && m_wtrk_valid === 1'b0,
              $sformatf(
              "snoop %0d decided on read %b/%0d write %b, expected read %0d",
              inflight[decide_i].id,
              m_rtrk_valid,
              m_rtrk_idx,
              m_wtrk_valid,
              head - NUM_WT
              ));
      end
    end else begin
      check(m_wtrk_valid === 1'b0 && m_rtrk_valid === 1'b0, "tracker decision without a snoop");
    end

    // Slot read for a data answer
    if (read_i >= 0 && inflight[read_i].data) begin
      check(
          m_lbrd_valid === 1'b1 && m_lbrd_slot === inflight[read_i].slot &&
              m_lbrd_id === inflight[read_i].id,
          $sformatf(
          "slot read valid %b slot %0d id %0d, expected slot %0d id %0d",
          m_lbrd_valid,
          m_lbrd_slot,
          m_lbrd_id,
          inflight[read_i].slot,
          inflight[read_i].id
          ));
    end else begin
      check(m_lbrd_valid === 1'b0, $sformatf("slot read %0d without a data answer", m_lbrd_slot));
    end

    // Answer, in arrival order
    if (answer_i >= 0) begin
      if (answer_i != 0) fail("answer overtook an older snoop");
      snoop = inflight[answer_i];
      inflight.delete(answer_i);
      check(
          m_snprsp_valid === 1'b1 && m_snprsp_id === snoop.id &&
              m_snprsp_op === (snoop.data ? `TCB_SNPRSP_DATA : `TCB_SNPRSP_I),
          $sformatf(
          "answer valid %b op %b id %0d, expected op %b id %0d",
          m_snprsp_valid,
          m_snprsp_op,
          m_snprsp_id,
          snoop.data,
          snoop.id
          ));
      if (m_snprsp_valid === 1'b1) begin
        answers++;
        if (cycle - snoop.at + FABRIC_DELAY > max_latency) begin
          max_latency = cycle - snoop.at + FABRIC_DELAY;
        end
      end
    end else begin
      check(m_snprsp_valid === 1'b0, $sformatf("answer for id %0d without a snoop", m_snprsp_id));
    end
  endtask

  // Synchronous reset clears every stage valid after its first cycle
  task automatic check_reset_outputs();
    check(
        ev_snoop === 1'b0 && m_cam_valid === 1'b0 && m_wtrk_valid === 1'b0 &&
            m_rtrk_valid === 1'b0 && m_lbrd_valid === 1'b0 && m_snprsp_valid === 1'b0,
        "output valid held in reset");
  endtask

  // Require every cover point
  function automatic void check_cover(string name, int count);
    $display("snoop: cover %-20s %0d", name, count);
    check(count != 0, $sformatf("cover point %s never hit", name));
  endfunction

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("snoop: watchdog expired at cycle %0d", cycle);
    $display("snoop: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "snoop: watchdog");
  end

  // Main loop
  initial begin
    $display("snoop: NUM_WT %0d, NUM_RT %0d, %0d cycles", NUM_WT, NUM_RT, CYCLES);
    rst_n = 1'b0;
    drive_junk();
    m_wtrk_data = 1'b0;
    m_wtrk_slot = '0;
    chains_reset();
    new_phase();
    for (int index = 0; index < NUM_WT; index++) begin
      tracker_data[index] = 1'($urandom());
      tracker_slot[index] = WT_IDX_W'(index);
    end
    reset_cycles_left = 4;
    next_reset = $urandom_range(20000, 5000);
    in_reset = 1'b1;
    last_data_decide = -NEVER;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      was_in_reset = in_reset;

      if (cycle % PHASE_CYCLES == 0) new_phase();
      if (cycle == next_reset) begin
        reset_cycles_left = $urandom_range(3, 1);
        next_reset = cycle + $urandom_range(20000, 5000);
        resets++;
        if (inflight.size() != 0) cov_dropped++;
      end

      // Reset in mid-traffic, with junk on every input
      // Snoops in flight are dropped. The first reset cycle still shows the
      // stages as they were, so only later reset cycles are checked.
      if (reset_cycles_left > 0) begin
        reset_cycles_left--;
        in_reset = 1'b1;
        rst_n = 1'b0;
        inflight.delete();
        chains_reset();
        drive_junk();
        if (s_snp_valid) cov_snoop_in_reset++;
        #1;
        m_wtrk_data = 1'($urandom());
        m_wtrk_slot = WT_IDX_W'($urandom());
        #1;
        if (was_in_reset && cycle > 0) check_reset_outputs();
        continue;
      end

      in_reset = 1'b0;
      first_after_reset = was_in_reset;
      rst_n = 1'b1;
      chains_step();
      tracker_step();
      drive_cam();
      drive_snoop();
      #1;
      drive_tracker();
      #1;
      check_outputs();

      // Keep this cycle's search for the match vector of the next
      cam_search_valid = m_cam_valid === 1'b1;
      cam_search_addr  = m_cam_addr;

      if (cycle % PROGRESS_CYCLES == 0 && cycle > 0) begin
        $display("snoop: cycle %0d, %0d snoops, %0d answers, %0d resets, %0d passed, %0d failed",
                 cycle, snoops, answers, resets, passed, failed);
      end
    end

    check_cover("data_answer", cov_data);
    check_cover("write_invalid", cov_write_i);
    check_cover("read_head", cov_read_head);
    check_cover("no_head", cov_no_head);
    check_cover("head_changed", cov_head_changed);
    check_cover("head_gone", cov_head_gone);
    check_cover("chain_behind_head", cov_chain_match);
    check_cover("slot_redirect", cov_redirect);
    check_cover("back_to_back_data", cov_back_to_back_data);
    check_cover("full_pipeline", cov_full_pipeline);
    check_cover("snoop_after_reset", cov_snoop_after_reset);
    check_cover("dropped_in_reset", cov_dropped);
    check_cover("snoop_in_reset", cov_snoop_in_reset);

    $display("snoop: answer on the fabric port %0d cycles after s_snp at most, bound %0d",
             max_latency, ANSWER_BOUND);
    check(max_latency == ANSWER_AGE + FABRIC_DELAY, "answer latency differs from 7 cycles");
    check(max_latency <= ANSWER_BOUND, "answer latency past the bound");

    $display("snoop: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "snoop: failed");
    $finish;
  end

endmodule
