// R return testbench


`include "tcb_defines.vh"

typedef class RBurst;

// One line op of a read burst
class ReadOp;
  RBurst owner;
  int index;
  int idx;
  int beats;
  bit err;
  bit last;
  bit [`TCB_LINE_W-1:0] data;
  bit allocated;
  bit done;
  int beats_read;
  bit hold_alloc;
  bit hold_ready;
  bit keep;
  longint alloc_at = -1;
  longint ready_at = -1;
  longint issue_at = -1;
  longint done_at = -1;
endclass

// One R burst in acceptance order
class RBurst;
  int serial;
  int kind;
  bit [`TCB_AXI_ID_W-1:0] id;
  int rtag;
  int num_ops;
  ReadOp ops[$];
  int len;
  int opnd;
  bit refused_atomic;
  bit [`TCB_LINE_W-1:0] atomic_data;
  bit atomic_err;
  int op_cursor;
  int beat_cursor;
  int beats_seen;
  bit finished;
  bit yield_ok[int];
  int yield_op;
  longint accept_at = -1;
  longint ready_at = -1;
  longint done_at = -1;
  longint shown_at = -1;
  longint left_at = -1;
  longint left_by = -1;
  longint wait_from = -1;
  int starts_ahead;
  int starts_by_id[int];
endclass

class RQueue;
  RBurst q[$];
endclass

module tb_rd_return #(
    parameter int NUM_RT = 32
);

  localparam int RTAG_ENTRIES = NUM_RT;
  localparam int IDX_W = $clog2(NUM_RT);
  localparam int TAG_W = $clog2(RTAG_ENTRIES);
  localparam int OPND = `TCB_OPND_ENTRIES;
  localparam int NUM_IDS = 1 << `TCB_AXI_ID_W;
  localparam int TOTAL_BURSTS = 6000;
  localparam int RESERVE = 4;
  localparam int MAX_REPORTS = 30;
  localparam longint WATCHDOG_CYCLES = 5000;
  localparam longint MAX_CYCLES = 800000;
  localparam longint PHASE_CYCLES = 1500;
  localparam int THROUGHPUT_BURSTS = 1200;
  localparam longint THROUGHPUT_WARMUP = 100;
  localparam longint THROUGHPUT_WINDOW = 800;
  localparam int THROUGHPUT_MIN_PERCENT = 95;
  localparam int FILL_BURSTS = RTAG_ENTRIES + 16;
  localparam int FILL_SETTLE = 64;
  localparam int FILL_RESUME = 16;

  // Cycles from a burst that can go to RVALID: offer register, line op stage, beat stage,
  // data read and output queue
  localparam int START_CYCLES = 5;

  localparam int KIND_READ = 0;
  localparam int KIND_REFUSED = 1;
  localparam int KIND_ATOMIC = 2;

  localparam int PHASE_FAST = 0;
  localparam int PHASE_MIXED = 1;
  localparam int PHASE_R_STALL = 2;
  localparam int PHASE_ONE_ID = 3;
  localparam int PHASE_LONG = 4;
  localparam int PHASE_SLOW_DATA = 5;
  localparam int PHASE_STREAM = 6;
  localparam int PHASE_SPARSE = 7;
  localparam int PHASE_QUARANTINE = 8;
  localparam int NUM_PHASES = 9;
  localparam int PIPE_BURSTS = 6;

  // Bursts that may begin ahead of a burst that can begin. The pick goes round robin
  // over read trackers and order entries, so each other one can be picked once, and up
  // to PIPE_BURSTS bursts were picked before the burst could be.
  localparam int WAIT_STARTS = NUM_RT + RTAG_ENTRIES - 1 + PIPE_BURSTS;

  // Leave cycle of a burst whose last line op has not been seen ready
  localparam longint LEAVE_UNSEEN = 64'h7fff_ffff_ffff_ffff;

  // Gaps in cycles between two entries of one ID in the directed take at a leave
  localparam int TAKE_SWEEP = 8;

  // Table fill: R held until the table refuses entries, then released
  localparam int FILL_IDLE = 0;
  localparam int FILL_RUN = 1;
  localparam int FILL_RESUMING = 2;
  localparam int FILL_DONE = 3;

  logic                        clk;
  logic                        rst_n;

  logic                        ord_room;
  logic [           TAG_W-1:0] ord_tag;
  logic                        s_ord_valid;
  logic [   `TCB_AXI_ID_W-1:0] s_ord_id;
  logic                        s_ord_refused;
  logic [  `TCB_AXI_LEN_W-1:0] s_ord_len;
  logic [           TAG_W-1:0] aord_tag;
  logic                        s_aord_valid;
  logic [   `TCB_AXI_ID_W-1:0] s_aord_id;
  logic                        s_aord_refused;
  logic [     `TCB_OPND_W-1:0] s_aord_opnd;
  logic                        s_ralloc_valid;
  logic [           IDX_W-1:0] s_ralloc_idx;
  logic [           TAG_W-1:0] s_ralloc_rtag;
  logic                        s_ralloc_first;
  logic                        m_rcur_valid;
  logic [           TAG_W-1:0] m_rcur_rtag;
  logic [$clog2(NUM_RT+1)-1:0] rt_free_count;
  logic                        rt_quarantined;
  logic [          NUM_RT-1:0] ret_ready_vec;
  logic [           IDX_W-1:0] ret_idx;
  logic [  `TCB_AXI_LEN_W-1:0] ret_beats;
  logic                        ret_err;
  logic                        ret_last;
  logic                        ret_next_valid;
  logic [           IDX_W-1:0] ret_next_idx;
  logic                        m_ret_done_valid;
  logic [           IDX_W-1:0] m_ret_done_idx;
  logic                        m_rbeat_valid;
  logic [           IDX_W-1:0] m_rbeat_slot;
  logic [     `TCB_LINE_W-1:0] rbeat_data;
  logic [            OPND-1:0] s_aret_ready_vec;
  logic [     `TCB_OPND_W-1:0] aret_idx;
  logic [     `TCB_LINE_W-1:0] aret_data;
  logic                        aret_err;
  logic                        m_aret_done_valid;
  logic [     `TCB_OPND_W-1:0] m_aret_done_idx;
  logic [   `TCB_AXI_ID_W-1:0] s_axi_rid;
  logic [ `TCB_AXI_DATA_W-1:0] s_axi_rdata;
  logic [ `TCB_AXI_RESP_W-1:0] s_axi_rresp;
  logic                        s_axi_rlast;
  logic                        s_axi_rvalid;
  logic                        s_axi_rready;
  logic                        idle;

  // Entry offers, taken only while the table has room
  logic                        ord_want;
  logic                        aord_want;

  // Read tracker and operand buffer stand-ins, read by the lookup ports
  logic [  `TCB_AXI_LEN_W-1:0] trk_beats      [NUM_RT];
  logic                        trk_err        [NUM_RT];
  logic                        trk_last       [NUM_RT];
  logic                        trk_next_valid [NUM_RT];
  logic [           IDX_W-1:0] trk_next_idx   [NUM_RT];
  logic [     `TCB_LINE_W-1:0] trk_data       [NUM_RT];
  logic [     `TCB_LINE_W-1:0] opnd_data      [OPND];
  logic                        opnd_err       [OPND];

  assign s_ord_valid = ord_want & ord_room;
  assign s_aord_valid = aord_want & ord_room;
  assign ret_beats = trk_beats[ret_idx];
  assign ret_err = trk_err[ret_idx];
  assign ret_last = trk_last[ret_idx];
  assign ret_next_valid = trk_next_valid[ret_idx];
  assign ret_next_idx = trk_next_idx[ret_idx];
  assign aret_data = opnd_data[aret_idx];
  assign aret_err = opnd_err[aret_idx];

  tcb_rd_return #(
      .NUM_RT(NUM_RT),
      .RTAG_ENTRIES(RTAG_ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ord_room(ord_room),
      .ord_tag(ord_tag),
      .s_ord_valid(s_ord_valid),
      .s_ord_id(s_ord_id),
      .s_ord_refused(s_ord_refused),
      .s_ord_len(s_ord_len),
      .aord_tag(aord_tag),
      .s_aord_valid(s_aord_valid),
      .s_aord_id(s_aord_id),
      .s_aord_refused(s_aord_refused),
      .s_aord_opnd(s_aord_opnd),
      .s_ralloc_valid(s_ralloc_valid),
      .s_ralloc_idx(s_ralloc_idx),
      .s_ralloc_rtag(s_ralloc_rtag),
      .s_ralloc_first(s_ralloc_first),
      .m_rcur_valid(m_rcur_valid),
      .m_rcur_rtag(m_rcur_rtag),
      .rt_free_count(rt_free_count),
      .rt_quarantined(rt_quarantined),
      .ret_ready_vec(ret_ready_vec),
      .ret_idx(ret_idx),
      .ret_beats(ret_beats),
      .ret_err(ret_err),
      .ret_last(ret_last),
      .ret_next_valid(ret_next_valid),
      .ret_next_idx(ret_next_idx),
      .m_ret_done_valid(m_ret_done_valid),
      .m_ret_done_idx(m_ret_done_idx),
      .m_rbeat_valid(m_rbeat_valid),
      .m_rbeat_slot(m_rbeat_slot),
      .rbeat_data(rbeat_data),
      .s_aret_ready_vec(s_aret_ready_vec),
      .aret_idx(aret_idx),
      .aret_data(aret_data),
      .aret_err(aret_err),
      .m_aret_done_valid(m_aret_done_valid),
      .m_aret_done_idx(m_aret_done_idx),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .idle(idle)
  );

  // Results
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  // Expected traffic
  RBurst gen_q[$];
  int gen_index = 0;
  int serial_count = 0;
  RQueue r_exp[NUM_IDS];
  ReadOp alloc_q[$];
  RBurst alloc_owner_q[$];
  int outstanding = 0;
  RBurst cur_burst;
  bit tag_busy[RTAG_ENTRIES];
  RBurst rtag_burst[RTAG_ENTRIES];

  // Stand-in state
  ReadOp trk_op[NUM_RT];
  bit trk_busy[NUM_RT];
  int trk_ready_wait[NUM_RT];
  int trk_free_wait[NUM_RT];
  bit opnd_busy[OPND];
  int opnd_ready_wait[OPND];
  RBurst opnd_burst[OPND];
  int free_trackers = NUM_RT;
  int link_q[$];
  int reserve = RESERVE;

  // Quarantine stand-in: trackers taken out of the pool, one line op whose tracker is
  // kept after its done, and the flag
  int held_out[$];
  int hold_target = 0;
  ReadOp kept_op;
  bit quarantine_toggle = 0;
  bit quarantine_drive = 0;

  // Begun burst that gave up R, and the bursts that began after its line op was allocated
  RBurst held_burst;
  int held_starts = 0;

  // Latest burst to begin on R, and the cycle in which the beat on R was first shown
  RBurst last_start;
  longint r_shown_at = 0;

  // Bursts begun ahead of a waiting burst, in all and of one ID
  int ahead_most = 0;
  int ahead_one_id_most = 0;

  // R output as seen in the previous cycle
  bit r_prev_stalled = 0;
  bit [`TCB_AXI_ID_W-1:0] r_prev_id;
  bit [`TCB_AXI_DATA_W-1:0] r_prev_data;
  bit [`TCB_AXI_RESP_W-1:0] r_prev_resp;
  bit r_prev_last;

  // Cycles in a row with RVALID low while a burst could go
  int r_idle = 0;
  int r_idle_most = 0;

  // Run control
  int phase = PHASE_FAST;
  int p_new = 90;
  int p_alloc = 90;
  int p_ready = 30;
  int p_rready = 90;
  int p_free = 50;
  int id_range = 8;
  int max_ops = 4;
  int max_beats = 4;
  int max_wait = 60;
  bit throughput_mode = 0;
  longint throughput_start = 0;
  int tp_beats = 0;
  int resets_done = 0;
  int reset_plan[3] = '{1000, 2500, 4200};
  int reset_left = 0;
  int reset_cycle = 0;
  int bursts_done = 0;
  longint last_progress = 0;
  int fill_state = FILL_IDLE;
  int fill_wait = 0;
  int fill_peak = 0;
  int directed_parks = 0;
  bit in_directed = 0;
  int directed_serial = 0;

  // Coverage
  int cov_read = 0;
  int cov_refused = 0;
  int cov_refused_atomic = 0;
  int cov_atomic = 0;
  int cov_atomic_err = 0;
  int cov_failed_op = 0;
  int cov_same_cycle = 0;
  int cov_same_cycle_id = 0;
  int cov_rcur_alloc = 0;
  int cov_wait_alloc = 0;
  int cov_r_stall = 0;
  int cov_max_ops_id = 0;
  int cov_long_burst = 0;
  int cov_alloc_catch = 0;
  int cov_park = 0;
  int cov_yield = 0;
  int cov_yield_random = 0;
  int cov_resume = 0;
  int cov_room_low = 0;
  int cov_take_leave = 0;
  int cov_take_left = 0;
  int leave_id = -1;
  int left_id = -1;
  int beats_seen = 0;

  bit stop_on_fail = $test$plusargs("stop_on_fail");

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) $display("rd_return: FAIL cycle %0d: %s", cycle, what);
      if (stop_on_fail) $fatal(1, "rd_return: stopped at the first failed check");
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit [`TCB_LINE_W-1:0] random_line();
    bit [`TCB_LINE_W-1:0] value;
    for (int word = 0; word < `TCB_LINE_W / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // New burst of a random kind
  function automatic RBurst random_burst();
    RBurst b = new;
    int pick = $urandom_range(99, 0);
    bit sparse = (phase == PHASE_SPARSE);
    b.serial = serial_count++;
    b.id = `TCB_AXI_ID_W'($urandom_range(id_range - 1, 0));
    if (chance(10)) b.id = `TCB_AXI_ID_W'($urandom());
    b.kind = pick < 74 ? KIND_READ : pick < 87 ? KIND_REFUSED : KIND_ATOMIC;
    if (throughput_mode) b.kind = KIND_READ;
    b.len = (sparse || chance(80)) ? $urandom_range(3, 0) : $urandom_range(255, 0);
    b.refused_atomic = (b.kind == KIND_REFUSED) && chance(40);
    if (b.refused_atomic) b.len = 0;
    b.num_ops = $urandom_range(max_ops, 1);
    if (!throughput_mode && !sparse && chance(3))
      b.num_ops = $urandom_range(NUM_RT + 24, NUM_RT / 2);
    for (int k = 0; k < b.num_ops; k++) begin
      ReadOp op = new;
      op.index = k;
      op.beats = throughput_mode ? 1 : $urandom_range(max_beats, 1);
      if (!sparse && chance(2)) op.beats = $urandom_range(256, 1);
      op.err = !throughput_mode && chance(4);
      op.last = (k == b.num_ops - 1);
      op.data = random_line();
      b.ops.push_back(op);
    end
    b.atomic_data = random_line();
    b.atomic_err = chance(15);
    return b;
  endfunction

  // Single-beat read of one line op, for the table fill
  function automatic RBurst fill_burst();
    RBurst b = new;
    ReadOp op = new;
    b.serial = serial_count++;
    b.id = `TCB_AXI_ID_W'($urandom_range(id_range - 1, 0));
    b.kind = KIND_READ;
    b.len = 0;
    b.num_ops = 1;
    op.index = 0;
    op.beats = 1;
    op.last = 1;
    op.data = random_line();
    b.ops.push_back(op);
    b.atomic_data = random_line();
    return b;
  endfunction

  // Read burst of a directed case, numbered apart from the random ones
  function automatic RBurst directed_burst(int id, int num_ops, int beats, bit hold_ready);
    RBurst b = new;
    b.serial = 1000000 + directed_serial++;
    b.kind = KIND_READ;
    b.id = `TCB_AXI_ID_W'(id);
    b.num_ops = num_ops;
    for (int k = 0; k < num_ops; k++) begin
      ReadOp op = new;
      op.index = k;
      op.beats = beats;
      op.last = (k == num_ops - 1);
      op.data = random_line();
      op.hold_ready = hold_ready;
      b.ops.push_back(op);
    end
    return b;
  endfunction

  // Take free trackers out of the pool, or put them all back
  function automatic void hold_out_trackers(int count);
    for (int t = 0; t < NUM_RT && count > 0; t++) begin
      if (!trk_busy[t]) begin
        trk_busy[t] = 1;
        trk_op[t] = null;
        held_out.push_back(t);
        free_trackers--;
        count--;
      end
    end
  endfunction

  function automatic void release_trackers();
    foreach (held_out[k]) begin
      trk_busy[held_out[k]] = 0;
      free_trackers++;
    end
    held_out.delete();
  endfunction

  function automatic int count_free_opnd();
    int n = 0;
    for (int e = 0; e < OPND; e++) if (!opnd_busy[e]) n++;
    return n;
  endfunction

  function automatic void set_phase(int next);
    phase = next;
    release_trackers();
    hold_target = 0;
    if (kept_op != null) kept_op.keep = 0;
    kept_op = null;
    reserve = RESERVE;
    quarantine_toggle = 0;
    quarantine_drive = 0;
    p_new = 90;
    p_alloc = 90;
    p_ready = 30;
    p_rready = 90;
    p_free = 50;
    id_range = 8;
    max_ops = 4;
    max_beats = 4;
    max_wait = 60;
    case (phase)
      PHASE_MIXED: begin
        p_new = $urandom_range(95, 30);
        p_alloc = $urandom_range(95, 30);
        p_ready = $urandom_range(60, 5);
        p_rready = $urandom_range(95, 40);
        p_free = $urandom_range(90, 10);
        id_range = $urandom_range(32, 1);
      end
      PHASE_R_STALL: p_rready = 15;
      PHASE_ONE_ID: begin
        id_range = 1;
        max_ops = 12;
        p_ready = 10;
      end
      PHASE_LONG: begin
        max_ops = 40;
        max_beats = 2;
        id_range = 3;
      end
      PHASE_SLOW_DATA: p_ready = 4;
      PHASE_STREAM: begin
        max_ops = 40;
        max_beats = 1;
        id_range = 2;
        p_ready = 100;
        p_alloc = 60;
        p_rready = 100;
      end
      PHASE_SPARSE: begin
        p_new = 20;
        p_alloc = 100;
        p_ready = 100;
        id_range = 1;
        max_ops = 2;
        max_beats = 2;
      end
      PHASE_QUARANTINE: begin
        p_new = $urandom_range(40, 5);
        p_ready = 50;
        max_wait = 200;
        max_ops = 12;
        id_range = 6;
        reserve = 0;
        quarantine_toggle = 1;
        quarantine_drive = 1;
        hold_target = $urandom_range(NUM_RT - 4, NUM_RT - 12);
      end
      default: begin
        p_new = 100;
        p_alloc = 100;
        p_ready = 100;
        p_rready = 100;
        p_free = 100;
      end
    endcase
  endfunction

  // Pick the next random phase. Until a begun burst has given up R in random traffic,
  // pick the quarantine phase at half the phase changes from half the bursts on, because
  // one quarantine phase in three or so gives no such case.
  function automatic int next_phase();
    int next = $urandom_range(NUM_PHASES - 1, 0);
    if (cov_yield_random == 0 && serial_count >= TOTAL_BURSTS / 2 && chance(50))
      next = PHASE_QUARANTINE;
    return next;
  endfunction

  // Clear the model and the stand-ins, for a reset
  task automatic clear_model();
    for (int id = 0; id < NUM_IDS; id++) r_exp[id].q.delete();
    alloc_q.delete();
    alloc_owner_q.delete();
    for (int t = 0; t < NUM_RT; t++) begin
      trk_busy[t] = 0;
      trk_op[t] = null;
      trk_next_valid[t] <= 0;
      trk_beats[t] <= '0;
      trk_err[t] <= 0;
      trk_last[t] <= 0;
      trk_next_idx[t] <= '0;
    end
    for (int e = 0; e < OPND; e++) begin
      opnd_busy[e] = 0;
      opnd_burst[e] = null;
      opnd_err[e] <= 0;
    end
    for (int t = 0; t < RTAG_ENTRIES; t++) begin
      tag_busy[t] = 0;
      rtag_burst[t] = null;
    end
    free_trackers = NUM_RT;
    link_q.delete();
    held_out.delete();
    kept_op = null;
    outstanding = 0;
    cur_burst = null;
    held_burst = null;
    last_start = null;
    leave_id = -1;
    gen_index = gen_q.size();
    r_prev_stalled = 0;
    r_idle = 0;
  endtask

  // A line op whose tracker shows it ready and not done
  function automatic bit op_ready(ReadOp op);
    return op.allocated && !op.done && trk_op[op.idx] == op && ret_ready_vec[op.idx];
  endfunction

  // A burst that has not begun and can begin now
  function automatic bit can_begin(RBurst b);
    if (b.beats_seen > 0) return 0;
    if (b.kind == KIND_REFUSED) return 1;
    if (b.kind == KIND_ATOMIC) return s_aret_ready_vec[b.opnd];
    return op_ready(b.ops[0]);
  endfunction

  // R has a beat to send: the next line op of the begun burst, the parked burst once its
  // line op is allocated, or else the oldest burst of any ID
  function automatic bit r_can_go();
    ReadOp op;
    if (cur_burst != null)
      return cur_burst.kind == KIND_REFUSED || op_ready(cur_burst.ops[cur_burst.op_cursor]);
    if (held_burst != null) begin
      op = held_burst.ops[held_burst.yield_op];
      if (op.allocated && op.alloc_at <= cycle) return op_ready(op);
    end
    for (int id = 0; id < NUM_IDS; id++)
      if (r_exp[id].q.size() > 0 && can_begin(r_exp[id].q[0])) return 1;
    return 0;
  endfunction

  // Earliest cycle in which the burst's tag can leave the R order table, from what the
  // ports have shown so far, or LEAVE_UNSEEN. The tag leaves as the last line op moves
  // to the beat stage. The op is ready then, and the op before it has issued its last
  // beat, a cycle before its done. A burst can be picked a cycle after its entry is taken
  // and move on a cycle after that.
  function automatic longint leave_low(RBurst b);
    longint low = b.accept_at + 2;
    ReadOp op;
    if (b.kind == KIND_READ) begin
      op = b.ops[b.num_ops-1];
      if (op.ready_at < 0) return LEAVE_UNSEEN;
      if (op.ready_at > low) low = op.ready_at;
      if (b.num_ops > 1) begin
        if (b.ops[b.num_ops-2].done_at < 0) return LEAVE_UNSEEN;
        if (b.ops[b.num_ops-2].done_at - 1 > low) low = b.ops[b.num_ops-2].done_at - 1;
      end
    end else if (b.kind == KIND_ATOMIC) begin
      if (b.ready_at < 0) return LEAVE_UNSEEN;
      if (b.ready_at > low) low = b.ready_at;
    end
    return low;
  endfunction

  // A taken tag whose burst may have left the table before this cycle
  function automatic bit may_have_left(int tag);
    return tag_busy[tag] && leave_low(rtag_burst[tag]) < cycle;
  endfunction

  // Free the burst's tag in the model once the ports show that the burst has left the
  // table, at the latest in cycle by, and check that it could have left by then
  function automatic void free_tag(RBurst b, longint by, string how);
    longint low;
    if (b.left_by >= 0) return;
    low = leave_low(b);
    check(low <= by, $sformatf(
          "burst %0d ID %0d tag %0d %s, so it left by cycle %0d, but it can leave from cycle %0d",
          b.serial, b.id, b.rtag, how, by, low));
    b.left_by = by;
    if (rtag_burst[b.rtag] == b) tag_busy[b.rtag] = 0;
  endfunction

  // Check the cycle in which the table gave up the burst's tag, at the burst's last beat.
  // The op issues its first beat a cycle after it moved on at the earliest, and that beat
  // is shown on R three cycles later at the earliest.
  function automatic void check_leave(RBurst b);
    longint low = leave_low(b);
    longint high = b.shown_at - 3;
    ReadOp op;
    if (b.kind == KIND_READ) begin
      op = b.ops[b.num_ops-1];
      if (op.issue_at >= 0 && op.issue_at - 1 < high) high = op.issue_at - 1;
      if (op.done_at >= 0 && op.done_at - longint'(op.beats) - 1 < high)
        high = op.done_at - longint'(op.beats) - 1;
    end else if (b.kind == KIND_ATOMIC) begin
      if (b.done_at >= 0 && b.done_at - 2 < high) high = b.done_at - 2;
    end
    if (b.left_by < high) high = b.left_by;
    check(b.left_at >= low && b.left_at <= high, $sformatf(
          "burst %0d ID %0d tag %0d left in cycle %0d, expected from %0d to %0d", b.serial, b.id,
          b.rtag, b.left_at, low, high));
  endfunction

  // Earliest cycle of the pick after a begun burst. Its last line op has moved on by
  // then, or for a burst that gave up R, the line op before the one it waits for.
  function automatic longint pick_floor(RBurst b);
    if (b.finished) return leave_low(b);
    if (b.kind == KIND_READ && b.op_cursor > 0) return b.ops[b.op_cursor-1].ready_at;
    return b.accept_at + 2;
  endfunction

  // Count a burst that begins on R against every burst of another ID that could begin
  // before this cycle and has not. Such a burst asks for the pick a cycle after it can
  // begin at the latest, so from then on each other read tracker and order entry is
  // picked once at most ahead of it.
  function automatic void note_start(RBurst s);
    RBurst w;
    longint floor = -1;
    int id;
    int count;
    if (last_start != null) floor = pick_floor(last_start);
    for (id = 0; id < NUM_IDS; id++) begin
      if (id == int'(s.id) || r_exp[id].q.size() == 0) continue;
      w = r_exp[id].q[0];
      if (w.beats_seen > 0 || w.wait_from < 0 || w.wait_from >= cycle) continue;
      w.starts_ahead++;
      if (w.starts_ahead > ahead_most) ahead_most = w.starts_ahead;
      check(w.starts_ahead <= WAIT_STARTS, $sformatf(
            "%0d bursts, the last burst %0d of ID %0d, began ahead of burst %0d of ID %0d, which could begin from cycle %0d",
            w.starts_ahead, s.serial, s.id, w.serial, w.id, w.wait_from));

      // Count the bursts of each ID surely picked while the waiting burst asked
      if (floor >= 0 && w.wait_from + 1 <= floor) begin
        count = w.starts_by_id.exists(int'(s.id)) ? w.starts_by_id[int'(s.id)] + 1 : 1;
        w.starts_by_id[int'(s.id)] = count;
        if (count > ahead_one_id_most) ahead_one_id_most = count;
      end
    end

    last_start = s;
  endfunction

  // Expected beat of a burst at its cursor
  task automatic check_beat(RBurst b);
    bit [`TCB_AXI_DATA_W-1:0] exp_data;
    bit exp_err;
    bit exp_last;
    string what = $sformatf("burst %0d ID %0d kind %0d", b.serial, b.id, b.kind);
    if (b.kind != KIND_READ && b.beats_seen == 0) begin
      b.shown_at = r_shown_at;
      free_tag(b, b.shown_at - 3, "showed its first beat on R");
    end
    if (b.kind == KIND_REFUSED) begin
      exp_data = '0;
      exp_err  = 1;
      exp_last = (b.beats_seen == b.len);
    end else if (b.kind == KIND_ATOMIC) begin
      exp_err  = b.atomic_err;
      exp_data = b.atomic_err ? '0 : b.atomic_data;
      exp_last = 1;
    end else begin
      ReadOp op = b.ops[b.op_cursor];
      if (!op.allocated) begin
        check(0, $sformatf("%s beat for line op %0d before its allocation", what, b.op_cursor));
        return;
      end
      exp_err  = op.err;
      exp_data = op.err ? '0 : op.data;
      exp_last = op.last && (b.beat_cursor == op.beats - 1);
      if (op.last && b.beat_cursor == 0) begin
        b.shown_at = r_shown_at;
        free_tag(b, b.shown_at - 3, "showed the first beat of its last line op on R");
      end
      b.beat_cursor++;
      if (b.beat_cursor == op.beats) begin
        b.beat_cursor = 0;
        b.op_cursor++;
      end
    end
    check(s_axi_rdata == exp_data, $sformatf("%s beat %0d data", what, b.beats_seen));
    check(s_axi_rresp == (exp_err ? `TCB_RESP_SLVERR : `TCB_RESP_OKAY), $sformatf(
          "%s beat %0d resp %0d, expected err %0d", what, b.beats_seen, s_axi_rresp, exp_err));
    check(s_axi_rlast == exp_last, $sformatf(
          "%s beat %0d RLAST %0d, expected %0d", what, b.beats_seen, s_axi_rlast, exp_last));
    b.beats_seen++;
    if (exp_last) begin
      b.finished = 1;
      check_leave(b);
      void'(r_exp[b.id].q.pop_front());
      cur_burst = null;
      outstanding--;
      bursts_done++;
      last_progress = cycle;
      if (bursts_done % 1000 == 0)
        $display("rd_return: cycle %0d, %0d bursts returned, phase %0d, %0d checks passed, %0d failed",
                 cycle, bursts_done, phase, passed, failed);
    end else begin
      cur_burst = b;
    end
  endtask

  // Check the outputs of the cycle that ends at this edge
  task automatic sample();
    bit r_fire = s_axi_rvalid && s_axi_rready;
    RBurst b;
    ReadOp op;
    int free_tags;
    int maybe_tags;
    ReadOp last_read;

    // Note when line ops and operand entries are first seen ready
    for (int t = 0; t < NUM_RT; t++) begin
      op = trk_op[t];
      if (trk_busy[t] && op != null && !op.done && ret_ready_vec[t] && op.ready_at < 0)
        op.ready_at = cycle;
    end
    for (int e = 0; e < OPND; e++) begin
      b = opnd_burst[e];
      if (opnd_busy[e] && b != null && s_aret_ready_vec[e] && b.ready_at < 0) b.ready_at = cycle;
    end

    // R stays stable while stalled
    if (s_axi_rvalid && !r_prev_stalled) r_shown_at = cycle;
    if (r_prev_stalled) begin
      check(s_axi_rvalid, "RVALID dropped while stalled");
      check(s_axi_rid == r_prev_id && s_axi_rdata == r_prev_data && s_axi_rresp == r_prev_resp &&
            s_axi_rlast == r_prev_last, "R payload changed while stalled");
    end
    r_prev_stalled = s_axi_rvalid && !s_axi_rready;
    r_prev_id = s_axi_rid;
    r_prev_data = s_axi_rdata;
    r_prev_resp = s_axi_rresp;
    r_prev_last = s_axi_rlast;
    if (r_prev_stalled) cov_r_stall++;

    // R beats, per ID in acceptance order and contiguous per burst
    if (r_fire) begin
      beats_seen++;
      if (throughput_mode && cycle > throughput_start + THROUGHPUT_WARMUP &&
          cycle <= throughput_start + THROUGHPUT_WARMUP + THROUGHPUT_WINDOW)
        tp_beats++;
      // A begun burst gives up R only ahead of a line op that found every tracker busy
      // while one was quarantined, and only one burst at a time
      if (cur_burst != null && s_axi_rid != cur_burst.id) begin
        if (held_burst == null && cur_burst.yield_ok.exists(cur_burst.op_cursor) &&
            cur_burst.beat_cursor == 0) begin
          held_burst = cur_burst;
          held_burst.yield_op = cur_burst.op_cursor;
          held_starts = 0;
          cur_burst = null;
          cov_yield++;
          if (!in_directed) cov_yield_random++;
        end else begin
          check(0, $sformatf("ID %0d beat inside burst %0d of ID %0d", s_axi_rid, cur_burst.serial,
                             cur_burst.id));
        end
      end

      // The burst takes R back at a burst boundary. Once its line op is allocated, only
      // the bursts already between the line op stage and the port may begin ahead of it.
      if (held_burst != null && r_exp[s_axi_rid].q.size() > 0) begin
        b = r_exp[s_axi_rid].q[0];
        op = held_burst.ops[held_burst.yield_op];
        if (b == held_burst) begin
          held_burst = null;
          cov_resume++;
        end else if (b.beats_seen == 0 && op.allocated && op.alloc_at <= cycle) begin
          held_starts++;
          check(held_starts <= PIPE_BURSTS, $sformatf(
                "burst %0d of ID %0d begins %0d bursts after the line op of parked burst %0d was allocated",
                b.serial, b.id, held_starts, held_burst.serial));
        end
      end

      if (r_exp[s_axi_rid].q.size() == 0) begin
        check(0, $sformatf("R beat for ID %0d with nothing outstanding", s_axi_rid));
      end else begin
        b = r_exp[s_axi_rid].q[0];
        if (b.beats_seen == 0) note_start(b);
        check_beat(b);
      end
    end

    // R idles no longer than the pipeline while a burst can go
    if (r_can_go() && !s_axi_rvalid) begin
      r_idle++;
      if (r_idle > r_idle_most) r_idle_most = r_idle;
      check(r_idle <= START_CYCLES, $sformatf(
            "RVALID low for %0d cycles while a burst can go, %0d bursts outstanding", r_idle,
            outstanding));
    end else begin
      r_idle = 0;
    end

    // Line buffer reads name a live, ready line op with beats left
    if (m_rbeat_valid) begin
      op = trk_op[m_rbeat_slot];
      if (!trk_busy[m_rbeat_slot] || op == null) begin
        check(0, $sformatf("beat read of free tracker %0d", m_rbeat_slot));
      end else begin
        check(!op.done && ret_ready_vec[m_rbeat_slot], $sformatf(
              "beat read of tracker %0d not ready or done", m_rbeat_slot));
        check(!op.err, "beat read of a failed line op");
        op.beats_read++;
        if (op.issue_at < 0) op.issue_at = cycle;
        if (op.last && op.beats_read == 1) last_read = op;
        check(op.beats_read <= op.beats, $sformatf(
              "tracker %0d read %0d times for %0d beats", m_rbeat_slot, op.beats_read, op.beats));
      end
    end
    rbeat_data <= m_rbeat_valid ? trk_data[m_rbeat_slot] : random_line();

    // Line op done once, after its last beat
    if (m_ret_done_valid) begin
      op = trk_op[m_ret_done_idx];
      if (!trk_busy[m_ret_done_idx] || op == null) begin
        check(0, $sformatf("done for free tracker %0d", m_ret_done_idx));
      end else begin
        check(!op.done, $sformatf("second done for tracker %0d", m_ret_done_idx));
        check(op.err || op.beats_read == op.beats, $sformatf(
              "done for tracker %0d after %0d of %0d beats", m_ret_done_idx, op.beats_read,
              op.beats));
        op.done = 1;
        op.done_at = cycle;
        if (op.last)
          free_tag(op.owner, cycle - longint'(op.beats) - 1, "signalled done of its last line op");
        trk_free_wait[m_ret_done_idx] = $urandom_range(6, 0);
      end
    end

    // The first beat read of a last line op, after the done of the op before it
    if (last_read != null)
      free_tag(last_read.owner, cycle - 1, "read the first beat of its last line op");

    // Operand entry done once, after its beat
    if (m_aret_done_valid) begin
      if (!opnd_busy[m_aret_done_idx] || opnd_burst[m_aret_done_idx] == null) begin
        check(0, $sformatf("done for free operand entry %0d", m_aret_done_idx));
      end else begin
        opnd_burst[m_aret_done_idx].done_at = cycle;
        free_tag(opnd_burst[m_aret_done_idx], cycle - 2, "signalled done of its operand entry");
        opnd_busy[m_aret_done_idx] = 0;
        opnd_burst[m_aret_done_idx] = null;
      end
    end

    // The burst holding R waits for the oldest unallocated line op
    if (m_rcur_valid) begin
      check(alloc_q.size() > 0 && alloc_owner_q[0].rtag == int'(m_rcur_rtag), $sformatf(
            "R channel waits on tag %0d, which does not own the oldest unallocated line op",
            m_rcur_rtag));
    end

    // Room for two entries, counted from the model's free tags and the taken tags whose
    // bursts may have left
    free_tags = 0;
    maybe_tags = 0;
    for (int t = 0; t < RTAG_ENTRIES; t++) begin
      if (!tag_busy[t]) free_tags++;
      else if (may_have_left(t)) maybe_tags++;
    end
    check(ord_room ? free_tags + maybe_tags >= 2 : free_tags < 2, $sformatf(
          "room %0d with %0d tags free and %0d that may have left", ord_room, free_tags,
          maybe_tags));

    // Note the cycle in which the table gives up a tag, which is checked at the burst's
    // last beat. The model frees its tags from what the ports show.
    left_id  = leave_id;
    leave_id = -1;
    if (dut.leave_valid) begin
      b = rtag_burst[dut.leave_rtag];
      check(tag_busy[dut.leave_rtag] && b != null && b.left_at < 0, $sformatf(
            "tag %0d left while free", dut.leave_rtag));
      if (b != null && b.left_at < 0) begin
        b.left_at = cycle;
        if (r_exp[b.id].q.size() > 0 && r_exp[b.id].q[$] == b) leave_id = int'(b.id);
      end
    end

    // Count entries taken for an ID whose youngest burst leaves now or left a cycle ago
    if ((s_ord_valid && int'(s_ord_id) == leave_id) ||
        (s_aord_valid && int'(s_aord_id) == leave_id))
      cov_take_leave++;
    if ((s_ord_valid && int'(s_ord_id) == left_id) || (s_aord_valid && int'(s_aord_id) == left_id))
      cov_take_left++;

    // Line ops linked in the previous cycle show in the tracker lookup now
    foreach (link_q[k]) trk_next_valid[link_q[k]] <= 1;
    link_q.delete();

    // The line op allocated in this cycle
    if (s_ralloc_valid) begin
      op = alloc_q.pop_front();
      b = alloc_owner_q.pop_front();
      if (m_rcur_valid && m_rcur_rtag == b.rtag && free_trackers <= reserve) cov_rcur_alloc++;
    end

    if (s_ord_valid && s_aord_valid) begin
      cov_same_cycle++;
      if (s_ord_id == s_aord_id) cov_same_cycle_id++;
    end
    if (m_rcur_valid) cov_wait_alloc++;
    if (dut.op_go && dut.op_more && !ret_next_valid && dut.alloc_match) cov_alloc_catch++;
    if (!ord_room) cov_room_low++;
    if (dut.park) cov_park++;

    // Note from which cycle the oldest burst of each ID can begin
    for (int id = 0; id < NUM_IDS; id++) begin
      if (r_exp[id].q.size() == 0) continue;
      b = r_exp[id].q[0];
      if (!can_begin(b)) b.wait_from = -1;
      else if (b.wait_from < 0) b.wait_from = cycle;
    end
  endtask

  // Take order entries for the bursts offered in this cycle. An AR takes the lowest free
  // tag and an atomic AW the highest. A tag taken again shows that its burst has left.
  task automatic take_entries();
    RBurst b;
    int free_low = RTAG_ENTRIES;
    int free_high = -1;
    for (int t = RTAG_ENTRIES - 1; t >= 0; t--) if (!tag_busy[t]) free_low = t;
    for (int t = 0; t < RTAG_ENTRIES; t++) if (!tag_busy[t]) free_high = t;
    if (s_ord_valid)
      check(int'(ord_tag) <= free_low, $sformatf(
            "AR given tag %0d while tag %0d is free", ord_tag, free_low));
    if (s_aord_valid)
      check(int'(aord_tag) >= free_high, $sformatf(
            "AW given tag %0d while tag %0d is free", aord_tag, free_high));
    if (s_aord_valid) begin
      b = gen_q[gen_index];
      if (tag_busy[aord_tag]) free_tag(rtag_burst[aord_tag], cycle - 1, "had its tag given again");
      b.rtag = int'(aord_tag);
      b.accept_at = cycle;
      tag_busy[b.rtag] = 1;
      rtag_burst[b.rtag] = b;
      r_exp[b.id].q.push_back(b);
      outstanding++;
      gen_index++;
      if (b.refused_atomic) cov_refused_atomic++;
      else cov_atomic++;
    end
    if (s_ord_valid) begin
      b = gen_q[gen_index];
      check(!s_aord_valid || ord_tag != aord_tag, "AW and AR given one tag");
      if (tag_busy[ord_tag]) free_tag(rtag_burst[ord_tag], cycle - 1, "had its tag given again");
      b.rtag = int'(ord_tag);
      b.accept_at = cycle;
      tag_busy[b.rtag] = 1;
      rtag_burst[b.rtag] = b;
      r_exp[b.id].q.push_back(b);
      outstanding++;
      gen_index++;
      if (b.kind == KIND_READ) begin
        foreach (b.ops[k]) begin
          b.ops[k].owner = b;
          alloc_q.push_back(b.ops[k]);
          alloc_owner_q.push_back(b);
        end
        cov_read++;
      end else begin
        cov_refused++;
      end
    end
  endtask

  // Hold R until the table refuses entries and expect exactly one entry left
  // free, because ARs alone take one entry per cycle. Then release R and
  // expect entries to be taken again. Taken entries are counted from those surely
  // live to those that may have left in this cycle or before.
  task automatic check_fill();
    int live = 0;
    int sure = 0;
    if (fill_state != FILL_RUN && fill_state != FILL_RESUMING) return;
    for (int t = 0; t < RTAG_ENTRIES; t++) begin
      if (!tag_busy[t]) continue;
      live++;
      if (leave_low(rtag_burst[t]) > cycle) sure++;
    end
    if (sure > fill_peak) fill_peak = sure;
    if (fill_state == FILL_RUN) begin
      fill_wait = ord_room ? 0 : fill_wait + 1;
      if (fill_wait == FILL_SETTLE) begin
        check(sure <= RTAG_ENTRIES - 1 && live >= RTAG_ENTRIES - 1, $sformatf(
              "R order table stopped taking entries with %0d to %0d of %0d taken", sure, live,
              RTAG_ENTRIES));
        check(ord_want, "no read offered while the table was full");
        $display(
            "rd_return: cycle %0d, table full with %0d to %0d of %0d entries for %0d cycles, R released",
            cycle, sure, live, RTAG_ENTRIES, FILL_SETTLE);
        fill_state = FILL_RESUMING;
        fill_wait  = 0;
        p_rready   = 100;
      end
    end else begin
      fill_wait++;
      if (s_ord_valid) begin
        $display("rd_return: cycle %0d, entries taken again %0d cycles after R was released",
                 cycle, fill_wait);
        fill_state = FILL_DONE;
      end else if (fill_wait > FILL_RESUME) begin
        check(0, $sformatf("no entry taken within %0d cycles of R being released", FILL_RESUME));
        fill_state = FILL_DONE;
      end
    end
  endtask

  // Drive the next cycle
  task automatic drive();
    RBurst b;
    RBurst nb;
    ReadOp op;
    int idx;
    int start;
    int ops_on_id;
    bit offer_aw = 0;
    bit offer_ar = 0;
    bit [NUM_RT-1:0] ready;

    // Offer up to two new bursts, an atomic ahead of a read
    while (gen_q.size() <= gen_index + 1 &&
           serial_count < TOTAL_BURSTS + FILL_BURSTS + THROUGHPUT_BURSTS) begin
      if (serial_count == TOTAL_BURSTS && fill_state == FILL_IDLE) break;
      if (serial_count == TOTAL_BURSTS + FILL_BURSTS && !throughput_mode) break;
      if (serial_count >= TOTAL_BURSTS && serial_count < TOTAL_BURSTS + FILL_BURSTS)
        gen_q.push_back(fill_burst());
      else gen_q.push_back(random_burst());
    end
    if (gen_index < gen_q.size() && chance(p_new)) begin
      b = gen_q[gen_index];
      if (b.kind == KIND_ATOMIC || b.refused_atomic) begin
        if (b.refused_atomic || count_free_opnd() > 0) begin
          offer_aw = 1;
          if (gen_index + 1 < gen_q.size() && gen_q[gen_index+1].kind != KIND_ATOMIC &&
              !gen_q[gen_index+1].refused_atomic && chance(50))
            offer_ar = 1;
        end
      end else begin
        offer_ar = 1;
      end
    end
    ord_want  <= offer_ar;
    aord_want <= offer_aw;
    if (offer_aw && b.refused_atomic) begin
      s_aord_id      <= b.id;
      s_aord_refused <= 1'b1;
      s_aord_opnd    <= `TCB_OPND_W'($urandom());
      nb = (offer_ar) ? gen_q[gen_index+1] : null;
    end else if (offer_aw) begin
      s_aord_refused <= 1'b0;
      start = $urandom_range(OPND - 1, 0);
      for (int k = 0; k < OPND; k++) begin
        idx = (start + k) % OPND;
        if (!opnd_busy[idx]) break;
      end
      b.opnd = idx;
      s_aord_id   <= b.id;
      s_aord_opnd <= `TCB_OPND_W'(idx);
      nb = (offer_ar) ? gen_q[gen_index+1] : null;
    end else begin
      nb = offer_ar ? b : null;
      s_aord_id      <= `TCB_AXI_ID_W'($urandom());
      s_aord_refused <= 1'($urandom());
      s_aord_opnd    <= `TCB_OPND_W'($urandom());
    end
    if (nb != null) begin
      s_ord_id      <= nb.id;
      s_ord_refused <= (nb.kind == KIND_REFUSED);
      s_ord_len     <= `TCB_AXI_LEN_W'(nb.len);
    end else begin
      s_ord_id      <= `TCB_AXI_ID_W'($urandom());
      s_ord_refused <= 1'($urandom());
      s_ord_len     <= `TCB_AXI_LEN_W'($urandom());
    end

    // Show the free trackers of the next cycle and the quarantine flag. A burst whose next
    // line op finds none free while the flag is high may give up R ahead of that op.
    if (quarantine_toggle && chance(3)) quarantine_drive = !quarantine_drive;
    rt_free_count  <= ($clog2(NUM_RT + 1))'(free_trackers);
    rt_quarantined <= quarantine_drive;
    if (free_trackers == 0 && quarantine_drive && alloc_q.size() > 0 && alloc_q[0].index > 0)
      alloc_owner_q[0].yield_ok[alloc_q[0].index] = 1;

    // Allocate the oldest line op; the last trackers only to the op the R channel waits for
    s_ralloc_valid <= 0;
    s_ralloc_first <= 1'($urandom());
    s_ralloc_rtag  <= TAG_W'($urandom());
    s_ralloc_idx   <= IDX_W'($urandom());
    if (alloc_q.size() > 0 && chance(p_alloc) && free_trackers > 0 && !alloc_q[0].hold_alloc) begin
      op = alloc_q[0];
      b  = alloc_owner_q[0];
      if (free_trackers > reserve || (m_rcur_valid && m_rcur_rtag == b.rtag)) begin
        start = $urandom_range(NUM_RT - 1, 0);
        for (int k = 0; k < NUM_RT; k++) begin
          idx = (start + k) % NUM_RT;
          if (!trk_busy[idx]) break;
        end
        s_ralloc_valid <= 1;
        s_ralloc_idx   <= IDX_W'(idx);
        s_ralloc_rtag  <= TAG_W'(b.rtag);
        s_ralloc_first <= (op.index == 0);
        trk_busy[idx] = 1;
        trk_op[idx] = op;
        trk_beats[idx] <= `TCB_AXI_LEN_W'(op.beats - 1);
        trk_err[idx] <= op.err;
        trk_last[idx] <= op.last;
        trk_next_valid[idx] <= 0;
        trk_data[idx] <= op.data;
        trk_ready_wait[idx] = chance(p_ready) ? 0 : $urandom_range(max_wait, 1);
        // A tracker freed by the previous line op and taken again here is not linked,
        // because the allocation clears the link in the tracker
        if (op.index > 0 && b.ops[op.index-1].idx != idx) begin
          trk_next_idx[b.ops[op.index-1].idx] <= IDX_W'(idx);
          if (chance(50)) trk_next_valid[b.ops[op.index-1].idx] <= 1;
          else link_q.push_back(b.ops[op.index-1].idx);
        end
        op.idx = idx;
        op.allocated = 1;
        op.alloc_at = cycle + 1;
        if (phase == PHASE_QUARANTINE && kept_op == null && chance(10)) begin
          op.keep = 1;
          kept_op = op;
        end
        if (op.err) cov_failed_op++;
        free_trackers--;
        ops_on_id = 0;
        foreach (r_exp[b.id].q[k]) begin
          foreach (r_exp[b.id].q[k].ops[j]) begin
            if (r_exp[b.id].q[k].ops[j].allocated && !r_exp[b.id].q[k].ops[j].done) ops_on_id++;
          end
        end
        if (ops_on_id > cov_max_ops_id) cov_max_ops_id = ops_on_id;
        if (b.num_ops > NUM_RT && op.index == 0) cov_long_burst++;
      end
    end

    // Line ops become ready, some out of age order; trackers free after done, except a
    // kept one
    for (int t = 0; t < NUM_RT; t++) begin
      ready[t] = 0;
      if (trk_busy[t] && trk_op[t] != null) begin
        if (trk_op[t].done) begin
          if (!trk_op[t].keep && (trk_free_wait[t] == 0 || chance(p_free))) begin
            trk_busy[t] = 0;
            trk_op[t] = null;
            trk_next_valid[t] <= 0;
            free_trackers++;
          end else if (trk_free_wait[t] > 0) begin
            trk_free_wait[t]--;
          end
        end else begin
          if (trk_ready_wait[t] > 0) trk_ready_wait[t]--;
          ready[t] = (trk_ready_wait[t] == 0) && !trk_op[t].hold_ready;
        end
      end
    end
    ret_ready_vec <= ready;
    if (held_out.size() < hold_target) hold_out_trackers(hold_target - held_out.size());

    // Operand entries get their old value after a while
    for (int e = 0; e < OPND; e++) begin
      if (opnd_busy[e] && opnd_ready_wait[e] > 0) opnd_ready_wait[e]--;
      s_aret_ready_vec[e] <= opnd_busy[e] && opnd_ready_wait[e] == 0;
    end

    s_axi_rready <= chance(p_rready);
  endtask

  // Mark the operand entry of an atomic offered this cycle
  task automatic claim_operand();
    RBurst b;
    if (s_aord_valid && !s_aord_refused) begin
      b = gen_q[gen_index - (s_ord_valid ? 2 : 1)];
      opnd_busy[b.opnd] = 1;
      opnd_burst[b.opnd] = b;
      opnd_data[b.opnd] <= b.atomic_data;
      opnd_err[b.opnd] <= b.atomic_err;
      opnd_ready_wait[b.opnd] = chance(p_ready) ? 0 : $urandom_range(40, 1);
      if (b.atomic_err) cov_atomic_err++;
    end
  endtask

  // Run one cycle outside the main loop, driving first
  task automatic run_cycle();
    drive();
    @(posedge clk);
    cycle++;
    sample();
    take_entries();
    claim_operand();
  endtask

  function automatic bit all_finished(RBurst bursts[$]);
    foreach (bursts[k]) if (!bursts[k].finished) return 0;
    return 1;
  endfunction

  function automatic bit any_begun(RBurst bursts[$]);
    foreach (bursts[k]) if (bursts[k].beats_seen > 0) return 1;
    return 0;
  endfunction

  // Directed park state, kept across its steps
  localparam int PARK_STEPS = 8;
  RBurst park_early[$];
  RBurst park_late[$];
  RBurst park_burst;
  RBurst park_young;

  // Set up a step of the directed park and return the cycles it may take
  function automatic int park_setup(int step);
    int ops_before;
    case (step)
      // Wait for the trackers of the random traffic to free
      0: begin
        set_phase(PHASE_FAST);
        in_directed = 1;
        p_rready = 70;
        reserve = 0;
        return 200;
      end

      // Queue three older bursts and two later ones of other IDs, all held back from R,
      // then the burst whose line op 0 fails and stays quarantined, then a younger one.
      // Return line op 0 of the burst, which then waits with every tracker busy.
      1: begin
        park_early.delete();
        park_late.delete();
        for (int k = 0; k < 3; k++) park_early.push_back(directed_burst(1 + k, 1 + k % 2, 2 + k, 1));
        for (int k = 0; k < 2; k++) park_late.push_back(directed_burst(4 + k, 1, 2, 1));
        park_burst = directed_burst(6, 3, 2, 0);
        park_burst.ops[0].err = 1;
        park_burst.ops[0].keep = 1;
        park_burst.ops[1].hold_alloc = 1;
        park_burst.ops[1].hold_ready = 1;
        park_young = directed_burst(7, 1, 1, 0);
        ops_before = 1;
        foreach (park_early[k]) ops_before += park_early[k].num_ops;
        foreach (park_late[k]) ops_before += park_late[k].num_ops;
        hold_out_trackers(free_trackers - ops_before);
        foreach (park_early[k]) gen_q.push_back(park_early[k]);
        foreach (park_late[k]) gen_q.push_back(park_late[k]);
        gen_q.push_back(park_burst);
        gen_q.push_back(park_young);
        return 2000;
      end

      // Make the older bursts ready with the flag low, and R stays with the burst
      2: begin
        foreach (park_early[k]) foreach (park_early[k].ops[j]) park_early[k].ops[j].hold_ready = 0;
        return 200;
      end

      // Raise the flag, and the older bursts are returned while the burst is parked
      3: begin
        quarantine_drive = 1;
        return 2000;
      end

      // Allocate the next line op and then make the later bursts ready. The burst takes R
      // back at its allocation, ahead of them, and keeps it until its data comes.
      4: begin
        park_burst.ops[1].hold_alloc = 0;
        return 200;
      end
      5: begin
        foreach (park_late[k]) park_late[k].ops[0].hold_ready = 0;
        return 100;
      end
      6: begin
        park_burst.ops[1].hold_ready = 0;
        return 2000;
      end

      // Free the quarantined tracker, drop the flag and drain
      default: begin
        park_burst.ops[0].keep = 0;
        quarantine_drive = 0;
        return 5000;
      end
    endcase
  endfunction

  // Keep a step of the directed park running until its condition is met
  function automatic bit park_waiting(int step);
    case (step)
      0: return free_trackers < NUM_RT;
      1: return park_burst.op_cursor < 1;
      3: return !all_finished(park_early);
      4: return !park_burst.ops[1].allocated;
      6: return !park_burst.finished;
      7: return outstanding > 0;
      default: return 1;
    endcase
  endfunction

  // Check the end of a step of the directed park
  function automatic void park_check(int step);
    case (step)
      1: begin
        check(park_burst.op_cursor == 1 && free_trackers == 0 && !any_begun(park_early) &&
              !any_begun(park_late), "directed park: burst begun with every tracker busy");
      end
      2: begin
        check(!any_begun(park_early) && park_burst.op_cursor == 1,
              "directed park: R kept by the begun burst while no tracker is quarantined");
        check(m_rcur_valid && m_rcur_rtag == TAG_W'(park_burst.rtag),
              "directed park: waiting burst named for its allocation");
      end
      3: begin
        check(all_finished(park_early) && park_burst.op_cursor == 1 && held_burst == park_burst,
              "directed park: older bursts returned while the burst is parked");
        check(m_rcur_valid && m_rcur_rtag == TAG_W'(park_burst.rtag),
              "directed park: parked burst named for its allocation");
      end
      4: begin
        check(park_burst.ops[1].allocated && !any_begun(park_late),
              "directed park: next line op allocated");
      end
      5: begin
        check(!any_begun(park_late) && park_burst.op_cursor == 1 && !m_rcur_valid,
              "directed park: burst holds R again while its data is outstanding");
      end
      6: begin
        check(park_burst.finished && !any_begun(park_late),
              "directed park: parked burst completes ahead of bursts that had not begun");
      end
      7: begin
        check(outstanding == 0 && all_finished(park_late) && park_young.finished,
              "directed park: every burst returned");
        set_phase(PHASE_FAST);
        in_directed = 0;
        directed_parks++;
      end
      default: ;
    endcase
  endfunction

  // Build the R stall: a begun burst waits for its next line op while its previous line
  // op stays quarantined and every other tracker holds a read of another ID. The steps
  // share one call of run_cycle, because Verilator copies the whole cycle model into the
  // initial process at every call, and gcc took minutes over the copies.
  task automatic directed_park();
    longint limit;
    $display("rd_return: cycle %0d, directed park of a begun burst", cycle);
    for (int step = 0; step < PARK_STEPS; step++) begin
      limit = cycle + park_setup(step);
      while (park_waiting(step) && cycle < limit) run_cycle();
      park_check(step);
    end
  endtask

  // Keep a stage of the directed take running: until the first burst is taken, for the
  // gap, and until the second burst is taken and every burst returned
  function automatic bit take_waiting(int stage, RBurst first, RBurst second);
    case (stage)
      0: return first.accept_at < 0;
      1: return 1;
      default: return second.accept_at < 0 || outstanding > 0;
    endcase
  endfunction

  // Take an entry of an ID a few cycles after its only burst was taken, for every gap
  // up to TAKE_SWEEP, once for an AR and once for a refused atomic. With data and R
  // always ready, the burst leaves a fixed number of cycles after it was taken, so one
  // gap takes the entry in the leave cycle and the next gap one cycle after it.
  task automatic directed_take_leave();
    RBurst first;
    RBurst second;
    longint limit;
    int leave_before = cov_take_leave;
    int left_before = cov_take_left;

    $display("rd_return: cycle %0d, directed take of entries as the youngest of their ID leaves",
             cycle);
    set_phase(PHASE_FAST);
    in_directed = 1;
    for (int atomic = 0; atomic < 2; atomic++) begin
      for (int gap = 1; gap <= TAKE_SWEEP; gap++) begin
        first  = directed_burst(9, 1, 1, 0);
        second = directed_burst(9, 1, 1, 0);
        if (atomic == 1) begin
          second.kind = KIND_REFUSED;
          second.refused_atomic = 1;
        end

        // Offer the second burst the given number of cycles after the first is taken,
        // then drain
        gen_q.push_back(first);
        for (int stage = 0; stage < 3; stage++) begin
          if (stage == 2) gen_q.push_back(second);
          limit = cycle + (stage == 0 ? 100 : stage == 1 ? gap - 1 : 500);
          while (take_waiting(stage, first, second) && cycle < limit) run_cycle();
        end
        check(first.finished && second.finished && second.accept_at == first.accept_at + longint'(gap),
              $sformatf("directed take: second entry taken %0d cycles after the first, not %0d",
                        second.accept_at - first.accept_at, gap));
      end
    end
    $display("rd_return: cycle %0d, directed take: %0d entries taken at a leave, %0d a cycle after",
             cycle, cov_take_leave - leave_before, cov_take_left - left_before);
    set_phase(PHASE_FAST);
    in_directed = 0;
  endtask

  task automatic start_reset(int cycles);
    $display("rd_return: cycle %0d, reset for %0d cycles with %0d bursts outstanding", cycle, cycles,
             outstanding);
    rst_n <= 1'b0;
    reset_left = cycles;
    resets_done++;
    clear_model();
  endtask

  task automatic drive_reset_cycle();
    ord_want       <= 1'($urandom());
    aord_want      <= 1'($urandom());
    s_ralloc_valid <= 0;
    ret_ready_vec  <= '0;
    s_aret_ready_vec <= '0;
    s_axi_rready   <= 1'($urandom());
    rt_free_count  <= ($clog2(NUM_RT + 1))'($urandom_range(NUM_RT, 0));
    rt_quarantined <= 1'($urandom());
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    ord_want = 0;
    aord_want = 0;
    s_ord_id = '0;
    s_ord_refused = 0;
    s_ord_len = '0;
    s_aord_id = '0;
    s_aord_refused = 0;
    s_aord_opnd = '0;
    s_ralloc_valid = 0;
    s_ralloc_idx = '0;
    s_ralloc_rtag = '0;
    s_ralloc_first = 0;
    ret_ready_vec = '0;
    rbeat_data = '0;
    s_aret_ready_vec = '0;
    s_axi_rready = 0;
    rt_free_count = ($clog2(NUM_RT + 1))'(NUM_RT);
    rt_quarantined = 0;
    for (int id = 0; id < NUM_IDS; id++) r_exp[id] = new;
    clear_model();
    set_phase(PHASE_FAST);
    reset_left = 4;
    $display("rd_return: %0d bursts, %0d read trackers, reserve %0d, %0d resets in traffic",
             TOTAL_BURSTS, NUM_RT, RESERVE, 3);

    forever begin
      @(posedge clk);
      cycle++;

      // Cycle spent in reset: RVALID low from the second reset cycle on
      if (!rst_n) begin
        if (reset_cycle > 0) check(!s_axi_rvalid, "RVALID while in reset");
        reset_cycle++;
        reset_left--;
        drive_reset_cycle();
        if (reset_left <= 0) begin
          rst_n <= 1'b1;
          ord_want <= 0;
          aord_want <= 0;
        end
        continue;
      end
      reset_cycle = 0;

      sample();
      take_entries();
      claim_operand();
      check_fill();

      if (fill_state == FILL_IDLE && serial_count >= TOTAL_BURSTS && gen_index >= gen_q.size() &&
          outstanding == 0) begin
        $display("rd_return: cycle %0d, R held while %0d single-beat reads fill the R order table",
                 cycle, FILL_BURSTS);
        fill_state = FILL_RUN;
        set_phase(PHASE_FAST);
        p_rready = 0;
      end
      if (!throughput_mode && fill_state == FILL_DONE &&
          serial_count >= TOTAL_BURSTS + FILL_BURSTS && gen_index >= gen_q.size() &&
          outstanding == 0) begin
        directed_park();
        directed_take_leave();
        $display("rd_return: cycle %0d, throughput run of %0d single-beat reads", cycle,
                 THROUGHPUT_BURSTS);
        throughput_mode = 1;
        throughput_start = cycle;
        set_phase(PHASE_FAST);
        id_range = 32;
      end
      if (!throughput_mode && fill_state == FILL_IDLE && cycle % PHASE_CYCLES == 0)
        set_phase(next_phase());
      if (resets_done < 3 && bursts_done >= reset_plan[resets_done] && outstanding >= 6 &&
          fill_state != FILL_RUN && fill_state != FILL_RESUMING) begin
        start_reset($urandom_range(4, 2));
        drive_reset_cycle();
        continue;
      end
      if (throughput_mode && serial_count >= TOTAL_BURSTS + FILL_BURSTS + THROUGHPUT_BURSTS &&
          gen_index >= gen_q.size() && outstanding == 0)
        break;
      if (cycle - last_progress > WATCHDOG_CYCLES || cycle > MAX_CYCLES) begin
        check(0, $sformatf("watchdog: no progress for %0d cycles, %0d bursts outstanding, %0d line ops unallocated, %0d trackers free",
                           cycle - last_progress, outstanding, alloc_q.size(), free_trackers));
        break;
      end
      drive();
    end

    // Let the last done and the idle flag settle
    ord_want <= 0;
    aord_want <= 0;
    s_ralloc_valid <= 0;
    repeat (4) @(posedge clk);
    check(idle, "not idle at the end");
    check(bursts_done >= TOTAL_BURSTS / 2, $sformatf("only %0d bursts returned", bursts_done));
    check(resets_done == 3, "resets in traffic");
    check(cov_read > 0 && cov_refused > 0 && cov_atomic > 0 && cov_refused_atomic > 0,
          "every kind of burst");
    check(cov_atomic_err > 0 && cov_failed_op > 0, "failed line ops and atomics");
    check(cov_same_cycle_id > 0, "atomic and read of one ID in one cycle");
    check(cov_take_leave > 0 && cov_take_left > 0,
          "entry taken as the youngest of its ID leaves, and a cycle after");
    check(cov_rcur_alloc > 0, "line op allocated past the reserve for the waiting burst");
    check(cov_long_burst > 0, "burst with more line ops than trackers");
    check(cov_alloc_catch > 0, "next line op taken from its allocation handshake");
    check(cov_max_ops_id >= 16, $sformatf("at most %0d line ops in flight on one ID", cov_max_ops_id));
    check(cov_r_stall > 0, "R backpressure");
    check(cov_room_low > 0, "R order table full");
    check(fill_state == FILL_DONE, "table fill case not finished");
    check(directed_parks == 1, "directed park of a begun burst");
    check(cov_yield_random > 0 && cov_resume > 0, $sformatf(
          "begun bursts gave up R %0d times in random traffic and took it back %0d times",
          cov_yield_random, cov_resume));
    check(r_idle_most > 0, "R never idle while a burst could go");
    check(ahead_most > 0, "no burst began while a burst of another ID could begin");
    check(tp_beats * 100 >= THROUGHPUT_MIN_PERCENT * THROUGHPUT_WINDOW, $sformatf(
          "R rate %0d per %0d cycles", tp_beats, THROUGHPUT_WINDOW));
    $display("rd_return: %0d bursts returned, %0d beats, %0d cycles", bursts_done, beats_seen, cycle);
    $display(
        "rd_return: cases: reads %0d, refused %0d (atomics %0d), atomics %0d (failed %0d), failed line ops %0d",
        cov_read, cov_refused, cov_refused_atomic, cov_atomic, cov_atomic_err, cov_failed_op);
    $display(
        "rd_return: cases: AW and AR in one cycle %0d (one ID %0d), waiting for allocation %0d cycles, past the reserve %0d, next op from the handshake %0d",
        cov_same_cycle, cov_same_cycle_id, cov_wait_alloc, cov_rcur_alloc, cov_alloc_catch);
    $display(
        "rd_return: cases: entry of an ID taken as its youngest burst leaves %0d, a cycle after %0d",
        cov_take_leave, cov_take_left);
    $display(
        "rd_return: cases: most line ops in flight on one ID %0d, bursts longer than the trackers %0d, R stalled %0d cycles, table full %0d cycles",
        cov_max_ops_id, cov_long_burst, cov_r_stall, cov_room_low);
    $display("rd_return: table fill: %0d entries, %0d surely taken at most", RTAG_ENTRIES, fill_peak);
    $display(
        "rd_return: cases: parks %0d, R given up %0d times (%0d in random traffic), taken back %0d times",
        cov_park, cov_yield, cov_yield_random, cov_resume);
    $display("rd_return: throughput over %0d cycles: %0d R beats", THROUGHPUT_WINDOW, tp_beats);
    $display("rd_return: R idle while a burst could go: at most %0d cycles in a row", r_idle_most);
    $display(
        "rd_return: bursts begun ahead of one that could begin: at most %0d of %0d allowed, and %0d of one ID picked while it asked",
        ahead_most, WAIT_STARTS, ahead_one_id_most);
    $display("rd_return: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "rd_return: %0d checks failed", failed);
    $finish;
  end

endmodule
