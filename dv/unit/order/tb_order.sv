// Ordering engine testbench

`include "tcb_defines.vh"

// Count a check. The message is formatted only when the check fails, because
// formatting it at every check took about a tenth of the run.
`define ORDER_CHECK(ok, what) \
  if (ok) passed++; \
  else fail(what)

module tb_order_env #(
    parameter NUM_WT = 128,
    parameter NUM_STREAMS = 64,
    parameter RING_ENTRIES = 512,
    parameter CYCLES = 60000,
    parameter bit SATURATE = 0,
    parameter bit URGENT_SEEN = 1,
    parameter string NAME = "full"
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output logic done
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam POOL_W = $clog2(RING_ENTRIES);
  localparam SIZE_W = `TCB_RING_SIZE_LOG2_W;
  localparam MAXQ = 256;
  localparam MAX_LOG2 = (POOL_W < 8) ? POOL_W : 8;

  // A head waits at most one round of the refill arbiter, or four rounds
  // while some stream is urgent
  localparam HEAD_BOUND = NUM_STREAMS + 4;
  localparam URGENT_HEAD_BOUND = 4 * NUM_STREAMS + 4;
  localparam DRAIN_BOUND = 4000;

  // Refill grant bounds of the ordering engine section: an urgent request
  // within 2 cycles alone and 3 beside one other urgent request, any request
  // within 4 x NUM_STREAMS cycles, and within NUM_STREAMS while none is urgent
  localparam URGENT_ALONE_BOUND = 2;
  localparam URGENT_PAIR_BOUND = 3;
  localparam ANY_BOUND = 4 * NUM_STREAMS;
  localparam PLAIN_BOUND = NUM_STREAMS;

  // Saturation runs: every stream refills at once, with these streams urgent
  localparam SAT_RUN_CYCLES = 1500;
  localparam SAT_RUNS = 3;
  localparam LATENCY_CLASS = 3;

  // Phases
  typedef enum int {
    TRAFFIC,
    RESET,
    RECONFIG,
    TP_FILL,
    TP_ISSUE,
    TP_DRAIN,
    TP_STREAM,
    SAT_FILL,
    SAT_RUN,
    SAT_DONE
  } phase_t;

  // DUT ports
  logic rst_n;
  logic s_app_valid;
  logic [`TCB_STREAM_W-1:0] s_app_stream;
  logic [IDX_W-1:0] s_app_idx;
  logic [`TCB_CLASS_W-1:0] s_app_class;
  logic [NUM_STREAMS-1:0] ring_space;
  logic [NUM_WT-1:0] oldest_vec;
  logic [NUM_WT-1:0] pass_vec;
  logic [NUM_WT-1:0] fence_vec;
  logic [NUM_WT-1:0] issue_vec;
  logic [NUM_WT-1:0] issue_adv_vec;
  logic [NUM_STREAMS-1:0] ordered_mode;
  logic s_ctx_wr_valid;
  logic [`TCB_STREAM_W-1:0] s_ctx_wr_stream;
  logic [POOL_W-1:0] s_ctx_wr_base;
  logic [SIZE_W-1:0] s_ctx_wr_size_log2;
  logic s_ctx_wr_ignored;
  logic [`TCB_STREAM_W-1:0] ctx_rd_stream;
  logic [POOL_W-1:0] ctx_rd_base;
  logic [SIZE_W-1:0] ctx_rd_size_log2;
  logic [NUM_STREAMS-1:0] stream_busy;
  logic [NUM_STREAMS*`TCB_RING_PTR_W-1:0] alloc_ptr_bus;
  logic [NUM_STREAMS*`TCB_RING_PTR_W-1:0] commit_ptr_bus;

  tcb_order #(
      .NUM_WT(NUM_WT),
      .NUM_STREAMS(NUM_STREAMS),
      .RING_ENTRIES(RING_ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_app_valid(s_app_valid),
      .s_app_stream(s_app_stream),
      .s_app_idx(s_app_idx),
      .s_app_class(s_app_class),
      .ring_space(ring_space),
      .oldest_vec(oldest_vec),
      .pass_vec(pass_vec),
      .fence_vec(fence_vec),
      .issue_vec(issue_vec),
      .issue_adv_vec(issue_adv_vec),
      .ordered_mode(ordered_mode),
      .s_ctx_wr_valid(s_ctx_wr_valid),
      .s_ctx_wr_stream(s_ctx_wr_stream),
      .s_ctx_wr_base(s_ctx_wr_base),
      .s_ctx_wr_size_log2(s_ctx_wr_size_log2),
      .s_ctx_wr_ignored(s_ctx_wr_ignored),
      .ctx_rd_stream(ctx_rd_stream),
      .ctx_rd_base(ctx_rd_base),
      .ctx_rd_size_log2(ctx_rd_size_log2),
      .stream_busy(stream_busy),
      .alloc_ptr_bus(alloc_ptr_bus),
      .commit_ptr_bus(commit_ptr_bus)
  );

  // Model: one queue of unpassed entries per stream
  int q[NUM_STREAMS][MAXQ];
  int q_head[NUM_STREAMS];
  int q_count[NUM_STREAMS];
  int issued[NUM_STREAMS];
  int ctx_base[NUM_STREAMS];
  int ctx_log2[NUM_STREAMS];
  int cmt_wait[NUM_STREAMS];
  int alloc_count[NUM_STREAMS];
  int commit_count[NUM_STREAMS];
  int ptr_restarts = 0;
  int iss_wait[NUM_STREAMS];

  // Tracker stand-in
  bit live[NUM_WT];
  bit t_latency[NUM_WT];
  int t_stream[NUM_WT];
  bit passable[NUM_WT];
  bit in_order[NUM_WT];
  bit fenced[NUM_WT];
  int free_delay[NUM_WT];

  // Appends to an empty stream, for the head latency
  localparam HEAD_LATENCY = 1;
  int app_cycle[NUM_WT];
  bit fresh_cmt[NUM_WT];
  bit fresh_iss[NUM_WT];
  int fresh_cmt_checked;
  int fresh_iss_checked;

  // Refill arbiters seen through their requests and grants: side 0 commit,
  // side 1 issue. Waits count requesting cycles without a grant.
  bit [NUM_STREAMS-1:0] model_urgent;
  int arb_wait[2][NUM_STREAMS];
  bit arb_urgent_seen[2][NUM_STREAMS];
  int urgent_wait[2][NUM_STREAMS];
  bit [NUM_STREAMS-1:0] urgent_others[2][NUM_STREAMS];
  int max_urgent_alone;
  int max_urgent_pair;
  int max_any_wait;
  int max_plain_wait;
  int urgent_alone_grants;
  int urgent_pair_grants;
  int contended_alone_grants;
  int all_requesting;
  int urgent_bulk_grants;
  int head_urgent_waits;

  // Saturation state
  bit [NUM_STREAMS-1:0] sat_urgent;
  int sat_run;
  int sat_next;

  // Knobs
  int p_app;
  int p_latency;
  int p_early;
  int p_in_order;
  int p_adv;
  int p_noise;
  int p_ordered;
  int p_ctx;
  int hot_count;
  int hot[8];
  bit draining;
  bit zero_delay;

  // Pending context writes of a new layout
  int pend_stream[NUM_STREAMS];
  int pend_base[NUM_STREAMS];
  int pend_log2[NUM_STREAMS];
  int pend_count;
  bit inject_done;

  // Cycle inputs kept for the model update
  bit app_fire;
  int app_s;
  int app_i;
  int app_c;
  bit ctx_fire;
  bit ctx_expect_ignored;

  // Statistics
  int cycle;
  int phase_cycles;
  int fences;
  int resets;
  int layouts;
  int ignored_writes;
  int applied_writes;
  int max_cmt_wait;
  int max_iss_wait;
  bit cmt_urgent_seen[NUM_STREAMS];
  bit iss_urgent_seen[NUM_STREAMS];
  int since_reset;
  phase_t phase;
  phase_t after_reconfig;
  int reset_len;
  int reset_at;
  int traffic_runs;
  int tp_first;
  int tp_last;
  int tp_count;
  int tp_entries;
  int tp_window_fences;

  // Compile the draw once rather than at every call
  function automatic bit coin(int permille);  /*verilator no_inline_task*/
    return $urandom_range(999, 0) < permille;
  endfunction

  function automatic int floor_log2(int value);
    int r = 0;
    while ((2 << r) <= value) r++;
    return r;
  endfunction

  bit stop_on_fail = $test$plusargs("stop_on_fail");

  // Count and report a failed check
  function automatic void fail(string what);
    failed++;
    if (failed <= 20) $display("order[%s]: FAIL cycle %0d: %s", NAME, cycle, what);
    if (stop_on_fail) $fatal(1, "order[%s]: stopped at the first failed check", NAME);
  endfunction

  function automatic int q_at(int s, int k);
    return q[s][(q_head[s]+k)%MAXQ];
  endfunction

  function automatic bit model_idle();
    // Keep the stream loops rolled. Verilator keeps an unroll pragma in force after its
    // loop until the enclosing block ends, so each pragma is closed in a block of its own
    // to keep it off the loops of the design and the bound checkers.
    begin
      /*verilator unroll_disable*/
      for (int s = 0; s < NUM_STREAMS; s++) if (q_count[s] != 0) return 0;
    end
    return 1;
  endfunction

  function automatic int free_trackers();
    int n = 0;
    for (int i = 0; i < NUM_WT; i++) if (!live[i]) n++;
    return n;
  endfunction

  // Reset values from the layout rule: equal shares, at most 8 entries
  function automatic void model_reset();
    int share;
    share = (RING_ENTRIES >= NUM_STREAMS) ? RING_ENTRIES / NUM_STREAMS : 1;
    begin
      /*verilator unroll_disable*/
      for (int s = 0; s < NUM_STREAMS; s++) begin
        q_head[s]   = 0;
        q_count[s]  = 0;
        issued[s]   = 0;
        ctx_base[s] = (s * share) % RING_ENTRIES;
        ctx_log2[s] = (floor_log2(share) < 3) ? floor_log2(share) : 3;
        cmt_wait[s] = 0;
        iss_wait[s] = 0;
        alloc_count[s] = 0;
        commit_count[s] = 0;
      end
    end
    begin
      /*verilator unroll_disable*/
      for (int s = 0; s < NUM_STREAMS; s++) begin
        cmt_urgent_seen[s] = 0;
        iss_urgent_seen[s] = 0;
        for (int side = 0; side < 2; side++) begin
          arb_wait[side][s] = 0;
          arb_urgent_seen[side][s] = 0;
          urgent_wait[side][s] = 0;
          urgent_others[side][s] = 0;
        end
      end
    end
    model_urgent = 0;
    for (int i = 0; i < NUM_WT; i++) begin
      live[i] = 0;
      t_latency[i] = 0;
      passable[i] = 0;
      fenced[i] = 0;
      fresh_cmt[i] = 0;
      fresh_iss[i] = 0;
    end
    since_reset = 0;
  endfunction

  // Pick new traffic knobs
  function automatic void new_knobs();
    int choice;
    choice = $urandom_range(3, 0);
    p_app = (choice == 0) ? 300 : (choice == 1) ? 600 : (choice == 2) ? 900 : 1000;
    choice = $urandom_range(3, 0);
    p_early = (choice == 0) ? 0 : (choice == 1) ? 20 : (choice == 2) ? 100 : 500;
    choice = $urandom_range(2, 0);
    p_in_order = (choice == 0) ? 100 : (choice == 1) ? 500 : 1000;
    choice = $urandom_range(2, 0);
    p_adv = (choice == 0) ? 100 : (choice == 1) ? 500 : 1000;
    p_noise = coin(500) ? 300 : 0;
    choice = $urandom_range(2, 0);
    p_latency = (choice == 0) ? 0 : (choice == 1) ? 50 : 300;
    p_ordered = coin(500) ? 5 : 0;
    p_ctx = 10;
    hot_count = $urandom_range(8, 1);
    for (int h = 0; h < 8; h++) hot[h] = $urandom_range(NUM_STREAMS - 1, 0);
    draining   = 0;
    zero_delay = coin(300);
    reset_at   = coin(400) ? $urandom_range(1900, 50) : -1;
  endfunction

  // Lay out every stream without overlap; one stream may be large
  function automatic void new_layout(int big, int big_log2);
    int max_big;
    int rest;
    int per_log2;
    int pos;
    int order[NUM_STREAMS];
    max_big = floor_log2(RING_ENTRIES - (NUM_STREAMS - 1));
    if (max_big > MAX_LOG2) max_big = MAX_LOG2;
    if (big_log2 > max_big) big_log2 = max_big;
    if (big_log2 < 0) big_log2 = $urandom_range(max_big, 0);
    rest = RING_ENTRIES - (1 << big_log2);
    per_log2 = (NUM_STREAMS > 1) ? floor_log2(rest / (NUM_STREAMS - 1)) : 0;
    if (per_log2 > MAX_LOG2) per_log2 = MAX_LOG2;
    pos = $urandom_range(RING_ENTRIES - 1, 0);
    begin
      /*verilator unroll_disable*/
      for (int s = 0; s < NUM_STREAMS; s++) begin
        int lg;
        lg = (s == big) ? big_log2 : $urandom_range(per_log2, 0);
        pend_stream[s] = s;
        pend_base[s] = pos % RING_ENTRIES;
        pend_log2[s] = lg;
        pos += 1 << lg;
      end
    end

    // Shuffle the write order
    begin
      /*verilator unroll_disable*/
      for (int s = NUM_STREAMS - 1; s > 0; s--) begin
        int j;
        int tmp;
        j = $urandom_range(s, 0);
        tmp = pend_stream[s];
        pend_stream[s] = pend_stream[j];
        pend_stream[j] = tmp;
        tmp = pend_base[s];
        pend_base[s] = pend_base[j];
        pend_base[j] = tmp;
        tmp = pend_log2[s];
        pend_log2[s] = pend_log2[j];
        pend_log2[j] = tmp;
      end
    end
    pend_count  = NUM_STREAMS;
    inject_done = 0;
    layouts++;
  endfunction

  function automatic int pick_stream();
    for (int tries = 0; tries < 8; tries++) begin
      int s;
      s = coin(700) ? hot[$urandom_range(hot_count-1, 0)] : $urandom_range(NUM_STREAMS - 1, 0);
      if (q_count[s] < (1 << ctx_log2[s])) return s;
    end
    return -1;
  endfunction

  function automatic int pick_tracker();
    int start;
    start = $urandom_range(NUM_WT - 1, 0);
    for (int k = 0; k < NUM_WT; k++) begin
      int i;
      i = (start + k) % NUM_WT;
      if (!live[i]) return i;
    end
    return -1;
  endfunction

  function automatic void drive_append(int s, int i, int cls);
    s_app_valid = 1;
    s_app_stream = s[`TCB_STREAM_W-1:0];
    s_app_idx = i[IDX_W-1:0];
    s_app_class = cls[`TCB_CLASS_W-1:0];
    app_fire = 1;
    app_c = cls;
    app_s = s;
    app_i = i;
  endfunction

  function automatic void drive_ctx(int s, int base, int lg);
    s_ctx_wr_valid = 1;
    s_ctx_wr_stream = s[`TCB_STREAM_W-1:0];
    s_ctx_wr_base = base[POOL_W-1:0];
    s_ctx_wr_size_log2 = lg[SIZE_W-1:0];
    ctx_fire = 1;
  endfunction

  // Streams with an unpassed latency-class entry
  function automatic void update_urgency();
    model_urgent = 0;
    begin
      /*verilator unroll_disable*/
      for (int s = 0; s < NUM_STREAMS; s++) begin
        for (int k = 0; k < q_count[s]; k++) if (t_latency[q_at(s, k)]) model_urgent[s] = 1;
      end
    end
  endfunction

  // One refill arbiter against the grant bounds
  function automatic void check_arbiter(int side, logic [NUM_STREAMS-1:0] req,
                                        logic [NUM_STREAMS-1:0] grant);
    logic [NUM_STREAMS-1:0] urgent_req;
    string name;
    name = (side == 0) ? "commit" : "issue";
    urgent_req = req & model_urgent;
    `ORDER_CHECK($countones(grant) == ((req != 0) ? 1 : 0) && (grant & ~req) == 0,
                 $sformatf("%s refill grant %h for requests %h", name, grant, req));
    if (side == 0 && SATURATE && (phase == SAT_RUN) && &req) all_requesting++;

    begin
      /*verilator unroll_disable*/
      for (int s = 0; s < NUM_STREAMS; s++) begin
        logic [NUM_STREAMS-1:0] self;
        self = 0;
        self[s] = 1'b1;

        // Any request
        if (req[s]) begin
          if (urgent_req != 0) arb_urgent_seen[side][s] = 1;
          if (grant[s]) begin
            if (arb_urgent_seen[side][s]) begin
              if (arb_wait[side][s] + 1 > max_any_wait) max_any_wait = arb_wait[side][s] + 1;
              if (!model_urgent[s]) urgent_bulk_grants++;
            end else if (arb_wait[side][s] + 1 > max_plain_wait) begin
              max_plain_wait = arb_wait[side][s] + 1;
            end
            arb_wait[side][s] = 0;
            arb_urgent_seen[side][s] = 0;
          end else begin
            arb_wait[side][s]++;
            if (arb_wait[side][s] == ANY_BOUND)
              fail($sformatf(
                    "%s refill of stream %0d not granted within %0d cycles", name, s, ANY_BOUND));
            if (!arb_urgent_seen[side][s] && arb_wait[side][s] == PLAIN_BOUND)
              fail($sformatf(
                    "%s refill of stream %0d not granted within %0d cycles, none urgent",
                    name,
                    s,
                    PLAIN_BOUND
                    ));
          end
        end else begin
          arb_wait[side][s] = 0;
          arb_urgent_seen[side][s] = 0;
        end

        // Urgent request, with the other urgent requests seen while it waits
        if (urgent_req[s]) begin
          int others;
          urgent_others[side][s] |= urgent_req & ~self;
          others = $countones(urgent_others[side][s]);
          if (grant[s]) begin
            if (others == 0) begin
              urgent_alone_grants++;
              if (&req) contended_alone_grants++;
              if (urgent_wait[side][s] + 1 > max_urgent_alone)
                max_urgent_alone = urgent_wait[side][s] + 1;
            end else if (others == 1) begin
              urgent_pair_grants++;
              if (urgent_wait[side][s] + 1 > max_urgent_pair)
                max_urgent_pair = urgent_wait[side][s] + 1;
            end
            urgent_wait[side][s]   = 0;
            urgent_others[side][s] = 0;
          end else begin
            urgent_wait[side][s]++;
            if (others == 0 && urgent_wait[side][s] == URGENT_ALONE_BOUND)
              fail($sformatf(
                    "urgent %s refill of stream %0d not granted within %0d cycles",
                    name,
                    s,
                    URGENT_ALONE_BOUND
                    ));
            if (others <= 1 && urgent_wait[side][s] == URGENT_PAIR_BOUND)
              fail($sformatf(
                    "urgent %s refill of stream %0d not granted within %0d cycles beside one other",
                    name,
                    s,
                    URGENT_PAIR_BOUND
                    ));
          end
        end else begin
          urgent_wait[side][s]   = 0;
          urgent_others[side][s] = 0;
        end
      end
    end
  endfunction

  // Registered outputs against the model
  function automatic void check_state();
    bit shown_c[NUM_STREAMS];
    bit shown_i[NUM_STREAMS];

    // Urgent streams and the refill arbiters
    update_urgency();
    `ORDER_CHECK(dut.refill_urgent == model_urgent, $sformatf(
                 "urgent streams %h, expected %h", dut.refill_urgent, model_urgent));
    check_arbiter(0, dut.cmt_req, dut.cmt_grant);
    check_arbiter(1, dut.iss_req, dut.iss_grant);

    begin
      /*verilator unroll_disable*/
      for (int s = 0; s < NUM_STREAMS; s++) begin
        shown_c[s] = 0;
        shown_i[s] = 0;
        `ORDER_CHECK(ring_space[s] == (q_count[s] < (1 << ctx_log2[s])), $sformatf(
                     "ring_space[%0d]=%0d, %0d of %0d entries", s, ring_space[s], q_count[s],
                     1 << ctx_log2[s]));
        `ORDER_CHECK(stream_busy[s] == (q_count[s] != 0), $sformatf(
                     "stream_busy[%0d]=%0d", s, stream_busy[s]));
        // Pointers count appends and passes since the last restart, modulo 512
        `ORDER_CHECK(
            int'(alloc_ptr_bus[s*`TCB_RING_PTR_W+:`TCB_RING_PTR_W]) == alloc_count[s] % 512 &&
                int'(commit_ptr_bus[s*`TCB_RING_PTR_W+:`TCB_RING_PTR_W]) == commit_count[s] % 512,
            $sformatf("stream %0d pointers %0d/%0d, expected %0d/%0d", s,
                      alloc_ptr_bus[s*`TCB_RING_PTR_W+:`TCB_RING_PTR_W],
                      commit_ptr_bus[s*`TCB_RING_PTR_W+:`TCB_RING_PTR_W], alloc_count[s] % 512,
                      commit_count[s] % 512));
      end
    end

    for (int i = 0; i < NUM_WT; i++) begin
      if (oldest_vec[i]) begin
        int s;
        s = t_stream[i];
        `ORDER_CHECK(live[i] && !fenced[i] && q_count[s] > 0 && q_at(s, 0) == i && !shown_c[s],
                     $sformatf("oldest_vec[%0d] but stream %0d head is %0d", i, s,
                               q_count[s] ? q_at(s, 0) : -1));
        shown_c[s] = 1;
      end
      if (issue_vec[i]) begin
        int s;
        s = t_stream[i];
        `ORDER_CHECK(live[i] && !fenced[i] && issued[s] < q_count[s] && q_at(s, issued[s]) == i &&
                         !shown_i[s] && (!ordered_mode[s] || issued[s] == 0),
                     $sformatf("issue_vec[%0d] but stream %0d issue entry is %0d", i, s,
                               issued[s] < q_count[s] ? q_at(s, issued[s]) : -1));
        shown_i[s] = 1;
      end
    end

    // An entry appended to an empty stream is at both heads after the latency
    for (int i = 0; i < NUM_WT; i++) begin
      if (fresh_cmt[i] && cycle - app_cycle[i] >= HEAD_LATENCY) begin
        `ORDER_CHECK(oldest_vec[i], $sformatf(
                     "tracker %0d not oldest %0d cycle(s) after its append", i,
                     cycle - app_cycle[i]));
        fresh_cmt[i] = 0;
        fresh_cmt_checked++;
      end
      if (fresh_iss[i] && cycle - app_cycle[i] >= HEAD_LATENCY) begin
        `ORDER_CHECK(issue_vec[i], $sformatf(
                     "tracker %0d not at issue %0d cycle(s) after its append", i,
                     cycle - app_cycle[i]));
        fresh_iss[i] = 0;
        fresh_iss_checked++;
      end
    end

    // Heads must show within one arbiter round, or four while a stream is urgent
    begin
      /*verilator unroll_disable*/
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (q_count[s] > 0 && !shown_c[s]) begin
          cmt_wait[s]++;
          if (model_urgent != 0) cmt_urgent_seen[s] = 1;
        end else begin
          cmt_wait[s] = 0;
          cmt_urgent_seen[s] = 0;
        end
        if (issued[s] < q_count[s] && (!ordered_mode[s] || issued[s] == 0) && !shown_i[s]) begin
          iss_wait[s]++;
          if (model_urgent != 0) iss_urgent_seen[s] = 1;
        end else begin
          iss_wait[s] = 0;
          iss_urgent_seen[s] = 0;
        end
        if (cmt_wait[s] > max_cmt_wait) max_cmt_wait = cmt_wait[s];
        if (iss_wait[s] > max_iss_wait) max_iss_wait = iss_wait[s];
        if (cmt_urgent_seen[s] && cmt_wait[s] > HEAD_BOUND) head_urgent_waits++;
        if ((!cmt_urgent_seen[s] && cmt_wait[s] == HEAD_BOUND) || cmt_wait[s] == URGENT_HEAD_BOUND)
          fail($sformatf("stream %0d commit head missing", s));
        if ((!iss_urgent_seen[s] && iss_wait[s] == HEAD_BOUND) || iss_wait[s] == URGENT_HEAD_BOUND)
          fail($sformatf("stream %0d issue head missing", s));
      end
    end
  endfunction

  // Tracker stand-in: pass and issue advance
  function automatic void drive_trackers();
    for (int i = 0; i < NUM_WT; i++) begin
      pass_vec[i] = 0;
      issue_adv_vec[i] = 0;
      if (live[i] && !fenced[i]) begin
        if (!passable[i]) begin
          if (draining) passable[i] = 1;
          else if (in_order[i]) passable[i] = oldest_vec[i] && coin(p_in_order);
          else passable[i] = coin(p_early);
        end
        pass_vec[i] = passable[i];
        if (issue_vec[i]) issue_adv_vec[i] = draining || coin(p_adv);
      end else if (live[i]) begin
        pass_vec[i] = 1;
      end else begin
        pass_vec[i] = coin(p_noise);
      end

      // Advances for trackers not at an offered issue head are ignored
      if (!issue_vec[i] && coin(p_noise / 4)) issue_adv_vec[i] = 1;
    end
  endfunction

  function automatic int random_class();
    return coin(p_latency) ? LATENCY_CLASS : $urandom_range(LATENCY_CLASS - 1, 0);
  endfunction

  function automatic void clear_inputs();
    s_app_valid = 0;
    s_app_stream = 0;
    s_app_idx = 0;
    s_app_class = 0;
    s_ctx_wr_valid = 0;
    s_ctx_wr_stream = 0;
    s_ctx_wr_base = 0;
    s_ctx_wr_size_log2 = 0;
    pass_vec = 0;
    issue_adv_vec = 0;
    app_fire = 0;
    ctx_fire = 0;
  endfunction

  // Model update at the clock edge
  function automatic void update_model();
    int pops[NUM_STREAMS];
    int advs[NUM_STREAMS];
    if (!rst_n) begin
      model_reset();
      return;
    end
    begin
      /*verilator unroll_disable*/
      for (int s = 0; s < NUM_STREAMS; s++) begin
        pops[s] = 0;
        advs[s] = 0;
      end
    end

    // Free trackers whose fence was seen
    for (int i = 0; i < NUM_WT; i++) begin
      if (live[i] && fenced[i]) begin
        if (free_delay[i] == 0) live[i] = 0;
        else free_delay[i]--;
      end
    end

    for (int i = 0; i < NUM_WT; i++) begin
      if (fence_vec[i]) begin
        int s;
        s = t_stream[i];
        `ORDER_CHECK(live[i] && !fenced[i] && q_count[s] > 0 && q_at(s, 0) == i, $sformatf(
                     "fence for tracker %0d out of order", i));
        fenced[i] = 1;
        free_delay[i] = zero_delay ? 0 : $urandom_range(3, 0);
        pops[s]++;
        fences++;
        if (phase == TP_DRAIN || phase == TP_STREAM) begin
          if (tp_first < 0) tp_first = cycle;
          tp_last = cycle;
          tp_count++;
          if (phase == TP_STREAM && phase_cycles >= 1000) tp_window_fences++;
        end
      end
      if (issue_vec[i] && issue_adv_vec[i]) begin
        advs[t_stream[i]]++;
        if (phase == TP_ISSUE) begin
          if (tp_first < 0) tp_first = cycle;
          tp_last = cycle;
          tp_count++;
        end
      end
    end

    // Pop passed heads; the issue position follows the commit pointer
    begin
      /*verilator unroll_disable*/
      for (int s = 0; s < NUM_STREAMS; s++) begin
        `ORDER_CHECK(pops[s] <= 1 && advs[s] <= 1, $sformatf("stream %0d moved twice", s));
        q_head[s] = (q_head[s] + pops[s]) % MAXQ;
        q_count[s] -= pops[s];
        commit_count[s] += pops[s];
        issued[s] = issued[s] + advs[s] - pops[s];
        if (issued[s] < 0) issued[s] = 0;
      end
    end

    if (app_fire) begin
      app_cycle[app_i] = cycle;
      fresh_cmt[app_i] = q_count[app_s] == 0;
      fresh_iss[app_i] = q_count[app_s] == 0;
      q[app_s][(q_head[app_s]+q_count[app_s])%MAXQ] = app_i;
      q_count[app_s]++;
      alloc_count[app_s]++;
      live[app_i] = 1;
      t_latency[app_i] = app_c == LATENCY_CLASS;
      t_stream[app_i] = app_s;
      passable[app_i] = 0;
      fenced[app_i] = 0;
      in_order[app_i] = coin(500);
    end

    if (ctx_fire) begin
      if (ctx_expect_ignored) begin
        ignored_writes++;
      end else begin
        int s;
        int lg;
        s = s_ctx_wr_stream;
        lg = s_ctx_wr_size_log2;
        ctx_base[s] = s_ctx_wr_base;
        ctx_log2[s] = (lg > MAX_LOG2) ? MAX_LOG2 : lg;
        if (alloc_count[s] % 512 != 0) ptr_restarts++;
        alloc_count[s] = 0;
        commit_count[s] = 0;
        applied_writes++;
        if (pend_count > 0 && pend_stream[0] == s && phase == RECONFIG) begin
          for (int k = 1; k < pend_count; k++) begin
            pend_stream[k-1] = pend_stream[k];
            pend_base[k-1]   = pend_base[k];
            pend_log2[k-1]   = pend_log2[k];
          end
          pend_count--;
        end
      end
    end
    since_reset++;
  endfunction

  // Choose the inputs of one cycle
  function automatic void choose_inputs();
    clear_inputs();

    // Run the tracker stand-in from one call site, because each call is expanded in place
    if (phase inside {TRAFFIC, RECONFIG, TP_DRAIN, TP_STREAM, SAT_RUN, SAT_DONE}) begin
      if (phase != TRAFFIC) draining = 1;
      drive_trackers();
    end

    case (phase)
      TRAFFIC: begin
        // Traffic in the first cycle after reset
        if (coin(p_app) || since_reset == 0) begin
          int s;
          int i;
          s = pick_stream();
          i = pick_tracker();
          if (s >= 0 && i >= 0) drive_append(s, i, random_class());
        end

        // Context writes during traffic; one that would apply rewrites
        // the same context so the layout stays whole
        if (coin(p_ctx)) begin
          int s;
          s = $urandom_range(NUM_STREAMS - 1, 0);
          if (!model_idle() || app_fire) drive_ctx(s, $urandom, $urandom_range(15, 0));
          else drive_ctx(s, ctx_base[s], ctx_log2[s]);
        end
      end

      RESET: begin
        // Inputs are noise while in reset
        s_app_valid = coin(500);
        s_app_stream = $urandom;
        s_app_idx = $urandom;
        s_app_class = $urandom;
        pass_vec = {NUM_WT{1'b1}};
        s_ctx_wr_valid = coin(200);
        s_ctx_wr_stream = $urandom;
        s_ctx_wr_base = $urandom;
        s_ctx_wr_size_log2 = $urandom;
      end

      RECONFIG: begin
        if (pend_count > 0 && model_idle()) begin
          int s;
          int lg;
          s  = pend_stream[0];
          lg = pend_log2[0];

          // Exercise the size clamp on a ring of the largest size
          if (lg == MAX_LOG2 && coin(500)) lg = $urandom_range(15, MAX_LOG2);
          drive_ctx(s, pend_base[0], lg);

          // One write per layout meets an append in the same cycle
          if (!inject_done && coin(50)) begin
            int a;
            int i;
            a = $urandom_range(NUM_STREAMS - 1, 0);
            i = pick_tracker();
            if (i >= 0) drive_append(a, i, random_class());
            inject_done = 1;
          end
        end
      end

      TP_FILL: begin
        zero_delay = 1;
        for (int i = 0; i < NUM_WT; i++) if (!live[i]) pass_vec[i] = coin(300);
        if (q_count[0] < (1 << ctx_log2[0])) begin
          int i;
          i = pick_tracker();
          if (i >= 0) drive_append(0, i, random_class());
        end
      end

      TP_ISSUE: begin
        issue_adv_vec = issue_vec;
      end

      TP_STREAM: begin
        if (q_count[0] < (1 << ctx_log2[0])) begin
          int i;
          i = pick_tracker();
          if (i >= 0) drive_append(0, i, random_class());
        end
      end

      SAT_FILL: begin
        // Fill every ring in turn with nothing passing
        for (int i = 0; i < NUM_WT; i++) if (!live[i]) pass_vec[i] = coin(300);
        /*verilator unroll_disable*/
        for (int k = 0; k < NUM_STREAMS; k++) begin
          int s;
          s = (sat_next + k) % NUM_STREAMS;
          if (!app_fire && q_count[s] < (1 << ctx_log2[s])) begin
            int i;
            i = pick_tracker();
            if (i >= 0) drive_append(s, i, sat_class(s));
            sat_next = s + 1;
          end
        end
      end

      SAT_RUN: begin
        // Pass and issue every head, and append to urgent streams first
        int s;
        s = -1;
        begin
          /*verilator unroll_disable*/
          for (int k = 0; k < NUM_STREAMS && s < 0; k++) begin
            int u;
            u = (sat_next + k) % NUM_STREAMS;
            if (sat_urgent[u] && q_count[u] < (1 << ctx_log2[u])) s = u;
          end
        end
        if (s < 0) begin
          // Then to the emptiest other ring, so none runs dry
          int start;
          start = $urandom_range(NUM_STREAMS - 1, 0);
          /*verilator unroll_disable*/
          for (int k = 0; k < NUM_STREAMS; k++) begin
            int b;
            b = (start + k) % NUM_STREAMS;
            if (q_count[b] < (1 << ctx_log2[b]) && (s < 0 || q_count[b] < q_count[s])) s = b;
          end
        end
        if (s >= 0) begin
          int i;
          i = pick_tracker();
          if (i >= 0) begin
            drive_append(s, i, sat_class(s));
            sat_next = s + 1;
          end
        end
      end

      default: ;
    endcase
  endfunction

  function automatic int sat_class(int s);
    return sat_urgent[s] ? LATENCY_CLASS : $urandom_range(LATENCY_CLASS - 1, 0);
  endfunction

  // Urgent streams of each saturation run: one, two, then a quarter of them
  function automatic void sat_choose(int run);
    sat_urgent = 0;
    if (run == 0) begin
      sat_urgent[NUM_STREAMS/2-1] = 1;
    end else if (run == 1) begin
      sat_urgent[NUM_STREAMS/2-1] = 1;
      sat_urgent[NUM_STREAMS-1]   = 1;
    end else begin
      /*verilator unroll_disable*/
      for (int k = 0; k < NUM_STREAMS / 4; k++) sat_urgent[$urandom_range(NUM_STREAMS-1, 0)] = 1;
    end
  endfunction

  // Sweep the context read-back after a reset
  function automatic void choose_ctx_read();
    if (since_reset < NUM_STREAMS) ctx_rd_stream = since_reset[`TCB_STREAM_W-1:0];
    else ctx_rd_stream = $urandom_range(NUM_STREAMS - 1, 0);
    ctx_expect_ignored = !model_idle() || app_fire;
  endfunction

  // Outputs that follow the inputs of this cycle
  function automatic void check_outputs();
    `ORDER_CHECK(fence_vec == (oldest_vec & pass_vec), "fence_vec differs from oldest and pass");
    `ORDER_CHECK(s_ctx_wr_ignored == (ctx_fire && ctx_expect_ignored), $sformatf(
                 "s_ctx_wr_ignored=%0d, expected %0d", s_ctx_wr_ignored,
                 ctx_fire && ctx_expect_ignored));
    `ORDER_CHECK(ctx_rd_base == ctx_base[ctx_rd_stream] &&
                     ctx_rd_size_log2 == ctx_log2[ctx_rd_stream],
                 $sformatf("context %0d reads %0d/%0d, expected %0d/%0d", ctx_rd_stream,
                           ctx_rd_base, ctx_rd_size_log2, ctx_base[ctx_rd_stream],
                           ctx_log2[ctx_rd_stream]));
  endfunction

  // Phase sequencing at the end of a cycle
  function automatic void next_phase();
    phase_cycles++;
    case (phase)
      TRAFFIC: begin
        if (phase_cycles == reset_at) begin
          phase = RESET;
          reset_len = $urandom_range(3, 1);
          phase_cycles = 0;
        end else if (phase_cycles >= 2000) begin
          phase_cycles = 0;
          traffic_runs++;
          if (traffic_runs % 3 == 0 || coin(200)) begin
            new_layout(-1, -1);
            phase = RECONFIG;
            after_reconfig = TRAFFIC;
          end else begin
            new_knobs();
          end
        end
      end
      RESET: begin
        if (phase_cycles >= reset_len) begin
          phase = TRAFFIC;
          phase_cycles = 0;
          resets++;
          new_knobs();
        end
      end
      RECONFIG: begin
        if (pend_count == 0 && model_idle()) begin
          phase = after_reconfig;
          phase_cycles = 0;
          tp_first = -1;
          tp_count = 0;
          new_knobs();
          if (phase == TP_FILL) begin
            p_noise = 300;
            /*verilator unroll_disable*/
            for (int s = 0; s < NUM_STREAMS; s++) ordered_mode[s] = 0;
          end
        end else if (phase_cycles == DRAIN_BOUND) begin
          fail("rings did not drain for a new layout");
        end
      end
      TP_FILL: begin
        if (q_count[0] == (1 << ctx_log2[0]) || free_trackers() == 0) begin
          tp_entries = q_count[0];
          phase = TP_ISSUE;
          phase_cycles = 0;
        end
      end
      TP_ISSUE: begin
        if (issued[0] == q_count[0] && phase_cycles > 2) begin
          $display("measure: order[%s] issue pointer, %0d entries advanced in %0d cycles", NAME,
                   tp_count, tp_last - tp_first + 1);
          `ORDER_CHECK(
              tp_count == tp_entries && tp_last - tp_first + 1 == tp_entries, $sformatf(
              "issue advance not one per cycle: %0d in %0d cycles", tp_count, tp_last - tp_first + 1
              ));
          phase = TP_DRAIN;
          phase_cycles = 0;
          tp_first = -1;
          tp_count = 0;
        end
      end
      TP_DRAIN: begin
        if (q_count[0] == 0 && phase_cycles > 2) begin
          $display("measure: order[%s] commit pointer, %0d queued entries passed in %0d cycles",
                   NAME, tp_count, tp_last - tp_first + 1);
          `ORDER_CHECK(tp_count == tp_entries && tp_last - tp_first + 1 == tp_entries, $sformatf(
                       "pass not one per cycle: %0d in %0d cycles", tp_count,
                       tp_last - tp_first + 1));
          phase = TP_STREAM;
          phase_cycles = 0;
          tp_window_fences = 0;
        end
      end
      TP_STREAM: begin
        if (phase_cycles == 2000) begin
          $display("measure: order[%s] streaming, %0d entries passed in 1000 cycles", NAME,
                   tp_window_fences);
          `ORDER_CHECK(tp_window_fences == 1000, $sformatf(
                       "streaming rate %0d per 1000 cycles", tp_window_fences));
          phase = TRAFFIC;
          phase_cycles = 0;
          new_knobs();
        end
      end
      SAT_FILL: begin
        bit full;
        full = 1;
        begin
          /*verilator unroll_disable*/
          for (int s = 0; s < NUM_STREAMS; s++) if (q_count[s] < (1 << ctx_log2[s])) full = 0;
        end
        if (full) begin
          $display("order[%s]: every ring full after %0d cycles, saturation run 0", NAME,
                   phase_cycles);
          phase = SAT_RUN;
          phase_cycles = 0;
        end else if (phase_cycles == DRAIN_BOUND) begin
          fail("rings did not fill for the saturation runs");
        end
      end
      SAT_RUN: begin
        if (phase_cycles == SAT_RUN_CYCLES) begin
          sat_run++;
          phase_cycles = 0;
          if (sat_run == SAT_RUNS) begin
            phase = SAT_DONE;
          end else begin
            sat_choose(sat_run);
            $display("order[%s]: saturation run %0d, all requesting %0d so far, %0d urgent streams",
                     NAME, sat_run, all_requesting, $countones(sat_urgent));
          end
        end
      end
      default: ;
    endcase
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    done = 0;
    cycle = 0;
    fences = 0;
    resets = 0;
    layouts = 0;
    traffic_runs = 0;
    ignored_writes = 0;
    applied_writes = 0;
    fresh_cmt_checked = 0;
    fresh_iss_checked = 0;
    max_cmt_wait = 0;
    max_iss_wait = 0;
    max_urgent_alone = 0;
    max_urgent_pair = 0;
    max_any_wait = 0;
    max_plain_wait = 0;
    urgent_alone_grants = 0;
    urgent_pair_grants = 0;
    contended_alone_grants = 0;
    all_requesting = 0;
    urgent_bulk_grants = 0;
    head_urgent_waits = 0;
    sat_run = 0;
    sat_next = 0;
    sat_urgent = 0;
    if (SATURATE) sat_choose(0);
    ordered_mode = 0;
    ctx_rd_stream = 0;
    clear_inputs();
    new_knobs();
    rst_n = 0;
    repeat (3) @(posedge clk);
    model_reset();

    // Start with the throughput runs on a large ring for stream 0, or fill
    // the reset layout for the saturation runs
    if (SATURATE) begin
      phase = SAT_FILL;
    end else begin
      new_layout(0, MAX_LOG2);
      phase = RECONFIG;
      after_reconfig = TP_FILL;
    end
    phase_cycles = 0;

    while (cycle < CYCLES) begin
      @(negedge clk);
      rst_n = (phase != RESET);
      if (phase == TRAFFIC) begin
        /*verilator unroll_disable*/
        for (int s = 0; s < NUM_STREAMS; s++)
        if (coin(p_ordered)) ordered_mode[s] = !ordered_mode[s];
      end
      #1;

      if (rst_n) check_state();
      else `ORDER_CHECK(ring_space == 0, "ring_space raised in reset");

      choose_inputs();
      choose_ctx_read();

      // Check the outputs that follow the inputs at the rising edge, ahead of the model
      // update. Nothing changes them once the inputs are driven, and a time step of
      // their own had the whole design evaluated once more in every cycle.
      @(posedge clk);
      if (rst_n) check_outputs();
      update_model();
      next_phase();
      cycle++;
      if (cycle % 10000 == 0)
        $display(
            "order[%s]: cycle %0d, %0d fences, %0d resets, %0d layouts, %0d/%0d contexts ignored/applied, %0d failed",
            NAME,
            cycle,
            fences,
            resets,
            layouts,
            ignored_writes,
            applied_writes,
            failed
        );
    end

    $display("measure: order[%s] longest head wait %0d (commit), %0d (issue) cycles", NAME,
             max_cmt_wait, max_iss_wait);
    $display(
        "measure: order[%s] %0d commit and %0d issue heads checked %0d cycle(s) after an append to an empty stream",
        NAME, fresh_cmt_checked, fresh_iss_checked, HEAD_LATENCY);
    $display(
        "measure: order[%s] urgent refill granted within %0d cycles alone (%0d grants, %0d with every stream requesting), %0d beside one other (%0d grants)",
        NAME, max_urgent_alone, urgent_alone_grants, contended_alone_grants, max_urgent_pair,
        urgent_pair_grants);
    $display(
        "measure: order[%s] any refill granted within %0d cycles while a stream was urgent (%0d grants to streams not urgent), %0d otherwise",
        NAME, max_any_wait, urgent_bulk_grants, max_plain_wait);
    `ORDER_CHECK(fresh_cmt_checked > 0 && fresh_iss_checked > 0,
                 "no append to an empty stream checked");
    if (URGENT_SEEN)
      `ORDER_CHECK(
          urgent_alone_grants > 0 && urgent_pair_grants > 0 && urgent_bulk_grants > 0,
          "no urgent refill, pair of urgent refills or refill beside an urgent one checked");
    if (SATURATE) begin
      $display("measure: order[%s] every stream requesting a commit refill in %0d of %0d cycles",
               NAME, all_requesting, SAT_RUNS * SAT_RUN_CYCLES);
      `ORDER_CHECK(all_requesting >= SAT_RUNS * SAT_RUN_CYCLES / 2,
                   "the saturation runs did not keep every stream requesting");
      `ORDER_CHECK(contended_alone_grants >= 100,
                   "too few urgent refills granted with every stream requesting");
      `ORDER_CHECK(head_urgent_waits > 0,
                   "no head waited past one round beside an urgent stream");
    end else begin
      `ORDER_CHECK(resets > 0 && layouts > 1 && ignored_writes > 0,
                   "stimulus missed resets or layouts");
      $display("order[%s]: %0d context writes restarted pointers away from zero", NAME,
               ptr_restarts);
      `ORDER_CHECK(ptr_restarts > 0, "no context write restarted a pointer away from zero");
    end

    // Idle inputs while the other build finishes
    @(negedge clk);
    clear_inputs();
    done = 1;
  end

endmodule

module tb_order;

  logic clk = 0;
  int   full_passed;
  int   full_failed;
  logic full_done;
  int   small_passed;
  int   small_failed;
  logic small_done;
  int   sat_passed;
  int   sat_failed;
  logic sat_done;
  int   cycles;

  always #5 clk = ~clk;

  tb_order_env #(
      .NUM_WT(128),
      .NUM_STREAMS(64),
      .RING_ENTRIES(512),
      .CYCLES(60000),
      .NAME("128x64")
  ) u_full (
      .clk(clk),
      .passed(full_passed),
      .failed(full_failed),
      .done(full_done)
  );

  // Formal-sized build: the reset layout shares a small pool. Four trackers
  // seldom fill a ring past its head registers, so refills are rare and the
  // urgent grant counts are only reported.
  tb_order_env #(
      .NUM_WT(4),
      .NUM_STREAMS(2),
      .RING_ENTRIES(8),
      .CYCLES(20000),
      .URGENT_SEEN(0),
      .NAME("4x2")
  ) u_small (
      .clk(clk),
      .passed(small_passed),
      .failed(small_failed),
      .done(small_done)
  );

  // Every stream refilling at once needs four entries per stream, so this
  // build has 512 trackers for the 512 ring entries
  tb_order_env #(
      .NUM_WT(512),
      .NUM_STREAMS(64),
      .RING_ENTRIES(512),
      .CYCLES(6000),
      .SATURATE(1),
      .NAME("512x64 saturated")
  ) u_sat (
      .clk(clk),
      .passed(sat_passed),
      .failed(sat_failed),
      .done(sat_done)
  );

  // Wait for a clock edge first, because done holds a random value until
  // the environments clear it at time zero
  initial begin
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles > 200000) begin
        $display("order: watchdog expired at cycle %0d", cycles);
        $display("order: %0d passed, %0d failed", full_passed + small_passed + sat_passed,
                 full_failed + small_failed + sat_failed + 1);
        $fatal(1);
      end
    end while (!(full_done && small_done && sat_done));
    $display("order: %0d passed, %0d failed", full_passed + small_passed + sat_passed,
             full_failed + small_failed + sat_failed);
    if (full_failed + small_failed + sat_failed != 0 || full_passed == 0 || small_passed == 0 ||
        sat_passed == 0)
      $fatal(1);
    $finish;
  end

endmodule

`undef ORDER_CHECK
