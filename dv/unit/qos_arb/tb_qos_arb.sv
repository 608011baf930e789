// QoS arbiter testbench

`include "tcb_defines.vh"

module tb_qos_arb;

  localparam int N = 128;
  localparam int NUM_STREAMS = 64;
  localparam int CNT_W = $clog2(N + 1);
  localparam int IDX_W = $clog2(N);
  localparam int AGE_DEPTH = 8;
  localparam int SLOTS = 8;
  localparam int POOLS = 2;

  // Pipeline register between a request and its pick
  localparam int PICK_DELAY = 1;

  // Slot table wait allowed by the latency budget
  localparam int SLOT_WAIT = 8;

  logic clk = 0;
  logic rst_n;

  always #5 clk = ~clk;

  // DUT ports, index 0 for the write trackers and 1 for the read trackers
  logic [31:0] resv[POOLS];
  logic [63:0] slot_table;
  logic [CNT_W-1:0] free_count[POOLS];
  logic [4*CNT_W-1:0] class_held[POOLS];
  logic [3:0] class_allow[POOLS];
  logic alloc_valid[POOLS];
  logic [1:0] alloc_class[POOLS];
  logic [N-1:0] req_vec[POOLS];
  logic [N-1:0] lat_vec[POOLS];
  logic [N*6-1:0] stream_bus[POOLS];
  logic pick_valid[POOLS];
  logic [IDX_W-1:0] pick_idx[POOLS];
  logic take[POOLS];

  tcb_qos_arb #(
      .NUM_WT(N),
      .NUM_RT(N),
      .NUM_STREAMS(NUM_STREAMS),
      .AGE_DEPTH(AGE_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .resv_wr(resv[0]),
      .resv_rd(resv[1]),
      .slot_table(slot_table),
      .wt_free_count(free_count[0]),
      .wt_class_held(class_held[0]),
      .wt_alloc_valid(alloc_valid[0]),
      .wt_alloc_class(alloc_class[0]),
      .wt_class_allow(class_allow[0]),
      .wt_acq_req_vec(req_vec[0]),
      .wt_acq_lat_vec(lat_vec[0]),
      .wt_acq_stream_bus(stream_bus[0]),
      .wt_acq_pick_valid(pick_valid[0]),
      .wt_acq_pick_idx(pick_idx[0]),
      .wt_acq_pick_take(take[0]),
      .rt_free_count(free_count[1]),
      .rt_class_held(class_held[1]),
      .rt_alloc_valid(alloc_valid[1]),
      .rt_alloc_class(alloc_class[1]),
      .rt_class_allow(class_allow[1]),
      .rt_acq_req_vec(req_vec[1]),
      .rt_acq_lat_vec(lat_vec[1]),
      .rt_acq_stream_bus(stream_bus[1]),
      .rt_acq_pick_valid(pick_valid[1]),
      .rt_acq_pick_idx(pick_idx[1]),
      .rt_acq_pick_take(take[1])
  );

  // Tracker array stand-in with a hold register like the trackers'
  bit want[POOLS][N];
  bit lat[POOLS][N];
  int stream_of[POOLS][N];
  int free_at[POOLS][N];
  bit hold_valid[POOLS];
  int hold_idx[POOLS];
  bit fire[POOLS];
  bit displace[POOLS];

  // Stimulus controls; a negative bulk rate follows the latency rate
  int ready_permille;
  int bulk_ready_permille;
  int req_permille;
  int lat_permille;
  int lat_cap;
  int drop_permille;
  int stream_span;
  int recycle_min;
  int recycle_max;
  bit gen_on;
  bit resv_random;
  bit counts_random;

  // Class allows expected after the clock edge
  bit [3:0] allow_next[POOLS];
  bit [3:0] allow_expect[POOLS];

  // Reference model of the latency pick
  int age_q[POOLS][$];
  int slot_ptr_m;
  logic [7:0] slot_entry_m;
  logic [63:0] slot_table_prev;

  // Previous-cycle view for the bulk and priority checks
  bit [N-1:0] req_prev[POOLS];
  bit [N-1:0] lat_prev[POOLS];
  int taken_prev[POOLS];
  bit prev_valid;

  // Latency wait bound
  int wait_start[POOLS][N];
  int wait_ahead[POOLS][N];
  bit wait_clean[POOLS][N];
  bit bound_phase;
  int bound_checked;
  int bound_worst;
  bit bulk_refusal_phase;
  int bound_worst_refusal;
  int displaced;
  int wait_worst;
  int lat_log[POOLS][$];
  int lat_taken;
  longint lat_wait_sum;

  // Bulk fairness: takes of each stream while another stream waits
  int tally[POOLS][NUM_STREAMS][NUM_STREAMS];
  bit stream_waiting[POOLS][NUM_STREAMS];
  int bulk_taken;
  int fairness_checked;
  int stream_takes[POOLS][NUM_STREAMS];

  int passed;
  int failed;
  int cycle;

  function automatic bit coin(int permille);
    return $urandom_range(999, 0) < permille;
  endfunction

  bit stop_on_fail = $test$plusargs("stop_on_fail");

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("qos_arb: FAIL cycle %0d: %s", cycle, what);
      if (stop_on_fail) $fatal(1, "qos_arb: stopped at the first failed check");
    end
  endfunction

  // Reservation rule, written from the register description; an allocation in
  // this cycle counts as held
  function automatic bit allow_model(int pool, int cls);
    int free;
    int held[4];
    int reserved[4];
    int others;
    free = free_count[pool];
    for (int c = 0; c < 4; c++) begin
      held[c] = class_held[pool][c*CNT_W+:CNT_W];
      reserved[c] = resv[pool][c*8+:8];
    end
    if (alloc_valid[pool]) begin
      free--;
      held[alloc_class[pool]]++;
    end
    if (cls == 3) return held[3] < reserved[3];
    if (free < 0) return 0;
    others = 0;
    for (int c = 0; c < 4; c++) begin
      if (c != cls && reserved[c] > held[c]) others += reserved[c] - held[c];
    end
    return free > others;
  endfunction

  function automatic int lat_population(int pool);
    int n;
    n = 0;
    for (int i = 0; i < N; i++)
    if (lat[pool][i] && (want[pool][i] || free_at[pool][i] > cycle)) n++;
    return n;
  endfunction

  function automatic void tracker_reset();
    for (int p = 0; p < POOLS; p++) begin
      for (int i = 0; i < N; i++) begin
        want[p][i] = 0;
        lat[p][i] = 0;
        stream_of[p][i] = 0;
        free_at[p][i] = 0;
        wait_start[p][i] = -1;
      end
      hold_valid[p] = 0;
      hold_idx[p]   = 0;
      age_q[p].delete();
      taken_prev[p] = -1;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        stream_waiting[p][s] = 0;
        for (int t = 0; t < NUM_STREAMS; t++) tally[p][s][t] = 0;
      end
    end
    slot_ptr_m   = 0;
    slot_entry_m = 0;
    prev_valid   = 0;
  endfunction

  function automatic void raise(int pool, int idx, bit latency, int stream);
    want[pool][idx] = 1;
    lat[pool][idx] = latency;
    stream_of[pool][idx] = stream;
    wait_start[pool][idx] = -1;
  endfunction

  // Drive the request vectors; entries that do not request get random attributes
  function automatic void drive_requests();
    for (int p = 0; p < POOLS; p++) begin
      for (int i = 0; i < N; i++) begin
        req_vec[p][i] = want[p][i] && !(hold_valid[p] && hold_idx[p] == i);
        lat_vec[p][i] = want[p][i] ? lat[p][i] : 1'($urandom);
        stream_bus[p][i*6+:6] = want[p][i] ? 6'(stream_of[p][i]) : 6'($urandom);
      end
      fire[p] = hold_valid[p] && want[p][hold_idx[p]] && coin(
          (lat[p][hold_idx[p]] || bulk_ready_permille < 0) ? ready_permille : bulk_ready_permille);
      displace[p] = hold_valid[p] && want[p][hold_idx[p]] && !fire[p] && !lat[p][hold_idx[p]] &&
          pick_valid[p] && req_vec[p][pick_idx[p]] && want[p][pick_idx[p]] && lat[p][pick_idx[p]];
      take[p] = !(hold_valid[p] && want[p][hold_idx[p]]) || fire[p] || displace[p];
    end
  endfunction

  // Random counts for the reservation check
  function automatic void drive_counts();
    if (!counts_random) return;
    for (int p = 0; p < POOLS; p++) begin
      int left;
      alloc_valid[p] = coin(300);
      alloc_class[p] = 2'($urandom);
      left = N;
      for (int c = 0; c < 4; c++) begin
        int h;
        h = coin(300) ? $urandom_range(6, 0) : $urandom_range(left, 0);
        if (h > left) h = left;
        class_held[p][c*CNT_W+:CNT_W] = CNT_W'(h);
        left -= h;
      end
      free_count[p] = CNT_W'(coin(500) ? $urandom_range(12, 0) : $urandom_range(left, 0));
      if (resv_random) begin
        for (int c = 0; c < 4; c++)
        resv[p][c*8+:8] = 8'(coin(700) ? $urandom_range(8, 0) : $urandom);
      end
    end
  endfunction

  // Expected latency pick of a pool
  function automatic int lat_expect(int pool);
    if (age_q[pool].size() == 0) return -1;
    if (slot_entry_m[7]) begin
      foreach (age_q[pool][k])
      if (stream_of[pool][age_q[pool][k]] == slot_entry_m[5:0]) return age_q[pool][k];
    end
    return age_q[pool][0];
  endfunction

  // Checks on the outputs of one cycle, before its clock edge
  function automatic void check_cycle();
    for (int p = 0; p < POOLS; p++) begin
      int expected;

      check(class_allow[p] == allow_expect[p], $sformatf(
            "pool %0d allow %b, expected %b", p, class_allow[p], allow_expect[p]));
      for (int c = 0; c < 4; c++) allow_next[p][c] = allow_model(p, c);

      expected = lat_expect(p);
      if (expected >= 0) begin
        check(pick_valid[p] && pick_idx[p] == expected, $sformatf(
              "pool %0d latency pick %0d/%0d, expected %0d (slot %02x, queue %p)",
              p,
              pick_valid[p],
              pick_idx[p],
              expected,
              slot_entry_m,
              age_q[p]
              ));
      end else if (pick_valid[p] && prev_valid) begin
        check(req_prev[p][pick_idx[p]] && !lat_prev[p][pick_idx[p]] && pick_idx[p] != taken_prev[p],
              $sformatf(
              "pool %0d bulk pick %0d did not request as bulk in the cycle before", p, pick_idx[p]
              ));
      end

      // Nothing to offer after reset until a request has been seen
      if (!prev_valid) check(!pick_valid[p], $sformatf("pool %0d pick right after reset", p));

      // A bulk acquire is taken only when no latency acquire waited
      if (take[p] && pick_valid[p] && prev_valid && expected < 0) begin
        bit waited;
        waited = 0;
        for (int i = 0; i < N; i++)
        if (req_prev[p][i] && lat_prev[p][i] && i != taken_prev[p]) waited = 1;
        check(!waited, $sformatf("pool %0d bulk taken while a latency acquire waited", p));
      end
    end
  endfunction

  // Model and tracker updates at the clock edge, from the values of the cycle
  function automatic void update_cycle();
    for (int p = 0; p < POOLS; p++) begin
      int picked;
      int taken;
      bit lat_pick;
      int in_queue [$];

      picked = pick_valid[p] ? int'(pick_idx[p]) : -1;
      lat_pick = age_q[p].size() != 0;
      taken = (take[p] && pick_valid[p]) ? picked : -1;

      // Bound and wait statistics of a taken latency acquire
      if (taken >= 0 && lat_pick) begin
        lat_taken++;
        lat_log[p].push_back(taken);
        if (wait_start[p][taken] >= 0) begin
          int waited;
          waited = cycle - wait_start[p][taken];
          lat_wait_sum += waited;
          if (waited > wait_worst) wait_worst = waited;
          if (wait_clean[p][taken] && bound_phase) begin
            bound_checked++;
            if (waited > bound_worst) bound_worst = waited;
            if (bulk_refusal_phase && waited > bound_worst_refusal) bound_worst_refusal = waited;
            check(waited <= PICK_DELAY + SLOT_WAIT + wait_ahead[p][taken], $sformatf(
                  "pool %0d latency tracker %0d waited %0d cycles with %0d ahead",
                  p,
                  taken,
                  waited,
                  wait_ahead[p][taken]
                  ));
          end
        end
        wait_start[p][taken] = -1;
      end

      // Fairness tallies of a taken bulk acquire. A stale pick, whose request
      // dropped before its take, is no service, and its stream keeps its turn.
      if (taken >= 0 && !lat_pick && req_vec[p][taken]) begin
        int s;
        s = stream_of[p][taken];
        bulk_taken++;
        stream_takes[p][s]++;
        for (int w = 0; w < NUM_STREAMS; w++) begin
          if (stream_waiting[p][w] && w != s) begin
            tally[p][w][s]++;
            fairness_checked++;
            check(tally[p][w][s] <= 2, $sformatf(
                  "pool %0d stream %0d taken %0d times while stream %0d waited",
                  p,
                  s,
                  tally[p][w][s],
                  w
                  ));
          end
        end
        for (int t = 0; t < NUM_STREAMS; t++) tally[p][s][t] = 0;
      end

      // Streams waiting with a bulk request after this cycle
      begin
        bit waiting_now[NUM_STREAMS];
        for (int s = 0; s < NUM_STREAMS; s++) waiting_now[s] = 0;
        for (int i = 0; i < N; i++)
        if (req_vec[p][i] && !lat_vec[p][i] && i != taken) waiting_now[stream_bus[p][i*6+:6]] = 1;
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (!waiting_now[s] || !stream_waiting[p][s])
            for (int t = 0; t < NUM_STREAMS; t++) tally[p][s][t] = 0;
          stream_waiting[p][s] = waiting_now[s];
        end
      end

      // Latency model: drop, then queue one new request, lowest index first
      for (int k = 0; k < age_q[p].size(); k++) in_queue.push_back(age_q[p][k]);
      for (int k = age_q[p].size() - 1; k >= 0; k--) begin
        int i;
        i = age_q[p][k];
        if (!(req_vec[p][i] && lat_vec[p][i]) || (lat_pick && i == taken)) age_q[p].delete(k);
      end
      for (int i = 0; i < N; i++) begin
        bit queued;
        queued = 0;
        foreach (in_queue[k]) if (in_queue[k] == i) queued = 1;
        if (req_vec[p][i] && lat_vec[p][i] && !queued) begin
          if (age_q[p].size() < AGE_DEPTH) age_q[p].push_back(i);
          break;
        end
      end

      // Start of a latency wait, with the latency requests already waiting
      for (int i = 0; i < N; i++) begin
        if (req_vec[p][i] && lat_vec[p][i] && wait_start[p][i] < 0 && i != taken) begin
          int ahead;
          ahead = 0;
          for (int j = 0; j < N; j++)
          if (j != i && req_vec[p][j] && lat_vec[p][j] && wait_start[p][j] >= 0 && wait_start[p][j] < cycle)
            ahead++;
          wait_start[p][i] = cycle;
          wait_ahead[p][i] = ahead;
          wait_clean[p][i] = bound_phase;
        end
      end

      req_prev[p]   = req_vec[p];
      lat_prev[p]   = lat_vec[p];
      taken_prev[p] = taken;

      // Tracker stand-in: send, capture the pick, retire and raise requests
      if (displace[p]) displaced++;
      if (fire[p]) begin
        want[p][hold_idx[p]] = 0;
        free_at[p][hold_idx[p]] = cycle + $urandom_range(recycle_max, recycle_min);
      end
      if (take[p]) begin
        hold_valid[p] = pick_valid[p] && req_vec[p][pick_idx[p]];
        hold_idx[p]   = pick_idx[p];
      end
      if (gen_on) begin
        for (int i = 0; i < N; i++) begin
          if (!want[p][i] && free_at[p][i] <= cycle && coin(req_permille)) begin
            bit l;
            l = coin(lat_permille) && lat_population(p) < lat_cap;
            raise(p, i, l, $urandom_range(stream_span - 1, 0));
          end else if (want[p][i] && !(hold_valid[p] && hold_idx[p] == i) && coin(
                  drop_permille
              )) begin
            want[p][i] = 0;
            wait_start[p][i] = -1;
          end
        end
      end
    end

    // Slot pointer model
    slot_ptr_m   = (slot_ptr_m + 1) % SLOTS;
    slot_entry_m = slot_table[slot_ptr_m*8+:8];
    prev_valid   = 1;
  endfunction

  // Drive, check and update once per cycle; the sequence below only waits for cycles
  always begin
    @(negedge clk);
    #1;
    drive_requests();
    drive_counts();
    #1;
    if (rst_n) check_cycle();
    @(posedge clk);
    if (!rst_n) begin
      tracker_reset();
      for (int p = 0; p < POOLS; p++) allow_expect[p] = 0;
    end else begin
      update_cycle();
      for (int p = 0; p < POOLS; p++) allow_expect[p] = allow_next[p];
    end
    cycle++;
  end

  task automatic step();
    @(negedge clk);
  endtask

  // One reservation case on both pools, checked against its written outcome
  task automatic resv_case(int free, int held[4], bit alloc, int cls, bit [3:0] allowed,
                           string what);
    for (int p = 0; p < POOLS; p++) begin
      free_count[p] = CNT_W'(free);
      for (int c = 0; c < 4; c++) class_held[p][c*CNT_W+:CNT_W] = CNT_W'(held[c]);
      alloc_valid[p] = alloc;
      alloc_class[p] = 2'(cls);
    end
    step();
    for (int p = 0; p < POOLS; p++) begin
      alloc_valid[p] = 0;
      check(class_allow[p] == allowed, $sformatf(
            "pool %0d %s: allow %b, expected %b", p, what, class_allow[p], allowed));
    end
  endtask

  task automatic do_reset();
    rst_n = 0;
    repeat (2) step();
    rst_n = 1;
  endtask

  task automatic quiesce();
    gen_on = 0;
    for (int p = 0; p < POOLS; p++) for (int i = 0; i < N; i++) want[p][i] = 0;
    repeat (4) step();
  endtask

  function automatic logic [63:0] slots_of(int s[8], bit v[8]);
    logic [63:0] t;
    for (int k = 0; k < 8; k++) t[k*8+:8] = {v[k], 1'b0, 6'(s[k])};
    return t;
  endfunction

  int order[$];

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    bound_checked = 0;
    bound_worst = 0;
    wait_worst = 0;
    lat_taken = 0;
    lat_wait_sum = 0;
    bulk_taken = 0;
    fairness_checked = 0;
    gen_on = 0;
    resv_random = 0;
    counts_random = 1;
    for (int p = 0; p < POOLS; p++) begin
      free_count[p]   = 0;
      class_held[p]   = 0;
      alloc_valid[p]  = 0;
      alloc_class[p]  = 0;
      allow_expect[p] = 0;
    end
    bound_phase = 0;
    bulk_refusal_phase = 0;
    bound_worst_refusal = 0;
    displaced = 0;
    ready_permille = 1000;
    bulk_ready_permille = -1;
    req_permille = 0;
    lat_permille = 0;
    lat_cap = 4;
    drop_permille = 0;
    stream_span = NUM_STREAMS;
    recycle_min = 16;
    recycle_max = 64;
    slot_table = 0;
    for (int p = 0; p < POOLS; p++) resv[p] = 32'h0400_0000;
    for (int p = 0; p < POOLS; p++) for (int s = 0; s < NUM_STREAMS; s++) stream_takes[p][s] = 0;
    tracker_reset();

    // Check the reservations at their reset values, at the boundaries, then at random
    $display("qos_arb: reservations");
    counts_random = 0;
    for (int p = 0; p < POOLS; p++) alloc_valid[p] = 0;
    do_reset();
    resv_case(4, '{0, 0, 0, 0}, 0, 0, 4'b1000, "4 free, 4 reserved for class 3");
    resv_case(5, '{0, 0, 0, 0}, 0, 0, 4'b1111, "5 free, 4 reserved for class 3");
    resv_case(5, '{0, 0, 0, 0}, 1, 1, 4'b1000, "5 free and a class 1 allocation");
    resv_case(0, '{0, 0, 0, 4}, 0, 0, 4'b0000, "class 3 at its reservation");
    resv_case(1, '{0, 0, 0, 3}, 0, 0, 4'b1000, "last tracker, one class 3 tracker unused");
    resv_case(2, '{0, 0, 0, 3}, 0, 0, 4'b1111, "two free, one class 3 tracker unused");
    resv_case(2, '{0, 0, 0, 3}, 1, 3, 4'b0111, "class 3 reaching its reservation");
    resv_case(10, '{3, 0, 0, 4}, 0, 0, 4'b0111, "class 3 full, bulk free");
    for (int p = 0; p < POOLS; p++) resv[p] = 32'h0402_0300;
    resv_case(6, '{1, 0, 0, 0}, 0, 0, 4'b1000, "mixed reservations, 6 free");
    resv_case(7, '{1, 0, 0, 0}, 0, 0, 4'b1010, "mixed reservations, 7 free");
    resv_case(8, '{1, 0, 0, 0}, 0, 0, 4'b1110, "mixed reservations, 8 free");
    resv_case(10, '{1, 0, 0, 0}, 0, 0, 4'b1111, "mixed reservations, 10 free");
    for (int p = 0; p < POOLS; p++) resv[p] = 32'h0400_0000;
    counts_random = 1;
    resv_random   = 1;
    repeat (20000) step();
    resv_random = 0;
    for (int p = 0; p < POOLS; p++) resv[p] = 32'h0400_0000;
    $display("qos_arb: reservations, %0d passed, %0d failed", passed, failed);

    // Check the slot order with one latency acquire per slot stream, queued behind a refused
    // latency acquire in the hold. A refused bulk acquire would give way at once.
    $display("qos_arb: slot table order and per-cycle advance");
    slot_table = slots_of('{10, 11, 12, 13, 0, 15, 16, 17}, '{1, 1, 1, 1, 0, 1, 1, 1});
    do_reset();
    raise(0, 100, 1, 40);
    raise(1, 100, 1, 40);
    ready_permille = 0;
    repeat (3) step();
    for (int k = 0; k < 8; k++) begin
      raise(0, 7 * k + 3, 1, (k == 4) ? 20 : 10 + k);
      raise(1, 9 * k + 1, 1, (k == 4) ? 20 : 10 + k);
      step();
    end
    // With nothing taken, the offered stream follows the slot every cycle
    begin
      int distinct[int];
      for (int k = 0; k < 24; k++) begin
        if (slot_entry_m[7]) begin
          check(pick_valid[0] && stream_of[0][pick_idx[0]] == slot_entry_m[5:0], $sformatf(
                "slot stream %0d not offered", slot_entry_m[5:0]));
        end
        distinct[pick_idx[0]] = 1;
        step();
      end
      // Stream 20 is in no slot and is not the oldest, so it is never offered
      check(distinct.num() == 7, $sformatf(
            "%0d trackers offered over three table turns", distinct.num()));
    end

    // Let the picks through, one per cycle
    lat_log[0].delete();
    ready_permille = 1000;
    begin
      int expected[$];
      repeat (12) step();

      // The held acquire leaves first, then one latency acquire per cycle
      check(lat_log[0].size() == 8, $sformatf(
            "slot run took %0d latency acquires", lat_log[0].size()));
      foreach (lat_log[0][k]) expected.push_back(stream_of[0][lat_log[0][k]]);
      $display("qos_arb: slot run streams %p", expected);
    end
    quiesce();

    // Check the oldest-first order with an empty table
    $display("qos_arb: oldest waiting");
    slot_table = 0;
    ready_permille = 0;
    raise(0, 77, 1, 3);
    raise(1, 77, 1, 3);
    repeat (3) step();
    order = '{90, 5, 60, 17, 33};
    foreach (order[k]) begin
      raise(0, order[k], 1, 2 * k);
      raise(1, order[k], 1, 2 * k + 1);
      repeat (2) step();
    end
    repeat (5) step();
    lat_log[0].delete();
    ready_permille = 1000;
    repeat (12) step();
    check(
        lat_log[0].size() == 5 && lat_log[0][0] == 90 && lat_log[0][1] == 5 &&
              lat_log[0][2] == 60 && lat_log[0][3] == 17 && lat_log[0][4] == 33,
        $sformatf("oldest-first order %p", lat_log[0]));
    quiesce();

    // Check that two latency acquires of the slot's stream go oldest first
    $display("qos_arb: same stream in the slot");
    slot_table = slots_of('{9, 9, 9, 9, 9, 9, 9, 9}, '{1, 1, 1, 1, 1, 1, 1, 1});
    ready_permille = 0;
    raise(0, 2, 1, 1);
    repeat (3) step();
    raise(0, 50, 1, 4);
    step();
    raise(0, 40, 1, 9);
    step();
    raise(0, 30, 1, 9);
    repeat (3) step();
    lat_log[0].delete();
    ready_permille = 1000;
    repeat (8) step();
    check(
        lat_log[0].size() == 3 && lat_log[0][0] == 40 && lat_log[0][1] == 30 && lat_log[0][2] == 50,
        $sformatf("slot stream order %p", lat_log[0]));
    quiesce();

    // Measure bulk throughput and the shares of streams with many and few trackers
    $display("qos_arb: bulk round robin by stream");
    slot_table = 0;
    ready_permille = 1000;
    recycle_min = 4;
    recycle_max = 8;
    for (int p = 0; p < POOLS; p++) for (int s = 0; s < NUM_STREAMS; s++) stream_takes[p][s] = 0;
    begin
      int takes;
      int base;
      base  = bulk_taken;
      takes = 0;
      for (int n = 0; n < 600; n++) begin
        for (int p = 0; p < POOLS; p++) begin
          for (int i = 0; i < 40; i++) if (!want[p][i] && free_at[p][i] <= cycle) raise(p, i, 0, 5);
          if (!want[p][64] && free_at[p][64] <= cycle) raise(p, 64, 0, 6);
          if (!want[p][65] && free_at[p][65] <= cycle) raise(p, 65, 0, 7);
        end
        step();
      end
      takes = bulk_taken - base;
      $display("qos_arb: bulk takes %0d in 600 cycles, stream 5/6/7 took %0d/%0d/%0d", takes,
               stream_takes[0][5], stream_takes[0][6], stream_takes[0][7]);
      check(takes >= 2 * 560, $sformatf("bulk throughput %0d takes in 600 cycles", takes));
    end
    quiesce();
    recycle_min = 1;
    recycle_max = 1;
    for (int p = 0; p < POOLS; p++) for (int s = 0; s < NUM_STREAMS; s++) stream_takes[p][s] = 0;
    for (int n = 0; n < 900; n++) begin
      for (int p = 0; p < POOLS; p++) begin
        for (int i = 0; i < 40; i++) if (!want[p][i] && free_at[p][i] <= cycle) raise(p, i, 0, 5);
        for (int i = 64; i < 66; i++) if (!want[p][i] && free_at[p][i] <= cycle) raise(p, i, 0, 6);
        for (int i = 80; i < 81; i++) if (!want[p][i] && free_at[p][i] <= cycle) raise(p, i, 0, 7);
      end
      step();
    end
    for (int p = 0; p < POOLS; p++) begin
      $display("qos_arb: pool %0d stream 5/6/7 with 40/2/1 trackers took %0d/%0d/%0d", p,
               stream_takes[p][5], stream_takes[p][6], stream_takes[p][7]);
      check(
          stream_takes[p][6] * 10 >= stream_takes[p][5] * 9 &&
                stream_takes[p][5] * 10 >= stream_takes[p][6] * 9,
          "streams 5 and 6 not served equally");
    end
    quiesce();
    recycle_min = 16;
    recycle_max = 64;

    // Run latency acquires under a bulk flood and check the wait bound
    $display("qos_arb: latency first under bulk load");
    slot_table = slots_of('{1, 2, 3, 4, 5, 6, 7, 8}, '{1, 0, 1, 0, 1, 0, 1, 0});
    gen_on = 1;
    req_permille = 200;
    lat_permille = 100;
    lat_cap = 4;
    bound_phase = 1;
    stream_span = 12;
    repeat (4000) step();
    $display("qos_arb: %0d latency and %0d bulk acquires taken, %0d bounds checked, worst wait %0d",
             lat_taken, bulk_taken, bound_checked, bound_worst);
    check(bound_checked > 200, "too few latency waits checked against the bound");

    // Refuse bulk acquires at falling rates and check the same bound, with displaced bulk
    // acquires picked again
    $display("qos_arb: latency first under bulk refusals");
    begin
      int rates[4] = '{0, 100, 300, 600};
      int checked_before;
      int bulk_before;
      checked_before = bound_checked;
      bulk_before = bulk_taken;
      bulk_refusal_phase = 1;
      foreach (rates[k]) begin
        bulk_ready_permille = rates[k];
        repeat (2000) step();
      end
      bulk_refusal_phase  = 0;
      bulk_ready_permille = -1;
      $display("qos_arb: %0d latency waits checked, worst %0d, %0d displaced, %0d bulk taken",
               bound_checked - checked_before, bound_worst_refusal, displaced,
               bulk_taken - bulk_before);
      check(bound_checked - checked_before > 200, "too few latency waits checked under refusals");
      check(displaced > 50, $sformatf("%0d bulk acquires displaced", displaced));
      check(bulk_taken > bulk_before, "no bulk acquire taken under refusals");
    end

    // Run random traffic with and without backpressure, resetting in between
    $display("qos_arb: random traffic");
    for (int round = 0; round < 12; round++) begin
      int s [8];
      bit vb[8];
      for (int k = 0; k < 8; k++) begin
        s[k]  = $urandom_range(15, 0);
        vb[k] = coin(600);
      end
      slot_table = slots_of(s, vb);
      bound_phase = (round % 3) != 2;
      ready_permille = bound_phase ? 1000 : $urandom_range(900, 100);
      req_permille = $urandom_range(400, 10);
      lat_permille = $urandom_range(500, 0);
      lat_cap = (round % 4 == 3) ? 12 : 4;
      drop_permille = (round % 2 == 1) ? 5 : 0;
      stream_span = (round % 2 == 1) ? 16 : NUM_STREAMS;
      if (lat_cap > 4) bound_phase = 0;
      repeat (2500) begin
        step();
        if (coin(1)) slot_table[$urandom_range(63, 0)] ^= 1'b1;
      end
      if (round % 4 == 1) do_reset();
      $display("qos_arb: round %0d done, %0d passed, %0d failed", round, passed, failed);
    end
    quiesce();

    $display("qos_arb: %0d cycles, %0d latency and %0d bulk acquires taken", cycle, lat_taken,
             bulk_taken);
    $display("qos_arb: latency wait mean %0.2f cycles, worst %0d, worst without backpressure %0d",
             (lat_taken != 0) ? real'(lat_wait_sum) / lat_taken : 0.0, wait_worst, bound_worst);
    $display("qos_arb: %0d latency waits checked against the bound", bound_checked);
    $display("qos_arb: %0d fairness tallies checked", fairness_checked);
    $display("qos_arb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $display("qos_arb: watchdog expired");
    $display("qos_arb: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
