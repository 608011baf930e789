// Read tracker unit testbench

`include "tcb_defines.vh"

module tb_rd_tracker #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128
);

  localparam RT_IDX_W = $clog2(NUM_RT);
  localparam WT_IDX_W = $clog2(NUM_WT);
  localparam CNT_W = $clog2(NUM_RT + 1);
  localparam int STREAMS_USED = 4;
  localparam int HOT_LINES = 4;
  localparam int LINES = 40;
  localparam int CYCLES = (NUM_RT >= 32) ? 24000 : 16000;
  localparam int PHASE_CYCLES = 1000;
  localparam int PROGRESS_CYCLES = 4000;
  localparam int RESET_AT = CYCLES / 2 + 17;
  localparam int DRAIN_BOUND = 8000;
  localparam int DIRECTED_BOUND = 400;
  localparam int LIVE_BOUND = 4;
  localparam int SNOOP_QUIET = 8;
  localparam int MAX_OPS = 100000;
  localparam int MAX_REPORTS = 30;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  localparam [41:0] LINE_BASE = 42'h2_5a00;

  // Answers the fabric model gives to an acquire
  typedef enum int {
    ANS_OK,
    ANS_ERR_DATA,
    ANS_ERR_RSP,
    ANS_TMO
  } answer_t;

  typedef enum int {
    EV_DAT,
    EV_RSP,
    EV_TMO
  } ev_kind_t;

  typedef struct {
    longint when;
    ev_kind_t kind;
    int op;
    bit err;
  } ev_t;

  // Chain element, a read op or a write op of the model
  typedef struct {
    bit rd;
    int op;
  } link_t;

  // Read line op as the specification describes it
  typedef struct {
    int idx;
    int stream;
    int cls;
    bit nosnoop;
    int id;
    int line;
    int beats;
    bit first;
    bit last;
    int next_op;
    longint alloc_at;
    longint link_at;
    link_t pred;
    bit has_pred;
    link_t succ;
    bit has_succ;
    longint succ_link_at;
    int older_wop;
    bit fenced;
    int fence_wop;
    longint open_at;
    int own;
    longint data_at;
    longint land_at;
    int version;
    longint ans_at;
    longint head_at;
    longint elig_since;
    int fail_bound;
    int acqs;
    bit lin;
    bit failed;
    longint fail_at;
    bit quar;
    bit timed_out;
    bit doomed;
    longint doom_at;
    bit doom_walker;
    bit ce;
    bit snp_exit;
    longint snp_at;
    longint acq_at;
    bit left;
    longint left_at;
    bit done;
    longint done_at;
    bit freed;
    int plan;
    int late_plan;
  } rop_t;

  // Write line op as far as the read side sees it
  typedef struct {
    int widx;
    int stream;
    int line;
    longint alloc_at;
    longint pass_at;
    longint link_at;
    bit has_succ;
    link_t succ;
    longint head_at;
    int hold;
    bit quar;
    bit poisoned;
    bit poison_seen;
    bit poison_sent;
    bit left;
    longint left_at;
    bit in_chain;
    bit allocated;
  } wop_t;

  // Device under test
  logic clk;
  logic rst_n;
  logic s_alloc_valid;
  logic s_alloc_ready;
  logic [RT_IDX_W-1:0] s_alloc_idx;
  logic [`TCB_STREAM_W-1:0] s_alloc_stream;
  logic [`TCB_CLASS_W-1:0] s_alloc_class;
  logic s_alloc_nosnoop;
  logic [`TCB_AXI_ID_W-1:0] s_alloc_id;
  logic [$clog2(NUM_RT)-1:0] s_alloc_rtag;
  logic s_alloc_first;
  logic s_alloc_last;
  logic [`TCB_AXI_LEN_W-1:0] s_alloc_beats;
  logic [`TCB_LINE_ADDR_W-1:0] s_alloc_addr;
  logic s_alloc_rcur;
  logic s_alloc_fence_valid;
  logic [WT_IDX_W-1:0] s_alloc_fence_idx;
  logic [CNT_W-1:0] free_count;
  logic quarantined;
  logic [4*CNT_W-1:0] class_held;
  logic [3:0] class_allow;
  logic [NUM_WT-1:0] fence_vec;
  logic s_rlink_valid;
  logic [RT_IDX_W-1:0] s_rlink_idx;
  logic s_rlink_head;
  logic [WT_IDX_W:0] s_rlink_pred;
  logic s_wlink_valid;
  logic [WT_IDX_W-1:0] s_wlink_idx;
  logic s_wlink_head;
  logic [WT_IDX_W:0] s_wlink_pred;
  logic [NUM_RT-1:0] insert_match_vec;
  logic [NUM_RT-1:0] head_vec;
  logic m_leave_valid;
  logic [RT_IDX_W-1:0] m_leave_idx;
  logic m_poison_valid;
  logic [WT_IDX_W-1:0] m_poison_idx;
  logic s_poison_valid;
  logic [RT_IDX_W-1:0] s_poison_idx;
  logic [NUM_RT-1:0] acq_req_vec;
  logic [NUM_RT-1:0] acq_lat_vec;
  logic [NUM_RT*`TCB_STREAM_W-1:0] acq_stream_bus;
  logic acq_pick_valid;
  logic [RT_IDX_W-1:0] acq_pick_idx;
  logic acq_pick_ready;
  logic m_acq_valid;
  logic m_acq_ready;
  logic [`TCB_ACQ_OP_W-1:0] m_acq_op;
  logic [RT_IDX_W-1:0] m_acq_idx;
  logic [`TCB_LINE_ADDR_W-1:0] m_acq_addr;
  logic m_acq_latency;
  logic m_rel_valid;
  logic m_rel_ready;
  logic [`TCB_REL_OP_W-1:0] m_rel_op;
  logic [RT_IDX_W-1:0] m_rel_idx;
  logic [`TCB_LINE_ADDR_W-1:0] m_rel_addr;
  logic s_rsp0_valid;
  logic [`TCB_RSP_OP_W-1:0] s_rsp0_op;
  logic [RT_IDX_W-1:0] s_rsp0_idx;
  logic s_rsp1_valid;
  logic [`TCB_RSP_OP_W-1:0] s_rsp1_op;
  logic [RT_IDX_W-1:0] s_rsp1_idx;
  logic s_dat_valid;
  logic [RT_IDX_W-1:0] s_dat_idx;
  logic s_dat_err;
  logic s_tmo_valid;
  logic [RT_IDX_W-1:0] s_tmo_idx;
  logic s_fill_done_valid;
  logic [RT_IDX_W-1:0] s_fill_done_idx;
  logic s_snp_valid;
  logic [RT_IDX_W-1:0] s_snp_idx;
  logic [NUM_RT-1:0] ret_ready_vec;
  logic [RT_IDX_W-1:0] ret_idx;
  logic [`TCB_AXI_LEN_W-1:0] ret_beats;
  logic ret_err;
  logic ret_last;
  logic ret_next_valid;
  logic [RT_IDX_W-1:0] ret_next_idx;
  logic s_ret_done_valid;
  logic [RT_IDX_W-1:0] s_ret_done_idx;
  logic m_err_valid;
  logic [`TCB_ERR_TYPE_W-1:0] m_err_type;
  logic [`TCB_STREAM_W-1:0] m_err_stream;
  logic [`TCB_AXI_ID_W-1:0] m_err_id;
  logic [`TCB_LINE_ADDR_W-1:0] m_err_addr;
  logic ev_replay;
  logic idle;

  tcb_rd_tracker #(
      .NUM_RT(NUM_RT),
      .NUM_WT(NUM_WT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_alloc_valid(s_alloc_valid),
      .s_alloc_ready(s_alloc_ready),
      .s_alloc_idx(s_alloc_idx),
      .s_alloc_stream(s_alloc_stream),
      .s_alloc_class(s_alloc_class),
      .s_alloc_nosnoop(s_alloc_nosnoop),
      .s_alloc_id(s_alloc_id),
      .s_alloc_rtag(s_alloc_rtag),
      .s_alloc_first(s_alloc_first),
      .s_alloc_last(s_alloc_last),
      .s_alloc_beats(s_alloc_beats),
      .s_alloc_addr(s_alloc_addr),
      .s_alloc_rcur(s_alloc_rcur),
      .s_alloc_fence_valid(s_alloc_fence_valid),
      .s_alloc_fence_idx(s_alloc_fence_idx),
      .free_count(free_count),
      .quarantined(quarantined),
      .class_held(class_held),
      .class_allow(class_allow),
      .fence_vec(fence_vec),
      .s_rlink_valid(s_rlink_valid),
      .s_rlink_idx(s_rlink_idx),
      .s_rlink_head(s_rlink_head),
      .s_rlink_pred(s_rlink_pred),
      .s_wlink_valid(s_wlink_valid),
      .s_wlink_idx(s_wlink_idx),
      .s_wlink_head(s_wlink_head),
      .s_wlink_pred(s_wlink_pred),
      .insert_match_vec(insert_match_vec),
      .head_vec(head_vec),
      .m_leave_valid(m_leave_valid),
      .m_leave_idx(m_leave_idx),
      .m_poison_valid(m_poison_valid),
      .m_poison_idx(m_poison_idx),
      .s_poison_valid(s_poison_valid),
      .s_poison_idx(s_poison_idx),
      .acq_req_vec(acq_req_vec),
      .acq_lat_vec(acq_lat_vec),
      .acq_stream_bus(acq_stream_bus),
      .acq_pick_valid(acq_pick_valid),
      .acq_pick_idx(acq_pick_idx),
      .acq_pick_ready(acq_pick_ready),
      .m_acq_valid(m_acq_valid),
      .m_acq_ready(m_acq_ready),
      .m_acq_op(m_acq_op),
      .m_acq_idx(m_acq_idx),
      .m_acq_addr(m_acq_addr),
      .m_acq_latency(m_acq_latency),
      .m_rel_valid(m_rel_valid),
      .m_rel_ready(m_rel_ready),
      .m_rel_op(m_rel_op),
      .m_rel_idx(m_rel_idx),
      .m_rel_addr(m_rel_addr),
      .s_rsp0_valid(s_rsp0_valid),
      .s_rsp0_op(s_rsp0_op),
      .s_rsp0_idx(s_rsp0_idx),
      .s_rsp1_valid(s_rsp1_valid),
      .s_rsp1_op(s_rsp1_op),
      .s_rsp1_idx(s_rsp1_idx),
      .s_dat_valid(s_dat_valid),
      .s_dat_idx(s_dat_idx),
      .s_dat_err(s_dat_err),
      .s_tmo_valid(s_tmo_valid),
      .s_tmo_idx(s_tmo_idx),
      .s_fill_done_valid(s_fill_done_valid),
      .s_fill_done_idx(s_fill_done_idx),
      .s_snp_valid(s_snp_valid),
      .s_snp_idx(s_snp_idx),
      .ret_ready_vec(ret_ready_vec),
      .ret_idx(ret_idx),
      .ret_beats(ret_beats),
      .ret_err(ret_err),
      .ret_last(ret_last),
      .ret_next_valid(ret_next_valid),
      .ret_next_idx(ret_next_idx),
      .s_ret_done_valid(s_ret_done_valid),
      .s_ret_done_idx(s_ret_done_idx),
      .m_err_valid(m_err_valid),
      .m_err_type(m_err_type),
      .m_err_stream(m_err_stream),
      .m_err_id(m_err_id),
      .m_err_addr(m_err_addr),
      .ev_replay(ev_replay),
      .idle(idle)
  );

  // Acquire arbiter stand-in, round robin from a moving start in the same cycle
  int pick_start;
  bit pick_enable;

  always_comb begin
    acq_pick_valid = 1'b0;
    acq_pick_idx   = '0;
    for (int n = 0; n < NUM_RT; n++) begin
      int j;
      j = (pick_start + n) % NUM_RT;
      if (!acq_pick_valid && acq_req_vec[j] && pick_enable) begin
        acq_pick_valid = 1'b1;
        acq_pick_idx   = RT_IDX_W'(j);
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Bookkeeping
  int passed;
  int failed;
  int reports;
  longint cycle;
  bit trace = $test$plusargs("trace");
  bit stop_on_fail = $test$plusargs("stop_on_fail");

  function automatic void fail(string what);
    failed++;
    if (reports < MAX_REPORTS) $display("rd_tracker: FAIL cycle %0d: %s", cycle, what);
    reports++;
    if (stop_on_fail) $fatal(1, "rd_tracker: stopped at the first failed check");
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else fail(what);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // Model state
  rop_t rops[];
  int rop_count;
  wop_t wops[];
  int wop_count;
  int trk_op[NUM_RT];
  int slot_ver[NUM_RT];
  int slot_op[NUM_RT];
  link_t chain[LINES][$];
  int stream_w[STREAMS_USED][$];
  int last_wop[STREAMS_USED];
  int wpool[$];
  int widx_op[NUM_WT];
  int pass_q[$];
  longint ver_start[LINES][$];
  int shared_by[LINES];
  ev_t events[$];
  int resolve_q[$];
  bit resolve_rd[$];
  longint resolve_at[$];
  int link_now_r;
  int link_now_w;
  int insert_lines[$];
  int resolve_lines[$];
  logic [NUM_RT-1:0] resolve_match;
  int poison_q[$];
  int err_expect[$];
  int err_expect_type[$];
  longint replay_expect[$];
  int poison_expect[$];

  // Write allocation of the cycle, which the read tracker does not see
  logic walloc_valid;
  logic [WT_IDX_W-1:0] walloc_idx;

  // Ingress stand-in
  int burst_left;
  int burst_stream;
  int burst_cls;
  bit burst_nosnoop;
  int burst_older;
  int burst_id;
  int burst_line;
  bit burst_first;
  int prev_rop;
  bit pending_valid;
  int pending_op;
  int forced_op;
  int forced_wop;
  int forced_pass;
  int forced_snp;

  // R return stand-in
  int ret_op;
  int ret_left;
  longint ret_start;
  bit ret_next_seen;
  int ret_next_seen_idx;

  // Knobs
  bit allow_alloc;
  bit allow_walloc;
  int alloc_pct;
  int walloc_pct;
  int pass_pct;
  int snoop_pct;
  int stray_pct;
  int store_pct;
  int err_pct;
  int tmo_pct;
  int wquar_pct;
  int acq_ready_pct;
  int rel_ready_pct;
  int ret_pct;
  int hot_pct;
  int nosnoop_pct;
  int hold_max;
  bit fence_hold;

  // Counts
  int n_alloc, n_walloc, n_acq, n_ce, n_leave, n_snp, n_drop, n_exit, n_stray, n_ret, n_ret_err;
  int n_tmo, n_late_ok, n_late_err, n_err_rsp, n_err_dat, n_poison_in, n_poison_out, n_doomed;
  int n_fenced, n_bypass, n_nosnoop_wait, n_read_behind_write, n_read_behind_read, n_log;
  int n_replay_seen, n_write_behind_read, n_rcur, n_next_checked, n_quar_held, n_quar_chain;
  int n_younger_open, n_fence_reused;

  // Reset every model to an empty bridge
  task automatic model_reset();
    for (int i = 0; i < NUM_RT; i++) begin
      trk_op[i]   = -1;
      slot_ver[i] = -1;
      slot_op[i]  = -1;
    end
    for (int l = 0; l < LINES; l++) begin
      chain[l].delete();
      shared_by[l] = -1;
    end
    for (int s = 0; s < STREAMS_USED; s++) begin
      stream_w[s].delete();
      last_wop[s] = -1;
    end
    wpool.delete();
    for (int w = 0; w < NUM_WT; w++) begin
      wpool.push_back(w);
      widx_op[w] = -1;
    end
    pass_q.delete();
    events.delete();
    resolve_q.delete();
    resolve_rd.delete();
    resolve_at.delete();
    poison_q.delete();
    err_expect.delete();
    err_expect_type.delete();
    replay_expect.delete();
    poison_expect.delete();
    burst_left = 0;
    prev_rop = -1;
    pending_valid = 0;
    forced_op = -1;
    forced_wop = -1;
    forced_pass = -1;
    forced_snp = -1;
    ret_op = -1;
    link_now_r = -1;
    link_now_w = -1;
    insert_lines.delete();
    resolve_lines.delete();
    resolve_match = '0;
  endtask

  task automatic drive_idle();
    s_alloc_valid <= 0;
    s_alloc_rcur <= 0;
    s_alloc_fence_valid <= 0;
    walloc_valid <= 0;
    fence_vec <= '0;
    s_rlink_valid <= 0;
    s_wlink_valid <= 0;
    insert_match_vec <= '0;
    head_vec <= '0;
    s_poison_valid <= 0;
    m_acq_ready <= 0;
    m_rel_ready <= 0;
    s_rsp0_valid <= 0;
    s_rsp1_valid <= 0;
    s_dat_valid <= 0;
    s_tmo_valid <= 0;
    s_fill_done_valid <= 0;
    s_snp_valid <= 0;
    s_ret_done_valid <= 0;
    ret_idx <= '0;
    class_allow <= '1;
  endtask

  function automatic longint version_end(int line, int v);
    if (v + 1 < ver_start[line].size()) return ver_start[line][v+1];
    return NEVER;
  endfunction

  // Model head of a line as the CAM shows it in this cycle
  function automatic bit model_head(int o);
    int l = rops[o].line;
    if (chain[l].size() == 0) return 0;
    if (!chain[l][0].rd || chain[l][0].op != o) return 0;
    return rops[o].link_at >= 0 && rops[o].link_at < cycle;
  endfunction

  // Spread a chain failure behind a quarantined or failed-by-chain op
  function automatic void doom_read(int r, string why, bit walker);
    if (rops[r].doomed || rops[r].left) return;
    if (walker) rops[r].fail_bound = NUM_RT + 8;
    if (trace) $display("trace %0d: op %0d tracker %0d doomed (%s)", cycle, r, rops[r].idx, why);
    rops[r].doomed = 1;
    rops[r].doom_at = cycle;
    rops[r].doom_walker = walker;
    if (!rops[r].failed) begin
      rops[r].failed  = 1;
      rops[r].fail_at = cycle;
    end
    n_doomed++;
    if (rops[r].has_succ) doom_succ(rops[r].succ);
  endfunction

  function automatic void doom_write(int w);
    if (wops[w].poisoned || wops[w].left) return;
    wops[w].poisoned = 1;
    if (wops[w].has_succ && wops[w].succ.rd) poison_q.push_back(wops[w].succ.op);
  endfunction

  function automatic void doom_succ(link_t s);
    if (s.rd) doom_read(s.op, "behind a failed read", 1);
    else begin
      poison_expect.push_back(s.op);
      doom_write(s.op);
    end
  endfunction

  // Fabric events
  function automatic void schedule(longint when, ev_kind_t kind, int o, bit err);
    ev_t e;
    e.when = when;
    e.kind = kind;
    e.op   = o;
    e.err  = err;
    events.push_back(e);
    rops[o].ans_at = when;
  endfunction

  // Expected visibility of a line op to R
  function automatic bit ret_allowed(int o, longint at);
    if (rops[o].failed) return rops[o].fail_at < at;
    if (rops[o].land_at < 0 || rops[o].open_at < 0) return 0;
    return rops[o].land_at < at && rops[o].open_at < at;
  endfunction

  // Eligible for an acquire request in this cycle
  function automatic bit acq_expected(int o);
    int i = rops[o].idx;
    if (rops[o].failed || rops[o].lin || rops[o].own != 0 || rops[o].land_at >= 0) return 0;
    if (!model_head(o) || rops[o].head_at < 0 || rops[o].head_at > cycle - 2) return 0;
    if (rops[o].data_at >= 0 && rops[o].data_at >= cycle - 2) return 0;
    if (rops[o].nosnoop && (rops[o].open_at < 0 || rops[o].open_at >= cycle - 1)) return 0;
    return i >= 0;
  endfunction

  // Allocation of a read line op by the tracker
  function automatic void on_alloc(int o, int i);
    int s = rops[o].stream;
    int w = rops[o].older_wop;
    int p = trk_op[i];
    if (p >= 0 && !rops[p].freed) begin
      check(
          rops[p].left && rops[p].done && rops[p].left_at < cycle && rops[p].done_at < cycle &&
                rops[p].own == 0 && !rops[p].quar,
          $sformatf("tracker %0d reused while op %0d has not left or returned", i, p));
      rops[p].freed = 1;
    end
    trk_op[i] = o;
    rops[o].idx = i;
    rops[o].alloc_at = cycle;
    n_alloc++;

    // Count reads allocated behind open younger writes, and behind a passed fence whose
    // tracker a younger write holds
    if (stream_w[s].size() > 0 && stream_w[s][$] > w) n_younger_open++;
    if (w >= 0 && wops[w].pass_at >= 0 && widx_op[wops[w].widx] > w) n_fence_reused++;

    // Fence on the youngest write accepted no later than the AR, unless it has passed
    if (w >= 0 && (wops[w].pass_at < 0 || wops[w].pass_at > cycle)) begin
      rops[o].fenced = 1;
      rops[o].fence_wop = w;
      rops[o].open_at = -1;
      n_fenced++;
    end else begin
      rops[o].open_at = cycle;
      if (w >= 0 && wops[w].pass_at == cycle) n_bypass++;
    end

    // Burst link
    if (!rops[o].first) begin
      check(prev_rop >= 0, "non-first line op without a previous read allocation");
      if (prev_rop >= 0) rops[prev_rop].next_op = o;
    end
    prev_rop = o;

    // CAM insert, after a write insert of the same cycle
    chain[rops[o].line].push_back('{rd: 1, op: o});
    resolve_q.push_back(o);
    resolve_rd.push_back(1);
    resolve_at.push_back(cycle + 2);
    if (trace)
      $display(
          "trace %0d: alloc op %0d tracker %0d line %0d stream %0d fence %0d ns %0d",
          cycle,
          o,
          i,
          rops[o].line,
          s,
          rops[o].fenced ? wops[w].widx : -1,
          rops[o].nosnoop
      );
  endfunction

  function automatic int new_rop();
    int o = rop_count++;
    rops[o] = '{default: 0};
    rops[o].idx = -1;
    rops[o].next_op = -1;
    rops[o].link_at = -1;
    rops[o].open_at = -1;
    rops[o].older_wop = -1;
    rops[o].fence_wop = -1;
    rops[o].data_at = -1;
    rops[o].land_at = -1;
    rops[o].version = -1;
    rops[o].ans_at = -1;
    rops[o].fail_at = -1;
    rops[o].left_at = -1;
    rops[o].done_at = -1;
    rops[o].succ_link_at = -1;
    rops[o].head_at = -1;
    rops[o].elig_since = -1;
    rops[o].fail_bound = LIVE_BOUND;
    rops[o].plan = ANS_OK;
    rops[o].late_plan = ANS_OK;
    return o;
  endfunction

  // Next line op from the ingress stand-in
  function automatic int next_line_op();
    int o;
    if (burst_left == 0) begin
      burst_left = chance(60) ? 1 : $urandom_range(4, 2);
      burst_stream = $urandom_range(STREAMS_USED - 1, 0);
      burst_cls = $urandom_range(3, 0);
      burst_nosnoop = chance(nosnoop_pct);
      burst_older = last_wop[burst_stream];
      burst_id = $urandom_range(255, 0);
      burst_line = chance(hot_pct) ? $urandom_range(HOT_LINES - 1, 0) :
          $urandom_range(LINES - 1, HOT_LINES);
      burst_first = 1;
    end
    o = new_rop();
    rops[o].stream = burst_stream;
    rops[o].cls = burst_cls;
    rops[o].nosnoop = burst_nosnoop;
    rops[o].older_wop = burst_older;
    rops[o].id = burst_id;
    rops[o].line = burst_line;
    rops[o].beats = $urandom_range(3, 0);
    rops[o].first = burst_first;
    rops[o].last = (burst_left == 1);
    burst_first = 0;
    burst_left--;
    burst_line = (burst_line + 1) % LINES;
    return o;
  endfunction

  function automatic int new_wop(int stream, int line);
    int w = wop_count++;
    wops[w] = '{default: 0};
    wops[w].stream = stream;
    wops[w].line = line;
    wops[w].pass_at = -1;
    wops[w].link_at = -1;
    wops[w].head_at = -1;
    wops[w].hold = $urandom_range(hold_max, 1);
    wops[w].quar = chance(wquar_pct);
    return w;
  endfunction

  // Plan the answer of an accepted acquire
  function automatic void plan_answer(int o);
    longint due = cycle + $urandom_range(30, 3);
    answer_t a = answer_t'(rops[o].plan);
    bit directed = a != ANS_OK;
    if (a == ANS_OK && !rops[o].nosnoop && rops[o].acqs == 1) begin
      if (chance(err_pct)) a = ANS_ERR_DATA;
      else if (chance(err_pct)) a = ANS_ERR_RSP;
      else if (chance(tmo_pct)) a = ANS_TMO;
    end else if (a == ANS_OK && chance(err_pct / 2 + tmo_pct / 2)) begin
      a = chance(50) ? ANS_ERR_RSP : ANS_TMO;
    end
    rops[o].plan = ANS_OK;
    case (a)
      ANS_OK: schedule(due, EV_DAT, o, 0);
      ANS_ERR_DATA: schedule(due, EV_DAT, o, 1);
      ANS_ERR_RSP: schedule(due, EV_RSP, o, 1);
      default: begin
        schedule(due, EV_TMO, o, 0);
        if (!directed && chance(30)) rops[o].late_plan = ANS_ERR_RSP;
        else if (!directed && chance(20)) rops[o].late_plan = ANS_ERR_DATA;
      end
    endcase
  endfunction

  // One clock of the environment
  function automatic void step();
    int o;
    bit snoop_driven = 0;
    bit [NUM_RT-1:0] next_head;
    logic [NUM_WT-1:0] fv;
    bit quar_must = 0;
    bit quar_may = 0;
    bit quar_chain = 0;

    // Quarantine flag against the model up to the previous cycle. It must be high for a
    // quarantined op or one failed behind a quarantine and still in its chain, where a
    // failure passed on by the walker may come up to its bound late.
    for (int i = 0; i < NUM_RT; i++) begin
      o = trk_op[i];
      if (o >= 0 && rops[o].quar) begin
        quar_must = 1;
        quar_may  = 1;
      end
      if (o >= 0 && rops[o].doomed && !rops[o].left) begin
        quar_may = 1;
        if (!rops[o].doom_walker || rops[o].doom_at <= cycle - rops[o].fail_bound) begin
          quar_must  = 1;
          quar_chain = 1;
        end
      end
    end
    if (quar_must) n_quar_held++;
    if (quar_chain) n_quar_chain++;
    check(quarantined || !quar_must, "quarantine flag low while a tracker is held by a quarantine");
    check(!quarantined || quar_may, "quarantine flag high while no tracker is held by a quarantine");

    // Fence events of this cycle
    foreach (pass_q[k]) begin
      int w = pass_q[k];
      wops[w].pass_at = cycle;
      for (int i = 0; i < NUM_RT; i++) begin
        int r = trk_op[i];
        if (r >= 0 && !rops[r].freed && rops[r].fenced && rops[r].open_at < 0 &&
            rops[r].fence_wop == w)
          rops[r].open_at = cycle;
      end
    end
    pass_q.delete();

    // Write allocation of this cycle, inserted ahead of a read of the same cycle
    if (walloc_valid) begin
      int w = widx_op[walloc_idx];
      wops[w].alloc_at = cycle;
      wops[w].allocated = 1;
      last_wop[wops[w].stream] = w;
      stream_w[wops[w].stream].push_back(w);
      chain[wops[w].line].push_back('{rd: 0, op: w});
      wops[w].in_chain = 1;
      resolve_q.push_back(w);
      resolve_rd.push_back(0);
      resolve_at.push_back(cycle + 2);
      insert_lines.push_back(wops[w].line);
      n_walloc++;
    end

    // Read allocation
    if (s_alloc_valid && s_alloc_ready) begin
      check(pending_valid, "allocation handshake without an offer");
      check(class_allow[s_alloc_class] || s_alloc_rcur, $sformatf(
            "allocation of class %0d that is not allowed", s_alloc_class));
      if (s_alloc_rcur) n_rcur++;
      on_alloc(pending_op, int'(s_alloc_idx));
      insert_lines.push_back(rops[pending_op].line);
      pending_valid = 0;
    end

    // Data written in the previous cycle is in the slot from the fill done on, also for a
    // snoop that decides in this cycle
    if (s_fill_done_valid) begin
      o = trk_op[s_fill_done_idx];
      if (o >= 0 && rops[o].data_at == cycle - 1 && rops[o].own != 1) begin
        if (rops[o].version >= 0 && !rops[o].failed) rops[o].land_at = cycle;
      end
    end

    // Snoop decided in this cycle
    if (s_snp_valid) begin
      int i = int'(s_snp_idx);
      o = trk_op[i];
      n_snp++;
      if (o < 0) begin
        fail($sformatf("snoop to idle tracker %0d", i));
      end else begin
        int l = rops[o].line;
        check(model_head(o), $sformatf("snoop to tracker %0d that is not head", i));
        if (rops[o].own == 2) begin
          bit lin_now = !rops[o].failed && rops[o].land_at >= 0 && rops[o].land_at <= cycle &&
              rops[o].open_at >= 0 && rops[o].open_at <= cycle;
          if (lin_now || rops[o].failed) begin
            rops[o].snp_exit = 1;
            rops[o].snp_at   = cycle;
            if (!rops[o].failed) rops[o].lin = 1;
            n_exit++;
          end else begin
            // Dropped before the fence opened, so the read must ask again
            rops[o].land_at = -1;
            rops[o].data_at = -1;
            replay_expect.push_back(cycle + 1);
            n_drop++;
          end
          rops[o].own  = 0;
          shared_by[l] = -1;
          // The CPU store behind the snoop
          ver_start[l].push_back(cycle);
        end else begin
          n_stray++;
        end
      end
    end

    // Data and responses
    if (s_dat_valid) begin
      o = trk_op[s_dat_idx];
      if (o < 0) begin
        fail("data for an idle tracker");
      end else begin
        int l = rops[o].line;
        check(rops[o].own == 1, $sformatf("data for tracker %0d with no acquire", s_dat_idx));
        rops[o].quar = 0;
        rops[o].data_at = cycle;
        if (s_dat_err) begin
          rops[o].own = 0;
          rops[o].version = -1;
          if (!rops[o].failed) begin
            rops[o].failed  = 1;
            rops[o].fail_at = cycle;
            err_expect.push_back(o);
            err_expect_type.push_back(`TCB_ERR_DATA);
            n_err_dat++;
          end else begin
            n_late_err++;
          end
        end else begin
          if (rops[o].timed_out) n_late_ok++;
          rops[o].own = rops[o].nosnoop ? 0 : 2;
          rops[o].version = rops[o].failed ? -1 : ver_start[l].size() - 1;
          if (!rops[o].nosnoop) shared_by[l] = o;
          slot_ver[rops[o].idx] = ver_start[l].size() - 1;
          slot_op[rops[o].idx]  = o;
        end
        if (ret_op == o && !rops[o].failed) fail("slot written while R reads it");
      end
    end
    if (s_rsp0_valid || s_rsp1_valid) begin
      for (int k = 0; k < 2; k++) begin
        bit v = k ? s_rsp1_valid : s_rsp0_valid;
        int i = k ? int'(s_rsp1_idx) : int'(s_rsp0_idx);
        if (v) begin
          o = trk_op[i];
          if (o < 0 || rops[o].own != 1) begin
            fail($sformatf("Error response for tracker %0d with no acquire", i));
          end else begin
            rops[o].own  = 0;
            rops[o].quar = 0;
            if (!rops[o].failed) begin
              rops[o].failed  = 1;
              rops[o].fail_at = cycle;
              err_expect.push_back(o);
              err_expect_type.push_back(`TCB_ERR_FABRIC);
              n_err_rsp++;
            end else begin
              n_late_err++;
            end
          end
        end
      end
    end
    if (s_tmo_valid) begin
      o = trk_op[s_tmo_idx];
      if (o < 0 || rops[o].own != 1) begin
        fail("timeout for a tracker with no acquire");
      end else begin
        rops[o].quar = 1;
        rops[o].timed_out = 1;
        check(!rops[o].failed, "timeout of a failed op");
        rops[o].failed  = 1;
        rops[o].fail_at = cycle;
        err_expect.push_back(o);
        err_expect_type.push_back(`TCB_ERR_TIMEOUT);
        n_tmo++;
        if (rops[o].has_succ) doom_succ(rops[o].succ);
      end
    end
    if (s_poison_valid) begin
      o = trk_op[s_poison_idx];
      n_poison_in++;
      if (o < 0) fail("chain failure for an idle tracker");
      else doom_read(o, "behind a failed write", 0);
    end

    // Acquire accepted
    if (m_acq_valid && m_acq_ready) begin
      int i = int'(m_acq_idx);
      o = trk_op[i];
      if (trace) $display("trace %0d: acquire op %0d tracker %0d", cycle, o, i);
      if (o < 0) begin
        fail($sformatf("acquire from idle tracker %0d", i));
      end else begin
        int l = rops[o].line;
        check(model_head(o), $sformatf("acquire from tracker %0d that is not head", i));
        check(!rops[o].failed, $sformatf("acquire from failed op %0d", o));
        check(!rops[o].lin, $sformatf("acquire from op %0d after it was linearized", o));
        check(rops[o].own == 0, $sformatf("second acquire in flight from tracker %0d", i));
        check(rops[o].land_at < 0, $sformatf("acquire from tracker %0d that has valid data", i));
        check(shared_by[l] < 0, $sformatf("acquire of line %0d that the bridge holds", l));
        if (rops[o].nosnoop) begin
          check(rops[o].open_at >= 0 && rops[o].open_at <= cycle, $sformatf(
                "ReadNoSnoop of op %0d before its fence opened", o));
          if (rops[o].fenced) n_nosnoop_wait++;
        end
        check(m_acq_op == (rops[o].nosnoop ? `TCB_ACQ_READ_NO_SNOOP : `TCB_ACQ_READ_SHARED),
              "acquire opcode");
        check(m_acq_addr == LINE_BASE + 42'(l), "acquire address");
        check(m_acq_latency == (rops[o].cls == 3), "acquire latency bit");
        rops[o].own = 1;
        rops[o].acqs++;
        rops[o].acq_at = cycle;
        n_acq++;
        plan_answer(o);
      end
    end

    // CleanEvict accepted
    if (m_rel_valid && m_rel_ready) begin
      int i = int'(m_rel_idx);
      o = trk_op[i];
      if (o < 0) begin
        fail($sformatf("release from idle tracker %0d", i));
      end else begin
        int l = rops[o].line;
        check(m_rel_op == `TCB_REL_CLEAN_EVICT, "release opcode");
        check(m_rel_addr == LINE_BASE + 42'(l), "release address");
        // A CleanEvict offered in the snoop's decide cycle still goes out
        check(
            (rops[o].own == 2 && !rops[o].snp_exit) || (rops[o].snp_exit && rops[o].snp_at == cycle),
            $sformatf("CleanEvict from tracker %0d that holds no line", i));
        check(
            rops[o].failed || (rops[o].land_at >= 0 && rops[o].open_at >= 0 &&
                                 rops[o].land_at < cycle && rops[o].open_at < cycle),
            $sformatf("CleanEvict from op %0d before it was linearized", o));
        check(!rops[o].ce, "second CleanEvict");
        if (!rops[o].failed) rops[o].lin = 1;
        rops[o].ce   = 1;
        rops[o].own  = 0;
        shared_by[l] = -1;
        n_ce++;
      end
    end

    // Chain exit
    if (m_leave_valid) begin
      int i = int'(m_leave_idx);
      o = trk_op[i];
      if (o < 0) begin
        fail($sformatf("leave of idle tracker %0d", i));
      end else begin
        int l = rops[o].line;
        check(model_head(o), $sformatf("leave of tracker %0d that is not head", i));
        check(!rops[o].left, "second leave");
        check(rops[o].own == 0 && !rops[o].quar, $sformatf(
              "leave of tracker %0d with a line or request", i));
        check(
            rops[o].failed || rops[o].ce || rops[o].snp_exit ||
                  (rops[o].nosnoop && rops[o].land_at >= 0 && rops[o].land_at < cycle),
            $sformatf("leave of op %0d before CleanEvict or snoop exit", o));
        if ((rops[o].timed_out || rops[o].doomed) && rops[o].has_succ && !rops[o].succ.rd)
          check(wops[rops[o].succ.op].poison_seen, $sformatf(
                "failed op %0d left before the failure to the write linked behind it", o));
        if (chain[l].size() > 0 && chain[l][0].rd && chain[l][0].op == o) chain[l].pop_front();
        rops[o].left = 1;
        rops[o].left_at = cycle;
        n_leave++;
      end
    end

    // Chain failure handed to the write side
    if (m_poison_valid) begin
      int w = widx_op[m_poison_idx];
      int hit = -1;
      foreach (poison_expect[k]) if (poison_expect[k] == w && hit < 0) hit = k;
      check(hit >= 0, $sformatf(
            "chain failure to write tracker %0d that is not expected", m_poison_idx));
      if (hit >= 0) poison_expect.delete(hit);
      if (w >= 0) wops[w].poison_seen = 1;
      n_poison_out++;
    end

    // Error log
    if (m_err_valid) begin
      int hit = -1;
      foreach (err_expect[k]) begin
        int e = err_expect[k];
        if (hit < 0 && err_expect_type[k] == int'(m_err_type) && rops[e].stream == m_err_stream &&
            rops[e].id == m_err_id && LINE_BASE + 42'(rops[e].line) == m_err_addr)
          hit = k;
      end
      check(hit >= 0, $sformatf(
            "error log type %0d stream %0d id %0d not expected", m_err_type, m_err_stream, m_err_id
            ));
      if (hit >= 0) begin
        err_expect.delete(hit);
        err_expect_type.delete(hit);
      end
      n_log++;
    end

    // Replay count, one cycle after the snoop
    begin
      bit want = replay_expect.size() > 0 && replay_expect[0] == cycle;
      check(ev_replay == want, $sformatf("replay event %0d, expected %0d", ev_replay, want));
      if (want) replay_expect.pop_front();
      if (ev_replay) n_replay_seen++;
    end

    // R return stand-in with lookup, beats and done
    if (ret_op >= 0) begin
      o = ret_op;
      if (ret_idx == RT_IDX_W'(rops[o].idx) && cycle > ret_start) begin
        check(ret_beats == 8'(rops[o].beats), "R lookup: beats");
        check(ret_last == rops[o].last, "R lookup: last");
        check(ret_err == rops[o].failed, $sformatf("R lookup: error of op %0d is %0d", o, ret_err));
        if (ret_next_valid) begin
          int n = rops[o].next_op;
          check(n >= 0 && rops[n].alloc_at < cycle && ret_next_idx == RT_IDX_W'(rops[n].idx),
                $sformatf("R lookup: next link of op %0d", o));
          ret_next_seen = 1;
        end
      end
      if (s_ret_done_valid) begin
        int n = rops[o].next_op;
        // The next link shows from the cycle after the next allocation until done
        check(n < 0 || rops[n].alloc_at >= cycle || ret_next_valid, $sformatf(
              "R done: next link of op %0d missing", o));
        if (n >= 0 && ret_next_valid) n_next_checked++;
        if (!rops[o].failed) begin
          int v = slot_ver[rops[o].idx];
          longint floor_at = rops[o].open_at > rops[o].alloc_at ? rops[o].open_at : rops[o].alloc_at;
          check(slot_op[rops[o].idx] == o && v == rops[o].version && v >= 0, $sformatf(
                "R data of op %0d is not its own line data", o));
          check(v >= 0 && version_end(rops[o].line, v) >= floor_at, $sformatf(
                "R data of op %0d line %0d version %0d ended at %0d before its fence opened at %0d",
                o,
                rops[o].line,
                v,
                version_end(
                    rops[o].line, v
                ),
                floor_at
                ));
        end else begin
          n_ret_err++;
        end
        rops[o].done = 1;
        rops[o].done_at = cycle;
        n_ret++;
        ret_op = -1;
      end
    end

    // Link results driven in this cycle. A link in the leave cycle of its predecessor
    // was resolved before the leave, so it still counts as linked behind it.
    if (s_rlink_valid) begin
      o = link_now_r;
      rops[o].link_at = cycle;
      if (rops[o].has_pred) begin
        link_t p = rops[o].pred;
        if (p.rd) begin
          n_read_behind_read++;
          check(!(rops[p.op].left_at == cycle && (rops[p.op].timed_out || rops[p.op].doomed)),
                $sformatf("read op %0d linked behind failed op %0d as it left", o, p.op));
          if (!rops[p.op].left || rops[p.op].left_at == cycle) begin
            rops[p.op].has_succ = 1;
            rops[p.op].succ = '{rd: 1, op: o};
            if (rops[p.op].timed_out || rops[p.op].doomed)
              doom_read(o, "linked behind a failed read", 1);
          end
        end else begin
          n_read_behind_write++;
          if (!wops[p.op].left) begin
            wops[p.op].has_succ = 1;
            wops[p.op].succ = '{rd: 1, op: o};
            if (wops[p.op].quar || wops[p.op].poisoned) poison_q.push_back(o);
          end
        end
      end
    end
    if (s_wlink_valid) begin
      int w = link_now_w;
      wops[w].link_at = cycle;
      if (s_wlink_pred[WT_IDX_W] && !s_wlink_head) begin
        int p = trk_op[s_wlink_pred[RT_IDX_W-1:0]];
        n_write_behind_read++;
        check(!(p >= 0 && rops[p].left_at == cycle && (rops[p].timed_out || rops[p].doomed)),
              $sformatf("write linked behind failed op %0d as it left", p));
        if (p >= 0 && (!rops[p].left || rops[p].left_at == cycle)) begin
          rops[p].has_succ = 1;
          rops[p].succ = '{rd: 0, op: w};
          if (rops[p].timed_out || rops[p].doomed) doom_succ(rops[p].succ);
        end
      end
    end

    // Vector checks against the model
    for (int i = 0; i < NUM_RT; i++) begin
      o = trk_op[i];
      if (o < 0 || rops[o].freed) begin
        check(!ret_ready_vec[i] && !acq_req_vec[i], $sformatf("idle tracker %0d requests", i));
        continue;
      end
      if (ret_ready_vec[i]) begin
        check(!(rops[o].done && rops[o].done_at < cycle) && ret_allowed(o, cycle), $sformatf(
              "tracker %0d op %0d offered to R too early", i, o));
      end else if (!rops[o].done && (rops[o].failed ? rops[o].fail_at <= cycle - rops[o].fail_bound :
                                     ret_allowed(
              o, cycle - LIVE_BOUND + 1
          ))) begin
        fail($sformatf("tracker %0d op %0d not offered to R", i, o));
      end
      if (acq_req_vec[i]) begin
        check(model_head(o
              ) && rops[o].own == 0 && !rops[o].failed && !rops[o].lin &&
                  (!rops[o].nosnoop || (rops[o].open_at >= 0 && rops[o].open_at < cycle)),
              $sformatf("tracker %0d op %0d requests an acquire it may not send", i, o));
        check(
            acq_lat_vec[i] == (rops[o].cls == 3) &&
                  acq_stream_bus[i*`TCB_STREAM_W+:`TCB_STREAM_W] == 6'(rops[o].stream),
            "acquire class and stream export");
      end
      if (acq_expected(o)) begin
        if (rops[o].elig_since < 0) rops[o].elig_since = cycle;
        if (!acq_req_vec[i] && !(m_acq_valid && m_acq_idx == RT_IDX_W'(i)) &&
            rops[o].elig_since <= cycle - 2)
          fail($sformatf("tracker %0d op %0d does not request its acquire", i, o));
      end else begin
        rops[o].elig_since = -1;
      end
    end

    // Held trackers never fall below the model's live ops
    begin
      int live = 0;
      int held_sum = 0;
      for (int i = 0; i < NUM_RT; i++)
      if (trk_op[i] >= 0 && rops[trk_op[i]].alloc_at < cycle - 1 &&
            !(rops[trk_op[i]].left && rops[trk_op[i]].done &&
                                rops[trk_op[i]].done_at < cycle &&
                                rops[trk_op[i]].left_at < cycle - 1))
        live++;
      for (int c = 0; c < 4; c++) held_sum += int'(class_held[c*CNT_W+:CNT_W]);
      check(NUM_RT - int'(free_count) >= live || live == 0, $sformatf(
            "free count %0d with %0d trackers still live", free_count, live));
      check(held_sum == NUM_RT - int'(free_count), "class counts add up to the held trackers");
    end

    // Decide the next cycle
    // Writes leave their chains after their hold time as head
    for (int l = 0; l < LINES; l++) begin
      if (chain[l].size() > 0 && !chain[l][0].rd) begin
        int w = chain[l][0].op;
        if (wops[w].link_at >= 0 && wops[w].link_at <= cycle) begin
          if (wops[w].head_at < 0) wops[w].head_at = cycle;
          if (cycle - wops[w].head_at >= wops[w].hold && (wops[w].poison_sent ||
              !(wops[w].has_succ && (wops[w].quar || wops[w].poisoned) && wops[w].succ.rd)) &&
              !(wops[w].poisoned && !wops[w].poison_seen)) begin
            chain[l].pop_front();
            wops[w].left = 1;
            wops[w].left_at = cycle;
            wops[w].in_chain = 0;
          end
        end
      end
    end

    // Free write trackers that are passed and out of their chain
    for (int w = 0; w < NUM_WT; w++) begin
      int wo = widx_op[w];
      if (wo >= 0 && wops[wo].left && wops[wo].pass_at >= 0 && chance(50)) begin
        widx_op[w] = -1;
        wpool.push_back(w);
      end
    end

    // Link results resolved in this cycle, driven in the next
    s_rlink_valid <= 0;
    s_wlink_valid <= 0;
    while (resolve_at.size() > 0 && resolve_at[0] <= cycle) begin
      int x = resolve_q.pop_front();
      bit rd = resolve_rd.pop_front();
      int l = rd ? rops[x].line : wops[x].line;
      int pos = -1;
      void'(resolve_at.pop_front());
      foreach (chain[l][k]) if (chain[l][k].rd == rd && chain[l][k].op == x) pos = k;
      if (rd) begin
        rops[x].has_pred = pos > 0;
        if (pos > 0) rops[x].pred = chain[l][pos-1];
        link_now_r = x;
        s_rlink_valid <= 1;
        s_rlink_idx   <= RT_IDX_W'(rops[x].idx);
        s_rlink_head  <= !(pos > 0);
        if (pos > 0)
          s_rlink_pred <= chain[l][pos-1].rd ? {1'b1, WT_IDX_W'(rops[chain[l][pos-1].op].idx)} :
              {1'b0, WT_IDX_W'(wops[chain[l][pos-1].op].widx)};
        else s_rlink_pred <= '0;
      end else begin
        link_now_w = x;
        s_wlink_valid <= 1;
        s_wlink_idx   <= WT_IDX_W'(wops[x].widx);
        s_wlink_head  <= !(pos > 0);
        if (pos > 0)
          s_wlink_pred <= chain[l][pos-1].rd ? {1'b1, WT_IDX_W'(rops[chain[l][pos-1].op].idx)} :
              {1'b0, WT_IDX_W'(wops[chain[l][pos-1].op].widx)};
        else s_wlink_pred <= '0;
      end
    end

    // Flag the reads on the line of an insert of two or three cycles before the next cycle,
    // whose link is still due. An insert matches the reads in the CAM table in the cycle
    // after it, which holds the reads inserted three or more cycles before that cycle.
    begin
      logic [NUM_RT-1:0] match_now = '0;
      foreach (resolve_lines[k])
      foreach (chain[resolve_lines[k]][j]) begin
        link_t n = chain[resolve_lines[k]][j];
        if (n.rd && rops[n.op].alloc_at <= cycle - 3) match_now[rops[n.op].idx] = 1;
      end
      insert_match_vec <= match_now | resolve_match;
      resolve_match = match_now;
      resolve_lines = insert_lines;
      insert_lines.delete();
    end

    // Head bits of the next cycle
    next_head = '0;
    for (int l = 0; l < LINES; l++) begin
      if (chain[l].size() > 0 && chain[l][0].rd) begin
        int r = chain[l][0].op;
        if (rops[r].link_at >= 0 && rops[r].link_at <= cycle) begin
          next_head[rops[r].idx] = 1;
          if (rops[r].head_at < 0) rops[r].head_at = cycle + 1;
        end
      end
    end
    head_vec <= next_head;

    // Commit pointer passes, in stream order, at most one per stream
    fv = '0;
    if (forced_pass >= 0) begin
      int w = forced_pass;
      int s = wops[w].stream;
      check(stream_w[s].size() > 0 && stream_w[s][0] == w, "directed pass in stream order");
      void'(stream_w[s].pop_front());
      pass_q.push_back(w);
      fv[wops[w].widx] = 1;
      forced_pass = -1;
    end
    for (int s = 0; s < STREAMS_USED; s++) begin
      if (stream_w[s].size() > 0 && !fence_hold) begin
        int w = stream_w[s][0];
        if (wops[w].alloc_at <= cycle - 2 && chance(pass_pct)) begin
          void'(stream_w[s].pop_front());
          pass_q.push_back(w);
          fv[wops[w].widx] = 1;
        end
      end
    end
    fence_vec <= fv;

    // Write allocation for the next cycle
    walloc_valid <= 0;
    if (forced_wop >= 0) begin
      walloc_valid <= 1;
      walloc_idx   <= WT_IDX_W'(wops[forced_wop].widx);
      forced_wop = -1;
    end else if (allow_walloc && wpool.size() > 0 && chance(walloc_pct)) begin
      int s = $urandom_range(STREAMS_USED - 1, 0);
      int l = chance(
          hot_pct
      ) ? $urandom_range(
          HOT_LINES - 1, 0
      ) : $urandom_range(
          LINES - 1, HOT_LINES
      );
      int k = $urandom_range(wpool.size() - 1, 0);
      int widx = wpool[k];
      int w = new_wop(s, l);
      wpool.delete(k);
      wops[w].widx  = widx;
      widx_op[widx] = w;
      walloc_valid <= 1;
      walloc_idx   <= WT_IDX_W'(widx);
    end

    // Offer a read for the next cycle and keep it until taken
    if (!pending_valid && forced_op >= 0) begin
      pending_op = forced_op;
      pending_valid = 1;
      forced_op = -1;
    end else if (!pending_valid && allow_alloc && chance(alloc_pct)) begin
      pending_op = next_line_op();
      pending_valid = 1;
    end
    s_alloc_valid <= pending_valid;
    if (pending_valid) begin
      o = pending_op;
      s_alloc_stream <= 6'(rops[o].stream);
      s_alloc_class <= 2'(rops[o].cls);
      s_alloc_nosnoop <= rops[o].nosnoop;
      s_alloc_id <= 8'(rops[o].id);
      s_alloc_rtag <= $bits(s_alloc_rtag)'(o);
      s_alloc_first <= rops[o].first;
      s_alloc_last <= rops[o].last;
      s_alloc_beats <= 8'(rops[o].beats);
      s_alloc_addr <= LINE_BASE + 42'(rops[o].line);
      s_alloc_rcur <= !rops[o].first && prev_rop >= 0 && rops[prev_rop].done;
      // Offer the AR's fence until its commit event, and after it the index alone, which
      // a younger write may hold by then
      if (rops[o].older_wop >= 0) begin
        s_alloc_fence_valid <= wops[rops[o].older_wop].pass_at < 0;
        s_alloc_fence_idx   <= WT_IDX_W'(wops[rops[o].older_wop].widx);
      end else begin
        s_alloc_fence_valid <= 0;
        s_alloc_fence_idx   <= WT_IDX_W'($urandom());
      end
    end

    // Drive one data, two responses and one timeout for the next cycle
    s_dat_valid <= 0;
    s_rsp0_valid <= 0;
    s_rsp1_valid <= 0;
    s_tmo_valid <= 0;
    s_fill_done_valid <= 0;
    if (s_dat_valid) begin
      s_fill_done_valid <= 1;
      s_fill_done_idx   <= s_dat_idx;
    end
    begin
      bit dat_used = 0;
      int rsp_used = 0;
      bit tmo_used = 0;
      for (int k = 0; k < events.size(); k++) begin
        ev_t e = events[k];
        bit  take = 0;
        if (e.when > cycle + 1) continue;
        o = e.op;
        if (rops[o].freed || rops[o].idx < 0) begin
          events.delete(k);
          k--;
          continue;
        end
        // Keep answers clear of a snoop of this tracker
        if (s_snp_valid && s_snp_idx == RT_IDX_W'(rops[o].idx) && e.kind != EV_TMO) continue;
        case (e.kind)
          EV_DAT:
          if (!dat_used) begin
            dat_used = 1;
            take = 1;
            s_dat_valid <= 1;
            s_dat_idx   <= RT_IDX_W'(rops[o].idx);
            s_dat_err   <= e.err;
          end
          EV_RSP:
          if (rsp_used < 2) begin
            take = 1;
            if (rsp_used == 0) begin
              s_rsp0_valid <= 1;
              s_rsp0_op <= `TCB_RSP_ERROR;
              s_rsp0_idx <= RT_IDX_W'(rops[o].idx);
            end else begin
              s_rsp1_valid <= 1;
              s_rsp1_op <= `TCB_RSP_ERROR;
              s_rsp1_idx <= RT_IDX_W'(rops[o].idx);
            end
            rsp_used++;
          end
          default:
          if (!tmo_used) begin
            tmo_used = 1;
            take = 1;
            s_tmo_valid <= 1;
            s_tmo_idx   <= RT_IDX_W'(rops[o].idx);
            // The late answer comes well after the timeout
            if (rops[o].late_plan == ANS_ERR_RSP)
              schedule(cycle + 1 + $urandom_range(60, 2), EV_RSP, o, 1);
            else
              schedule(cycle + 1 + $urandom_range(60, 2), EV_DAT, o,
                       rops[o].late_plan == ANS_ERR_DATA);
            rops[o].late_plan = ANS_OK;
          end
        endcase
        if (take) begin
          if (trace) $display("trace %0d: event %0d for op %0d next cycle", cycle, e.kind, o);
          events.delete(k);
          k--;
        end
      end
    end

    // Chain failure from the write side
    s_poison_valid <= 0;
    while (poison_q.size() > 0) begin
      int r = poison_q.pop_front();
      if (!rops[r].freed && !rops[r].left && !rops[r].doomed) begin
        s_poison_valid <= 1;
        s_poison_idx   <= RT_IDX_W'(rops[r].idx);
        if (rops[r].has_pred && !rops[r].pred.rd) wops[rops[r].pred.op].poison_sent = 1;
        break;
      end
    end

    // Snoops and CPU stores for the next cycle
    s_snp_valid <= 0;
    if (forced_snp >= 0) begin
      s_snp_valid <= 1;
      s_snp_idx   <= RT_IDX_W'(forced_snp);
      snoop_driven = 1;
      forced_snp   = -1;
    end else if (chance(store_pct)) begin
      int l = chance(60) ? $urandom_range(HOT_LINES - 1, 0) : $urandom_range(LINES - 1, 0);
      int r;
      // Half of the stores go to a line that a read tracker holds
      if (chance(50)) begin
        int i = $urandom_range(NUM_RT - 1, 0);
        if (trk_op[i] >= 0 && !rops[trk_op[i]].freed && rops[trk_op[i]].own == 2)
          l = rops[trk_op[i]].line;
      end
      r = shared_by[l];
      if (r < 0) begin
        // Store without a snoop, because the bridge does not share the line
        ver_start[l].push_back(cycle + 1);
      end else if (chance(
              snoop_pct
          ) && rops[r].data_at >= 0 && rops[r].data_at <= cycle - SNOOP_QUIET &&
              !(s_snp_valid && s_snp_idx == RT_IDX_W'(rops[r].idx))) begin
        s_snp_valid <= 1;
        s_snp_idx   <= RT_IDX_W'(rops[r].idx);
        snoop_driven = 1;
      end
    end
    if (!snoop_driven && chance(stray_pct)) begin
      // Snoop a read head that holds nothing, which has no effect
      int i = $urandom_range(NUM_RT - 1, 0);
      o = trk_op[i];
      if (o >= 0 && !rops[o].freed && model_head(
              o
          ) && rops[o].own != 2 && (rops[o].own == 0 || rops[o].ans_at > cycle + SNOOP_QUIET) &&
              !(rops[o].data_at >= cycle - SNOOP_QUIET)) begin
        bit clear = 1;
        foreach (events[k])
        if (events[k].op == o && events[k].when <= cycle + SNOOP_QUIET) clear = 0;
        if (clear) begin
          s_snp_valid <= 1;
          s_snp_idx   <= RT_IDX_W'(i);
        end
      end
    end

    // R return stand-in for the next cycle
    s_ret_done_valid <= 0;
    if (ret_op >= 0) begin
      if (cycle >= ret_start + rops[ret_op].beats + 1) begin
        s_ret_done_valid <= 1;
        s_ret_done_idx   <= RT_IDX_W'(rops[ret_op].idx);
      end
    end else if (chance(ret_pct)) begin
      int start = $urandom_range(NUM_RT - 1, 0);
      for (int n = 0; n < NUM_RT && ret_op < 0; n++) begin
        int i = (start + n) % NUM_RT;
        o = trk_op[i];
        if (ret_ready_vec[i] && o >= 0 && !rops[o].done) begin
          ret_op = o;
          ret_start = cycle;
          ret_idx <= RT_IDX_W'(i);
        end
      end
    end

    // Backpressure and arbiter gaps
    m_acq_ready <= chance(acq_ready_pct);
    m_rel_ready <= chance(rel_ready_pct);
    pick_enable <= chance(85);
    pick_start  <= $urandom_range(NUM_RT - 1, 0);
  endfunction

  // Step the environment in one place. Directed code waits for the step and
  // then adds to it, so the step never overwrites what it drives.
  event stepped;
  bit   model_on;

  always begin
    @(posedge clk);
    if (model_on) begin
      cycle++;
      step();
    end
    ->stepped;
  end

  task automatic tick();
    @(stepped);
  endtask

  function automatic bit model_quiet();
    /*verilator unroll_disable*/
    for (int l = 0; l < LINES; l++) if (chain[l].size() > 0) return 0;
    for (int st = 0; st < STREAMS_USED; st++) if (stream_w[st].size() > 0) return 0;
    return poison_q.size() == 0;
  endfunction

  // Run with no new reads or writes until every op has left and returned
  task automatic drain_all(string what);
    longint start = cycle;
    allow_alloc = 0;
    allow_walloc = 0;
    fence_hold = 0;
    pass_pct = 50;
    acq_ready_pct = 80;
    rel_ready_pct = 80;
    ret_pct = 80;
    class_allow <= '1;
    while (!(idle && !pending_valid && forced_op < 0 && events.size() == 0 && ret_op < 0 &&
             model_quiet())) begin
      tick();
      if (cycle - start > DRAIN_BOUND) begin
        fail($sformatf("%s: drain watchdog expired, free count %0d", what, free_count));
        /*verilator unroll_disable*/
        for (int i = 0; i < NUM_RT && i < 8; i++)
        if (trk_op[i] >= 0)
          $display(
              "rd_tracker: tracker %0d op %0d own %0d failed %0d left %0d done %0d lin %0d",
              i,
              trk_op[i],
              rops[trk_op[i]].own,
              rops[trk_op[i]].failed,
              rops[trk_op[i]].left,
              rops[trk_op[i]].done,
              rops[trk_op[i]].lin
          );
        break;
      end
    end
    repeat (4) begin
      tick();
    end
    check(idle && free_count == CNT_W'(NUM_RT), $sformatf("%s: tracker idle after drain", what));
    check(err_expect.size() == 0, $sformatf("%s: %0d error reports missing", what, err_expect.size()
          ));
    check(poison_expect.size() == 0, $sformatf(
          "%s: %0d chain failures to writes missing", what, poison_expect.size()));
    check(replay_expect.size() == 0, $sformatf("%s: replay events missing", what));

    // Keep the loops of the drain rolled. The task is inlined at every call, and unrolled
    // it put a check of every tracker and line into each copy.
    /*verilator unroll_disable*/
    for (int i = 0; i < NUM_RT; i++) begin
      if (trk_op[i] >= 0 && !rops[trk_op[i]].freed) begin
        check(rops[trk_op[i]].left && rops[trk_op[i]].done, $sformatf(
              "%s: op %0d freed before its exit and R", what, trk_op[i]));
        rops[trk_op[i]].freed = 1;
        trk_op[i] = -1;
      end
    end
    /*verilator unroll_disable*/
    for (int l = 0; l < LINES; l++) begin
      check(shared_by[l] < 0, $sformatf("%s: line %0d still shared after drain", what, l));
    end
    $display("rd_tracker: %s: drained in %0d cycles", what, cycle - start);
  endtask

  task automatic run_cycles(int n);
    repeat (n) begin
      tick();
    end
  endtask

  // Offer one directed read and wait for its allocation
  task automatic directed_read(output int o, input int stream, input int line, input bit nosnoop,
                               input answer_t plan);
    longint start = cycle;
    o = new_rop();
    rops[o].stream = stream;
    rops[o].cls = 1;
    rops[o].nosnoop = nosnoop;
    rops[o].id = 16 + o % 64;
    rops[o].line = line;
    rops[o].beats = 3;
    rops[o].first = 1;
    rops[o].last = 1;
    rops[o].plan = plan;
    rops[o].late_plan = ANS_OK;
    rops[o].older_wop = last_wop[stream];
    forced_op = o;
    while ((forced_op >= 0 || pending_valid) && cycle - start < DIRECTED_BOUND) begin
      tick();
    end
    check(rops[o].idx >= 0, $sformatf("directed read op %0d allocated", o));
  endtask

  // Allocate one write of a stream on a line, in the next cycle, on the given write
  // tracker or the first free one
  task automatic directed_write(output int w, input int stream, input int line, input int hold,
                                input bit quar, input int tracker = -1);
    int k = 0;
    int widx;
    foreach (wpool[j]) if (wpool[j] == tracker) k = j;
    widx = wpool[k];
    w = new_wop(stream, line);
    wops[w].hold = hold;
    wops[w].quar = quar;
    wpool.delete(k);
    wops[w].widx = widx;
    widx_op[widx] = w;
    forced_wop = w;
    while (!wops[w].allocated) tick();
  endtask

  task automatic quiet_knobs();
    allow_alloc = 0;
    allow_walloc = 0;
    snoop_pct = 0;
    stray_pct = 0;
    store_pct = 0;
    err_pct = 0;
    tmo_pct = 0;
    wquar_pct = 0;
    acq_ready_pct = 100;
    rel_ready_pct = 100;
    ret_pct = 100;
    pass_pct = 0;
    fence_hold = 1;
  endtask

  // Pass one write at the next cycle
  task automatic pass_write(int w);
    fence_hold  = 1;
    forced_pass = w;
    while (wops[w].pass_at < 0) tick();
  endtask

  // Directed: fence capture, bypass, same-cycle write, non-snooped wait
  task automatic directed_fence();
    int w1, w2, w3, w4, r1, r2, r3, r4;
    longint t;
    $display("rd_tracker: directed: fence capture and bypass");
    quiet_knobs();

    // Coherent read behind an open write returns only after the write passes
    directed_write(w1, 0, 30, 1, 0);
    run_cycles(3);
    directed_read(r1, 0, 31, 0, ANS_OK);
    check(rops[r1].fenced && rops[r1].fence_wop == w1, "directed: fence is the older write");
    run_cycles(60);
    check(rops[r1].acqs == 1 && rops[r1].land_at >= 0,
          "directed: coherent read acquired before the fence");
    check(!ret_ready_vec[rops[r1].idx], "directed: read not returned while its fence is closed");
    pass_write(w1);
    t = cycle;
    run_cycles(4);
    check(ret_ready_vec[rops[r1].idx] || rops[r1].done, "directed: read returned after its fence");

    // A pass in the allocation cycle is bypassed
    directed_write(w2, 1, 32, 1, 0);
    run_cycles(4);
    begin
      int o = new_rop();
      rops[o].stream = 1;
      rops[o].cls = 0;
      rops[o].nosnoop = 1;
      rops[o].id = 7;
      rops[o].older_wop = last_wop[1];
      rops[o].line = 33;
      rops[o].beats = 0;
      rops[o].first = 1;
      rops[o].last = 1;
      r2 = o;
      // Offer the read and pass the write in the same cycle
      forced_op = o;
      forced_pass = w2;
      t = cycle;
      while (rops[r2].idx < 0 && cycle < t + DIRECTED_BOUND) tick();
    end
    check(rops[r2].alloc_at == wops[w2].pass_at && !rops[r2].fenced,
          "directed: read allocated in the fence event cycle has no fence");
    run_cycles(12);
    check(rops[r2].acqs == 1, "directed: bypassed non-snooped read acquired at once");

    // A write allocated in the same cycle as the read is younger
    begin
      int o = new_rop();
      int widx = wpool[0];
      rops[o].stream = 2;
      rops[o].cls = 3;
      rops[o].nosnoop = 1;
      rops[o].id = 9;
      rops[o].older_wop = last_wop[2];
      rops[o].line = 34;
      rops[o].beats = 1;
      rops[o].first = 1;
      rops[o].last = 1;
      r3 = o;
      w3 = new_wop(2, 35);
      wpool.delete(0);
      wops[w3].widx = widx;
      widx_op[widx] = w3;
      forced_op = o;
      forced_wop = w3;
      run_cycles(3);
    end
    check(rops[r3].idx >= 0 && rops[r3].alloc_at == wops[w3].alloc_at && !rops[r3].fenced,
          "directed: same-cycle write is not the fence");
    run_cycles(12);
    check(rops[r3].acqs == 1, "directed: non-snooped read ahead of a same-cycle write acquired");

    // Non-snooped read waits for its fence and ignores a younger write
    directed_write(w4, 3, 36, 1, 0);
    run_cycles(2);
    directed_read(r4, 3, 37, 1, ANS_OK);
    check(rops[r4].fenced && rops[r4].fence_wop == w4, "directed: non-snooped fence captured");
    run_cycles(1);
    begin
      int w5;
      directed_write(w5, 3, 38, 1, 0);
      run_cycles(40);
      check(rops[r4].acqs == 0, "directed: non-snooped read waits for its fence");
      pass_write(w3);
      run_cycles(2);
      pass_write(w4);
      run_cycles(20);
      check(rops[r4].acqs == 1, "directed: non-snooped read acquired after its fence");
      check(stream_w[3].size() == 1 && stream_w[3][0] == w5, "directed: younger write still open");
      pass_write(w5);
    end
    drain_all("fence");
  endtask

  // Accept the AR of a burst on consecutive lines behind the writes of its stream allocated
  // so far, and return its first line op
  function automatic int accept_read(int stream, int line, int lines, bit nosnoop);
    int first = rop_count;
    for (int k = 0; k < lines; k++) begin
      int o = new_rop();
      rops[o].stream = stream;
      rops[o].cls = 1;
      rops[o].nosnoop = nosnoop;
      rops[o].id = 61;
      rops[o].line = line + k;
      rops[o].beats = 0;
      rops[o].first = (k == 0);
      rops[o].last = (k == lines - 1);
      rops[o].older_wop = last_wop[stream];
    end
    return first;
  endfunction

  function automatic bit tracker_free(int widx);
    foreach (wpool[k]) if (wpool[k] == widx) return 1;
    return 0;
  endfunction

  // Wait until a read line op is returned on R, or give up after the bound
  task automatic wait_returned(int o, int bound);
    longint start = cycle;
    while (!rops[o].done && cycle - start < bound) tick();
  endtask

  // Directed: writes whose AWs were accepted after the AR never fence it
  task automatic directed_younger_writes();
    int w0, y0, y1, y2, r, drops;
    int ys[3];
    $display("rd_tracker: directed: writes accepted after the AR do not fence it");
    quiet_knobs();

    // The AW of W0 was accepted with the AR, and three younger writes follow. The read line
    // op is allocated in the cycle of the second, and only W0 may hold it back.
    directed_write(w0, 1, 24, 1, 0);
    r = accept_read(1, 25, 1, 0);
    directed_write(y0, 1, 26, 1, 0);
    forced_op = r;
    directed_write(y1, 1, 27, 1, 0);
    directed_write(y2, 1, 28, 1, 0);
    check(rops[r].idx >= 0 && rops[r].alloc_at == wops[y1].alloc_at,
          "directed: read allocated with the second younger write");
    check(rops[r].fenced && rops[r].fence_wop == w0, "directed: the model fences on W0 alone");
    run_cycles(60);
    check(rops[r].land_at >= 0 && !rops[r].done, "directed: read holds its data behind W0");
    pass_write(w0);
    wait_returned(r, 400);
    check(rops[r].done && rops[r].done_at <= wops[w0].pass_at + 20, $sformatf(
          "directed: read returned %0d cycles after W0 passed, younger writes open",
          rops[r].done ? rops[r].done_at - wops[w0].pass_at : -1));
    check(stream_w[1].size() == 3, "directed: the younger writes are still open");
    drain_all("younger writes");

    // Every line op of a three-line burst fences on the one older write, with a younger
    // write allocated ahead of each line op
    quiet_knobs();
    directed_write(w0, 2, 29, 1, 0);
    r = accept_read(2, 30, 3, 0);
    for (int k = 0; k < 3; k++) begin
      directed_write(ys[k], 2, 33 + k, 1, 0);
      forced_op = r + k;
      while (rops[r+k].idx < 0) tick();
      check(rops[r+k].fenced && rops[r+k].fence_wop == w0, $sformatf(
            "directed: the model fences line op %0d on the older write", k));
    end
    run_cycles(60);
    for (int k = 0; k < 3; k++) begin
      check(!rops[r+k].done, $sformatf("directed: line op %0d waits for the older write", k));
    end
    pass_write(w0);
    for (int k = 0; k < 3; k++) wait_returned(r + k, 400);
    for (int k = 0; k < 3; k++) begin
      check(rops[r+k].done && rops[r+k].done_at <= wops[w0].pass_at + 40, $sformatf(
            "directed: line op %0d of the burst returned after the older write alone", k));
    end
    check(stream_w[2].size() == 3, "directed: the younger writes of the burst are still open");
    drain_all("younger writes, burst");

    // No older write. A younger write is allocated two cycles after the AR and before the
    // read. A snoop of the held copy with R stalled must leave the data in place.
    quiet_knobs();
    r = accept_read(3, 36, 1, 0);
    run_cycles(1);
    directed_write(y0, 3, 37, 1, 0);
    forced_op = r;
    while (rops[r].idx < 0) tick();
    check(!rops[r].fenced, "directed: the model gives the read no fence");
    ret_pct = 0;
    rel_ready_pct = 0;
    drops = n_drop;
    while (!(rops[r].own == 2 && rops[r].land_at >= 0 && rops[r].land_at < cycle) &&
           cycle - rops[r].alloc_at < DIRECTED_BOUND)
      tick();
    forced_snp = rops[r].idx;
    run_cycles(40);
    check(n_drop == drops && rops[r].snp_exit && rops[r].acqs == 1, $sformatf(
          "directed: read without a fence kept its data on a snoop (%0d replays, %0d ReadShared)",
          n_drop - drops, rops[r].acqs));
    ret_pct = 100;
    wait_returned(r, 40);
    check(rops[r].done && !rops[r].ce, "directed: read returned once R ran, without CleanEvict");
    check(stream_w[3].size() == 1, "directed: the younger write is still open");
    rel_ready_pct = 100;
    drain_all("younger write, snoop");

    // A non-snooped read sends ReadNoSnoop without waiting for a younger write
    quiet_knobs();
    r = accept_read(0, 38, 1, 1);
    directed_write(y0, 0, 39, 1, 0);
    forced_op = r;
    while (rops[r].idx < 0) tick();
    run_cycles(20);
    check(rops[r].acqs == 1, "directed: ReadNoSnoop sent ahead of a younger write");
    wait_returned(r, 100);
    check(rops[r].done && stream_w[0].size() == 1,
          "directed: non-snooped read returned with the younger write open");
    drain_all("younger write, no snoop");

    // The older write passes and its tracker goes to a younger write before the read is
    // allocated, so the read has no fence
    quiet_knobs();
    directed_write(w0, 1, 24, 1, 0);
    r = accept_read(1, 25, 1, 0);
    pass_write(w0);
    while (!tracker_free(wops[w0].widx) && cycle - wops[w0].pass_at < DIRECTED_BOUND) tick();
    directed_write(y0, 1, 26, 1, 0, wops[w0].widx);
    check(wops[y0].widx == wops[w0].widx,
          "directed: the younger write took the older one's tracker");
    forced_op = r;
    while (rops[r].idx < 0) tick();
    check(!rops[r].fenced, "directed: the model gives the read no fence after W0 passed");
    wait_returned(r, 200);
    check(rops[r].done && stream_w[1].size() == 1,
          "directed: read returned while the write on the reused tracker is open");
    drain_all("reused write tracker");
  endtask

  // Directed: replay before the fence opens, none after
  task automatic directed_replay();
    int w, r;
    int drops;
    $display("rd_tracker: directed: replay before the fence, none after");
    quiet_knobs();
    directed_write(w, 0, 20, 1, 0);
    run_cycles(2);
    directed_read(r, 0, 21, 0, ANS_OK);
    run_cycles(50);
    check(rops[r].own == 2 && rops[r].land_at >= 0, "directed: read holds its line early");

    // Snoop while the fence is closed
    drops = n_drop;
    forced_snp = rops[r].idx;
    run_cycles(2);
    check(n_drop == drops + 1, "directed: snoop before the fence drops the data");
    run_cycles(60);
    check(rops[r].acqs == 2 && rops[r].own == 2, "directed: read replayed its ReadShared");

    // Open the fence and snoop again, and the read keeps its data
    pass_write(w);
    rel_ready_pct = 0;
    run_cycles(6);
    check(!rops[r].ce, "directed: CleanEvict held back");
    forced_snp = rops[r].idx;
    run_cycles(2);
    check(n_drop == drops + 1 && rops[r].snp_exit,
          "directed: snoop after the fence keeps the data");
    rel_ready_pct = 100;
    run_cycles(30);
    check(!rops[r].ce && rops[r].left, "directed: read left without CleanEvict after the snoop");
    check(rops[r].acqs == 2, "directed: no replay after the fence opened");
    drain_all("replay");
  endtask

  // Directed: a snoop in the fill done cycle of a read with no fence
  task automatic directed_snoop_at_fill();
    int r;
    int drops;
    longint start, dat_at, fill_at, snp_at;
    $display("rd_tracker: directed: snoop in the fill done cycle, fence open");
    quiet_knobs();
    drops = n_drop;
    directed_read(r, 2, 23, 0, ANS_OK);
    check(!rops[r].fenced, "directed: read has no fence");
    start = cycle;
    while (rops[r].acqs == 0 && cycle - start < DIRECTED_BOUND) tick();
    check(rops[r].acqs == 1 && rops[r].ans_at > cycle + 1, "directed: ReadShared sent, data due");

    // Data arrives in the cycle before the snoop, which then meets the fill done
    while (cycle < rops[r].ans_at - 1) tick();
    forced_snp = rops[r].idx;
    dat_at = -1;
    fill_at = -1;
    snp_at = -1;
    repeat (4) begin
      tick();
      if (s_dat_valid && s_dat_idx == RT_IDX_W'(rops[r].idx) && dat_at < 0) dat_at = cycle;
      if (s_fill_done_valid && s_fill_done_idx == RT_IDX_W'(rops[r].idx) && fill_at < 0)
        fill_at = cycle;
      if (s_snp_valid && s_snp_idx == RT_IDX_W'(rops[r].idx) && snp_at < 0) snp_at = cycle;
    end
    check(dat_at >= 0 && fill_at == dat_at + 1 && snp_at == fill_at, $sformatf(
          "directed: data at %0d, fill done at %0d, snoop at %0d", dat_at, fill_at, snp_at));
    run_cycles(40);
    check(n_drop == drops && rops[r].acqs == 1, $sformatf(
          "directed: read with an open fence and its data written replayed (%0d drops, %0d ReadShared)",
          n_drop - drops, rops[r].acqs));
    drain_all("snoop at fill");
  endtask

  // Directed: read behind write, read behind read, write behind read
  task automatic directed_chains();
    int w, r1, r2, w2;
    $display("rd_tracker: directed: chains");
    quiet_knobs();
    directed_write(w, 1, 10, 60, 0);
    run_cycles(1);
    directed_read(r1, 2, 10, 0, ANS_OK);
    run_cycles(1);
    directed_read(r2, 2, 10, 0, ANS_OK);
    run_cycles(1);
    directed_write(w2, 2, 10, 2, 0);
    run_cycles(30);
    check(rops[r1].acqs == 0 && rops[r2].acqs == 0, "directed: reads wait behind the write");
    run_cycles(150);
    check(wops[w].left && rops[r1].acqs == 1 && rops[r1].acq_at > wops[w].left_at,
          "directed: read acquires after the write left");
    check(rops[r1].ce && rops[r1].left, "directed: first read sent CleanEvict and left");
    check(rops[r2].acqs == 1 && rops[r2].acq_at > rops[r1].left_at,
          "directed: second read acquired after the first left");
    pass_write(w);
    run_cycles(2);
    pass_write(w2);
    drain_all("chains");
    check(wops[w2].left, "directed: write behind the reads left");
  endtask

  // Directed: Error response, error data, timeout with late answers
  task automatic directed_errors();
    int r1, r2, r3, r4, r5, w1;
    int logs;
    $display("rd_tracker: directed: errors and timeouts");
    quiet_knobs();
    logs = n_log;
    directed_read(r1, 0, 11, 0, ANS_ERR_RSP);
    directed_read(r2, 1, 12, 1, ANS_ERR_DATA);
    run_cycles(60);
    check(rops[r1].failed && rops[r2].failed, "directed: Error response and error data fail");
    check(n_log == logs + 2, "directed: two errors logged");

    // Timeout with late OK data, released with CleanEvict, and the ops behind fail
    directed_read(r3, 2, 13, 0, ANS_TMO);
    rops[r3].late_plan = ANS_OK;
    run_cycles(1);
    directed_read(r4, 3, 13, 0, ANS_OK);
    run_cycles(1);
    directed_write(w1, 3, 13, 2, 0);
    run_cycles(4);
    check(!rops[r3].left, "directed: quarantined read stays head");
    drain_all("timeout late data");
    check(rops[r3].timed_out && rops[r3].ce, "directed: late data released with CleanEvict");
    check(rops[r4].doomed && rops[r4].acqs == 0, "directed: read behind a quarantined read fails");
    check(wops[w1].poison_seen, "directed: write behind a quarantined read fails");

    // Timeout with a late Error and no CleanEvict
    directed_read(r5, 0, 14, 0, ANS_TMO);
    rops[r5].late_plan = ANS_ERR_RSP;
    drain_all("timeout late error");
    check(rops[r5].timed_out && !rops[r5].ce && rops[r5].left, "directed: late Error ends it");

    // A read behind a quarantined write is failed by the write side
    begin
      int wq, r6, r7;
      directed_write(wq, 1, 18, 40, 1);
      run_cycles(1);
      directed_read(r6, 2, 18, 0, ANS_OK);
      run_cycles(1);
      directed_read(r7, 2, 18, 0, ANS_OK);
      drain_all("behind a quarantined write");
      check(rops[r6].doomed && rops[r6].acqs == 0,
            "directed: read behind a quarantined write fails");
      check(rops[r7].doomed && rops[r7].acqs == 0, "directed: the chain behind it fails too");
    end
  endtask

  // Directed: a write links behind a failed read as the read is picked to leave (early 0)
  // or as it leaves (early 1)
  task automatic directed_leave_link(int early);
    int r, w;
    longint start, error_at, leave_at, poison_at;
    $display("rd_tracker: directed: link in the %0s cycle of a failed read",
             early ? "leave" : "leave pick");
    quiet_knobs();
    directed_read(r, 0, 17 + early * 2, 0, ANS_TMO);
    rops[r].late_plan = ANS_ERR_RSP;
    start = cycle;
    while (!rops[r].timed_out && cycle - start < DIRECTED_BOUND) tick();
    check(rops[r].timed_out, "directed: read timed out");

    // Hold the late Error back, then time it from the write allocation in cycle c, whose
    // link arrives at c+3. The line is free from the cycle after the Error, the first in
    // which a leave can be picked, and a leave goes out one cycle after its pick. An Error
    // at c+2 puts the link in that pick cycle, and an Error at c+1 in the leave cycle.
    foreach (events[k]) if (events[k].op == r) events[k].when = NEVER;
    w = new_wop(1, 17 + early * 2);
    wops[w].hold = 2;
    wops[w].quar = 0;
    wops[w].widx = wpool[0];
    wpool.delete(0);
    widx_op[wops[w].widx] = w;
    forced_wop = w;
    tick();
    error_at = cycle + 3 - early;
    foreach (events[k]) if (events[k].op == r) events[k].when = error_at;
    while (!wops[w].allocated) tick();
    check(wops[w].alloc_at == error_at - 2 + early, "directed: write allocated as planned");
    leave_at  = -1;
    poison_at = -1;
    start = cycle;
    while ((leave_at < 0 || poison_at < 0) && cycle - start < 40) begin
      tick();
      if (m_leave_valid && m_leave_idx == RT_IDX_W'(rops[r].idx) && leave_at < 0) leave_at = cycle;
      if (m_poison_valid && m_poison_idx == WT_IDX_W'(wops[w].widx) && poison_at < 0)
        poison_at = cycle;
    end
    check(wops[w].link_at == error_at + 1 + early && leave_at > error_at, $sformatf(
          "directed: Error at %0d, write linked at %0d, read left at %0d", error_at,
          wops[w].link_at, leave_at));
    check(poison_at >= 0 && leave_at > poison_at, $sformatf(
          "directed: failed read left at %0d, before the failure to the write linked behind it (%0s)",
          leave_at, poison_at >= 0 ? $sformatf("sent at %0d", poison_at) : "never sent"));
    drain_all(early ? "link at leave" : "link at leave pick");
  endtask

  // Directed: the tracker stays until CleanEvict and R done, both orders
  task automatic directed_free();
    int r1, r2;
    int held_count;
    $display("rd_tracker: directed: free after CleanEvict and R done");
    quiet_knobs();
    ret_pct = 0;
    rel_ready_pct = 0;
    directed_read(r1, 0, 15, 0, ANS_OK);
    run_cycles(50);
    held_count = int'(free_count);
    check(held_count == NUM_RT - 1, "directed: one tracker held");
    rel_ready_pct = 100;
    run_cycles(10);
    check(rops[r1].ce && int'(free_count) == NUM_RT - 1,
          "directed: held after CleanEvict until R done");
    ret_pct = 100;
    run_cycles(12);
    check(rops[r1].done && int'(free_count) == NUM_RT, "directed: freed after R done");

    ret_pct = 100;
    rel_ready_pct = 0;
    directed_read(r2, 1, 16, 0, ANS_OK);
    run_cycles(50);
    check(rops[r2].done && !rops[r2].ce && int'(free_count) == NUM_RT - 1,
          "directed: held after R done until CleanEvict");
    rel_ready_pct = 100;
    run_cycles(10);
    check(rops[r2].ce && int'(free_count) == NUM_RT, "directed: freed after CleanEvict");
    drain_all("free");
  endtask

  // Phase knobs for random traffic
  task automatic new_phase();
    alloc_pct = $urandom_range(90, 20);
    walloc_pct = $urandom_range(60, 5);
    pass_pct = $urandom_range(40, 2);
    snoop_pct = $urandom_range(100, 30);
    stray_pct = $urandom_range(10, 0);
    store_pct = $urandom_range(30, 2);
    err_pct = chance(50) ? 0 : $urandom_range(6, 1);
    tmo_pct = chance(50) ? 0 : $urandom_range(6, 1);
    wquar_pct = chance(60) ? 0 : $urandom_range(10, 1);
    acq_ready_pct = $urandom_range(100, 30);
    rel_ready_pct = $urandom_range(100, 30);
    ret_pct = $urandom_range(100, 20);
    hot_pct = $urandom_range(70, 10);
    nosnoop_pct = $urandom_range(30, 0);
    hold_max = $urandom_range(40, 2);
    class_allow <= chance(85) ? 4'hf : 4'($urandom_range(15, 1));
  endtask

  initial begin
    rops = new[MAX_OPS];
    wops = new[MAX_OPS];
    rop_count = 0;
    wop_count = 0;
    passed = 0;
    failed = 0;
    reports = 0;
    cycle = 0;
    {n_alloc, n_walloc, n_acq, n_ce, n_leave, n_snp, n_drop, n_exit, n_stray, n_ret} = '0;
    {n_ret_err, n_tmo, n_late_ok, n_late_err, n_err_rsp, n_err_dat, n_poison_in} = '0;
    {n_poison_out, n_doomed, n_fenced, n_bypass, n_nosnoop_wait, n_read_behind_write} = '0;
    {n_read_behind_read, n_log, n_replay_seen, n_write_behind_read, n_rcur, n_next_checked} = '0;
    {n_quar_held, n_quar_chain, n_younger_open, n_fence_reused} = '0;
    for (int l = 0; l < LINES; l++) ver_start[l].push_back(0);
    model_reset();
    rst_n = 0;
    drive_idle();
    pick_enable = 1;
    pick_start  = 0;
    quiet_knobs();
    hot_pct = 50;
    nosnoop_pct = 10;
    hold_max = 10;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    model_on = 1;
    tick();
    $display("rd_tracker: %0d trackers, %0d streams, %0d lines, %0d random cycles", NUM_RT,
             STREAMS_USED, LINES, CYCLES);

    // Directed cases
    directed_fence();
    directed_younger_writes();
    directed_replay();
    directed_snoop_at_fill();
    directed_chains();
    directed_errors();
    directed_leave_link(0);
    directed_leave_link(1);
    directed_free();

    // Random traffic on a fixed seed, with one reset in mid-traffic
    fence_hold   = 0;
    allow_alloc  = 1;
    allow_walloc = 1;
    new_phase();
    begin
      longint start = cycle;
      while (cycle - start < CYCLES) begin
        tick();
        if ((cycle - start) % PHASE_CYCLES == 0) new_phase();
        if ((cycle - start) % PROGRESS_CYCLES == 0)
          $display(
              "rd_tracker: cycle %0d: %0d allocated, %0d acquires, %0d CleanEvicts, %0d returned (%0d failed), %0d snoops (%0d replays), %0d timeouts",
              cycle,
              n_alloc,
              n_acq,
              n_ce,
              n_ret,
              n_ret_err,
              n_snp,
              n_drop,
              n_tmo
          );
        if (cycle - start == RESET_AT) begin
          $display("rd_tracker: reset at cycle %0d with %0d trackers busy", cycle,
                   NUM_RT - int'(free_count));
          // Stop the environment first, so nothing it drives competes with the reset
          model_on = 0;
          tick();
          cycle++;
          rst_n <= 0;
          drive_idle();
          tick();
          cycle++;
          for (int r = 0; r < rop_count; r++) rops[r].freed = 1;
          model_reset();
          tick();
          cycle++;
          check(
              !s_alloc_ready && !m_acq_valid && !m_rel_valid && !m_leave_valid &&
                    ret_ready_vec == '0 && !m_err_valid && !m_poison_valid,
              "outputs quiet in reset");
          rst_n <= 1;
          model_on = 1;
        end
      end
    end
    drain_all("random");

    check(
        n_drop > 0 && n_exit > 0 && n_tmo > 0 && n_late_ok > 0 && n_err_rsp > 0 &&
              n_err_dat > 0 && n_doomed > 0 && n_bypass > 0 && n_nosnoop_wait > 0 &&
              n_read_behind_read > 0 && n_read_behind_write > 0 && n_write_behind_read > 0 &&
              n_poison_in > 0 && n_poison_out > 0 && n_next_checked > 0 && n_late_err > 0 &&
              n_quar_held > 0 && n_quar_chain > 0 && n_younger_open > 0,
        $sformatf(
        "traffic reached every case (replays %0d, exits %0d, timeouts %0d, late %0d/%0d, errors %0d/%0d, chain failures %0d/%0d/%0d, bypasses %0d, waits %0d, next links %0d, behind younger writes %0d)",
        n_drop,
        n_exit,
        n_tmo,
        n_late_ok,
        n_late_err,
        n_err_rsp,
        n_err_dat,
        n_doomed,
        n_poison_in,
        n_poison_out,
        n_bypass,
        n_nosnoop_wait,
        n_next_checked,
        n_younger_open
        ));
    check(n_replay_seen == n_drop, "replay events match the model");
    $display(
        "rd_tracker: totals: %0d allocated, %0d writes, %0d acquires, %0d CleanEvicts, %0d leaves, %0d returned (%0d failed)",
        n_alloc, n_walloc, n_acq, n_ce, n_leave, n_ret, n_ret_err);
    $display("rd_tracker: fences: %0d captured, %0d bypassed, %0d non-snooped reads waited",
             n_fenced, n_bypass, n_nosnoop_wait);
    $display(
        "rd_tracker: fences: %0d reads allocated behind open younger writes, %0d behind a passed fence whose tracker was reused",
        n_younger_open, n_fence_reused);
    $display("rd_tracker: snoops: %0d, %0d replays, %0d exits after the fence, %0d with no line",
             n_snp, n_drop, n_exit, n_stray);
    $display(
        "rd_tracker: chains: %0d reads behind writes, %0d behind reads, %0d writes behind reads",
        n_read_behind_write, n_read_behind_read, n_write_behind_read);
    $display(
        "rd_tracker: failures: %0d Error responses, %0d error data, %0d timeouts (%0d late data, %0d late errors), %0d chain failures (%0d in, %0d out), %0d logged",
        n_err_rsp, n_err_dat, n_tmo, n_late_ok, n_late_err, n_doomed, n_poison_in, n_poison_out,
        n_log);
    $display("rd_tracker: %0d next links checked, %0d allocations past the class limits",
             n_next_checked, n_rcur);
    $display(
        "rd_tracker: quarantine flag due in %0d cycles, %0d of them for an op failed behind a quarantine",
        n_quar_held, n_quar_chain);
    $display("rd_tracker: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (CYCLES + 8 * DRAIN_BOUND) @(posedge clk);
    $display("rd_tracker: watchdog expired");
    $display("rd_tracker: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
