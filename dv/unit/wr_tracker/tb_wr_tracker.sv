// Write tracker unit testbench

`include "tcb_defines.vh"

module tb_wr_tracker #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128,
    parameter bit LEAVE_LINK = 0
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam RT_IDX_W = $clog2(NUM_RT);
  localparam NUM_STREAMS = 64;
  localparam BURST_ENTRIES = 128;
  localparam TAG_W = $clog2(BURST_ENTRIES);
  localparam CNT_W = $clog2(NUM_WT + 1);
  localparam int STREAMS_USED = 4;
  localparam int HOT_LINES = 6;
  localparam int RUN_LINES = 512;
  localparam int LINES = HOT_LINES + RUN_LINES;
  localparam int RUN_OPS = (NUM_WT >= 32) ? 4000 : 200;
  localparam int RUN_BOUND = RUN_OPS * 150 / NUM_WT + 2000;
  localparam int RUN_GRANT = 80;
  localparam int RUN_WB_ACK = 20;
  localparam int RING = 8;
  localparam int MAX_OPS = 200000;
  localparam int CYCLES = 40000;
  localparam int PHASE_CYCLES = 2000;
  localparam int RESET_AT = 21000;
  localparam int DRAIN_BOUND = 30000;
  localparam int PROGRESS_CYCLES = 10000;
  localparam int LINK_LATENCY = 3;
  localparam int SNOOP_QUIET = 4;
  localparam int MAX_REPORTS = 30;
  localparam int REPORT_LAT_RUN = 4;
  localparam [41:0] LINE_BASE = 42'h1_2340;

  typedef logic [511:0] line_t;

  // Event kinds of the fabric model
  typedef enum int {
    EV_RSP,
    EV_DAT,
    EV_TMO,
    EV_FILL,
    EV_WB_ARRIVE
  } ev_kind_t;

  typedef struct {
    longint when;
    ev_kind_t kind;
    int idx;
    int line;
    logic [2:0] op;
    bit err;
    line_t data;
  } ev_t;

  typedef struct {
    int idx;
    int stream;
    int line;
    int tag;
    bit relaxed;
    bit nosnoop;
    logic [63:0] mask;
    line_t data;
    bit committed;
    bit retired;
    bit fenced;
    bit released;
    bit left;
    bit must_fail;
    bit chain_fail;
    int fail_type;
    int rsp_delay;
    bit rsp_error;
    int qos_class;
    bit atomic;
    int opnd;
    logic [63:0] loc_mask;
    line_t loc_data;
    bit executed;
    bit landed;
    bit acquired;
    longint alloc_at;
    int late_delay;
    longint answer_at;
    longint grant_at;
    longint commit_at;
    longint pass_from;
    longint left_at;
    int wb_late;
    int fill_delay;
    bit err_granted;
  } op_t;

  typedef struct {
    int line;
    int slot;
    bit data;
  } snp_read_t;

  // Device under test
  logic clk;
  logic rst_n;
  logic s_alloc_valid;
  logic s_alloc_ready;
  logic [IDX_W-1:0] s_alloc_idx;
  logic [`TCB_STREAM_W-1:0] s_alloc_stream;
  logic [`TCB_CLASS_W-1:0] s_alloc_class;
  logic s_alloc_relaxed;
  logic s_alloc_nosnoop;
  logic [`TCB_ATOP_W-1:0] s_alloc_atop;
  logic [`TCB_OPND_W-1:0] s_alloc_opnd;
  logic [4*CNT_W-1:0] class_held;
  logic [3:0] class_allow;
  logic [NUM_WT-1:0] acq_req_vec;
  logic [NUM_WT-1:0] acq_lat_vec;
  logic [NUM_WT*`TCB_STREAM_W-1:0] acq_stream_bus;
  logic acq_pick_valid;
  logic [IDX_W-1:0] acq_pick_idx;
  logic acq_pick_ready;
  logic m_aexe_valid;
  logic [IDX_W-1:0] m_aexe_idx;
  logic [`TCB_OPND_W-1:0] m_aexe_opnd;
  logic m_aexe_armed;
  logic m_afail_valid;
  logic [`TCB_OPND_W-1:0] m_afail_opnd;
  logic s_aexe_done_valid;
  logic [IDX_W-1:0] s_aexe_done_idx;
  logic s_rlink_valid;
  logic [RT_IDX_W-1:0] s_rlink_idx;
  logic s_rlink_head;
  logic [IDX_W:0] s_rlink_pred;
  logic [NUM_WT-1:0] insert_match_vec;
  logic m_poison_valid;
  logic [RT_IDX_W-1:0] m_poison_idx;
  logic s_poison_valid;
  logic [IDX_W-1:0] s_poison_idx;
  logic [`TCB_AXI_ID_W-1:0] s_alloc_id;
  logic [TAG_W-1:0] s_alloc_tag;
  logic [`TCB_LINE_ADDR_W-1:0] s_alloc_addr;
  logic [CNT_W-1:0] free_count;
  logic s_wdone_valid;
  logic [IDX_W-1:0] s_wdone_idx;
  logic [63:0] s_wdone_mask;
  logic m_retire_valid;
  logic [TAG_W-1:0] m_retire_tag;
  logic m_retire_err;
  logic s_wlink_valid;
  logic [IDX_W-1:0] s_wlink_idx;
  logic s_wlink_head;
  logic [IDX_W:0] s_wlink_pred;
  logic [NUM_WT-1:0] head_vec;
  logic m_leave_valid;
  logic [IDX_W-1:0] m_leave_idx;
  logic [NUM_WT-1:0] oldest_vec;
  logic [NUM_WT-1:0] pass_vec;
  logic [NUM_WT-1:0] fence_vec;
  logic [NUM_WT-1:0] issue_vec;
  logic [NUM_WT-1:0] issue_adv_vec;
  logic m_acq_valid;
  logic m_acq_ready;
  logic acq_ready_rand;
  logic [`TCB_ACQ_OP_W-1:0] m_acq_op;
  logic [IDX_W-1:0] m_acq_idx;
  logic [`TCB_LINE_ADDR_W-1:0] m_acq_addr;
  logic m_acq_latency;
  logic m_rel_valid;
  logic m_rel_ready;
  logic rel_ready_rand;
  logic [NUM_WT-1:0] ack_due_vec;
  logic [`TCB_REL_OP_W-1:0] m_rel_op;
  logic [IDX_W-1:0] m_rel_idx;
  logic [`TCB_LINE_ADDR_W-1:0] m_rel_addr;
  logic [63:0] m_rel_be;
  logic s_rsp0_valid;
  logic [`TCB_RSP_OP_W-1:0] s_rsp0_op;
  logic [IDX_W-1:0] s_rsp0_idx;
  logic s_rsp1_valid;
  logic [`TCB_RSP_OP_W-1:0] s_rsp1_op;
  logic [IDX_W-1:0] s_rsp1_idx;
  logic s_dat_valid;
  logic [IDX_W-1:0] s_dat_idx;
  logic s_dat_err;
  logic s_tmo_valid;
  logic [IDX_W-1:0] s_tmo_idx;
  logic s_fill_done_valid;
  logic [IDX_W-1:0] s_fill_done_idx;
  logic [IDX_W-1:0] fill_mask_idx;
  logic [63:0] fill_mask;
  logic m_copy_valid;
  logic m_copy_ready;
  logic [IDX_W-1:0] m_copy_src;
  logic [IDX_W-1:0] m_copy_dst;
  logic [63:0] m_copy_mask;
  logic s_copy_done_valid;
  logic [IDX_W-1:0] s_copy_done_dst;
  logic s_snp_valid;
  logic [IDX_W-1:0] s_snp_idx;
  logic s_snp_data;
  logic [IDX_W-1:0] s_snp_slot;
  logic m_loss_valid;
  logic [`TCB_STREAM_W-1:0] m_loss_stream;
  logic [`TCB_WINDOW_W-1:0] window;
  logic drain;
  logic [NUM_STREAMS-1:0] stream_err;
  logic [NUM_STREAMS-1:0] ordered_mode;
  logic m_err_set_valid;
  logic [`TCB_STREAM_W-1:0] m_err_set_stream;
  logic m_err_valid;
  logic [`TCB_ERR_TYPE_W-1:0] m_err_type;
  logic [`TCB_STREAM_W-1:0] m_err_stream;
  logic [`TCB_AXI_ID_W-1:0] m_err_id;
  logic [`TCB_LINE_ADDR_W-1:0] m_err_addr;
  logic ev_writeback;
  logic idle;

  tcb_wr_tracker #(
      .NUM_WT(NUM_WT),
      .NUM_RT(NUM_RT),
      .NUM_STREAMS(NUM_STREAMS),
      .BURST_ENTRIES(BURST_ENTRIES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_alloc_valid(s_alloc_valid),
      .s_alloc_ready(s_alloc_ready),
      .s_alloc_idx(s_alloc_idx),
      .s_alloc_stream(s_alloc_stream),
      .s_alloc_class(s_alloc_class),
      .s_alloc_relaxed(s_alloc_relaxed),
      .s_alloc_nosnoop(s_alloc_nosnoop),
      .s_alloc_atop(s_alloc_atop),
      .s_alloc_opnd(s_alloc_opnd),
      .s_alloc_id(s_alloc_id),
      .s_alloc_tag(s_alloc_tag),
      .s_alloc_addr(s_alloc_addr),
      .free_count(free_count),
      .ack_due_vec(ack_due_vec),
      .class_held(class_held),
      .class_allow(class_allow),
      .s_wdone_valid(s_wdone_valid),
      .s_wdone_idx(s_wdone_idx),
      .s_wdone_mask(s_wdone_mask),
      .m_retire_valid(m_retire_valid),
      .m_retire_tag(m_retire_tag),
      .m_retire_err(m_retire_err),
      .s_wlink_valid(s_wlink_valid),
      .s_wlink_idx(s_wlink_idx),
      .s_wlink_head(s_wlink_head),
      .s_wlink_pred(s_wlink_pred),
      .s_rlink_valid(s_rlink_valid),
      .s_rlink_idx(s_rlink_idx),
      .s_rlink_head(s_rlink_head),
      .s_rlink_pred(s_rlink_pred),
      .insert_match_vec(insert_match_vec),
      .head_vec(head_vec),
      .m_leave_valid(m_leave_valid),
      .m_leave_idx(m_leave_idx),
      .m_poison_valid(m_poison_valid),
      .m_poison_idx(m_poison_idx),
      .s_poison_valid(s_poison_valid),
      .s_poison_idx(s_poison_idx),
      .oldest_vec(oldest_vec),
      .pass_vec(pass_vec),
      .fence_vec(fence_vec),
      .issue_vec(issue_vec),
      .issue_adv_vec(issue_adv_vec),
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
      .m_rel_be(m_rel_be),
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
      .fill_mask_idx(fill_mask_idx),
      .fill_mask(fill_mask),
      .m_copy_valid(m_copy_valid),
      .m_copy_ready(m_copy_ready),
      .m_copy_slot_free(m_copy_ready),
      .m_copy_src(m_copy_src),
      .m_copy_dst(m_copy_dst),
      .m_copy_mask(m_copy_mask),
      .s_copy_done_valid(s_copy_done_valid),
      .s_copy_done_dst(s_copy_done_dst),
      .m_aexe_valid(m_aexe_valid),
      .m_aexe_idx(m_aexe_idx),
      .m_aexe_opnd(m_aexe_opnd),
      .m_aexe_armed(m_aexe_armed),
      .m_afail_valid(m_afail_valid),
      .m_afail_opnd(m_afail_opnd),
      .s_aexe_done_valid(s_aexe_done_valid),
      .s_aexe_done_idx(s_aexe_done_idx),
      .s_snp_valid(s_snp_valid),
      .s_snp_idx(s_snp_idx),
      .s_snp_data(s_snp_data),
      .s_snp_slot(s_snp_slot),
      .m_loss_valid(m_loss_valid),
      .m_loss_stream(m_loss_stream),
      .window(window),
      .drain(drain),
      .stream_err(stream_err),
      .ordered_mode(ordered_mode),
      .m_err_set_valid(m_err_set_valid),
      .m_err_set_stream(m_err_set_stream),
      .m_err_valid(m_err_valid),
      .m_err_type(m_err_type),
      .m_err_stream(m_err_stream),
      .m_err_id(m_err_id),
      .m_err_addr(m_err_addr),
      .ev_writeback(ev_writeback),
      .idle(idle)
  );

  // The fabric interface holds an acquire or a release back while its
  // transaction owes a CompAck
  assign m_acq_ready = acq_ready_rand & ~ack_due_vec[m_acq_idx];
  assign m_rel_ready = rel_ready_rand & ~ack_due_vec[m_rel_idx];

  // Acquire arbiter stand-in: round robin, entries above the last pick first
  logic [NUM_WT-1:0] rr_upper;
  always_comb begin
    acq_pick_valid = 1'b0;
    acq_pick_idx   = '0;
    for (int i = NUM_WT - 1; i >= 0; i--) begin
      if (acq_req_vec[i]) begin
        acq_pick_valid = 1'b1;
        acq_pick_idx   = IDX_W'(i);
      end
    end
    for (int i = NUM_WT - 1; i >= 0; i--) begin
      if (acq_req_vec[i] && rr_upper[i]) acq_pick_idx = IDX_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_upper <= '0;
    end else if (acq_pick_ready && acq_pick_valid) begin
      for (int i = 0; i < NUM_WT; i++) rr_upper[i] <= i > int'(acq_pick_idx);
    end
  end

  // Commit observation points
  wire [NUM_WT-1:0] dut_commit = u_dut.commit_vec;
  wire [NUM_WT-1:0] dut_land = u_dut.land_dst_dec;

  // Results
  int passed;
  int failed;
  int reports;
  longint cycle;

  bit stop_on_fail = $test$plusargs("stop_on_fail");

  function automatic void fail(string what);
    failed++;
    if (reports < MAX_REPORTS) begin
      $display("wr_tracker: FAIL cycle %0d: %s", cycle, what);
    end
    reports++;
    if (stop_on_fail) $fatal(1, "wr_tracker: stopped at the first failed check");
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else fail(what);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic line_t rand_line();
    line_t v;
    /*verilator unroll_disable*/
    for (int w = 0; w < 16; w++) v[w*32+:32] = $urandom();
    return v;
  endfunction

  function automatic line_t merge(logic [63:0] mask, line_t upper, line_t lower);
    line_t v;

    // Keep the byte loop rolled. The function is inlined at every call, and each unrolled
    // copy came to about 60 kB of C++.
    /*verilator unroll_disable*/
    for (int b = 0; b < 64; b++) v[b*8+:8] = mask[b] ? upper[b*8+:8] : lower[b*8+:8];
    return v;
  endfunction

  // Model state
  op_t ops[];
  int op_count;
  int trk_op[NUM_WT];
  line_t slot[NUM_WT];
  int stream_q[STREAMS_USED][$];
  longint stream_vis[STREAMS_USED][$];
  int issue_pos[STREAMS_USED];
  int chain[LINES][$];
  longint link_at[NUM_WT];
  bit tag_busy[BURST_ENTRIES];
  int tag_op[BURST_ENTRIES];
  int stream_out[STREAMS_USED];
  longint fail_seq[STREAMS_USED];
  bit err_model[STREAMS_USED];
  longint err_since[STREAMS_USED];

  // CompAcks owed by the fabric interface: the last cycle of each, and the
  // longest hold after its Grant or data (none while it is 0)
  longint ack_until[NUM_WT];
  int ack_hold_max;
  int n_due_cycles;
  int n_alloc_owing;

  // Home model
  line_t mem[LINES];
  line_t ref_value[LINES];
  bit owned[LINES];
  bit dirty[LINES];
  bit acq_out[LINES];
  bit wb_drop[LINES];
  longint last_grant[LINES];
  bit snoop_busy[LINES];
  int acq_line[NUM_WT];
  bit acq_tmo[NUM_WT];
  ev_t events[$];
  int tmo_wait[NUM_WT];
  bit trace = $test$plusargs("trace");
  longint last_commit[STREAMS_USED];
  bit run_mode;
  int run_alloc;
  int run_commits;
  longint run_first;
  longint run_last;
  int ring_limit;
  int run_len[STREAMS_USED];
  int best_run;

  // Pending ingress completions and link results
  int wdone_q[$];
  longint wdone_at[$];
  int link_q[$];
  longint link_q_at[$];

  // Copies, atomic executions and snoops in flight
  bit copy_v[3];
  int copy_dst_p[3];
  logic [63:0] copy_mask_p[3];
  line_t copy_data_p[3];
  bit aexe_v[3];
  int aexe_slot_p[3];
  int aexe_op_p[3];
  line_t aexe_data_p[3];
  bit opnd_busy[`TCB_OPND_ENTRIES];
  snp_read_t snp_reads[$];
  int snp_decide_line;
  int fill_done_next;

  // Reads in line chains, named NUM_WT + read index. The testbench stands in for the read
  // trackers: a read behind a quarantined head must be failed, and a failed read passes the
  // failure on to a write behind it.
  int rlink_q[$];
  longint rlink_q_at[$];
  bit rd_doomed[NUM_RT];
  longint rd_poisoned_at[NUM_RT];
  int spoison_q[$];
  longint spoison_at[$];

  // Writes on the line of the resolving CAM insert, flagged again in the cycle of its link
  logic [NUM_WT-1:0] resolve_match;

  // Traffic knobs
  int alloc_pct;
  int snoop_pct;
  int err_pct;
  int tmo_pct;
  int acq_ready_pct;
  int rel_ready_pct;
  int copy_ready_pct;
  int atomic_pct;
  bit allow_random;
  bit pending_valid;
  int pending_op;
  bit allow_alloc;

  // Counters for progress
  int n_alloc, n_commit, n_retire, n_fail, n_wb, n_snp, n_snp_data, n_copy, n_land, n_loss;
  int n_tmo, n_ce, n_wns, n_cancel, n_snp_unowned, n_redirect, n_snp_wb, n_wb_tmo, n_poison;
  int n_atomic, n_aexe, n_afail, n_snp_wait, n_class_block, n_class_checked, n_copy_atomic;
  int n_aexe_forced;
  int n_agrant_err;
  int n_fence;
  int force_due_idx = -1;
  int force_due_opnd;
  int n_rpoison, n_err_log;

  // Report pick check: the ops under check, the latency reports that passed over a waiting
  // bulk report since the last bulk report, and the bulk reports that each bulk report saw
  bit turn_check;
  bit turn_op[int];
  int turn_passed;
  int turn_reached;
  int turn_bulk_reports;
  int turn_wait_max;
  bit turn_peer[int][int];
  int tmo_open;
  bit ordered_model[STREAMS_USED];
  longint ordered_since[STREAMS_USED];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Step the environment once per cycle while it runs. Every wait for a cycle goes through
  // this one call, because a task is compiled into each place that calls it.
  bit   env_on = 0;
  event stepped;
  initial begin
    forever begin
      @(posedge clk);
      if (env_on) begin
        cycle++;
        step();
        ->stepped;
      end
    end
  end

  // Reset every model to an empty bridge
  task automatic model_reset();
    force_due_idx = -1;
    for (int i = 0; i < NUM_WT; i++) begin
      ack_until[i] = -1;
      trk_op[i] = -1;
      link_at[i] = -1;
      acq_line[i] = -1;
      acq_tmo[i] = 0;
      tmo_wait[i] = 0;
      slot[i] = rand_line();
    end
    for (int s = 0; s < STREAMS_USED; s++) begin
      stream_q[s].delete();
      stream_vis[s].delete();
      issue_pos[s]  = 0;
      stream_out[s] = 0;
      fail_seq[s]   = -1;
      err_model[s]  = 0;
      err_since[s]  = 0;
    end
    for (int l = 0; l < LINES; l++) begin
      chain[l].delete();
      // The home drops the bridge, so unwritten committed data is lost
      ref_value[l] = mem[l];
      owned[l] = 0;
      dirty[l] = 0;
      acq_out[l] = 0;
      wb_drop[l] = 0;
      last_grant[l] = -100;
      snoop_busy[l] = 0;
    end
    for (int t = 0; t < BURST_ENTRIES; t++) begin
      if (tag_busy[t]) ops[tag_op[t]].retired = 1;
      tag_busy[t] = 0;
    end
    events.delete();
    tmo_open = 0;
    wdone_q.delete();
    wdone_at.delete();
    link_q.delete();
    link_q_at.delete();
    for (int c = 0; c < 3; c++) begin
      copy_v[c] = 0;
      aexe_v[c] = 0;
    end
    for (int k = 0; k < `TCB_OPND_ENTRIES; k++) opnd_busy[k] = 0;
    snp_reads.delete();
    rlink_q.delete();
    rlink_q_at.delete();
    for (int r = 0; r < NUM_RT; r++) begin
      rd_doomed[r] = 0;
      rd_poisoned_at[r] = -1;
    end
    spoison_q.delete();
    spoison_at.delete();
    resolve_match = '0;
    fill_done_next = -1;
    pending_valid  = 0;
  endtask

  task automatic drive_idle();
    s_alloc_valid <= 0;
    s_wdone_valid <= 0;
    s_wlink_valid <= 0;
    s_rlink_valid <= 0;
    insert_match_vec <= '0;
    s_poison_valid <= 0;
    s_aexe_done_valid <= 0;
    class_allow <= '1;
    head_vec <= '0;
    oldest_vec <= '0;
    issue_vec <= '0;
    acq_ready_rand <= 0;
    rel_ready_rand <= 0;
    ack_due_vec <= '0;
    s_rsp0_valid <= 0;
    s_rsp1_valid <= 0;
    s_dat_valid <= 0;
    s_tmo_valid <= 0;
    s_fill_done_valid <= 0;
    m_copy_ready <= 0;
    s_copy_done_valid <= 0;
    s_snp_valid <= 0;
    stream_err <= '0;
  endtask

  // Op generator
  function automatic int new_op();
    int o = op_count++;
    int kind = $urandom_range(99, 0);
    ops[o] = '{default: 0};
    ops[o].idx = -1;
    ops[o].stream = $urandom_range(STREAMS_USED - 1, 0);
    ops[o].line = $urandom_range(HOT_LINES - 1, 0);
    ops[o].relaxed = chance(20);
    ops[o].nosnoop = chance(8);
    ops[o].data = rand_line();
    if (run_mode) begin
      // Throughput run: one stream of full-line writes over distinct lines
      ops[o].stream = 0;
      ops[o].line = HOT_LINES + (run_alloc % RUN_LINES);
      ops[o].relaxed = 0;
      ops[o].nosnoop = 0;
      ops[o].mask = '1;
    end else if (kind < 45) ops[o].mask = '1;
    else if (kind < 50) ops[o].mask = '0;
    else ops[o].mask = {$urandom(), $urandom()} & {$urandom(), $urandom()};
    ops[o].qos_class = (ops[o].stream == 3) ? 3 : $urandom_range(2, 0);
    if (!run_mode && chance(atomic_pct)) begin
      int k = free_opnd();
      if (k >= 0) begin
        // Atomic: ordered like a non-relaxed write, acquires with an empty mask
        ops[o].atomic = 1;
        ops[o].opnd = k;
        ops[o].relaxed = 0;
        ops[o].nosnoop = 0;
        ops[o].mask = '0;
        ops[o].loc_mask = 64'hff << (8 * $urandom_range(7, 0));
        ops[o].loc_data = rand_line();
      end
    end
    return o;
  endfunction

  function automatic int free_opnd();
    for (int k = 0; k < `TCB_OPND_ENTRIES; k++) if (!opnd_busy[k]) return k;
    return -1;
  endfunction

  function automatic bit is_read(int node);
    return node >= NUM_WT;
  endfunction

  // Link predecessor field: read bit and index
  function automatic logic [IDX_W:0] pred_code(int node);
    return is_read(node) ? {1'b1, IDX_W'(node - NUM_WT)} : {1'b0, IDX_W'(node)};
  endfunction

  function automatic int free_tag();
    for (int t = 0; t < BURST_ENTRIES; t++) if (!tag_busy[t]) return t;
    return -1;
  endfunction

  function automatic int head_of(int line);
    if (chain[line].size() == 0) return -1;
    if (is_read(chain[line][0])) return -1;
    if (link_at[chain[line][0]] > cycle + 1) return -1;
    return chain[line][0];
  endfunction

  // A Grant or coherent data reaches the tracker in the next cycle
  function automatic void owe_ack(int idx);
    if (ack_hold_max > 0) ack_until[idx] = cycle + 1 + $urandom_range(ack_hold_max, 1);
  endfunction

  function automatic void schedule(longint when, ev_kind_t kind, int idx, int line, logic [2:0] op,
                                   bit err, line_t data);
    ev_t e;
    if (kind == EV_TMO) tmo_wait[idx]++;
    e.when = when;
    e.kind = kind;
    e.idx  = idx;
    e.line = line;
    e.op   = op;
    e.err  = err;
    e.data = data;
    events.push_back(e);
  endfunction

  // Commit check against the reference value of the line
  function automatic void commit_check(int i, string how);
    int o = trk_op[i];
    line_t expect_value;
    // An ordinary commit passes the ring in its own cycle. A landing, and a snoop that commits
    // an atomic, pass from the next cycle, once the tracker holds the commit.
    longint pass_from = (how == "ordinary") ? cycle : cycle + 1;
    if (o < 0) begin
      fail($sformatf("%s commit of idle tracker %0d", how, i));
      return;
    end
    expect_value = merge(ops[o].mask, ops[o].data, ref_value[ops[o].line]);
    check(slot[i] == expect_value, $sformatf(
          "%s commit of tracker %0d op %0d line %0d: slot differs from reference",
          how,
          i,
          o,
          ops[o].line
          ));
    check(!ops[o].committed, $sformatf("op %0d committed twice", o));
    check(!ops[o].must_fail, $sformatf("op %0d committed after its own failure", o));
    check(owned[ops[o].line], $sformatf("op %0d committed without the line", o));
    if (!ops[o].relaxed) begin
      // Every older op of the stream is visible or failed
      foreach (stream_q[ops[o].stream][k]) begin
        int p = trk_op[stream_q[ops[o].stream][k]];
        if (p >= 0 && p < o && !ops[p].committed && !(ops[p].retired))
          fail($sformatf("op %0d committed before older op %0d of stream %0d", o, p, ops[o].stream
               ));
      end
      check(fail_seq[ops[o].stream] < 0 || fail_seq[ops[o].stream] > o, $sformatf(
            "op %0d committed after older op %0d of its stream failed", o, fail_seq[ops[o].stream]
            ));
    end else if (err_model[ops[o].stream] && cycle > err_since[ops[o].stream] + 2) begin
      fail($sformatf("relaxed op %0d committed in a stream in error", o));
    end
    if (how == "ordinary" && err_model[ops[o].stream])
      check(cycle < err_since[ops[o].stream], $sformatf(
            "op %0d committed at its commit point after stream %0d entered the error state",
            o,
            ops[o].stream
            ));
    if (run_mode) begin
      if (run_commits == 0) run_first = cycle;
      run_last = cycle;
      run_commits++;
    end

    // Track runs of commits on consecutive cycles in one stream
    if (how == "ordinary" && !ops[o].relaxed) begin
      int s = ops[o].stream;
      run_len[s] = (last_commit[s] == cycle - 1) ? run_len[s] + 1 :
          ((last_commit[s] == cycle) ? run_len[s] : 1);
      last_commit[s] = cycle;
      if (run_len[s] > best_run) best_run = run_len[s];
    end
    // An atomic executes in its commit cycle and its new bytes are visible from then on
    if (ops[o].atomic) begin
      check(how == "ordinary", $sformatf("atomic op %0d committed by inheritance", o));
      // A snoop that decides on an atomic without its grant commits it, and the execution
      // follows in the next cycle
      if (s_snp_valid && int'(s_snp_idx) == i && !(m_aexe_valid && int'(m_aexe_idx) == i)) begin
        force_due_idx  = i;
        force_due_opnd = ops[o].opnd;
        pass_from = cycle + 1;
        n_aexe_forced++;
      end else begin
        check(m_aexe_valid && int'(m_aexe_idx) == i && int'(m_aexe_opnd) == ops[o].opnd, $sformatf(
              "atomic op %0d commits without its execution", o));
      end
      expect_value = merge(ops[o].loc_mask, ops[o].loc_data, expect_value);
      n_atomic++;
    end
    ops[o].committed = 1;
    ops[o].commit_at = cycle;
    ops[o].pass_from = pass_from;
    ref_value[ops[o].line] = expect_value;
    dirty[ops[o].line] = 1;
    n_commit++;
  endfunction

  // Operand entry returns once the atomic has retired and its result has landed
  function automatic void opnd_release(int o);
    if (ops[o].atomic && ops[o].retired && (!ops[o].committed || ops[o].landed))
      opnd_busy[ops[o].opnd] = 0;
  endfunction

  // One clock of the environment
  task automatic step();
    bit [NUM_WT-1:0] next_head;
    bit [NUM_WT-1:0] next_oldest;
    bit [NUM_WT-1:0] next_issue;
    int rsp_n;
    int o;
    bit forced;
    line_t snp_value;

    // Reads of this cycle. The snoop handler delays a read of a slot whose atomic result has
    // not landed yet.
    begin
      snp_read_t keep_reads[$];
      foreach (snp_reads[r]) begin
        snp_read_t rd = snp_reads[r];
        bit wait_land = 0;
        for (int c = 0; c < 3; c++) if (aexe_v[c] && aexe_slot_p[c] == rd.slot) wait_land = 1;
        // The execution of an atomic that this snoop committed goes out with this read
        if (force_due_idx == rd.slot) wait_land = 1;
        if (wait_land) begin
          keep_reads.push_back(rd);
          n_snp_wait++;
          continue;
        end
        snp_value = slot[rd.slot];
        // The home takes an answer only from the owner it snooped
        if (!owned[rd.line]) begin
          n_snp_unowned++;
        end else if (rd.data) begin
          check(snp_value == ref_value[rd.line], $sformatf(
                "snoop data of line %0d from slot %0d differs from reference", rd.line, rd.slot));
          mem[rd.line] = snp_value;
          wb_drop[rd.line] = 1;
          n_snp_data++;
        end else begin
          check(!dirty[rd.line], $sformatf(
                "snoop answered I while line %0d holds committed data", rd.line));
        end
        owned[rd.line] = 0;
        dirty[rd.line] = 0;
        // A CPU store after the snoop
        if (chance(50)) begin
          mem[rd.line] = merge({$urandom(), $urandom()}, rand_line(), mem[rd.line]);
        end
        ref_value[rd.line]  = mem[rd.line];
        snoop_busy[rd.line] = 0;
      end
      snp_reads = keep_reads;
    end

    // Copy accepted: read the source now
    if (m_copy_valid && m_copy_ready) begin
      int so = trk_op[m_copy_src];
      int dop = trk_op[m_copy_dst];
      check(so >= 0 && ops[so].committed && !ops[so].released, $sformatf(
            "copy from tracker %0d that does not hold a committed line", m_copy_src));
      check(so >= 0 && (!ops[so].atomic || ops[so].landed), $sformatf(
            "copy from atomic tracker %0d before its result landed", m_copy_src));
      check(!m_aexe_valid, "copy and atomic execution in one cycle");
      if (so >= 0 && ops[so].atomic) n_copy_atomic++;
      check(dop >= 0 && so >= 0 && ops[dop].line == ops[so].line, "copy between lines");
      check(dop >= 0 && m_copy_mask == ops[dop].mask, "copy mask differs from the op mask");
      copy_v[0] = 1;
      copy_dst_p[0] = m_copy_dst;
      copy_mask_p[0] = m_copy_mask;
      copy_data_p[0] = slot[m_copy_src];
      n_copy++;
    end

    // A grant that reaches an atomic after its stream entered the error state must neither
    // execute nor commit it, and the atomic must fail
    if (u_dut.aexe_grant_valid_reg) begin
      int g = int'(u_dut.aexe_grant_idx_reg);
      o = trk_op[g];
      if (o >= 0 && ops[o].atomic && !ops[o].committed && err_model[ops[o].stream] &&
          err_since[ops[o].stream] <= cycle) begin
        check(!(m_aexe_valid && int'(m_aexe_idx) == g), $sformatf(
              "atomic op %0d executes on a grant after its stream entered the error state", o));
        check(!dut_commit[g], $sformatf(
              "atomic op %0d commits on a grant after its stream entered the error state", o));
        ops[o].err_granted = 1;
        n_agrant_err++;
      end
    end

    // Atomic execution: the atomic unit reads the slot now and lands two cycles later. An
    // execution that a snoop committed goes with the snoop's read of the slot, so only the
    // others need a free copy slot.
    forced = 0;
    if (force_due_idx >= 0) begin
      check(
          m_aexe_valid && int'(m_aexe_idx) == force_due_idx && int'(m_aexe_opnd) == force_due_opnd,
          $sformatf("no execution after a snoop committed the atomic of tracker %0d", force_due_idx
          ));
      forced = m_aexe_valid && int'(m_aexe_idx) == force_due_idx;
      force_due_idx = -1;
    end
    if (m_aexe_valid) begin
      int ao = trk_op[m_aexe_idx];
      check(m_copy_ready || forced, "atomic execution without a free copy slot");
      check(ao >= 0 && ops[ao].atomic && !ops[ao].executed, $sformatf(
            "execution from tracker %0d that holds no atomic waiting to execute", m_aexe_idx));
      if (ao >= 0) begin
        aexe_v[0] = 1;
        aexe_slot_p[0] = int'(m_aexe_idx);
        aexe_op_p[0] = ao;
        aexe_data_p[0] = merge(ops[ao].loc_mask, ops[ao].loc_data, slot[m_aexe_idx]);
        ops[ao].executed = 1;
        n_aexe++;
      end
    end

    // Release accepted: read the slot now
    if (m_rel_valid && m_rel_ready) begin
      o = trk_op[m_rel_idx];
      if (trace)
        $display("trace %0d: release op %0d tracker %0d kind %0d", cycle, o, m_rel_idx, m_rel_op);
      if (o < 0) begin
        fail($sformatf("release from idle tracker %0d", m_rel_idx));
      end else begin
        check(m_rel_addr == LINE_BASE + 42'(ops[o].line), "release address");
        case (m_rel_op)
          `TCB_REL_WRITE_BACK: begin
            check(ops[o].committed && !ops[o].released, $sformatf(
                  "WriteBack from tracker %0d whose line is not committed and held", m_rel_idx));
            check(owned[ops[o].line], "WriteBack of a line the home does not see held");
            check(slot[m_rel_idx] == ref_value[ops[o].line], $sformatf(
                  "WriteBack data of line %0d differs from reference", ops[o].line));
            check(m_rel_be == '1, "WriteBack byte enables");
            check(!ops[o].atomic || ops[o].landed,
                  "WriteBack of an atomic before its result landed");
            dirty[ops[o].line]   = 0;
            wb_drop[ops[o].line] = 0;
            acq_line[m_rel_idx]  = ops[o].line;
            if (ops[o].wb_late > 0) begin
              // Directed: the WriteBack arrives late, and the case times it out itself
              schedule(cycle + ops[o].wb_late, EV_WB_ARRIVE, m_rel_idx, ops[o].line, 0, 0,
                       slot[m_rel_idx]);
            end else if (chance(tmo_pct)) begin
              // WriteBack timeout: the WbAck comes late
              schedule(cycle + 1, EV_TMO, m_rel_idx, ops[o].line, 0, 0, '0);
              schedule(cycle + $urandom_range(8, 3), EV_WB_ARRIVE, m_rel_idx, ops[o].line, 0, 0,
                       slot[m_rel_idx]);
            end else begin
              schedule(cycle + $urandom_range(8, 1), EV_WB_ARRIVE, m_rel_idx, ops[o].line, 0, 0,
                       slot[m_rel_idx]);
            end
            ops[o].released = 1;
            n_wb++;
          end
          `TCB_REL_CLEAN_EVICT: begin
            check(!ops[o].committed, "CleanEvict from a committed op");
            check(!dirty[ops[o].line], "CleanEvict of a dirty line");
            owned[ops[o].line] = 0;
            ops[o].released = 1;
            n_ce++;
          end
          `TCB_REL_WRITE_NO_SNOOP: begin
            check(ops[o].nosnoop, "WriteNoSnoop from a coherent op");
            check(!owned[ops[o].line], "WriteNoSnoop while the line is held");
            check(m_rel_be == ops[o].mask, "WriteNoSnoop byte enables");
            check(merge(ops[o].mask, slot[m_rel_idx], '0) == merge(ops[o].mask, ops[o].data, '0),
                  "WriteNoSnoop data");
            acq_line[m_rel_idx] = ops[o].line;
            if (chance(tmo_pct)) begin
              // Timed out WriteNoSnoop, answered late with Error so it has no effect
              ops[o].must_fail   = 1;
              ops[o].fail_type   = `TCB_ERR_TIMEOUT;
              acq_tmo[m_rel_idx] = 1;
              schedule(cycle + $urandom_range(6, 2), EV_TMO, m_rel_idx, ops[o].line, 0, 0, '0);
              schedule(cycle + $urandom_range(60, 10), EV_RSP, m_rel_idx, ops[o].line,
                       `TCB_RSP_ERROR, 0, '0);
            end else if (chance(err_pct)) begin
              ops[o].must_fail = 1;
              ops[o].fail_type = `TCB_ERR_FABRIC;
              schedule(cycle + $urandom_range(12, 2), EV_RSP, m_rel_idx, ops[o].line,
                       `TCB_RSP_ERROR, 0, '0);
            end else begin
              schedule(cycle + $urandom_range(12, 2), EV_RSP, m_rel_idx, ops[o].line,
                       `TCB_RSP_NS_COMP, 0, '0);
            end
            n_wns++;
          end
          default: fail("release opcode");
        endcase
      end
    end

    // Acquire accepted
    if (m_acq_valid && m_acq_ready) begin
      o = trk_op[m_acq_idx];
      if (trace) $display("trace %0d: acquire op %0d tracker %0d", cycle, o, m_acq_idx);
      if (o < 0) begin
        fail($sformatf("acquire from idle tracker %0d", m_acq_idx));
      end else begin
        int l = ops[o].line;
        longint due = cycle + (run_mode ? RUN_GRANT : $urandom_range(30, 3));
        if (ops[o].rsp_delay > 0) due = cycle + ops[o].rsp_delay;
        if (ops[o].grant_at > cycle + 1) due = ops[o].grant_at;
        // A directed late answer: time out at the due cycle, answer late_delay cycles later
        if (ops[o].late_delay > 0) begin
          ops[o].must_fail = 1;
          ops[o].fail_type = `TCB_ERR_TIMEOUT;
          schedule(due, EV_TMO, m_acq_idx, l, 0, 0, '0);
          due = due + ops[o].late_delay;
          ops[o].answer_at = due;
          acq_tmo[m_acq_idx] = 1;
        end
        check(head_vec[m_acq_idx], "acquire from a tracker that is not head");
        check(!acq_out[l], $sformatf("two acquires in flight for line %0d", l));
        check(!owned[l], $sformatf("acquire of line %0d that the bridge holds", l));
        check(!ops[o].nosnoop, "acquire from a non-snooped op");
        check(m_acq_op == ((ops[o].mask == '1) ? `TCB_ACQ_CLAIM_UNIQUE : `TCB_ACQ_READ_UNIQUE),
              "acquire opcode");
        check(m_acq_addr == LINE_BASE + 42'(l), "acquire address");
        if (ordered_model[ops[o].stream] && cycle >= ordered_since[ops[o].stream] + 2)
          check(oldest_vec[m_acq_idx], "acquire in ordered mode from a tracker that is not oldest");
        acq_out[l] = 1;
        ops[o].acquired = 1;
        acq_line[m_acq_idx] = l;
        // Keep a directed late answer marked as timed out, so a late Error leaves the op failed
        // by its timeout
        acq_tmo[m_acq_idx] = ops[o].late_delay > 0;
        if (ops[o].late_delay == 0 && chance(tmo_pct)) begin
          ops[o].must_fail = 1;
          ops[o].fail_type = `TCB_ERR_TIMEOUT;
          schedule(due, EV_TMO, m_acq_idx, l, 0, 0, '0);
          due = due + $urandom_range(60, 1);
          acq_tmo[m_acq_idx] = 1;
        end
        if (chance(err_pct) || ops[o].rsp_error) begin
          if (!acq_tmo[m_acq_idx]) begin
            ops[o].must_fail = 1;
            ops[o].fail_type = `TCB_ERR_FABRIC;
          end
          schedule(due, EV_RSP, m_acq_idx, l, `TCB_RSP_ERROR, 0, '0);
        end else if (m_acq_op == `TCB_ACQ_CLAIM_UNIQUE) begin
          schedule(due, EV_RSP, m_acq_idx, l, `TCB_RSP_GRANT, 0, '0);
        end else begin
          bit derr = chance(err_pct);
          if (derr && !acq_tmo[m_acq_idx]) begin
            ops[o].must_fail = 1;
            ops[o].fail_type = `TCB_ERR_DATA;
          end
          schedule(due, EV_DAT, m_acq_idx, l, 0, derr, '0);
        end
      end
    end

    // Writes of this cycle: fill, copy landing
    if (fill_done_next >= 0) fill_done_next = -1;
    foreach (events[e]) begin
      if (events[e].kind == EV_FILL && events[e].when == cycle) begin
        check(fill_mask_idx == IDX_W'(events[e].idx), "fill mask index");
        slot[events[e].idx] = merge(fill_mask, slot[events[e].idx], events[e].data);
        fill_done_next = events[e].idx;
      end
    end
    if (copy_v[2]) begin
      check(s_copy_done_valid && s_copy_done_dst == IDX_W'(copy_dst_p[2]), "copy done");
      slot[copy_dst_p[2]] = merge(copy_mask_p[2], slot[copy_dst_p[2]], copy_data_p[2]);
    end
    if (aexe_v[2]) begin
      slot[aexe_slot_p[2]] = aexe_data_p[2];
      ops[aexe_op_p[2]].landed = 1;
      opnd_release(aexe_op_p[2]);
    end

    // Commits of this cycle
    for (int i = 0; i < NUM_WT; i++) begin
      if (dut_commit[i]) commit_check(i, "ordinary");
      if (dut_land[i]) begin
        commit_check(i, "inherited");
        n_land++;
      end
    end
    if (|dut_land) begin
      int src = int'(u_dut.copy2_src_reg);
      if (trk_op[src] >= 0) ops[trk_op[src]].released = 1;
    end

    // Snoop decided this cycle
    if (s_snp_valid) begin
      int l = snp_decide_line;
      o = trk_op[s_snp_idx];
      snp_reads.push_back('{line: l, slot: int'(s_snp_slot), data: s_snp_data});
      if (s_snp_data && o >= 0 && !ops[o].released && s_snp_slot == s_snp_idx) ops[o].released = 1;
      if (s_snp_data && s_snp_slot != s_snp_idx && trk_op[s_snp_slot] >= 0)
        ops[trk_op[s_snp_slot]].released = 1;
      check(l >= 0 && o >= 0 && ops[o].line == l, "snoop target line");
      n_snp++;
    end

    // Loss events and races of interest
    if (m_loss_valid) n_loss++;
    if (u_dut.copy2_valid_reg && u_dut.copy2_cancel_reg) n_cancel++;
    if (u_dut.snp_redirect) n_redirect++;
    if (s_snp_valid && s_snp_data && m_rel_valid && m_rel_ready && m_rel_idx == s_snp_idx)
      n_snp_wb++;

    if (turn_check) report_turn_check();

    // Retirement
    if (m_retire_valid) begin
      int t = int'(m_retire_tag);
      if (!tag_busy[t]) begin
        fail($sformatf("retire of tag %0d with no line op", t));
      end else begin
        o = tag_op[t];
        check(!ops[o].retired, $sformatf("op %0d retired twice", o));
        if (ops[o].atomic && m_retire_err) begin
          check(m_afail_valid && int'(m_afail_opnd) == ops[o].opnd, $sformatf(
                "failed atomic op %0d retires without its failure to the atomic unit", o));
          n_afail++;
        end else begin
          check(!m_afail_valid, "atomic failure without a failed atomic retiring");
        end
        if (m_retire_err) begin
          check(!ops[o].committed, $sformatf("op %0d retired failed after its commit", o));
          if (o > fail_seq[ops[o].stream]) fail_seq[ops[o].stream] = o;
          // A failed op passes from the cycle in which its retirement shows
          if (ops[o].pass_from < 0) ops[o].pass_from = cycle;
          if (ops[o].must_fail && m_err_valid)
            check(int'(m_err_type) == ops[o].fail_type, $sformatf(
                  "error type %0d for op %0d, expected %0d", m_err_type, o, ops[o].fail_type));
          n_fail++;
        end else begin
          check(!ops[o].err_granted, $sformatf(
                "atomic op %0d retired OKAY after a grant in the error state", o));
          check(ops[o].committed, $sformatf("op %0d retired without a commit", o));
          check(!ops[o].must_fail, $sformatf("op %0d retired OK after its own failure", o));
          check(!ops[o].chain_fail, $sformatf("op %0d retired OK behind a quarantined head", o));
        end
        if (trace)
          $display(
              "trace %0d: retire op %0d tracker %0d err %0d", cycle, o, ops[o].idx, m_retire_err
          );
        ops[o].retired = 1;
        opnd_release(o);
        tag_busy[t] = 0;
        stream_out[ops[o].stream]--;
        n_retire++;
      end
    end

    if (m_afail_valid)
      check(m_retire_valid && m_retire_err, "atomic failure outside a failed retirement");

    // Every timeout is logged once; a late one comes without a failed retirement
    if (m_err_valid && !(m_retire_valid && m_retire_err)) begin
      check(m_err_type == `TCB_ERR_TIMEOUT, "error log without a failed retirement");
      n_wb_tmo++;
    end
    if (trace && m_err_valid)
      $display(
          "trace %0d: error log type %0d line %0h retire %0d err %0d tag %0d",
          cycle,
          m_err_type,
          m_err_addr,
          m_retire_valid,
          m_retire_err,
          m_retire_tag
      );
    if (m_err_valid && m_err_type == `TCB_ERR_TIMEOUT) begin
      tmo_open--;
      check(tmo_open >= 0, "timeout logged more often than delivered");
    end
    if (u_dut.poison_valid_reg) n_poison++;
    if (m_err_valid) n_err_log++;

    // Chain failure to the read side: only a read behind a quarantined head, once. The read
    // fails and tells the write behind it two cycles later, as the read tracker's walker does.
    if (m_poison_valid) begin
      int r = int'(m_poison_idx);
      int l = -1;
      int pos = -1;
      check(rd_doomed[r], $sformatf("read %0d failed, but no quarantined head is ahead of it", r));
      check(rd_poisoned_at[r] < 0, $sformatf("read %0d failed twice", r));
      rd_poisoned_at[r] = cycle;
      n_rpoison++;
      for (int ln = 0; ln < LINES; ln++)
      foreach (chain[ln][k])
      if (chain[ln][k] == NUM_WT + r) begin
        l   = ln;
        pos = k;
      end
      if (l >= 0 && pos + 1 < chain[l].size() && !is_read(chain[l][pos+1])) begin
        spoison_q.push_back(chain[l][pos+1]);
        spoison_at.push_back(cycle + 2);
      end
    end

    // Stream error register
    if (m_err_set_valid) begin
      int s = int'(m_err_set_stream);
      if (s < STREAMS_USED) begin
        if (!err_model[s]) err_since[s] = cycle + 1;
        err_model[s] = 1;
      end else begin
        fail("error set for an unused stream");
      end
    end

    // Chain removal
    if (m_leave_valid) begin
      o = trk_op[m_leave_idx];
      if (o < 0) begin
        fail($sformatf("leave of idle tracker %0d", m_leave_idx));
      end else begin
        check(head_vec[m_leave_idx], "leave of a tracker that is not head");
        check(chain[ops[o].line].size() > 0 && chain[ops[o].line][0] == int'(m_leave_idx),
              "leave of a tracker that is not first in its chain");
        if (chain[ops[o].line].size() > 0 && chain[ops[o].line][0] == int'(m_leave_idx))
          void'(chain[ops[o].line].pop_front());
        ops[o].left = 1;
        ops[o].left_at = cycle;
      end
    end

    // Fence: the visible ring head of each stream, once its op has committed or failed and
    // retired
    begin
      logic [NUM_WT-1:0] fence_model = '0;
      for (int s = 0; s < STREAMS_USED; s++) begin
        if (stream_q[s].size() > 0 && stream_vis[s][0] <= cycle) begin
          int p = trk_op[stream_q[s][0]];
          if (p >= 0 && ops[p].pass_from >= 0 && ops[p].pass_from <= cycle)
            fence_model[stream_q[s][0]] = 1;
        end
      end
      check(fence_vec == fence_model, $sformatf(
            "fence vector %h, model %h", fence_vec, fence_model));
      n_fence += $countones(fence_model);
    end

    // Ring: issue advance, then commit pointer
    for (int s = 0; s < STREAMS_USED; s++) begin
      if (issue_pos[s] < stream_q[s].size() && stream_vis[s][issue_pos[s]] <= cycle) begin
        if (issue_adv_vec[stream_q[s][issue_pos[s]]]) issue_pos[s]++;
      end
      if (stream_q[s].size() > 0 && stream_vis[s][0] <= cycle) begin
        int i = stream_q[s][0];
        if (pass_vec[i]) begin
          o = trk_op[i];
          check(o >= 0 && (ops[o].committed || ops[o].retired), $sformatf(
                "tracker %0d passed while neither committed nor failed", i));
          if (o >= 0) ops[o].fenced = 1;
          void'(stream_q[s].pop_front());
          void'(stream_vis[s].pop_front());
          if (issue_pos[s] > 0) issue_pos[s]--;
        end
      end
    end

    // Reservations: no allocation for a class that is not allowed, and every op that has not
    // retired is counted in its class
    if (s_alloc_valid && !class_allow[s_alloc_class]) begin
      check(!s_alloc_ready, $sformatf(
            "allocation ready for class %0d, which is not allowed", s_alloc_class));
      n_class_block++;
    end
    begin
      int held_model[4] = '{0, 0, 0, 0};
      for (int t = 0; t < BURST_ENTRIES; t++)
      if (tag_busy[t] && ops[tag_op[t]].alloc_at <= cycle - 2)
        held_model[ops[tag_op[t]].qos_class]++;
      for (int c = 0; c < 4; c++)
      check(int'(class_held[c*CNT_W+:CNT_W]) >= held_model[c], $sformatf(
            "class %0d counts %0d held trackers, fewer than its %0d open ops",
            c,
            class_held[c*CNT_W+:CNT_W],
            held_model[c]
            ));
      n_class_checked++;
    end

    // Allocation
    if (s_alloc_valid && s_alloc_ready) begin
      int i = int'(s_alloc_idx);
      o = pending_op;
      if (ack_due_vec[i]) n_alloc_owing++;
      check(class_allow[s_alloc_class], $sformatf(
            "allocation for class %0d, which is not allowed", s_alloc_class));
      ops[o].alloc_at = cycle;
      ops[o].pass_from = -1;
      if (trk_op[i] >= 0) begin
        int p = trk_op[i];
        check(ops[p].fenced && ops[p].retired && ops[p].left, $sformatf(
              "tracker %0d reused before its op %0d was passed, retired and removed", i, p));
        check(acq_line[i] < 0, $sformatf("tracker %0d reused with a request outstanding", i));
        check(!ops[p].atomic || !ops[p].committed || ops[p].landed, $sformatf(
              "tracker %0d reused before the result of its atomic op %0d landed", i, p));
      end
      trk_op[i] = o;
      ops[o].idx = i;
      slot[i] = rand_line();
      stream_q[ops[o].stream].push_back(i);
      stream_vis[ops[o].stream].push_back(cycle + 2);
      chain[ops[o].line].push_back(i);
      link_at[i] = cycle + LINK_LATENCY;
      link_q.push_back(i);
      link_q_at.push_back(cycle + LINK_LATENCY);
      wdone_q.push_back(i);
      wdone_at.push_back(cycle + (run_mode ? 2 : $urandom_range(10, 2)));
      if (run_mode) run_alloc++;
      tag_busy[ops[o].tag] = 1;
      tag_op[ops[o].tag]   = o;
      stream_out[ops[o].stream]++;
      pending_valid = 0;
      n_alloc++;
    end

    // Fabric events due now
    rsp_n = 0;
    s_rsp0_valid <= 0;
    s_rsp1_valid <= 0;
    s_dat_valid  <= 0;
    s_tmo_valid  <= 0;
    begin
      ev_t keep[$];
      bit dat_used = 0;
      bit tmo_used = 0;
      bit fill_used = 0;
      foreach (events[e]) begin
        ev_t ev = events[e];
        bit  done = 0;
        if (ev.when <= cycle + 1) begin
          case (ev.kind)
            EV_RSP: begin
              if (rsp_n < 2 && !snoop_busy[ev.line] && tmo_wait[ev.idx] == 0) begin
                bit late = acq_tmo[ev.idx];
                if (rsp_n == 0) begin
                  s_rsp0_valid <= 1;
                  s_rsp0_op <= ev.op;
                  s_rsp0_idx <= IDX_W'(ev.idx);
                end else begin
                  s_rsp1_valid <= 1;
                  s_rsp1_op <= ev.op;
                  s_rsp1_idx <= IDX_W'(ev.idx);
                end
                rsp_n++;
                done = 1;
                if (ev.op == `TCB_RSP_GRANT) begin
                  owe_ack(ev.idx);
                  owned[ev.line] = 1;
                  last_grant[ev.line] = cycle + 1;
                  acq_out[ev.line] = 0;
                end else if (ev.op == `TCB_RSP_ERROR) begin
                  if (trk_op[ev.idx] >= 0 && !ops[trk_op[ev.idx]].nosnoop) acq_out[ev.line] = 0;
                end else if (ev.op == `TCB_RSP_NS_COMP) begin
                  int no = trk_op[ev.idx];
                  if (!late && no >= 0) begin
                    mem[ev.line] = merge(ops[no].mask, ops[no].data, mem[ev.line]);
                    ref_value[ev.line] = mem[ev.line];
                    ops[no].committed = 1;
                    // The tracker takes NsComp in the next cycle and passes from the one after
                    ops[no].pass_from = cycle + 2;
                    n_commit++;
                  end
                end
                acq_line[ev.idx] = -1;
                acq_tmo[ev.idx]  = 0;
              end
            end
            EV_DAT: begin
              if (!dat_used && !snoop_busy[ev.line] && tmo_wait[ev.idx] == 0) begin
                s_dat_valid <= 1;
                s_dat_idx   <= IDX_W'(ev.idx);
                s_dat_err   <= ev.err;
                dat_used = 1;
                done = 1;
                acq_out[ev.line] = 0;
                acq_line[ev.idx] = -1;
                acq_tmo[ev.idx] = 0;
                if (!ev.err) begin
                  owe_ack(ev.idx);
                  owned[ev.line] = 1;
                  last_grant[ev.line] = cycle + 1;
                end
                begin
                  int fo = trk_op[ev.idx];
                  int fill_delay = (fo >= 0 && ops[fo].fill_delay > 0) ? ops[fo].fill_delay :
                      $urandom_range(3, 1);
                  schedule(cycle + 1 + fill_delay, EV_FILL, ev.idx, ev.line, 0, 0,
                           ev.err ? rand_line() : mem[ev.line]);
                end
              end
            end
            EV_TMO: begin
              if (!tmo_used) begin
                s_tmo_valid <= 1;
                s_tmo_idx   <= IDX_W'(ev.idx);
                tmo_used = 1;
                tmo_wait[ev.idx]--;
                // Every op queued behind the quarantined head fails, reads included
                begin
                  bit behind = 0;
                  foreach (chain[ev.line][k]) begin
                    int node = chain[ev.line][k];
                    if (behind && is_read(node)) rd_doomed[node-NUM_WT] = 1;
                    if (behind && !is_read(node) && trk_op[node] >= 0)
                      ops[trk_op[node]].chain_fail = 1;
                    if (node == ev.idx) behind = 1;
                  end
                end
                if (trace)
                  $display(
                      "trace %0d: timeout to tracker %0d op %0d", cycle + 1, ev.idx, trk_op[ev.idx]
                  );
                done = 1;
                tmo_open++;
                n_tmo++;
              end
            end
            EV_FILL: begin
              if (ev.when == cycle + 1 && !fill_used) begin
                fill_used = 1;
              end else if (ev.when <= cycle) begin
                done = 1;
              end else if (ev.when == cycle + 1) begin
                ev.when = ev.when + 1;
                events[e].when = ev.when;
              end
            end
            EV_WB_ARRIVE: begin
              if (ev.when <= cycle) begin
                if (!wb_drop[ev.line]) begin
                  mem[ev.line]   = ev.data;
                  owned[ev.line] = 0;
                end
                wb_drop[ev.line] = 0;
                done = 1;
                schedule(cycle + $urandom_range(run_mode ? RUN_WB_ACK - 2 : 10, 1), EV_RSP, ev.idx,
                         ev.line, `TCB_RSP_WB_ACK, 0, '0);
              end
            end
            default: done = 1;
          endcase
        end
        if (!done) keep.push_back(events[e]);
      end
      events = keep;
    end

    // Fill write next cycle
    fill_mask_idx <= '0;
    foreach (events[e]) begin
      if (events[e].kind == EV_FILL && events[e].when == cycle + 1)
        fill_mask_idx <= IDX_W'(events[e].idx);
    end
    s_fill_done_valid <= fill_done_next >= 0;
    s_fill_done_idx   <= IDX_W'((fill_done_next >= 0) ? fill_done_next : 0);

    // Copy pipeline
    copy_v[2] = copy_v[1];
    copy_dst_p[2] = copy_dst_p[1];
    copy_mask_p[2] = copy_mask_p[1];
    copy_data_p[2] = copy_data_p[1];
    copy_v[1] = copy_v[0];
    copy_dst_p[1] = copy_dst_p[0];
    copy_mask_p[1] = copy_mask_p[0];
    copy_data_p[1] = copy_data_p[0];
    copy_v[0] = 0;
    s_copy_done_valid <= copy_v[2];
    s_copy_done_dst <= IDX_W'(copy_dst_p[2]);
    m_copy_ready <= chance(copy_ready_pct);

    // Atomic unit pipeline
    aexe_v[2] = aexe_v[1];
    aexe_slot_p[2] = aexe_slot_p[1];
    aexe_op_p[2] = aexe_op_p[1];
    aexe_data_p[2] = aexe_data_p[1];
    aexe_v[1] = aexe_v[0];
    aexe_slot_p[1] = aexe_slot_p[0];
    aexe_op_p[1] = aexe_op_p[0];
    aexe_data_p[1] = aexe_data_p[0];
    aexe_v[0] = 0;
    s_aexe_done_valid <= aexe_v[2];
    s_aexe_done_idx <= IDX_W'(aexe_slot_p[2]);

    // Chain heads and links for the next cycle
    s_wlink_valid <= 0;
    if (link_q.size() > 0 && link_q_at[0] == cycle + 1) begin
      int i = link_q.pop_front();
      int l = ops[trk_op[i]].line;
      int pos = -1;
      void'(link_q_at.pop_front());
      foreach (chain[l][k]) if (chain[l][k] == i) pos = k;
      s_wlink_valid <= 1;
      s_wlink_idx   <= IDX_W'(i);
      s_wlink_head  <= pos == 0;
      s_wlink_pred  <= (pos > 0) ? pred_code(chain[l][pos-1]) : '0;
    end
    s_poison_valid <= 0;
    if (spoison_q.size() > 0 && spoison_at[0] <= cycle + 1) begin
      s_poison_valid <= 1;
      s_poison_idx   <= IDX_W'(spoison_q.pop_front());
      void'(spoison_at.pop_front());
    end
    s_rlink_valid <= 0;
    if (rlink_q.size() > 0 && rlink_q_at[0] == cycle + 1) begin
      int node = rlink_q.pop_front();
      int pos = -1;
      int l = -1;
      void'(rlink_q_at.pop_front());
      for (int ln = 0; ln < LINES; ln++)
      foreach (chain[ln][k])
      if (chain[ln][k] == node) begin
        pos = k;
        l   = ln;
      end
      s_rlink_valid <= pos >= 0;
      s_rlink_idx   <= RT_IDX_W'(node - NUM_WT);
      s_rlink_head  <= pos == 0;
      s_rlink_pred  <= (pos > 0) ? pred_code(chain[l][pos-1]) : '0;
    end

    // Flag the writes on the line of an insert of two or three cycles before the next cycle,
    // whose link is still due. An insert of the last cycle, a write or a queued read, links
    // two cycles from now and matches the writes in the CAM table in this cycle, those
    // linked by now.
    begin
      logic [NUM_WT-1:0] match_now = '0;
      int lines[$];
      foreach (link_q_at[k])
      if (link_q_at[k] == cycle + 2) lines.push_back(ops[trk_op[link_q[k]]].line);
      foreach (rlink_q_at[k])
      if (rlink_q_at[k] == cycle + 2)
        for (int ln = 0; ln < LINES; ln++)
        foreach (chain[ln][j]) if (chain[ln][j] == rlink_q[k]) lines.push_back(ln);
      foreach (lines[k])
      foreach (chain[lines[k]][j]) begin
        int node = chain[lines[k]][j];
        if (!is_read(node) && link_at[node] <= cycle) match_now[node] = 1;
      end
      insert_match_vec <= match_now | resolve_match;
      resolve_match = match_now;
    end

    next_head = '0;
    for (int l = 0; l < LINES; l++) begin
      int h = head_of(l);
      if (h >= 0) next_head[h] = 1;
    end
    head_vec <= next_head;

    // Ring heads for the next cycle
    next_oldest = '0;
    next_issue  = '0;
    for (int s = 0; s < STREAMS_USED; s++) begin
      if (stream_q[s].size() > 0 && stream_vis[s][0] <= cycle + 1) next_oldest[stream_q[s][0]] = 1;
      if (issue_pos[s] < stream_q[s].size() && stream_vis[s][issue_pos[s]] <= cycle + 1)
        next_issue[stream_q[s][issue_pos[s]]] = 1;
    end
    oldest_vec <= next_oldest;
    issue_vec <= next_issue;

    // Line data complete
    s_wdone_valid <= 0;
    if (wdone_q.size() > 0 && wdone_at[0] <= cycle + 1) begin
      int i = wdone_q.pop_front();
      o = trk_op[i];
      void'(wdone_at.pop_front());
      slot[i] = merge(ops[o].mask, ops[o].data, slot[i]);
      s_wdone_valid <= 1;
      s_wdone_idx   <= IDX_W'(i);
      s_wdone_mask  <= ops[o].mask;
    end

    // Snoop for the next cycle, against the head the CAM will show
    s_snp_valid <= 0;
    if (chance(snoop_pct)) begin
      int l = $urandom_range(HOT_LINES - 1, 0);
      int h = -1;
      if (!snoop_busy[l] && (owned[l] || chance(15)) && cycle + 1 > last_grant[l] + SNOOP_QUIET)
        h = head_of(l);
      if (h >= 0) begin
        bit ev_due = 0;
        foreach (events[e])
        if ((events[e].kind == EV_RSP || events[e].kind == EV_DAT) &&
              events[e].line == l && events[e].when <= cycle + 1)
          ev_due = 1;
        if (!ev_due) begin
          s_snp_valid <= 1;
          s_snp_idx   <= IDX_W'(h);
          snoop_busy[l]   = 1;
          snp_decide_line = l;
        end
      end
    end

    // Allocation offer
    if (!pending_valid && allow_alloc && chance(alloc_pct)) begin
      int t = free_tag();
      int cand = new_op();
      int s = ops[cand].stream;
      if (run_mode && run_alloc + int'(pending_valid) >= RUN_OPS) begin
        op_count--;
      end else if (t >= 0 && stream_q[s].size() < ring_limit && !err_model[s] && !stream_err[s])
      begin
        ops[cand].tag = t;
        pending_op = cand;
        pending_valid = 1;
        if (ops[cand].atomic) opnd_busy[ops[cand].opnd] = 1;
      end else begin
        op_count--;
      end
    end
    s_alloc_valid <= pending_valid;
    if (pending_valid) begin
      s_alloc_stream <= `TCB_STREAM_W'(ops[pending_op].stream);
      s_alloc_class <= 2'(ops[pending_op].qos_class);
      // An atomic's relaxed bit is ignored, so drive it at random
      s_alloc_relaxed <= ops[pending_op].atomic ? 1'(chance(50)) : ops[pending_op].relaxed;
      s_alloc_nosnoop <= ops[pending_op].nosnoop;
      s_alloc_atop <= ops[pending_op].atomic ? 3'($urandom_range(3, 1)) : `TCB_ATOP_NONE;
      s_alloc_opnd <= `TCB_OPND_W'(ops[pending_op].opnd);
      s_alloc_id <= 8'(ops[pending_op].stream);
      s_alloc_tag <= TAG_W'(ops[pending_op].tag);
      s_alloc_addr <= LINE_BASE + 42'(ops[pending_op].line);
    end

    // Reservations: classes allowed at random in the mixed phases
    if (allow_random) begin
      logic [3:0] allow;
      for (int c = 0; c < 4; c++) allow[c] = chance(75);
      class_allow <= allow;
    end else begin
      class_allow <= '1;
    end

    // Handshakes and stream errors, cleared once a stream has no op outstanding
    acq_ready_rand <= chance(acq_ready_pct);
    rel_ready_rand <= chance(rel_ready_pct);

    // CompAcks owed from the cycle of the Grant or data
    begin
      logic [NUM_WT-1:0] due = '0;
      for (int i = 0; i < NUM_WT; i++) begin
        due[i] = ack_until[i] >= cycle + 1;
        if (due[i]) n_due_cycles++;
      end
      ack_due_vec <= due;
    end
    for (int s = 0; s < STREAMS_USED; s++) begin
      if (err_model[s] && stream_out[s] == 0 && !(pending_valid && ops[pending_op].stream == s)
          && chance(
              10
          )) begin
        err_model[s] = 0;
        fail_seq[s]  = -1;
      end
    end
    begin
      logic [NUM_STREAMS-1:0] se = '0;
      for (int s = 0; s < STREAMS_USED; s++) se[s] = err_model[s];
      stream_err <= se;
    end
  endtask

  initial begin
    longint drain_start;
    ops = new[MAX_OPS];
    op_count = 0;
    passed = 0;
    failed = 0;
    reports = 0;
    cycle = 0;
    {n_alloc, n_commit, n_retire, n_fail, n_wb, n_snp, n_snp_data, n_copy, n_land, n_loss} = '0;
    {n_tmo, n_ce, n_wns, n_cancel, n_snp_unowned, n_redirect, n_snp_wb} = '0;
    {n_wb_tmo, n_poison, tmo_open, best_run} = '0;
    {n_atomic, n_aexe, n_afail, n_snp_wait, n_class_block, n_class_checked, n_copy_atomic} = '0;
    n_aexe_forced = 0;
    n_agrant_err = 0;
    n_fence = 0;
    {n_due_cycles, n_alloc_owing} = '0;
    ack_hold_max = 0;
    force_due_idx = -1;
    {n_rpoison, n_err_log} = '0;
    atomic_pct = 0;
    allow_random = 0;
    run_mode = 0;
    run_alloc = 0;
    run_commits = 0;
    ring_limit = RING;
    for (int s = 0; s < STREAMS_USED; s++) begin
      last_commit[s] = -10;
      run_len[s] = 0;
    end
    for (int s = 0; s < STREAMS_USED; s++) ordered_model[s] = 0;
    for (int l = 0; l < LINES; l++) mem[l] = rand_line();
    for (int t = 0; t < BURST_ENTRIES; t++) tag_busy[t] = 0;
    model_reset();
    rst_n = 0;
    drive_idle();
    window <= 16'd4;
    drain <= 0;
    ordered_mode <= '0;
    fill_mask_idx <= '0;
    allow_alloc = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    allow_alloc = 1;
    alloc_pct = 60;
    snoop_pct = 0;
    err_pct = 0;
    tmo_pct = 0;
    acq_ready_pct = 80;
    rel_ready_pct = 80;
    copy_ready_pct = 85;
    $display("wr_tracker: %0d trackers, %0d streams, %0d lines, %0d cycles", NUM_WT, STREAMS_USED,
             LINES, CYCLES);
    @(negedge clk);
    env_on = 1;

    // Run only the leave link cases. They have their own file lists, so their result is
    // reported apart from the rest of this testbench.
    if (LEAVE_LINK) begin
      directed_leave_link(0, 0);
      directed_leave_link(1, 0);
      directed_leave_link(0, 1);
      directed_leave_link(1, 1);
      check(idle && free_count == CNT_W'(NUM_WT), "tracker idle after drain");
      check(tmo_open == 0, $sformatf("%0d timeouts never logged", tmo_open));
      $display("wr_tracker: %0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1);
      $finish;
    end

    while (cycle < CYCLES) begin
      @(stepped);
      if (cycle % PHASE_CYCLES == 0) begin
        // New phase: traffic shape and fault rates
        window <= 16'($urandom_range(24, 0));
        drain  <= chance(15);
        alloc_pct = $urandom_range(100, 20);
        snoop_pct = (cycle < 4000) ? 0 : $urandom_range(30, 0);
        err_pct   = (cycle < 8000 || chance(50)) ? 0 : $urandom_range(3, 0);
        tmo_pct   = (cycle < 8000 || chance(50)) ? 0 : $urandom_range(3, 0);
        begin
          logic [NUM_STREAMS-1:0] om = '0;
          for (int s = 0; s < STREAMS_USED; s++) begin
            om[s] = (cycle >= 6000) && chance(20);
            if (om[s] && !ordered_model[s]) ordered_since[s] = cycle + 1;
            ordered_model[s] = om[s];
          end
          ordered_mode <= om;
        end
        acq_ready_pct = $urandom_range(100, 30);
        rel_ready_pct = $urandom_range(100, 30);
        atomic_pct = (cycle < 2000) ? 0 : $urandom_range(12, 0);
        allow_random = (cycle >= 3000) && chance(60);
        case ($urandom_range(3, 0))
          0: ack_hold_max = 0;
          1: ack_hold_max = 4;
          2: ack_hold_max = 30;
          default: ack_hold_max = 90;
        endcase
      end
      if (cycle % PROGRESS_CYCLES == 0) begin
        $display(
            "wr_tracker: cycle %0d: %0d allocated, %0d committed, %0d retired (%0d failed), %0d WriteBacks, %0d snoops (%0d data), %0d copies (%0d landed), %0d losses, %0d timeouts",
            cycle, n_alloc, n_commit, n_retire, n_fail, n_wb, n_snp, n_snp_data, n_copy, n_land,
            n_loss, n_tmo);
      end
      if (cycle == RESET_AT) begin
        // Reset in mid-traffic
        $display("wr_tracker: reset at cycle %0d with %0d trackers busy", cycle,
                 NUM_WT - int'(free_count));
        env_on = 0;
        rst_n <= 0;
        drive_idle();
        @(posedge clk);
        cycle++;
        model_reset();
        @(posedge clk);
        cycle++;
        check(!s_alloc_ready && !m_acq_valid && !m_rel_valid && !m_retire_valid,
              "outputs quiet in reset");
        rst_n <= 1;
        @(negedge clk);
        env_on = 1;
      end
    end

    // Drain: no new ops, windows end
    drain_all();

    // Throughput run: one stream, ring of 128, grant after 80 cycles
    atomic_pct = 0;
    allow_random = 0;
    run_mode = 1;
    run_alloc = 0;
    run_commits = 0;
    ring_limit = 128;
    allow_alloc = 1;
    alloc_pct = 100;
    snoop_pct = 0;
    err_pct = 0;
    tmo_pct = 0;
    acq_ready_pct = 100;
    rel_ready_pct = 100;
    ack_hold_max = 3;
    drain <= 0;
    window <= 16'd16;
    ordered_mode <= '0;
    for (int s = 0; s < STREAMS_USED; s++) ordered_model[s] = 0;
    drain_start = cycle;
    while (run_commits < RUN_OPS && cycle - drain_start < RUN_BOUND) begin
      @(stepped);
    end
    $display(
        "wr_tracker: throughput run: %0d full-line writes of one stream committed, %0.3f lines per cycle",
        run_commits, real'(run_commits) / real'(run_last - run_first + 1));
    check(run_commits == RUN_OPS, "throughput run completes");
    check(NUM_WT < 128 || real'(run_commits) / real'(run_last - run_first + 1) >= 0.9,
          "throughput run reaches 0.9 lines per cycle");
    run_mode = 0;
    ack_hold_max = 0;
    drain_all();
    directed_error_window();
    drain_all();
    directed_read_chain();
    drain_all();
    directed_cross_poison();
    drain_all();
    directed_report_turn();
    drain_all();
    directed_alloc_owed();
    drain_all();
    directed_inherit_leave();
    drain_all();
    directed_atomic_grant_error();
    for (int l = 0; l < LINES; l++) begin
      check(mem[l] == ref_value[l], $sformatf("memory of line %0d differs from reference", l));
      check(!owned[l], $sformatf("line %0d still held after drain", l));
    end
    check(idle && free_count == CNT_W'(NUM_WT), "tracker idle after drain");
    check(class_held == '0, "no class holds a tracker after drain");
    check(tmo_open == 0, $sformatf("%0d timeouts never logged", tmo_open));
    check(n_commit > 1000 && n_wb > 100 && n_land > 10 && (NUM_WT < 8 || n_snp_data > 10),
          "traffic reached commits, WriteBacks, inheritance and snoops");
    check(n_atomic > 20 && n_aexe == n_atomic && n_afail > 0 && n_class_block > 100,
          "traffic reached atomic executions, atomic failures and refused classes");
    $display(
        "wr_tracker: totals: %0d allocated, %0d committed, %0d retired (%0d failed), %0d WriteBacks, %0d CleanEvicts, %0d WriteNoSnoops, %0d snoops (%0d data), %0d copies (%0d landed), %0d losses, %0d timeouts",
        n_alloc, n_commit, n_retire, n_fail, n_wb, n_ce, n_wns, n_snp, n_snp_data, n_copy, n_land,
        n_loss, n_tmo);
    $display(
        "wr_tracker: races: %0d copies cancelled by a snoop, %0d snoops redirected at a landing, %0d snoops with a WriteBack in the decide cycle, %0d late timeout logs, %0d chain failures (%0d to reads), %0d snoops to lines the home did not see held",
        n_cancel, n_redirect, n_snp_wb, n_wb_tmo, n_poison, n_rpoison, n_snp_unowned);
    $display(
        "wr_tracker: atomics: %0d executed (%0d committed by a snoop), %0d failed (%0d granted in the error state), %0d copies from a landed atomic, %0d snoop read cycles waiting for a landing",
        n_aexe, n_aexe_forced, n_afail, n_agrant_err, n_copy_atomic, n_snp_wait);
    $display(
        "wr_tracker: reservations: %0d cycles of an allocation refused for its class, class counts checked in %0d cycles",
        n_class_block, n_class_checked);
    $display(
        "wr_tracker: CompAcks: %0d tracker cycles owed, %0d allocations of a tracker that still owed one",
        n_due_cycles, n_alloc_owing);
    check(n_due_cycles > 1000 && n_alloc_owing > 0,
          "traffic reached owed CompAcks and allocations that had to take a tracker owing one");
    $display("wr_tracker: fence: %0d fence events, each checked against the ring model", n_fence);
    check(n_fence > 1000, "traffic reached fence events");
    $display(
        "wr_tracker: longest run of non-relaxed commits on consecutive cycles in one stream: %0d",
        best_run);
    check(NUM_WT < 8 || best_run >= 3, "a stream commits held lines on consecutive cycles");
    $display("wr_tracker: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Start a directed op on a free tag
  function automatic int directed_op(input int stream, input int line, input logic [63:0] mask,
                                     input string name);
    int t = free_tag();
    int o = op_count++;
    ops[o] = '{default: 0};
    ops[o].idx = -1;
    ops[o].stream = stream;
    ops[o].line = line;
    ops[o].mask = mask;
    ops[o].data = rand_line();
    ops[o].tag = t;
    if (t < 0) fail({name, " finds no free tag"});
    return o;
  endfunction

  // Offer a directed op and wait for its allocation
  task automatic offer_op(input int o);
    pending_op = o;
    pending_valid = 1;
    while (pending_valid) begin
      @(stepped);
    end
  endtask

  // Offer one op with a fixed answer to its acquire and wait for its allocation
  task automatic directed_alloc(output int o, input int stream, input int line,
                                input logic [63:0] mask, input int delay, input bit error,
                                input int late = 0);
    o = directed_op(stream, line, mask, "directed op");
    ops[o].rsp_delay = delay;
    ops[o].rsp_error = error;
    ops[o].late_delay = late;
    offer_op(o);
  endtask

  // Directed: an acquire Error fails the oldest write of a stream while younger writes of the
  // stream already hold their lines. The younger writes must fail and release with CleanEvict.
  task automatic directed_error_window();
    int a, b, c;
    int ce_before;
    longint start;
    $display("wr_tracker: directed: younger writes holding lines behind a failed write");
    allow_alloc = 0;
    snoop_pct = 0;
    err_pct = 0;
    tmo_pct = 0;
    acq_ready_pct = 100;
    rel_ready_pct = 100;
    drain  <= 0;
    window <= 16'd64;
    for (int trial = 0; trial < 4; trial++) begin
      ce_before = n_ce;
      directed_alloc(a, 0, 0, '1, 26 + 3 * trial, 1);
      directed_alloc(b, 0, 1, trial[0] ? 64'h00ff_0000_ffff_00f0 : '1, 3, 0);
      directed_alloc(c, 0, 2, '1, 3, 0);

      // Run until all three have retired
      start = cycle;
      while (!(ops[a].retired && ops[b].retired && ops[c].retired) && cycle - start < 400) begin
        @(stepped);
      end
      check(ops[a].retired && ops[b].retired && ops[c].retired, $sformatf(
            "directed trial %0d: ops %0d %0d %0d retired", trial, a, b, c));
      check(!ops[a].committed, $sformatf("directed trial %0d: failed op %0d is visible", trial, a));
      check(!ops[b].committed && !ops[c].committed, $sformatf(
            "directed trial %0d: a younger write of the failed stream is visible", trial));
      check(n_ce == ce_before + 2, $sformatf(
            "directed trial %0d: %0d CleanEvicts, expected 2", trial, n_ce - ce_before));

      // Let the stream error clear before the next trial
      start = cycle;
      while ((err_model[0] || stream_err[0] || !idle) && cycle - start < 400) begin
        @(stepped);
      end
      check(!err_model[0] && idle, $sformatf("directed trial %0d: tracker idle", trial));
    end
  endtask

  task automatic tick();
    @(stepped);
  endtask

  // Directed: a read that links behind a committed write ends its window, so the write is
  // written back and the read becomes head. A write that links behind a read acquires only
  // after the read has left the chain.
  task automatic directed_read_chain();
    int w, w2;
    int rd = NUM_WT;
    int rd2 = NUM_WT + 1;
    longint start, link_cycle;
    $display("wr_tracker: directed: reads in line chains");
    allow_alloc = 0;
    snoop_pct = 0;
    err_pct = 0;
    tmo_pct = 0;
    acq_ready_pct = 100;
    rel_ready_pct = 100;
    drain  <= 0;
    window <= 16'd200;

    // Read behind a committed write
    directed_alloc(w, 1, 3, '1, 3, 0);
    start = cycle;
    while (!ops[w].committed && cycle - start < 200) tick();
    check(ops[w].committed, "read chain: the write commits");
    chain[3].push_back(rd);
    link_cycle = cycle + LINK_LATENCY;
    rlink_q.push_back(rd);
    rlink_q_at.push_back(link_cycle);
    while (!ops[w].released && cycle - start < 400) tick();
    check(ops[w].released && cycle <= link_cycle + 8, $sformatf(
          "read chain: WriteBack %0d cycles after the read linked, window 200", cycle - link_cycle
          ));
    while (!ops[w].left && cycle - start < 400) tick();
    check(ops[w].left && chain[3].size() == 1 && chain[3][0] == rd,
          "read chain: the read is head once the write has left");
    repeat (4) tick();
    check(head_vec == '0, "read chain: no write tracker is head while the read is");
    repeat (16) tick();
    void'(chain[3].pop_front());

    // Write behind a read
    chain[4].push_back(rd2);
    rlink_q.push_back(rd2);
    rlink_q_at.push_back(cycle + LINK_LATENCY);
    repeat (4) tick();
    directed_alloc(w2, 1, 4, '1, 3, 0);
    repeat (40) tick();
    check(!ops[w2].acquired && !ops[w2].committed,
          "read chain: a write behind a read waits while the read is in the chain");
    void'(chain[4].pop_front());
    start = cycle;
    while (!ops[w2].committed && cycle - start < 200) tick();
    check(ops[w2].acquired && ops[w2].committed,
          "read chain: a write behind a read acquires and commits once the read has left");
  endtask

  // Directed: chain failure across the tracker arrays. Write A times out and is answered late.
  // Behind it on its line wait read R, write B of another stream and read R2. R must be
  // failed towards the read side, B fails when the failure comes back from R, and R2 is failed
  // by B. All of it happens before the late answer, while A stays head.
  task automatic directed_cross_poison();
    int a, b;
    int rd = NUM_WT + 2;
    int rd2 = NUM_WT + 3;
    int line = HOT_LINES - 1;
    int logs_before;
    longint start;
    $display("wr_tracker: directed: chain failure across the tracker arrays");
    allow_alloc = 0;
    snoop_pct = 0;
    err_pct = 0;
    tmo_pct = 0;
    acq_ready_pct = 100;
    rel_ready_pct = 100;
    drain  <= 0;
    window <= 16'd16;
    start = cycle;
    while ((err_model[2] || err_model[3] || stream_err[2] || stream_err[3]) && cycle - start < 400)
      tick();
    check(!err_model[2] && !err_model[3], "cross poison: streams 2 and 3 start without an error");
    logs_before = n_err_log;

    // Build the chain A, R, B, R2
    directed_alloc(a, 2, line, '1, 40, 0, 300);
    start = cycle;
    while (!ops[a].acquired && cycle - start < 200) tick();
    check(ops[a].acquired, "cross poison: write A acquires");
    chain[line].push_back(rd);
    rlink_q.push_back(rd);
    rlink_q_at.push_back(cycle + LINK_LATENCY);
    repeat (4) tick();
    directed_alloc(b, 3, line, '1, 3, 0);
    repeat (LINK_LATENCY + 1) tick();
    chain[line].push_back(rd2);
    rlink_q.push_back(rd2);
    rlink_q_at.push_back(cycle + LINK_LATENCY);

    // Every op behind A fails before the late answer
    while (!(ops[b].retired && rd_poisoned_at[3] >= 0) && cycle < ops[a].answer_at) tick();
    check(rd_poisoned_at[2] >= 0 && rd_poisoned_at[2] < ops[a].answer_at,
          "cross poison: read R behind the timed-out write fails before the late answer");
    check(ops[b].retired && !ops[b].committed && !ops[b].acquired,
          "cross poison: write B behind the failed read fails before the late answer, with no acquire");
    check(err_since[3] > start, "cross poison: write B puts its stream in the error state");
    check(rd_poisoned_at[3] >= 0 && rd_poisoned_at[3] < ops[a].answer_at,
          "cross poison: read R2 behind the failed write fails before the late answer");
    check(!ops[a].left, "cross poison: write A stays head until its late answer");
    check(n_err_log == logs_before + 1, $sformatf(
          "cross poison: %0d error logs, expected only the timeout of A", n_err_log - logs_before));

    // A leaves after the late Grant and its CleanEvict, then R leaves as a failed head
    while (!ops[a].left && cycle - start < 1000) tick();
    check(ops[a].left && cycle >= ops[a].answer_at,
          "cross poison: write A leaves after its late answer");
    check(ops[a].released && !ops[a].committed,
          "cross poison: write A releases the late line unchanged");
    repeat (4) tick();
    check(head_vec == '0, "cross poison: no write tracker is head while read R is");
    void'(chain[line].pop_front());

    // B leaves as head with no fabric message, then R2 leaves
    while (!ops[b].left && cycle - start < 1200) tick();
    check(ops[b].left && !ops[b].acquired && !ops[b].released,
          "cross poison: write B leaves as head with no fabric message");
    repeat (4) tick();
    void'(chain[line].pop_front());
    check(n_rpoison == 2, $sformatf("cross poison: %0d reads failed, expected 2", n_rpoison));
  endtask

  // Directed: a younger op links behind a failed write head in the cycle in which the head's
  // leave is picked (in_leave 0) or in its leave cycle (in_leave 1). Write A times out on its
  // acquire and its late Error frees the line. The op behind it is write B of another stream,
  // or a read when to_read is set. Either links before A has left, so it must fail, and A must
  // leave only after the failure was sent to it.
  task automatic directed_leave_link(input bit in_leave, input bit to_read);
    int a, b;
    int a_idx;
    int r = 0;
    int line = HOT_LINES - 2;
    string what;
    longint start, error_at, link_cycle, leave_at, poison_at;
    what = $sformatf("leave link: %0s link in the %0s cycle", to_read ? "read" : "write",
                     in_leave ? "leave" : "leave pick");
    $display("wr_tracker: directed: %s of a failed write", what);
    allow_alloc = 0;
    snoop_pct = 0;
    err_pct = 0;
    tmo_pct = 0;
    acq_ready_pct = 100;
    rel_ready_pct = 100;
    drain  <= 0;
    window <= 16'd16;
    start = cycle;
    while ((err_model[2] || err_model[3] || stream_err[2] || stream_err[3]) && cycle - start < 400)
      tick();
    check(!err_model[2] && !err_model[3], {what, ": streams 2 and 3 start without an error"});

    // Time out A and hold its late Error back
    directed_alloc(a, 2, line, '1, 20, 1, 100000);
    a_idx = ops[a].idx;
    start = cycle;
    while (!ops[a].retired && cycle - start < 200) tick();
    check(ops[a].acquired && tmo_wait[a_idx] == 0 && ops[a].retired && !ops[a].committed,
          {what, ": write A times out and retires failed"});

    // Insert the op behind A two cycles from now, so its link arrives at link_cycle
    link_cycle = cycle + 2 + LINK_LATENCY;
    if (to_read) begin
      rd_doomed[r] = 1;
      rd_poisoned_at[r] = -1;
      chain[line].push_back(NUM_WT + r);
      rlink_q.push_back(NUM_WT + r);
      rlink_q_at.push_back(link_cycle);
    end else begin
      b = directed_op(3, line, '1, "leave link op");
      ops[b].chain_fail = 1;
      pending_op = b;
      pending_valid = 1;
    end

    // Time the Error from the link. The line is free from the cycle after the Error, the
    // first in which a leave can be picked, and a leave goes out one cycle after its pick.
    error_at = link_cycle - 1 - in_leave;
    foreach (events[k])
      if (events[k].kind == EV_RSP && events[k].idx == a_idx) events[k].when = error_at;

    // Watch for the leave of A and the failure sent to the op behind it
    leave_at = -1;
    poison_at = -1;
    start = cycle;
    while ((leave_at < 0 || poison_at < 0) && cycle - start < 40) begin
      tick();
      if (m_leave_valid && int'(m_leave_idx) == a_idx && leave_at < 0) leave_at = cycle;
      if (to_read && m_poison_valid && int'(m_poison_idx) == r && poison_at < 0) poison_at = cycle;
      if (!to_read && u_dut.poison_valid_reg && !u_dut.poison_target_reg[IDX_W] &&
          int'(u_dut.poison_target_reg[IDX_W-1:0]) == ops[b].idx && poison_at < 0)
        poison_at = cycle;
    end
    if (!to_read)
      check(ops[b].alloc_at == link_cycle - LINK_LATENCY, $sformatf(
            "%s: write B allocated at %0d, planned for %0d", what, ops[b].alloc_at,
            link_cycle - LINK_LATENCY));
    check(leave_at > error_at, $sformatf(
          "%s: Error at %0d, link at %0d, A left at %0d", what, error_at, link_cycle, leave_at));
    check(poison_at >= 0 && leave_at > poison_at, $sformatf(
          "%s: Error at %0d, link at %0d, failed write A left at %0d and the failure to the op behind it was %0s",
          what, error_at, link_cycle, leave_at,
          poison_at >= 0 ? $sformatf("sent at %0d", poison_at) : "never sent"));

    // Let the read leave as head, then check that B failed
    if (to_read) begin
      repeat (6) tick();
      check(head_vec == '0, {what, ": no write tracker is head while the read is"});
      void'(chain[line].pop_front());
      rd_doomed[r] = 0;
    end
    drain_all();
    if (!to_read) begin
      check(ops[b].retired && !ops[b].committed && !ops[b].acquired, $sformatf(
            "%s: write B behind the failed write A %0s", what,
            ops[b].committed ? "acquired, committed and retired OKAY" : "did not fail"));
      check(err_since[3] > start, {what, ": write B puts its stream in the error state"});
    end
  endtask

  // Report pick of the last cycle against the rule: latency-class reports first, and after
  // REPORT_LAT_RUN latency-class reports in a row have passed over a waiting bulk report,
  // the next report is bulk. A committed op asks to report from the cycle after its commit,
  // and its retirement shows in the cycle after the pick.
  function automatic bit turn_waiting(int q);
    return ops[q].committed && !ops[q].retired && ops[q].commit_at <= cycle - 2;
  endfunction

  function automatic void report_turn_check();
    int o = -1;
    int lat_waiting = 0;
    int bulk_waiting[$];
    bit any_waiting = 0;
    int t = int'(m_retire_tag);
    if (m_retire_valid && tag_busy[t] && turn_op.exists(tag_op[t])) o = tag_op[t];

    // Find the reports that waited at the pick
    foreach (turn_op[q]) begin
      if (!turn_waiting(q)) continue;
      any_waiting = 1;
      if (ops[q].qos_class == int'(`TCB_CLASS_LATENCY)) begin
        if (q != o) lat_waiting++;
      end else begin
        bulk_waiting.push_back(q);
      end
    end
    foreach (bulk_waiting[a]) begin
      foreach (bulk_waiting[b]) turn_peer[bulk_waiting[a]][bulk_waiting[b]] = 1;
    end
    check(!any_waiting || m_retire_valid, "report pick: a report waited and none was taken");
    if (o < 0) return;
    check(turn_waiting(o), $sformatf("report pick: op %0d retired before it could ask", o));

    // Count a latency report over a waiting bulk one, and close the run at a bulk report
    if (ops[o].qos_class == int'(`TCB_CLASS_LATENCY)) begin
      if (bulk_waiting.size() > 0) begin
        check(turn_passed < REPORT_LAT_RUN, $sformatf(
              "report pick: latency op %0d passed over a waiting bulk report after %0d latency reports",
              o,
              turn_passed
              ));
        turn_passed++;
      end
    end else begin
      int picks = int'(cycle - 2 - ops[o].commit_at);
      int peers = turn_peer[o].num();
      if (lat_waiting > 0) begin
        check(turn_passed == REPORT_LAT_RUN, $sformatf(
              "report pick: bulk op %0d taken ahead of %0d latency reports after %0d latency reports",
              o,
              lat_waiting,
              turn_passed
              ));
        turn_reached++;
      end
      check(picks <= 5 * peers - 1, $sformatf(
            "report pick: bulk op %0d waited %0d picks with %0d bulk reports, bound %0d",
            o,
            picks,
            peers,
            5 * peers - 1
            ));
      if (picks > turn_wait_max) turn_wait_max = picks;
      turn_passed = 0;
      turn_bulk_reports++;
    end
  endfunction

  // Offer one relaxed full-line write of a class, granted at a set cycle
  task automatic report_alloc(output int o, input int stream, input int line, input int qos_class,
                              input longint grant_at);
    o = directed_op(stream, line, '1, "report turn op");
    ops[o].relaxed = 1;
    ops[o].qos_class = qos_class;
    ops[o].grant_at = grant_at;
    offer_op(o);
  endtask

  // Directed: latency-class reports come faster than one a cycle while bulk reports wait.
  // Latency-class writes to distinct lines are granted two a cycle from one cycle on, and the
  // bulk writes are granted three cycles later, into the backlog of latency-class reports.
  task automatic directed_report_turn();
    int lat_sizes [3] = '{12, 24, 40};
    int bulk_sizes[3] = '{1, 3, 6};
    $display("wr_tracker: directed: bulk reports behind a backlog of latency-class reports");
    turn_check = 1;
    turn_passed = 0;
    turn_reached = 0;
    turn_bulk_reports = 0;
    turn_wait_max = 0;
    for (int trial = 0; trial < 3; trial++) begin
      int n_bulk = (bulk_sizes[trial] < NUM_WT / 4) ? bulk_sizes[trial] : NUM_WT / 4;
      int n_lat = (lat_sizes[trial] < NUM_WT - n_bulk) ? lat_sizes[trial] : NUM_WT - n_bulk;
      int trial_ops[$];
      int reached_before = turn_reached;
      longint grant = cycle + 3 * (n_lat + n_bulk) + 60;
      longint start;
      bit all_acquired = 1;
      bit all_retired = 1;
      allow_alloc = 0;
      snoop_pct = 0;
      err_pct = 0;
      tmo_pct = 0;
      acq_ready_pct = 100;
      rel_ready_pct = 100;
      drain  <= 0;
      window <= 16'd16;

      // Allocate the bulk writes first, so their grants come first once due
      for (int k = 0; k < n_bulk + n_lat; k++) begin
        int o;
        bit bulk = k < n_bulk;
        report_alloc(o, k % STREAMS_USED, HOT_LINES + k, bulk ? k % 3 : int'(`TCB_CLASS_LATENCY),
                     bulk ? grant + 3 : grant);
        trial_ops.push_back(o);
        turn_op[o] = 1;
      end
      while (cycle < grant - 1) tick();
      foreach (trial_ops[k]) if (!ops[trial_ops[k]].acquired) all_acquired = 0;
      check(all_acquired, $sformatf(
            "report turn trial %0d: every write acquired before its grant", trial));

      // Run until every write has retired
      start = cycle;
      do begin
        tick();
        all_retired = 1;
        foreach (trial_ops[k]) if (!ops[trial_ops[k]].retired) all_retired = 0;
      end while (!all_retired && cycle - start < 400);
      foreach (trial_ops[k])
      check(ops[trial_ops[k]].committed && ops[trial_ops[k]].retired, $sformatf(
            "report turn trial %0d: op %0d committed and retired", trial, trial_ops[k]));
      $display(
          "wr_tracker: report turn trial %0d: %0d latency-class and %0d bulk writes, %0d bulk turns after %0d latency-class reports",
          trial, n_lat, n_bulk, turn_reached - reached_before, REPORT_LAT_RUN);
      drain_all();
    end
    turn_check = 0;
    $display(
        "wr_tracker: report turn: %0d bulk reports, %0d of them after %0d latency-class reports, longest bulk wait %0d picks",
        turn_bulk_reports, turn_reached, REPORT_LAT_RUN, turn_wait_max);
    check(NUM_WT < 32 || turn_reached >= 5, "report turn: the bulk turn was needed and taken");
  endtask

  // Directed: with every tracker free, most of them owe a CompAck, among them
  // tracker 0. Allocation must take the trackers that owe none while one of
  // them is free, and only then one that owes. The ops hold their trackers
  // until the end of the case, so none is freed on the way.
  task automatic directed_alloc_owed();
    bit clear[NUM_WT];
    bit taken[NUM_WT];
    int clear_count;
    int wanted;
    int o;
    longint start;
    $display("wr_tracker: directed: allocation among free trackers that owe a CompAck");
    allow_alloc = 0;
    snoop_pct = 0;
    err_pct = 0;
    tmo_pct = 0;
    acq_ready_pct = 100;
    rel_ready_pct = 100;
    drain  <= 0;
    window <= 16'd64;
    check(idle, "directed owed CompAcks: every tracker free at the start");

    // A quarter of the trackers owe none, tracker 0 never among them
    clear_count = (NUM_WT / 4 > 1) ? NUM_WT / 4 : 1;
    foreach (clear[i]) begin
      clear[i] = 0;
      taken[i] = 0;
    end
    for (int n = 0; n < clear_count; n++) begin
      int i;
      do i = $urandom_range(NUM_WT - 1, 1); while (clear[i]);
      clear[i] = 1;
    end
    for (int i = 0; i < NUM_WT; i++) ack_until[i] = clear[i] ? -1 : cycle + 100000;
    repeat (3) @(stepped);

    // One op more than there are trackers that owe none
    for (int n = 0; n <= clear_count; n++) begin
      int i;
      o = directed_op(n % STREAMS_USED, HOT_LINES + n, '1, "directed owed CompAck op");
      ops[o].rsp_delay = 400;
      pending_op = o;
      pending_valid = 1;
      start = cycle;
      while (pending_valid && cycle - start < 50) @(stepped);
      check(!pending_valid, $sformatf("directed owed CompAcks: op %0d allocated", n));
      if (pending_valid) break;
      i = ops[o].idx;
      wanted = 0;
      foreach (clear[k]) if (clear[k] && !taken[k]) wanted++;
      if (wanted > 0) begin
        check(clear[i] && !taken[i], $sformatf(
              "directed owed CompAcks: op %0d took tracker %0d, which owes a CompAck, while %0d free trackers owe none",
              n, i, wanted));
      end else begin
        check(!clear[i] && !taken[i], $sformatf(
              "directed owed CompAcks: op %0d took tracker %0d, which is not a free tracker that owes",
              n, i));
      end
      taken[i] = 1;
    end

    // Let the CompAcks leave and the ops finish
    for (int i = 0; i < NUM_WT; i++) ack_until[i] = -1;
  endtask

  // Directed: a write links behind a committed holder in the cycle that tracker 0 leaves its
  // chain at an inheritance landing. A head link leaves index 0 in the predecessor field, so a
  // field that is still stale at the link matches the leave. The write must still inherit.
  task automatic directed_inherit_leave();
    int h[4];
    int l, a, c, b;
    longint start;
    // Skip below 8 trackers, where the fourth allocation ends every window
    if (NUM_WT < 8) return;
    $display("wr_tracker: directed: a link behind a holder in the cycle another tracker leaves");
    allow_alloc = 0;
    snoop_pct = 0;
    err_pct = 0;
    tmo_pct = 0;
    acq_ready_pct = 100;
    rel_ready_pct = 100;
    drain  <= 0;
    window <= 16'd1000;

    // Link trackers 0 to 3 as heads
    for (int k = 0; k < 4; k++) directed_alloc(h[k], 2, k, '1, 3, 0);
    drain_all();
    drain <= 0;
    snoop_pct = 0;

    // Hold line 4 in tracker 0 and line 5 in tracker 1
    directed_alloc(l, 0, 4, '1, 3, 0);
    directed_alloc(a, 1, 5, '1, 3, 0);
    start = cycle;
    while (!(ops[l].committed && ops[a].committed) && cycle - start < 200) tick();
    check(ops[l].committed && ops[a].committed, "inherit leave: both holders commit");

    // Queue a write behind tracker 0 and hold its copy
    copy_ready_pct = 0;
    directed_alloc(c, 0, 4, 64'h0000_ffff_0000_ffff, 3, 0);
    start = cycle;
    while (!(m_copy_valid && int'(m_copy_dst) == ops[c].idx) && cycle - start < 200) tick();
    check(m_copy_valid && int'(m_copy_dst) == ops[c].idx, "inherit leave: the copy is offered");

    // Allocate a write behind tracker 1 and let the copy go one cycle later, so that the
    // landing and the link of the new write fall in the same cycle
    b = directed_op(1, 5, 64'hffff_0000_ffff_0000, "inherit leave op");
    ops[b].rsp_delay = 3;
    pending_op = b;
    pending_valid = 1;
    tick();
    copy_ready_pct = 100;
    tick();
    check(!pending_valid && ops[l].idx == 0 && ops[b].idx == 3, $sformatf(
          "inherit leave: trackers %0d and %0d, expected 0 and 3", ops[l].idx, ops[b].idx));

    // Expect the copy, not an acquire after the window of tracker 1
    start = cycle;
    while (!ops[b].committed && cycle - start < 1500) tick();
    check(ops[l].left && ops[l].left_at == link_at[ops[b].idx], $sformatf(
          "inherit leave: tracker 0 left in cycle %0d, the link came in cycle %0d",
          ops[l].left_at, link_at[ops[b].idx]));
    check(ops[b].committed && !ops[b].acquired && cycle - start < 100, $sformatf(
          "inherit leave: the write behind tracker 1 %s %0d cycles after its allocation",
          ops[b].acquired ? "acquired and committed" : "committed", cycle - start));
    copy_ready_pct = 85;
  endtask

  // Directed: a WriteBack of an older write times out while an atomic of the same stream, already
  // oldest, receives its line. The timeout is moved one cycle per trial across the atomic's
  // landing, so that in one trial the error is set in the cycle in which the atomic asks for its
  // grant. An atomic that has not committed when its stream enters the error state must neither
  // execute nor commit, and must fail with its failure sent to the atomic unit.
  task automatic directed_atomic_grant_error();
    int s = 1;
    int hits = 0;
    $display("wr_tracker: directed: atomic grant after its stream entered the error state");
    for (int shift = -4; shift <= 3; shift++) begin
      int w, a, k;
      longint start, due, err_at;
      string what = $sformatf("atomic grant error, timeout shift %0d", shift);
      string outcome;
      allow_alloc = 0;
      snoop_pct = 0;
      err_pct = 0;
      tmo_pct = 0;
      acq_ready_pct = 100;
      rel_ready_pct = 100;
      copy_ready_pct = 100;
      drain  <= 0;
      window <= 16'd1;
      start = cycle;
      while ((err_model[s] || stream_err[s]) && cycle - start < 400) tick();
      check(!err_model[s], {what, ": the stream starts without an error"});

      // Commit and write back an older write of the stream, with its WriteBack held
      w = directed_op(s, 0, '1, "atomic grant error write");
      ops[w].rsp_delay = 3;
      ops[w].wb_late = 120;
      offer_op(w);

      // Queue the atomic behind it, with its line data 40 cycles after its acquire
      a = directed_op(s, 1, '0, "atomic grant error atomic");
      k = free_opnd();
      check(k >= 0, {what, ": a free operand entry"});
      ops[a].atomic = 1;
      ops[a].opnd = k;
      ops[a].loc_mask = 64'hff << (8 * $urandom_range(7, 0));
      ops[a].loc_data = rand_line();
      ops[a].rsp_delay = 40;
      ops[a].fill_delay = 2;
      opnd_busy[k] = 1;
      offer_op(a);

      // Time out the WriteBack relative to the atomic's data
      while (!(ops[w].released && ops[a].acquired) && cycle - start < 400) tick();
      due = -1;
      foreach (events[e])
        if (events[e].kind == EV_DAT && events[e].idx == ops[a].idx) due = events[e].when;
      check(ops[w].released && due > cycle + 8, $sformatf(
            "%s: WriteBack out before the atomic's data, data due at %0d in cycle %0d", what,
            due, cycle));
      schedule(due + ops[a].fill_delay + shift, EV_TMO, ops[w].idx, ops[w].line, 0, 0, '0);

      // Run until the atomic retires and the error is set
      err_at = -1;
      while (!(ops[a].retired && err_at >= 0) && cycle - start < 600) begin
        tick();
        if (err_at < 0 && err_model[s]) err_at = err_since[s] - 1;
      end
      check(ops[a].retired, {what, ": the atomic retires"});
      check(err_at >= 0, {what, ": the WriteBack timeout puts the stream in the error state"});
      if (ops[a].committed) begin
        check(ops[a].executed && ops[a].commit_at <= err_at, $sformatf(
              "%s: atomic committed in cycle %0d, error set in cycle %0d", what, ops[a].commit_at,
              err_at));
      end else begin
        check(!ops[a].executed, {what, ": the failed atomic executed"});
      end
      if (ops[a].err_granted) hits++;
      outcome = ops[a].committed ? $sformatf("committed in cycle %0d", ops[a].commit_at) :
          "failed";
      if (ops[a].err_granted) outcome = {outcome, " after a grant in the error state"};
      $display("wr_tracker: %s: error set in cycle %0d, atomic %s", what, err_at, outcome);
      drain_all();
    end
    copy_ready_pct = 85;
    check(hits > 0, "atomic grant error: no grant reached the atomic after the error was set");
  endtask

  // Run with no new ops until every op has retired and the tracker is idle
  task automatic drain_all();
    longint start = cycle;
    allow_alloc = 0;
    snoop_pct   = 5;
    drain <= 1;
    while (!(idle && n_retire_all_done() && events.size() == 0)) begin
      @(stepped);
      if (cycle - start > DRAIN_BOUND) begin
        fail("drain watchdog expired");
        break;
      end
    end
    repeat (4) begin
      @(stepped);
    end
    $display("wr_tracker: drained in %0d cycles", cycle - start);
  endtask

  function automatic bit n_retire_all_done();
    for (int t = 0; t < BURST_ENTRIES; t++) if (tag_busy[t]) return 0;
    return !pending_valid;
  endfunction

  // Cycle watchdog
  initial begin
    repeat (CYCLES + 3 * DRAIN_BOUND + RUN_BOUND) @(posedge clk);
    $display("wr_tracker: watchdog expired");
    $display("wr_tracker: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
