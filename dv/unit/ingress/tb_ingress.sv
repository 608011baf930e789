// Ingress testbench


`include "tcb_defines.vh"

typedef class Burst;

// One expected line op
class LineOp;
  Burst owner;
  int index;
  bit [`TCB_LINE_ADDR_W-1:0] line;
  int beats;
  int beats_seen;
  bit [`TCB_MASK_W-1:0] mask;
  bit [`TCB_LINE_W-1:0] data;
  int slot;
  bit allocated;
  bit wdone;
  bit retired;
  longint alloc_cycle = -1;
  longint pass_cycle = -1;
endclass

// One AXI write burst and its expected line ops
class Burst;
  int serial;
  bit [`TCB_AXI_ID_W-1:0] id;
  bit [`TCB_AXI_ADDR_W-1:0] addr;
  bit [`TCB_AXI_LEN_W-1:0] len;
  bit [`TCB_AXI_SIZE_W-1:0] size;
  bit [`TCB_AXI_BURST_W-1:0] kind;
  bit [`TCB_AXI_USER_W-1:0] user;
  bit lock;
  bit refused;
  bit atomic;
  int refuse_reason;
  int opnd;
  bit [`TCB_STREAM_W-1:0] stream;
  bit [`TCB_AXI_DATA_W-1:0] wdata[];
  bit [`TCB_AXI_STRB_W-1:0] wstrb[];
  bit [`TCB_AXI_STRB_W-1:0] lanes[];
  int beat_op[];
  LineOp ops[$];
  int tag;
  bit ordered;
  int ops_retired;
  int beats_accepted;
  bit err;
  bit accepted;
  // Read side and the read-after-write wait
  bit is_read;
  int rtag;
  int ops_allocated;
  longint accept_cycle;
  longint alloc_done_cycle = -1;
  Burst waits[$];
  Burst older_aw;
endclass

// Bursts of one AXI ID awaiting B, oldest first
class IdQueue;
  Burst q[$];
endclass

module tb_ingress #(
    parameter int NUM_WT = 128,
    parameter int NUM_RT = NUM_WT
);

  localparam int NUM_STREAMS = 64;
  localparam int BURST_ENTRIES = NUM_WT;
  localparam int RTAG_ENTRIES = NUM_RT;
  localparam int IDX_W = $clog2(NUM_WT);
  localparam int TAG_W = $clog2(BURST_ENTRIES);
  localparam int NUM_IDS = 1 << `TCB_AXI_ID_W;
  localparam int TOTAL_BURSTS = 4000;
  localparam int THROUGHPUT_BURSTS = 1600;
  localparam longint THROUGHPUT_WARMUP = 200;
  localparam longint THROUGHPUT_WINDOW = 1000;
  localparam int THROUGHPUT_MIN_PERCENT = 95;
  localparam int UNANSWERED_LIMIT = BURST_ENTRIES + 3;
  localparam int FILL_BURSTS = UNANSWERED_LIMIT + 8;
  localparam int FILL_SETTLE = 100;
  localparam int FILL_RESUME = 8;
  localparam longint PHASE_CYCLES = 1200;
  localparam longint WATCHDOG_CYCLES = 4000;
  localparam longint MAX_CYCLES = 600000;
  localparam int MAX_REPORTS = 30;
  localparam longint unsigned ADDR_MASK = (64'd1 << `TCB_AXI_ADDR_W) - 1;
  localparam bit [`TCB_AXI_ID_W-1:0] STALL_ID = 8'd200;
  localparam bit [`TCB_AXI_ADDR_W-1:0] STALL_ADDR = 48'h0000_0071_0008;
  localparam int STALL_CYCLES = 30;
  localparam longint MAP_CHANGE_CYCLES = 613;

  // Phases of the random run
  localparam int PHASE_FAST = 0;
  localparam int PHASE_MIXED = 1;
  localparam int PHASE_B_STALL = 2;
  localparam int PHASE_TRACKER_STARVE = 3;
  localparam int PHASE_W_LAG = 4;
  localparam int PHASE_RING_BLOCK = 5;
  localparam int PHASE_LB_SLOW = 6;
  localparam int PHASE_OPERAND_FULL = 7;
  localparam int NUM_PHASES = 8;
  localparam int TOTAL_READS = 3000;
  localparam int RTAG_W = $clog2(RTAG_ENTRIES);
  localparam int OPND_ENTRIES = `TCB_OPND_ENTRIES;
  localparam int OPND_W = `TCB_OPND_W;
  localparam int HALF_W = `TCB_OPND_DATA_W;

  // Refusal reasons of an AW
  localparam int REFUSE_NONE = 0;
  localparam int REFUSE_RESERVED_OPCODE = 1;
  localparam int REFUSE_NOSNOOP = 2;
  localparam int REFUSE_LENGTH = 3;
  localparam int REFUSE_SIZE = 4;
  localparam int REFUSE_ALIGN = 5;
  localparam int REFUSE_BURST = 6;
  localparam int NUM_REASONS = 7;

  logic                          clk;
  logic                          rst_n;

  logic [     `TCB_AXI_ID_W-1:0] s_axi_awid;
  logic [   `TCB_AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [    `TCB_AXI_LEN_W-1:0] s_axi_awlen;
  logic [   `TCB_AXI_SIZE_W-1:0] s_axi_awsize;
  logic [  `TCB_AXI_BURST_W-1:0] s_axi_awburst;
  logic                          s_axi_awlock;
  logic [   `TCB_AXI_USER_W-1:0] s_axi_awuser;
  logic                          s_axi_awvalid;
  logic                          s_axi_awready;
  logic [   `TCB_AXI_DATA_W-1:0] s_axi_wdata;
  logic [   `TCB_AXI_STRB_W-1:0] s_axi_wstrb;
  logic                          s_axi_wlast;
  logic                          s_axi_wvalid;
  logic                          s_axi_wready;
  logic [     `TCB_AXI_ID_W-1:0] s_axi_bid;
  logic [   `TCB_AXI_RESP_W-1:0] s_axi_bresp;
  logic                          s_axi_bvalid;
  logic                          s_axi_bready;
  logic                          s_map_wr_valid;
  logic [                   5:0] s_map_wr_word;
  logic [   `TCB_APB_DATA_W-1:0] s_map_wr_data;
  logic [                   3:0] s_map_wr_strb;
  logic [                   5:0] map_rd_word;
  logic [   `TCB_APB_DATA_W-1:0] map_rd_data;
  logic                          m_alloc_valid;
  logic                          m_alloc_ready;
  logic [             IDX_W-1:0] m_alloc_idx;
  logic [     `TCB_STREAM_W-1:0] m_alloc_stream;
  logic [      `TCB_CLASS_W-1:0] m_alloc_class;
  logic                          m_alloc_relaxed;
  logic                          m_alloc_nosnoop;
  logic [       `TCB_ATOP_W-1:0] m_alloc_atop;
  logic [     `TCB_AXI_ID_W-1:0] m_alloc_id;
  logic [             TAG_W-1:0] m_alloc_tag;
  logic [  `TCB_LINE_ADDR_W-1:0] m_alloc_addr;
  logic [       NUM_STREAMS-1:0] ring_space;
  logic [       NUM_STREAMS-1:0] stream_busy;
  logic [            NUM_WT-1:0] fence_vec;
  logic                          m_wdone_valid;
  logic [             IDX_W-1:0] m_wdone_idx;
  logic [       `TCB_MASK_W-1:0] m_wdone_mask;
  logic                          m_lbw_valid;
  logic                          m_lbw_ready;
  logic [             IDX_W-1:0] m_lbw_slot;
  logic [   `TCB_AXI_DATA_W-1:0] m_lbw_data;
  logic [   `TCB_AXI_STRB_W-1:0] m_lbw_strb;
  logic                          s_retire_valid;
  logic [             TAG_W-1:0] s_retire_tag;
  logic                          s_retire_err;
  logic                          m_err_valid;
  logic [     `TCB_STREAM_W-1:0] m_err_stream;
  logic [     `TCB_AXI_ID_W-1:0] m_err_id;
  logic [   `TCB_AXI_ADDR_W-1:0] m_err_addr;
  logic                          idle;
  logic [     `TCB_AXI_ID_W-1:0] s_axi_arid;
  logic [   `TCB_AXI_ADDR_W-1:0] s_axi_araddr;
  logic [    `TCB_AXI_LEN_W-1:0] s_axi_arlen;
  logic [   `TCB_AXI_SIZE_W-1:0] s_axi_arsize;
  logic [  `TCB_AXI_BURST_W-1:0] s_axi_arburst;
  logic [   `TCB_AXI_USER_W-1:0] s_axi_aruser;
  logic                          s_axi_arvalid;
  logic                          s_axi_arready;
  logic                          ord_room;
  logic [            RTAG_W-1:0] ord_tag;
  logic                          m_ord_valid;
  logic [     `TCB_AXI_ID_W-1:0] m_ord_id;
  logic                          m_ord_refused;
  logic [    `TCB_AXI_LEN_W-1:0] m_ord_len;
  logic                          m_ralloc_valid;
  logic                          m_ralloc_ready;
  logic [     `TCB_STREAM_W-1:0] m_ralloc_stream;
  logic [      `TCB_CLASS_W-1:0] m_ralloc_class;
  logic                          m_ralloc_nosnoop;
  logic [     `TCB_AXI_ID_W-1:0] m_ralloc_id;
  logic [            RTAG_W-1:0] m_ralloc_rtag;
  logic                          m_ralloc_first;
  logic                          m_ralloc_last;
  logic [    `TCB_AXI_LEN_W-1:0] m_ralloc_beats;
  logic [  `TCB_LINE_ADDR_W-1:0] m_ralloc_addr;
  logic                          m_ralloc_rcur;
  logic                          m_ralloc_fence_valid;
  logic [             IDX_W-1:0] m_ralloc_fence_idx;
  logic                          s_rcur_valid;
  logic [            RTAG_W-1:0] s_rcur_rtag;
  logic                          m_aord_valid;
  logic [     `TCB_AXI_ID_W-1:0] m_aord_id;
  logic                          m_aord_refused;
  logic [            OPND_W-1:0] m_aord_opnd;
  logic                          m_aop_valid;
  logic                          m_aop_ready;
  logic [            OPND_W-1:0] m_aop_idx;
  logic [       `TCB_ATOP_W-1:0] m_aop_atop;
  logic [   `TCB_AXI_SIZE_W-1:0] m_aop_size;
  logic [`TCB_LINE_OFFSET_W-1:0] m_aop_offset;
  logic                          m_aopw_valid;
  logic [            OPND_W-1:0] m_aopw_idx;
  logic [            HALF_W-1:0] m_aopw_data;
  logic [            OPND_W-1:0] m_alloc_opnd;

  // Stream map model, following the writes driven on the map port
  logic [     `TCB_STREAM_W-1:0] stream_map           [NUM_IDS];

  tcb_ingress #(
      .NUM_WT(NUM_WT),
      .NUM_STREAMS(NUM_STREAMS),
      .BURST_ENTRIES(BURST_ENTRIES),
      .RTAG_ENTRIES(RTAG_ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_aruser(s_axi_aruser),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_map_wr_valid(s_map_wr_valid),
      .s_map_wr_word(s_map_wr_word),
      .s_map_wr_data(s_map_wr_data),
      .s_map_wr_strb(s_map_wr_strb),
      .map_rd_word(map_rd_word),
      .map_rd_data(map_rd_data),
      .ord_room(ord_room),
      .ord_tag(ord_tag),
      .m_ord_valid(m_ord_valid),
      .m_ord_id(m_ord_id),
      .m_ord_refused(m_ord_refused),
      .m_ord_len(m_ord_len),
      .m_aord_valid(m_aord_valid),
      .m_aord_id(m_aord_id),
      .m_aord_refused(m_aord_refused),
      .m_aord_opnd(m_aord_opnd),
      .m_aop_valid(m_aop_valid),
      .m_aop_ready(m_aop_ready),
      .m_aop_idx(m_aop_idx),
      .m_aop_atop(m_aop_atop),
      .m_aop_size(m_aop_size),
      .m_aop_offset(m_aop_offset),
      .m_aopw_valid(m_aopw_valid),
      .m_aopw_idx(m_aopw_idx),
      .m_aopw_data(m_aopw_data),
      .m_ralloc_valid(m_ralloc_valid),
      .m_ralloc_ready(m_ralloc_ready),
      .m_ralloc_stream(m_ralloc_stream),
      .m_ralloc_class(m_ralloc_class),
      .m_ralloc_nosnoop(m_ralloc_nosnoop),
      .m_ralloc_id(m_ralloc_id),
      .m_ralloc_rtag(m_ralloc_rtag),
      .m_ralloc_first(m_ralloc_first),
      .m_ralloc_last(m_ralloc_last),
      .m_ralloc_beats(m_ralloc_beats),
      .m_ralloc_addr(m_ralloc_addr),
      .m_ralloc_rcur(m_ralloc_rcur),
      .m_ralloc_fence_valid(m_ralloc_fence_valid),
      .m_ralloc_fence_idx(m_ralloc_fence_idx),
      .s_rcur_valid(s_rcur_valid),
      .s_rcur_rtag(s_rcur_rtag),
      .m_alloc_valid(m_alloc_valid),
      .m_alloc_ready(m_alloc_ready),
      .m_alloc_idx(m_alloc_idx),
      .m_alloc_stream(m_alloc_stream),
      .m_alloc_class(m_alloc_class),
      .m_alloc_relaxed(m_alloc_relaxed),
      .m_alloc_nosnoop(m_alloc_nosnoop),
      .m_alloc_atop(m_alloc_atop),
      .m_alloc_opnd(m_alloc_opnd),
      .m_alloc_id(m_alloc_id),
      .m_alloc_tag(m_alloc_tag),
      .m_alloc_addr(m_alloc_addr),
      .ring_space(ring_space),
      .stream_busy(stream_busy),
      .fence_vec(fence_vec),
      .m_wdone_valid(m_wdone_valid),
      .m_wdone_idx(m_wdone_idx),
      .m_wdone_mask(m_wdone_mask),
      .m_lbw_valid(m_lbw_valid),
      .m_lbw_ready(m_lbw_ready),
      .m_lbw_slot(m_lbw_slot),
      .m_lbw_data(m_lbw_data),
      .m_lbw_strb(m_lbw_strb),
      .s_retire_valid(s_retire_valid),
      .s_retire_tag(s_retire_tag),
      .s_retire_err(s_retire_err),
      .m_err_valid(m_err_valid),
      .m_err_stream(m_err_stream),
      .m_err_id(m_err_id),
      .m_err_addr(m_err_addr),
      .idle(idle)
  );

  // Results
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  // Stimulus
  Burst gen_q[$];
  int serial_count = 0;
  int aw_index = 0;
  int w_index = 0;
  int w_beat = 0;
  Burst aw_cur;
  Burst aw_taken;
  Burst w_cur;
  bit w_show = 0;
  bit short_mode = 0;

  // Expected traffic
  LineOp exp_op_q[$];
  Burst err_exp_q[$];
  IdQueue b_exp[NUM_IDS];
  int outstanding = 0;
  bit tag_busy[BURST_ENTRIES];
  LineOp wdone_exp;

  // Read side: ARs, their line ops and refusals, and writes still allocating
  Burst ar_gen_q[$];
  int ar_index = 0;
  int ar_serial = 0;
  Burst ar_cur;
  LineOp rd_exp_q[$];
  Burst ar_err_q[$];
  Burst wr_live_q[$];
  int ar_pending = 0;
  int reads_done = 0;
  int p_ar = 60;
  int p_ralloc = 80;
  bit first_ar_after_reset = 0;

  // Ordering engine stand-in, with the uncommitted write line ops of each stream in
  // allocation order, and the last write burst accepted on each stream
  LineOp commit_q[NUM_STREAMS][$];
  Burst last_aw[NUM_STREAMS];
  int p_pass = 100;
  int p_low_slot = 0;

  // Write tracker and line buffer stand-ins
  LineOp slot_op[NUM_WT];
  bit slot_busy[NUM_WT];
  bit [`TCB_LINE_W-1:0] slot_data[NUM_WT];
  bit [`TCB_MASK_W-1:0] slot_written[NUM_WT];
  LineOp retire_q[$];

  // Atomics and ARs waiting for their R order entries, oldest first
  Burst ord_q[$];

  // Directed admission stall: operand buffer full, then R order table full
  localparam int STALL_IDLE = 0;
  localparam int STALL_ARMED = 1;
  localparam int STALL_OPERAND = 2;
  localparam int STALL_ROOM = 3;
  localparam int STALL_DONE = 4;
  int stall_state = STALL_IDLE;
  int stall_left = 0;
  Burst stall_aw;
  Burst stall_ar;
  int cov_stall_operand = 0;
  int cov_stall_room = 0;
  int cov_stall_plain_wait = 0;
  int cov_stall_ar_behind = 0;

  // Map words still to rewrite after a reset, and stream map changes while AWs of the
  // changed ID are in flight
  int map_sweep_word = 0;
  int cov_map_writes = 0;
  int cov_map_same_cycle = 0;
  int cov_map_change = 0;
  int cov_map_change_inflight = 0;
  int cov_map_change_port = 0;
  int cov_map_old_alloc = 0;
  int cov_map_new_alloc = 0;
  bit map_changed[NUM_IDS];

  // Operand buffer stand-in
  bit opnd_busy[OPND_ENTRIES];
  bit opnd_has_data[OPND_ENTRIES];
  Burst opnd_owner[OPND_ENTRIES];
  int p_atomic = 6;
  int p_opnd_free = 30;
  int p_opnd_ready = 95;

  // Directed B turns: three bursts of ID 1, then one of ID 2 while the first
  // B of ID 1 is held on the port
  localparam int TURN_BURSTS = 4;
  localparam int TURN_SETTLE = 8;
  localparam int TURN_FIRST = 0;
  localparam int TURN_SECOND = 1;
  localparam int TURN_RUN = 2;
  localparam int TURN_DONE = 3;
  int turn_state = TURN_FIRST;
  int turn_open = TURN_BURSTS - 1;
  int turn_settle = 0;
  Burst turn_q[$];
  Burst turn_exp[$];
  Burst turn_seen[$];

  // Burst table fill: BREADY held until AWREADY stays low, then raised
  localparam int FILL_IDLE = 0;
  localparam int FILL_RUN = 1;
  localparam int FILL_RESUMING = 2;
  localparam int FILL_DONE = 3;
  int fill_state = FILL_IDLE;
  int fill_wait = 0;
  int unanswered_peak = 0;

  // Run control
  int phase = PHASE_FAST;
  int p_aw = 90;
  int p_w = 90;
  int p_b = 90;
  int p_alloc = 90;
  int p_retire = 80;
  int p_lbw = 90;
  int p_ring = 95;
  bit ring_blocked[NUM_STREAMS];
  int reset_left = 0;
  bit first_after_reset = 0;
  int resets_done = 0;
  int reset_plan[3] = '{700, 1800, 2900};
  int bursts_done = 0;
  longint last_progress = 0;
  longint wait_cycles = 0;
  longint b_held_cycles = 0;
  bit b_held = 0;
  bit finishing = 0;
  int finish_wait = 0;

  // Coverage of the cases the unit must handle
  int cov_cross_4k = 0;
  int cov_wrap_revisit = 0;
  int cov_wrap = 0;
  int cov_narrow = 0;
  int cov_fixed_multi = 0;
  int cov_unaligned = 0;
  int cov_refused_atop = 0;
  int cov_refused_reserved_atop = 0;
  int cov_refused_other = 0;
  int cov_table_full = 0;
  int cov_slot_queue_full = 0;
  int cov_early_err = 0;
  int cov_err_retire = 0;
  int cov_err_b = 0;
  int cov_b_stall = 0;
  int cov_first_cycle_aw = 0;
  int cov_w_before_aw = 0;
  int cov_alloc_wait = 0;
  int cov_ring_wait = 0;
  int cov_ops = 0;
  int cov_beats = 0;
  int cov_link_leaving = 0;
  int cov_link_left = 0;
  int cov_ar_ops = 0;
  int cov_ar_wait = 0;
  int cov_ar_tie = 0;
  int cov_ar_pass_younger = 0;
  int cov_ar_refused = 0;
  int cov_ar_wrap_revisit = 0;
  int cov_ar_narrow_multi = 0;
  int cov_ar_fixed = 0;
  int cov_ar_room_wait = 0;
  int cov_ar_rcur = 0;
  int cov_ar_first_cycle = 0;
  int cov_ar_remap = 0;
  int cov_fence_held = 0;
  int cov_fence_younger = 0;
  int cov_fence_passed = 0;
  int cov_fence_in_flight = 0;
  int cov_fence_reused = 0;
  int cov_fence_burst = 0;
  int cov_atomic_good[4][8];
  int cov_atomic_half[2];
  int cov_refuse_reason[NUM_REASONS];
  int cov_atomic_operand_wait = 0;
  int cov_plain_past_full = 0;
  int cov_atomic_room_wait = 0;
  int cov_order_tie_same_id = 0;
  int cov_order_tie = 0;
  int cov_refused_atomic_entry = 0;
  int cov_refused_atomic_tie = 0;
  int cov_atomic_lb_busy = 0;
  int cov_opnd_full = 0;
  int cov_plain_behind_atomic = 0;
  int cov_ar_behind_atomic = 0;
  int cov_atomic_behind_ar = 0;

  // Throughput of single-line bursts with no backpressure
  bit throughput_mode = 0;
  longint throughput_start = 0;
  int tp_alloc = 0;
  int tp_beats = 0;
  int tp_b = 0;

  bit stop_on_fail = $test$plusargs("stop_on_fail");

  // Check and count
  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) $display("ingress: FAIL cycle %0d: %s", cycle, what);
      if (stop_on_fail) $fatal(1, "ingress: stopped at the first failed check");
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit [`TCB_AXI_DATA_W-1:0] random_line();
    bit [`TCB_AXI_DATA_W-1:0] value;
    /*verilator unroll_disable*/
    for (int word = 0; word < `TCB_AXI_DATA_W / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  function automatic bit [`TCB_AXI_STRB_W-1:0] random_strobe();
    int pick = $urandom_range(99, 0);
    if (pick < 65) return '1;
    if (pick < 88) return {$urandom(), $urandom()};
    if (pick < 94) return '0;
    return 64'd1 << $urandom_range(63, 0);
  endfunction

  // Refusal reason, from the bridge's AXI and atomic rules
  function automatic int refuse_reason(Burst b);
    int beats = int'(b.len) + 1;
    int opcode = int'(b.user[`TCB_USER_ATOP_MSB:`TCB_USER_ATOP_LSB]);
    bit size_ok;
    if (b.kind == 2'b11) return REFUSE_BURST;
    if (b.size > 6) return REFUSE_BURST;
    if (b.kind == `TCB_BURST_WRAP && !(beats == 2 || beats == 4 || beats == 8 || beats == 16))
      return REFUSE_BURST;
    if (opcode == 0) return REFUSE_NONE;
    if (opcode >= 4) return REFUSE_RESERVED_OPCODE;
    if (b.user[`TCB_USER_NOSNOOP]) return REFUSE_NOSNOOP;
    if (b.len != 0) return REFUSE_LENGTH;
    if (opcode == 3) size_ok = (b.size >= 3 && b.size <= 5);
    else size_ok = (b.size == 2 || b.size == 3);
    if (!size_ok) return REFUSE_SIZE;
    if (64'(b.addr) % (64'd1 << b.size) != 0) return REFUSE_ALIGN;
    return REFUSE_NONE;
  endfunction

  function automatic bit model_refused(Burst b);
    return refuse_reason(b) != REFUSE_NONE;
  endfunction

  function automatic int opcode_of(Burst b);
    return int'(b.user[`TCB_USER_ATOP_MSB:`TCB_USER_ATOP_LSB]);
  endfunction

  // Operand half of an atomic's W beat, picked by AWADDR bit 5
  function automatic bit [HALF_W-1:0] operand_half(Burst b);
    return b.addr[5] ? b.wdata[0][HALF_W+:HALF_W] : b.wdata[0][0+:HALF_W];
  endfunction

  // Reference split: the AXI beat address and lane equations, one line op per run of beats on one line
  function automatic void build_model(Burst b);
    longint unsigned addr = 64'(b.addr);
    longint unsigned number_bytes = 64'd1 << b.size;
    int burst_length = int'(b.len) + 1;
    longint unsigned aligned_address = (addr / number_bytes) * number_bytes;
    bit aligned = (aligned_address == addr);
    longint unsigned dtsize = number_bytes * 64'(burst_length);
    longint unsigned lower_wrap = (addr / dtsize) * dtsize;
    longint unsigned upper_wrap = lower_wrap + dtsize;
    longint unsigned line;
    longint unsigned prev_line = 0;
    LineOp op;
    b.refuse_reason = refuse_reason(b);
    b.refused = (b.refuse_reason != REFUSE_NONE);
    b.atomic = !b.refused && opcode_of(b) != 0;
    b.ops.delete();
    b.lanes   = new[burst_length];
    b.beat_op = new[burst_length];
    if (b.refused) return;
    for (int n = 0; n < burst_length; n++) begin
      int lower = int'(addr % 64);
      int upper = aligned ? lower + int'(number_bytes) - 1 :
          int'(aligned_address % 64) + int'(number_bytes) - 1;
      bit [`TCB_AXI_STRB_W-1:0] lanes = '0;
      for (int lane = lower; lane <= upper; lane++) lanes[lane] = 1'b1;
      line = addr >> 6;
      if (n == 0 || line != prev_line) begin
        op = new;
        op.owner = b;
        op.index = b.ops.size();
        op.line = line[`TCB_LINE_ADDR_W-1:0];
        op.mask = '0;
        op.data = '0;
        b.ops.push_back(op);
      end
      op.beats++;
      b.lanes[n]   = lanes;
      b.beat_op[n] = op.index;

      // Keep the lane loop rolled. This function is inlined at every call, and each
      // unrolled copy came to about 100 kB of C++.
      /*verilator unroll_disable*/
      for (int lane = 0; lane < 64; lane++) begin
        if (lanes[lane] && b.wstrb[n][lane] && !b.atomic) begin
          op.mask[lane] = 1'b1;
          op.data[lane*8+:8] = b.wdata[n][lane*8+:8];
        end
      end
      prev_line = line;
      if (b.kind != `TCB_BURST_FIXED) begin
        if (aligned) begin
          addr = addr + number_bytes;
        end else begin
          addr = aligned_address + number_bytes;
          aligned = 1'b1;
        end
        if (b.kind == `TCB_BURST_WRAP && addr >= upper_wrap) addr = lower_wrap;
        addr = addr & ADDR_MASK;
      end
    end
  endfunction

  // Fill payload and model of a burst
  function automatic void finish_burst(Burst b);
    b.serial = serial_count++;
    b.wdata  = new[int'(b.len) + 1];
    b.wstrb  = new[int'(b.len) + 1];
    for (int n = 0; n <= b.len; n++) begin
      b.wdata[n] = random_line();
      b.wstrb[n] = random_strobe();
    end
    build_model(b);
  endfunction

  function automatic Burst directed(bit [`TCB_AXI_ID_W-1:0] id, bit [`TCB_AXI_ADDR_W-1:0] addr,
                                    bit [`TCB_AXI_LEN_W-1:0] len, bit [`TCB_AXI_SIZE_W-1:0] size,
                                    bit [`TCB_AXI_BURST_W-1:0] kind,
                                    bit [`TCB_AXI_USER_W-1:0] user);
    Burst b = new;
    b.id   = id;
    b.addr = addr;
    b.len  = len;
    b.size = size;
    b.kind = kind;
    b.user = user;
    b.lock = 1'b0;
    finish_burst(b);
    return b;
  endfunction

  // Random burst
  function automatic Burst random_burst();
    Burst b = new;
    int pick;
    longint unsigned addr;
    if (chance(p_atomic)) return random_atomic();
    b.id = chance(25) ? `TCB_AXI_ID_W'($urandom()) : `TCB_AXI_ID_W'($urandom_range(7, 0));
    pick = $urandom_range(99, 0);
    b.kind = pick < 58 ? `TCB_BURST_INCR : pick < 80 ? `TCB_BURST_WRAP : pick < 99 ? `TCB_BURST_FIXED : 2'b11;
    pick = $urandom_range(99, 0);
    b.size = pick < 50 ? 3'd6 : pick < 99 ? `TCB_AXI_SIZE_W'($urandom_range(5, 0)) : 3'd7;
    pick = $urandom_range(99, 0);
    if (short_mode) begin
      b.len = `TCB_AXI_LEN_W'($urandom_range(1, 0));
      if (b.kind == `TCB_BURST_WRAP) b.len = 1;
    end else if (b.kind == `TCB_BURST_WRAP) begin
      b.len = pick < 25 ? 1 : pick < 50 ? 3 : pick < 72 ? 7 : pick < 96 ? 15 : `TCB_AXI_LEN_W'($urandom_range(
          31, 0));
    end else if (b.kind == `TCB_BURST_FIXED) begin
      b.len = pick < 90 ? `TCB_AXI_LEN_W'($urandom_range(15, 0)) :
          `TCB_AXI_LEN_W'($urandom_range(40, 0));
    end else begin
      b.len = pick < 45 ? `TCB_AXI_LEN_W'($urandom_range(3, 0)) :
          pick < 75 ? `TCB_AXI_LEN_W'($urandom_range(15, 4)) : pick < 94 ?
          `TCB_AXI_LEN_W'($urandom_range(63, 16)) : `TCB_AXI_LEN_W'($urandom_range(255, 64));
    end
    addr = {$urandom(), $urandom()} & ADDR_MASK;
    pick = $urandom_range(99, 0);
    if (pick < 35) begin
      addr = (addr & ~64'hFFF) + 64'h1000 - 64'($urandom_range(512, 1));
    end else if (pick < 36) begin
      addr = ADDR_MASK - 64'($urandom_range(2048, 0));
    end
    if (b.kind == `TCB_BURST_WRAP && chance(97) || b.kind == `TCB_BURST_INCR && chance(45)) begin
      addr = addr & ~((64'd1 << b.size) - 1);
    end
    b.addr = addr[`TCB_AXI_ADDR_W-1:0] & ADDR_MASK[`TCB_AXI_ADDR_W-1:0];
    b.user = `TCB_AXI_USER_W'($urandom()) & 8'h8F;
    if (chance(4))
      b.user[`TCB_USER_ATOP_MSB:`TCB_USER_ATOP_LSB] = `TCB_ATOP_W'($urandom_range(7, 1));
    b.lock = chance(10);
    finish_burst(b);
    return b;
  endfunction

  // Random atomic, mostly well formed, else broken in one way
  function automatic Burst random_atomic();
    Burst b = new;
    int opcode = $urandom_range(3, 1);
    int pick = $urandom_range(99, 0);
    longint unsigned addr = {$urandom(), $urandom()} & ADDR_MASK;
    b.id   = `TCB_AXI_ID_W'($urandom_range(7, 0));
    b.kind = chance(70) ? `TCB_BURST_INCR : `TCB_BURST_FIXED;
    b.len  = 0;
    if (opcode == 3) b.size = `TCB_AXI_SIZE_W'($urandom_range(5, 3));
    else b.size = `TCB_AXI_SIZE_W'($urandom_range(3, 2));
    addr   = addr & ~((64'd1 << b.size) - 1);
    b.user = `TCB_AXI_USER_W'($urandom()) & 8'h8D;
    if (pick < 8) begin
      opcode = $urandom_range(7, 4);
    end else if (pick < 13) begin
      b.user[`TCB_USER_NOSNOOP] = 1'b1;
    end else if (pick < 18) begin
      b.len = `TCB_AXI_LEN_W'($urandom_range(3, 1));
    end else if (pick < 23) begin
      b.size = (opcode == 3) ? `TCB_AXI_SIZE_W'($urandom_range(2, 0)) :
          `TCB_AXI_SIZE_W'($urandom_range(6, 4));
    end else if (pick < 28) begin
      addr = addr | 64'($urandom_range((1 << b.size) - 1, 1));
    end else if (pick < 30) begin
      b.kind = chance(50) ? `TCB_BURST_WRAP : 2'b11;
    end
    b.user[`TCB_USER_ATOP_MSB:`TCB_USER_ATOP_LSB] = `TCB_ATOP_W'(opcode);
    b.addr = addr[`TCB_AXI_ADDR_W-1:0];
    b.lock = chance(10);
    finish_burst(b);
    return b;
  endfunction

  // Full single-line write, for the throughput run
  function automatic Burst line_burst();
    Burst b = new;
    b.id   = `TCB_AXI_ID_W'($urandom_range(3, 0));
    b.addr = `TCB_AXI_ADDR_W'({$urandom(), $urandom()}) & ~`TCB_AXI_ADDR_W'(63);
    b.len  = 0;
    b.size = 3'd6;
    b.kind = `TCB_BURST_INCR;
    b.user = '0;
    b.lock = 1'b0;
    finish_burst(b);
    b.wstrb[0] = '1;
    build_model(b);
    return b;
  endfunction

  // Shape of a directed burst
  typedef struct {
    bit [`TCB_AXI_ID_W-1:0]    id;
    bit [`TCB_AXI_ADDR_W-1:0]  addr;
    bit [`TCB_AXI_LEN_W-1:0]   len;
    bit [`TCB_AXI_SIZE_W-1:0]  size;
    bit [`TCB_AXI_BURST_W-1:0] kind;
    bit [`TCB_AXI_USER_W-1:0]  user;
  } shape_t;

  shape_t directed_shapes[$];

  function automatic void add_shape(bit [`TCB_AXI_ID_W-1:0] id, bit [`TCB_AXI_ADDR_W-1:0] addr,
                                    bit [`TCB_AXI_LEN_W-1:0] len, bit [`TCB_AXI_SIZE_W-1:0] size,
                                    bit [`TCB_AXI_BURST_W-1:0] kind,
                                    bit [`TCB_AXI_USER_W-1:0] user);
    directed_shapes.push_back('{id, addr, len, size, kind, user});
  endfunction

  // Directed cases first. The shapes are listed and then made into bursts through one call
  // of directed, because every call inlines the whole reference split.
  function automatic void add_directed();
    directed_shapes.delete();

    // B turns between two IDs, ahead of every other burst
    for (int k = 0; k < TURN_BURSTS; k++)
      add_shape(k < TURN_BURSTS - 1 ? 1 : 2, 48'h0000_0077_0000 + 48'(k * 64), 0, 6,
                `TCB_BURST_INCR, 0);
    // INCR across a 4 KB boundary, full and narrow
    add_shape(1, 48'h0000_1234_5F80, 7, 6, `TCB_BURST_INCR, 0);
    add_shape(1, 48'h0000_0000_2FF3, 40, 2, `TCB_BURST_INCR, 0);
    add_shape(2, 48'h0000_0000_3FC1, 3, 6, `TCB_BURST_INCR, 1);
    // WRAP over four lines from line 2, then a revisit of the first line
    add_shape(3, 48'h0000_0040_0080, 3, 6, `TCB_BURST_WRAP, 2);
    add_shape(3, 48'h0000_0040_0070, 15, 4, `TCB_BURST_WRAP, 0);
    add_shape(3, 48'h0000_0040_0014, 7, 2, `TCB_BURST_WRAP, 0);
    // FIXED, full and narrow unaligned
    add_shape(4, 48'h0000_0050_0000, 3, 6, `TCB_BURST_FIXED, 0);
    add_shape(4, 48'h0000_0050_0107, 5, 1, `TCB_BURST_FIXED, 0);
    // Fetch-add, then writes of the same ID around a refused atomic
    add_shape(5, 48'h0000_0060_0000, 0, 3, `TCB_BURST_INCR, 8'h10);
    add_shape(5, 48'h0000_0060_0040, 1, 6, `TCB_BURST_INCR, 0);
    add_shape(5, 48'h0000_0060_0080, 2, 6, `TCB_BURST_INCR, 8'h50);
    // Every good opcode and size, operand in the low and the high half
    for (int opcode = 1; opcode <= 3; opcode++) begin
      for (int size = 2; size <= 5; size++) begin
        if (opcode == 3 ? size < 3 : size > 3) continue;
        for (int half = 0; half < 2; half++) begin
          bit [`TCB_AXI_ADDR_W-1:0] addr = 48'h0000_0068_0000 + 48'(opcode * 256 + size * 64) +
              48'(half * 32) + 48'(32 - (1 << size));
          add_shape(8, addr, 0, 3'(size), `TCB_BURST_INCR,
                    8'(opcode << `TCB_USER_ATOP_LSB) | 8'h05);
        end
      end
    end
    // Every malformed atomic
    for (int opcode = 4; opcode <= 7; opcode++)
      add_shape(9, 48'h0000_0069_0000, 0, 3, `TCB_BURST_INCR, 8'(opcode << `TCB_USER_ATOP_LSB));
    add_shape(9, 48'h0000_0069_0008, 0, 3, `TCB_BURST_INCR, 8'h12);
    add_shape(9, 48'h0000_0069_0010, 1, 3, `TCB_BURST_INCR, 8'h20);
    add_shape(9, 48'h0000_0069_0010, 0, 4, `TCB_BURST_INCR, 8'h10);
    add_shape(9, 48'h0000_0069_0010, 0, 2, `TCB_BURST_INCR, 8'h30);
    add_shape(9, 48'h0000_0069_0014, 0, 3, `TCB_BURST_INCR, 8'h20);
    add_shape(9, 48'h0000_0069_0010, 0, 4, `TCB_BURST_WRAP, 8'h30);
    add_shape(6, 48'h0000_0060_00C0, 1, 6, 2'b11, 0);
    add_shape(6, 48'h0000_0060_0100, 2, 4, `TCB_BURST_WRAP, 0);
    add_shape(6, 48'h0000_0060_0140, 0, 7, `TCB_BURST_INCR, 0);
    // Fetch-add held at the skid output, then plain writes of other IDs behind it
    add_shape(STALL_ID, STALL_ADDR, 0, 3, `TCB_BURST_INCR, 8'h10);
    for (int k = 0; k < 4; k++)
      add_shape(STALL_ID + 1 + k, 48'h0000_0071_0040 + 48'(k * 64), 0, 6, `TCB_BURST_INCR, 0);
    // Longest burst
    add_shape(7, 48'h0000_0070_0000, 255, 6, `TCB_BURST_INCR, 0);
    add_shape(7, 48'h0000_0070_8000, 255, 0, `TCB_BURST_INCR, 0);

    // Make the bursts, the first ones for the B turns
    foreach (directed_shapes[k]) begin
      Burst b = directed(directed_shapes[k].id, directed_shapes[k].addr, directed_shapes[k].len,
                         directed_shapes[k].size, directed_shapes[k].kind, directed_shapes[k].user);
      if (k < TURN_BURSTS) turn_q.push_back(b);
      gen_q.push_back(b);
    end
  endfunction

  // Refusal of an AR: the AW rules without the atomic opcode
  function automatic bit model_ar_refused(Burst b);
    int beats = int'(b.len) + 1;
    if (b.kind == 2'b11) return 1;
    if (b.size > 6) return 1;
    if (b.kind == `TCB_BURST_WRAP && !(beats == 2 || beats == 4 || beats == 8 || beats == 16))
      return 1;
    return 0;
  endfunction

  // Random AR, split with the same beat equations as the writes
  function automatic Burst random_ar();
    Burst b = new;
    bit [`TCB_AXI_USER_W-1:0] user;
    b = random_burst_shape();
    b.is_read = 1;
    b.serial = ar_serial++;
    user = b.user;
    b.user[`TCB_USER_ATOP_MSB:`TCB_USER_ATOP_LSB] = '0;
    b.wdata = new[int'(b.len) + 1];
    b.wstrb = new[int'(b.len) + 1];
    build_model(b);
    b.user = user | (chance(10) ? 8'h70 : 8'h00);
    b.refused = model_ar_refused(b);
    if (b.refused) b.ops.delete();
    return b;
  endfunction

  // Shape of a random burst without touching the write serial numbers
  function automatic Burst random_burst_shape();
    Burst b;
    int   saved = serial_count;
    b = random_burst();
    serial_count = saved;
    return b;
  endfunction

  function automatic Burst ar_at(int index);
    while (ar_gen_q.size() <= index) begin
      if (ar_serial >= TOTAL_READS) return null;
      ar_gen_q.push_back(random_ar());
    end
    return ar_gen_q[index];
  endfunction

  // Burst at a position of the generated list, generated on demand
  function automatic Burst burst_at(int index);
    while (gen_q.size() <= index) begin
      if (serial_count >= TOTAL_BURSTS + FILL_BURSTS + THROUGHPUT_BURSTS) return null;
      if (serial_count < TOTAL_BURSTS) gen_q.push_back(random_burst());
      else gen_q.push_back(line_burst());
    end
    return gen_q[index];
  endfunction

  function automatic void record_coverage(Burst b);
    if (b.refused && opcode_of(b) != 0) cov_refuse_reason[b.refuse_reason]++;
    if (b.refused) begin
      if (b.user[`TCB_USER_ATOP_MSB:`TCB_USER_ATOP_LSB] >= 4) cov_refused_reserved_atop++;
      else if (b.user[`TCB_USER_ATOP_MSB:`TCB_USER_ATOP_LSB] != 0) cov_refused_atop++;
      else cov_refused_other++;
      return;
    end
    cov_ops += b.ops.size();
    cov_beats += int'(b.len) + 1;
    if (b.size < 6) cov_narrow++;
    if (b.addr[5:0] % (1 << b.size) != 0) cov_unaligned++;
    if (b.kind == `TCB_BURST_FIXED && b.len > 0) cov_fixed_multi++;
    if (b.kind == `TCB_BURST_WRAP) begin
      cov_wrap++;
      if (b.ops.size() > 1 && b.ops[0].line == b.ops[b.ops.size()-1].line) cov_wrap_revisit++;
    end
    for (int k = 1; k < b.ops.size(); k++) begin
      if (b.kind == `TCB_BURST_INCR && b.ops[k].line[5:0] == 0) begin
        cov_cross_4k++;
        break;
      end
    end
  endfunction

  // Free a tracker once its line op is retired, its data landed and its commit event passed
  function automatic void release_slot(LineOp op);
    if (op.retired && op.wdone && op.pass_cycle >= 0 && op.pass_cycle <= cycle) begin
      slot_busy[op.slot] = 1'b0;
      slot_op[op.slot]   = null;
    end
  endfunction

  function automatic void clear_model();
    exp_op_q.delete();
    err_exp_q.delete();
    for (int id = 0; id < NUM_IDS; id++) b_exp[id].q.delete();
    for (int t = 0; t < BURST_ENTRIES; t++) tag_busy[t] = 1'b0;
    for (int i = 0; i < NUM_WT; i++) begin
      slot_busy[i] = 1'b0;
      slot_op[i]   = null;
    end
    retire_q.delete();
    for (int e = 0; e < OPND_ENTRIES; e++) begin
      opnd_busy[e] = 1'b0;
      opnd_has_data[e] = 1'b0;
      opnd_owner[e] = null;
    end
    rd_exp_q.delete();
    ar_err_q.delete();
    ord_q.delete();
    wr_live_q.delete();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      commit_q[s].delete();
      last_aw[s] = null;
    end
    ar_pending = 0;
    ar_index = ar_gen_q.size();
    ar_cur = null;
    wdone_exp = null;
    outstanding = 0;
    aw_index = gen_q.size();
    w_index = gen_q.size();
    w_beat = 0;
    aw_cur = null;
    w_cur = null;
    w_show = 0;
  endfunction

  // The map resets to ID modulo the stream count, and the run then rewrites every word
  function automatic void reset_map();
    for (int id = 0; id < NUM_IDS; id++) stream_map[id] = `TCB_STREAM_W'(id % NUM_STREAMS);
    map_sweep_word = 0;
  endfunction

  // Compare the read-back word with the model, then apply the write of the cycle
  function automatic void sample_map(bit aw_fire, bit ar_fire);
    bit [`TCB_APB_DATA_W-1:0] word = '0;
    bit [  `TCB_AXI_ID_W-1:0] id;
    bit [  `TCB_STREAM_W-1:0] stream;
    for (int lane = 0; lane < 4; lane++)
    word[8*lane+:`TCB_STREAM_W] = stream_map[{map_rd_word, 2'(lane)}];
    check(map_rd_data == word, $sformatf(
          "map word %0d reads %h, expected %h", map_rd_word, map_rd_data, word));
    if (!s_map_wr_valid) return;
    cov_map_writes++;
    for (int lane = 0; lane < 4; lane++) begin
      if (!s_map_wr_strb[lane]) continue;
      id = {s_map_wr_word, 2'(lane)};
      stream = s_map_wr_data[8*lane+:`TCB_STREAM_W];
      if (stream != stream_map[id] &&
          ((aw_fire && s_axi_awid == id) || (ar_fire && s_axi_arid == id)))
        cov_map_same_cycle++;
      stream_map[id] = stream;
    end
  endfunction

  function automatic void set_phase(int next);
    phase = next;
    short_mode = 0;
    p_aw = 90;
    p_w = 90;
    p_b = 90;
    p_alloc = 90;
    p_retire = 80;
    p_lbw = 90;
    p_ring = 95;
    p_ar = 60;
    p_ralloc = 80;
    p_atomic = 6;
    p_opnd_free = 30;
    p_opnd_ready = 95;
    p_pass = 60;
    p_low_slot = 0;
    for (int s = 0; s < NUM_STREAMS; s++) ring_blocked[s] = 1'b0;
    case (phase)
      PHASE_MIXED: begin
        p_aw = $urandom_range(90, 30);
        p_w = $urandom_range(90, 30);
        p_b = $urandom_range(90, 30);
        p_alloc = $urandom_range(90, 30);
        p_retire = $urandom_range(90, 30);
        p_lbw = $urandom_range(90, 40);
        p_ring = $urandom_range(95, 60);
        p_ar = $urandom_range(95, 10);
        p_ralloc = $urandom_range(95, 20);
        p_pass = $urandom_range(90, 10);
        p_low_slot = 50;
      end
      PHASE_B_STALL: begin
        p_b = 0;
        p_aw = 100;
        p_w = 100;
        p_retire = 100;
        p_lbw = 100;
        short_mode = 1;
      end
      PHASE_TRACKER_STARVE: begin
        p_alloc = 8;
        p_low_slot = 100;
      end
      PHASE_W_LAG:   p_w = 4;
      PHASE_RING_BLOCK: begin
        for (int k = 0; k < 16; k++) ring_blocked[$urandom_range(NUM_STREAMS-1, 0)] = 1'b1;
        p_ring = 70;
      end
      PHASE_LB_SLOW: p_lbw = 25;
      PHASE_OPERAND_FULL: begin
        p_atomic = 40;
        p_opnd_free = 3;
        p_opnd_ready = 80;
      end
      default: begin
        p_aw = 100;
        p_w = 100;
        p_b = 100;
        p_alloc = 100;
        p_retire = 100;
        p_lbw = 100;
        p_ring = 100;
        p_pass = 100;
      end
    endcase
  endfunction

  // Drive AW from a burst, or junk while in reset
  task automatic drive_aw(Burst b);
    if (b == null) begin
      s_axi_awid    <= `TCB_AXI_ID_W'($urandom());
      s_axi_awaddr  <= `TCB_AXI_ADDR_W'({$urandom(), $urandom()});
      s_axi_awlen   <= `TCB_AXI_LEN_W'($urandom());
      s_axi_awsize  <= `TCB_AXI_SIZE_W'($urandom());
      s_axi_awburst <= `TCB_AXI_BURST_W'($urandom());
      s_axi_awlock  <= 1'($urandom());
      s_axi_awuser  <= `TCB_AXI_USER_W'($urandom());
    end else begin
      s_axi_awid    <= b.id;
      s_axi_awaddr  <= b.addr;
      s_axi_awlen   <= b.len;
      s_axi_awsize  <= b.size;
      s_axi_awburst <= b.kind;
      s_axi_awlock  <= b.lock;
      s_axi_awuser  <= b.user;
    end
  endtask

  task automatic drive_w(Burst b, int beat);
    if (b == null) begin
      s_axi_wdata <= random_line();
      s_axi_wstrb <= random_strobe();
      s_axi_wlast <= 1'($urandom());
    end else begin
      s_axi_wdata <= b.wdata[beat];
      s_axi_wstrb <= b.wstrb[beat];
      s_axi_wlast <= (beat == int'(b.len));
    end
  endtask

  // Drive AR from a burst, or junk while in reset
  task automatic drive_ar(Burst b);
    if (b == null) begin
      s_axi_arid    <= `TCB_AXI_ID_W'($urandom());
      s_axi_araddr  <= `TCB_AXI_ADDR_W'({$urandom(), $urandom()});
      s_axi_arlen   <= `TCB_AXI_LEN_W'($urandom());
      s_axi_arsize  <= `TCB_AXI_SIZE_W'($urandom());
      s_axi_arburst <= `TCB_AXI_BURST_W'($urandom());
      s_axi_aruser  <= `TCB_AXI_USER_W'($urandom());
    end else begin
      s_axi_arid    <= b.id;
      s_axi_araddr  <= b.addr;
      s_axi_arlen   <= b.len;
      s_axi_arsize  <= b.size;
      s_axi_arburst <= b.kind;
      s_axi_aruser  <= b.user;
    end
  endtask

  // Read side of the cycle that ends at this edge, after the write side
  task automatic sample_read(bit aw_fire);
    bit ar_fire = s_axi_arvalid && s_axi_arready;
    bit ralloc_fire = m_ralloc_valid && m_ralloc_ready;
    LineOp op;
    Burst b;

    // Keep the AR port and the order entries in step with the table's room
    if (s_axi_arready) check(ord_room, "ARREADY without room in the R order table");
    if (m_ord_valid || m_aord_valid) check(ord_room, "R order entry taken without room");

    // Queue atomics and ARs in acceptance order, an atomic AW ahead of an AR of its cycle
    if (aw_taken != null && opcode_of(aw_taken) != 0) ord_q.push_back(aw_taken);
    if (ar_fire) begin
      foreach (ord_q[k]) if (!ord_q[k].is_read) cov_ar_behind_atomic++;
      ord_q.push_back(ar_cur);
    end

    // Expect the entries taken this cycle to be the oldest queued, the atomic port first
    if (m_aord_valid) begin
      b = (ord_q.size() > 0) ? ord_q.pop_front() : null;
      if (b == null || b.is_read) begin
        check(0, $sformatf("atomic R order entry for ID %0d ahead of an older AR or with none queued",
                           m_aord_id));
      end else begin
        check(m_aord_id == b.id && m_aord_refused == b.refused, $sformatf(
              "R order entry of atomic %0d: ID %0d refused %0d", b.serial, m_aord_id, m_aord_refused
              ));
        check((m_aop_valid && m_aop_ready) == !b.refused, $sformatf(
              "atomic %0d: operand entry %0d with refusal %0d", b.serial, m_aop_valid, b.refused));
        if (!b.refused) begin
          check(int'(m_aop_atop) == opcode_of(b
                ) && m_aop_size == b.size && m_aop_offset == b.addr[`TCB_LINE_OFFSET_W-1:0] &&
                m_aord_opnd == m_aop_idx, $sformatf(
                "atomic %0d operand entry request: opcode %0d size %0d offset %h",
                b.serial,
                m_aop_atop,
                m_aop_size,
                m_aop_offset
                ));
          b.opnd = int'(m_aop_idx);
          check(!opnd_busy[b.opnd], $sformatf("operand entry %0d given twice", b.opnd));
          opnd_busy[b.opnd] = 1'b1;
          opnd_has_data[b.opnd] = 1'b0;
          opnd_owner[b.opnd] = b;
          cov_atomic_good[opcode_of(b)][b.size]++;
          cov_atomic_half[b.addr[5]]++;
        end else begin
          cov_refused_atomic_entry++;
          if (m_ord_valid) cov_refused_atomic_tie++;
        end
        if (m_ord_valid) begin
          cov_order_tie++;
          if (m_ord_id == b.id) cov_order_tie_same_id++;
        end
      end
    end else begin
      check(!m_aop_valid, "operand entry asked without an atomic admission");
    end
    if (m_ord_valid) begin
      b = (ord_q.size() > 0) ? ord_q.pop_front() : null;
      if (b == null || !b.is_read) begin
        check(0, $sformatf("AR R order entry for ID %0d ahead of an older atomic or with none queued",
                           m_ord_id));
      end else begin
        check(m_ord_id == b.id && m_ord_refused == b.refused && m_ord_len == b.len, $sformatf(
              "R order entry of AR %0d: ID %0d refused %0d len %0d",
              b.serial,
              m_ord_id,
              m_ord_refused,
              m_ord_len
              ));
        b.rtag = int'(ord_tag);
        b.ordered = 1'b1;
        if (b == stall_ar && stall_state == STALL_DONE) cov_stall_ar_behind++;
      end
    end
    if (dut.aw_admit_wait && dut.ar_order_first) cov_atomic_behind_ar++;
    if (dut.aw_admit_wait && !dut.aw_admit) begin
      if (!ord_room) cov_atomic_room_wait++;
      else if (!dut.aw_refused && !m_aop_ready) cov_atomic_operand_wait++;
      if (s_axi_awvalid && !s_axi_awready && aw_cur != null && opcode_of(aw_cur) == 0 &&
          aw_cur.id != dut.aw_id)
        cov_plain_behind_atomic++;
    end
    if (s_axi_arvalid && !ord_room) cov_ar_room_wait++;
    // Accept an AR in the first cycle after reset
    if (first_ar_after_reset) begin
      check(ar_fire, "AR not accepted in the first cycle after reset");
      if (ar_fire) cov_ar_first_cycle++;
      first_ar_after_reset = 0;
    end

    // Read line ops, in AR order, after every older write of the stream has allocated
    if (m_ralloc_valid) begin
      check(m_ralloc_rcur == (s_rcur_valid && m_ralloc_rtag == s_rcur_rtag),
            "rcur does not follow the waiting burst's tag");
      if (m_ralloc_rcur) cov_ar_rcur++;
    end
    if (ralloc_fire) begin
      if (rd_exp_q.size() == 0) begin
        check(0, "read allocation with no line op expected");
      end else begin
        op = rd_exp_q.pop_front();
        b  = op.owner;
        check(m_ralloc_addr == op.line, $sformatf(
              "AR %0d op %0d line %h, expected %h", b.serial, op.index, m_ralloc_addr, op.line));
        check(int'(m_ralloc_beats) == op.beats - 1, $sformatf(
              "AR %0d op %0d beats %0d, expected %0d",
              b.serial,
              op.index,
              int'(m_ralloc_beats) + 1,
              op.beats
              ));
        check(m_ralloc_first == (op.index == 0) && m_ralloc_last == (op.index == b.ops.size() - 1),
              $sformatf(
              "AR %0d op %0d first %0d last %0d", b.serial, op.index, m_ralloc_first, m_ralloc_last
              ));
        check(b.ordered, $sformatf("AR %0d allocated before its R order entry", b.serial));
        check(m_ralloc_stream == b.stream && m_ralloc_id == b.id && int'(m_ralloc_rtag) == b.rtag,
              $sformatf("AR %0d stream, ID or tag", b.serial));
        check(
            m_ralloc_class == b.user[`TCB_USER_CLASS_MSB:`TCB_USER_CLASS_LSB] &&
              m_ralloc_nosnoop == b.user[`TCB_USER_NOSNOOP],
            "AR class or no-snoop");
        foreach (b.waits[k]) begin
          check(b.waits[k].alloc_done_cycle >= 0 && b.waits[k].alloc_done_cycle < cycle, $sformatf(
                "AR %0d (accepted %0d) allocated before older write burst %0d (accepted %0d, allocated %0d) of stream %0d",
                b.serial,
                b.accept_cycle,
                b.waits[k].serial,
                b.waits[k].accept_cycle,
                b.waits[k].alloc_done_cycle,
                b.stream
                ));
        end
        if (op.index == 0) begin
          foreach (wr_live_q[k]) begin
            if (wr_live_q[k].stream == b.stream && wr_live_q[k].accept_cycle > b.accept_cycle)
              cov_ar_pass_younger++;
          end
        end

        // The fence is the last line op of the youngest write burst accepted no later than
        // the AR, until the cycle after its commit event
        begin
          LineOp fence_op = null;
          bit younger = 0;
          if (b.older_aw != null) fence_op = b.older_aw.ops[b.older_aw.ops.size()-1];
          if (fence_op != null && fence_op.pass_cycle >= 0 && fence_op.pass_cycle < cycle) begin
            cov_fence_passed++;
            if (fence_op.pass_cycle > b.accept_cycle + 1) cov_fence_in_flight++;
            if (slot_busy[fence_op.slot] && slot_op[fence_op.slot] != fence_op) cov_fence_reused++;
            fence_op = null;
          end
          check(
              m_ralloc_fence_valid == (fence_op != null) &&
                (fence_op == null || int'(m_ralloc_fence_idx) == fence_op.slot),
              $sformatf(
              "AR %0d op %0d fence %0d on tracker %0d, expected %0s",
              b.serial,
              op.index,
              m_ralloc_fence_valid,
              m_ralloc_fence_idx,
              fence_op == null ? "none" : $sformatf(
                  "tracker %0d of burst %0d", fence_op.slot, fence_op.owner.serial
              )
              ));
          foreach (commit_q[b.stream][k])
          if (commit_q[b.stream][k].owner.accept_cycle > b.accept_cycle) younger = 1;
          if (fence_op != null) cov_fence_held++;
          if (younger) cov_fence_younger++;
          if (fence_op != null && op.index > 0 && younger) cov_fence_burst++;
        end
        if (op.index == b.ops.size() - 1) begin
          ar_pending--;
          reads_done++;
        end
        cov_ar_ops++;
      end
    end

    // Take a new AR; a same-cycle AW is older
    if (ar_fire) begin
      b = ar_cur;
      b.accepted = 1;
      b.accept_cycle = cycle;
      b.stream = stream_map[b.id];
      b.older_aw = b.refused ? null : last_aw[b.stream];
      foreach (wr_live_q[k]) begin
        if (wr_live_q[k].stream == b.stream && !b.refused) begin
          b.waits.push_back(wr_live_q[k]);
          if (wr_live_q[k].accept_cycle == cycle) cov_ar_tie++;
        end
      end
      if (b.waits.size() > 0) cov_ar_wait++;
      ar_pending++;
      if (b.refused) begin
        ar_err_q.push_back(b);
        cov_ar_refused++;
      end else begin
        foreach (b.ops[k]) rd_exp_q.push_back(b.ops[k]);
        if (b.kind == `TCB_BURST_WRAP && b.ops.size() > 1 &&
            b.ops[0].line == b.ops[b.ops.size()-1].line)
          cov_ar_wrap_revisit++;
        if (b.kind == `TCB_BURST_FIXED && b.len > 0) cov_ar_fixed++;
        if (b.size < 6 && b.ops.size() > 1) cov_ar_narrow_multi++;
      end
      ar_index++;
      ar_cur = null;
    end
    if (ralloc_fire || ar_fire) last_progress = cycle;
  endtask

  // Check outputs and handshakes of the cycle that ends at this edge
  task automatic sample ();
    bit aw_fire = s_axi_awvalid && s_axi_awready;
    bit w_fire = s_axi_wvalid && s_axi_wready;
    bit lbw_fire = m_lbw_valid && m_lbw_ready;
    bit alloc_fire = m_alloc_valid && m_alloc_ready;
    bit b_fire = s_axi_bvalid && s_axi_bready;
    LineOp op;
    Burst b;

    // Idle
    check(idle == (outstanding == 0 && ar_pending == 0), $sformatf(
          "idle %0d with %0d bursts and %0d ARs outstanding", idle, outstanding, ar_pending));

    // Line data complete, one cycle after the last beat
    if (wdone_exp != null) begin
      op = wdone_exp;
      check(m_wdone_valid, "no wdone after the last beat of a line op");
      check(int'(m_wdone_idx) == op.slot, $sformatf(
            "wdone idx %0d, expected %0d", m_wdone_idx, op.slot));
      check(m_wdone_mask == op.mask, $sformatf("wdone mask %h, expected %h", m_wdone_mask, op.mask
            ));
      check(slot_written[op.slot] == op.mask, $sformatf(
            "slot %0d written under %h, expected %h", op.slot, slot_written[op.slot], op.mask));
      /*verilator unroll_disable*/
      for (int lane = 0; lane < 64; lane++) begin
        if (op.mask[lane] && slot_data[op.slot][lane*8+:8] != op.data[lane*8+:8]) begin
          check(0, $sformatf(
                "slot %0d byte %0d is %h, expected %h",
                op.slot,
                lane,
                slot_data[op.slot][lane*8+:8],
                op.data[lane*8+:8]
                ));
        end
      end
      op.wdone = 1'b1;
      if (!op.retired) retire_q.push_back(op);
      release_slot(op);
      wdone_exp = null;
    end else begin
      check(!m_wdone_valid, "wdone without a completed line op");
    end

    // Allocation, in line op order
    if (m_alloc_valid && !ring_space[m_alloc_stream])
      check(0, "allocation requested without ring space");
    if (m_alloc_valid && !m_alloc_ready) cov_alloc_wait++;
    if (alloc_fire) begin
      if (exp_op_q.size() == 0) begin
        check(0, "allocation with no line op expected");
      end else begin
        op = exp_op_q.pop_front();
        b  = op.owner;
        check(m_alloc_addr == op.line, $sformatf(
              "burst %0d op %0d line %h, expected %h", b.serial, op.index, m_alloc_addr, op.line));
        check(m_alloc_stream == b.stream, $sformatf(
              "burst %0d stream %0d, expected %0d", b.serial, m_alloc_stream, b.stream));
        if (map_changed[b.id] && op.index == 0) begin
          if (b.stream != stream_map[b.id]) cov_map_old_alloc++;
          else cov_map_new_alloc++;
        end
        check(m_alloc_class == b.user[`TCB_USER_CLASS_MSB:`TCB_USER_CLASS_LSB], "class");
        check(m_alloc_relaxed == (b.user[`TCB_USER_RELAXED] && !b.atomic), "relaxed bit");
        check(m_alloc_nosnoop == b.user[`TCB_USER_NOSNOOP], "no-snoop bit");
        check(m_alloc_id == b.id, "allocation ID");
        check(int'(m_alloc_atop) == (b.atomic ? opcode_of(b) : 0), $sformatf(
              "burst %0d opcode %0d on its line op", b.serial, m_alloc_atop));
        if (b.atomic)
          check(int'(m_alloc_opnd) == b.opnd, $sformatf(
                "atomic %0d operand entry %0d, expected %0d", b.serial, m_alloc_opnd, b.opnd));
        if (op.index == 0) begin
          check(!tag_busy[m_alloc_tag], $sformatf("tag %0d given to two live bursts", m_alloc_tag));
          b.tag = int'(m_alloc_tag);
          tag_busy[m_alloc_tag] = 1'b1;
        end else begin
          check(int'(m_alloc_tag) == b.tag, "tag changed inside a burst");
        end
        check(!slot_busy[m_alloc_idx], "tracker stand-in granted a busy index");
        op.slot = int'(m_alloc_idx);
        op.allocated = 1'b1;
        op.alloc_cycle = cycle;
        commit_q[b.stream].push_back(op);
        slot_busy[op.slot] = 1'b1;
        slot_op[op.slot] = op;
        slot_written[op.slot] = '0;
        slot_data[op.slot] = random_line();
        if (op.index == b.ops.size() - 1) begin
          b.alloc_done_cycle = cycle;
          foreach (wr_live_q[k]) begin
            if (wr_live_q[k] == b) begin
              wr_live_q.delete(k);
              break;
            end
          end
        end
      end
    end

    // W beats and line buffer writes
    if (w_fire) begin
      b = w_cur;
      if (b == null) begin
        check(0, "W beat accepted with none presented");
      end else begin
        check(b.accepted, $sformatf("W beat of burst %0d accepted before its AW", b.serial));
        b.beats_accepted++;
        w_show = 0;
        if (b.refused) begin
          check(!lbw_fire, "line buffer write for a refused burst");
          check(!m_aopw_valid, "operand sent for a refused burst");
        end else if (b.atomic) begin
          op = b.ops[0];
          check(!m_lbw_valid, "line buffer write for an atomic");
          check(op.allocated, "atomic beat accepted before its line op was allocated");
          check(m_aopw_valid, "atomic beat not sent to the atomic unit");
          check(int'(m_aopw_idx) == b.opnd, $sformatf(
                "atomic %0d operand to entry %0d, expected %0d", b.serial, m_aopw_idx, b.opnd));
          check(m_aopw_data == operand_half(b), $sformatf(
                "atomic %0d operand half %0d data", b.serial, b.addr[5]));
          check(opnd_busy[b.opnd] && opnd_owner[b.opnd] == b && !opnd_has_data[b.opnd], $sformatf(
                "operand for entry %0d, which does not wait for one", b.opnd));
          opnd_has_data[b.opnd] = 1'b1;
          if (!m_lbw_ready) cov_atomic_lb_busy++;
          op.beats_seen++;
          if (op.beats_seen == op.beats) wdone_exp = op;
        end else begin
          check(!m_aopw_valid, "operand sent for a plain write");
          op = b.ops[b.beat_op[w_beat]];
          check(lbw_fire, "W beat accepted without a line buffer write");
          check(op.allocated, "W beat accepted before its line op was allocated");
          check(int'(m_lbw_slot) == op.slot, $sformatf(
                "burst %0d beat %0d slot %0d, expected %0d", b.serial, w_beat, m_lbw_slot, op.slot
                ));
          check(m_lbw_data == b.wdata[w_beat], "line buffer data");
          check(m_lbw_strb == (b.wstrb[w_beat] & b.lanes[w_beat]), $sformatf(
                "burst %0d beat %0d strobe %h, expected %h",
                b.serial,
                w_beat,
                m_lbw_strb,
                b.wstrb[w_beat] & b.lanes[w_beat]
                ));
          /*verilator unroll_disable*/
          for (int lane = 0; lane < 64; lane++) begin
            if (m_lbw_strb[lane]) slot_data[m_lbw_slot][lane*8+:8] = m_lbw_data[lane*8+:8];
          end
          slot_written[m_lbw_slot] |= m_lbw_strb;
          op.beats_seen++;
          if (op.beats_seen == op.beats) wdone_exp = op;
        end
        w_beat++;
        if (w_beat > int'(b.len)) begin
          w_beat = 0;
          w_index++;
          w_cur = null;
        end
      end
    end else begin
      check(!lbw_fire, "line buffer write without a W beat");
      check(!m_aopw_valid, "operand sent without a W beat");
      if (s_axi_wvalid && w_cur != null && !w_cur.accepted) cov_w_before_aw++;
    end

    // AW acceptance
    if (first_after_reset) begin
      check(aw_fire, "AW not accepted in the first cycle after reset");
      if (aw_fire) cov_first_cycle_aw++;
      first_after_reset = 0;
    end
    // AWREADY follows the skid buffer alone, for plain writes and atomics
    aw_taken = aw_fire ? aw_cur : null;
    check(s_axi_awready == !dut.aw_hold_valid, $sformatf(
          "AWREADY %0d with the skid buffer's hold entry %0d", s_axi_awready, dut.aw_hold_valid));
    if (aw_fire && opcode_of(aw_cur) == 0 && !m_aop_ready) cov_plain_past_full++;
    if (aw_fire) begin
      b = aw_cur;
      b.accepted = 1'b1;
      b.stream = stream_map[b.id];
      b.accept_cycle = cycle;
      if (b.refused) begin
        err_exp_q.push_back(b);
      end else begin
        foreach (b.ops[k]) exp_op_q.push_back(b.ops[k]);
        wr_live_q.push_back(b);
        last_aw[b.stream] = b;
      end
      b_exp[b.id].q.push_back(b);
      outstanding++;
      record_coverage(b);
      aw_index++;
      aw_cur = null;
    end
    if (s_axi_awvalid && !s_axi_awready && !dut.bt_free_valid) cov_table_full++;
    if (dut.bt_alloc_valid && dut.u_burst_table.tail_valid_reg[dut.bt_alloc_id]) begin
      if (dut.u_burst_table.pick_fire && dut.u_burst_table.alloc_tail == dut.u_burst_table.pick_tag)
        cov_link_leaving++;
      if (dut.u_burst_table.leave_valid_reg &&
          dut.u_burst_table.alloc_tail == dut.u_burst_table.leave_tag_reg)
        cov_link_left++;
    end
    if (throughput_mode && cycle > throughput_start + THROUGHPUT_WARMUP &&
        cycle <= throughput_start + THROUGHPUT_WARMUP + THROUGHPUT_WINDOW) begin
      tp_alloc += int'(alloc_fire);
      tp_beats += int'(w_fire);
      tp_b += int'(b_fire);
    end
    if (dut.u_wdata.sq_count_reg == dut.SLOT_QUEUE_DEPTH) cov_slot_queue_full++;
    if (m_alloc_valid == 0 && dut.op_valid) cov_ring_wait++;

    // Write responses, per ID in AW order
    b_held = s_axi_bvalid && !s_axi_bready;
    if (b_held) cov_b_stall++;
    if (b_fire) begin
      if (b_exp[s_axi_bid].q.size() == 0) begin
        check(0, $sformatf("B for ID %0d with no burst outstanding", s_axi_bid));
      end else begin
        b = b_exp[s_axi_bid].q.pop_front();
        if (turn_state == TURN_RUN) turn_seen.push_back(b);
        check(b.beats_accepted == int'(b.len) + 1, $sformatf(
              "B of burst %0d before its last W beat", b.serial));
        check(b.ops_retired == b.ops.size(), $sformatf(
              "B of burst %0d before its line ops retired", b.serial));
        check(
            s_axi_bresp == ((b.refused || b.err) ? `TCB_RESP_SLVERR : `TCB_RESP_OKAY), $sformatf(
            "B of burst %0d resp %0d, refused %0d err %0d", b.serial, s_axi_bresp, b.refused, b.err
            ));
        if (s_axi_bresp == `TCB_RESP_SLVERR) cov_err_b++;
        outstanding--;
        bursts_done++;
        last_progress = cycle;
        if (bursts_done % 500 == 0) begin
          $display(
              "ingress: cycle %0d, %0d bursts answered, phase %0d, %0d checks passed, %0d failed",
              cycle, bursts_done, phase, passed, failed);
        end
      end
    end

    // Refused bursts reported once, in order per channel
    if (m_err_valid) begin
      if (ar_err_q.size() > 0 && (err_exp_q.size() == 0 || m_err_id != err_exp_q[0].id ||
          m_err_addr != err_exp_q[0].addr)) begin
        b = ar_err_q.pop_front();
        ar_pending--;
        reads_done++;
      end else begin
        b = null;
        if (err_exp_q.size() > 0) b = err_exp_q.pop_front();
      end
      if (b == null) begin
        check(0, "error report with no refused burst");
      end else begin
        check(m_err_stream == b.stream && m_err_id == b.id && m_err_addr == b.addr, $sformatf(
              "error report stream %0d ID %0d addr %h, expected %0d %0d %h",
              m_err_stream,
              m_err_id,
              m_err_addr,
              b.stream,
              b.id,
              b.addr
              ));
      end
    end

    // Bursts accepted and not answered fit in the table, the skid buffer and the B register
    check(outstanding <= UNANSWERED_LIMIT, $sformatf(
          "%0d bursts accepted and not answered, at most %0d can be", outstanding, UNANSWERED_LIMIT
          ));
    if (outstanding > unanswered_peak) unanswered_peak = outstanding;
    sample_fill(aw_fire, b_fire);

    if (aw_fire || w_fire || alloc_fire) last_progress = cycle;
    sample_read(aw_fire);
    sample_map(aw_fire, s_axi_arvalid && s_axi_arready);
  endtask

  // Hold BREADY until AWREADY has stayed low for a while, and expect exactly
  // the table, the two skid entries and the B register to be taken. Then
  // raise BREADY and expect an AW to be taken soon after the first B.
  task automatic sample_fill(bit aw_fire, bit b_fire);
    case (fill_state)
      FILL_RUN: begin
        fill_wait = (s_axi_awvalid && !s_axi_awready) ? fill_wait + 1 : 0;
        if (fill_wait == FILL_SETTLE) begin
          check(outstanding == UNANSWERED_LIMIT, $sformatf(
                "AW stopped with %0d bursts accepted and not answered, expected %0d",
                outstanding,
                UNANSWERED_LIMIT
                ));
          check(s_axi_bvalid, "no B waiting with the burst table full");
          $display(
              "ingress: cycle %0d, AWREADY low for %0d cycles with %0d bursts unanswered, BREADY raised",
              cycle, FILL_SETTLE, outstanding);
          fill_state = FILL_RESUMING;
          fill_wait  = 0;
        end
      end
      FILL_RESUMING: begin
        if (b_fire || fill_wait > 0) fill_wait++;
        if (aw_fire) begin
          check(fill_wait > 0, "AW taken before a B left the full burst table");
          $display("ingress: cycle %0d, AW taken again %0d cycles after the first B", cycle,
                   fill_wait - 1);
          fill_state = FILL_DONE;
        end else if (fill_wait > FILL_RESUME) begin
          check(0, $sformatf("no AW taken within %0d cycles of the first B", FILL_RESUME));
          fill_state = FILL_DONE;
        end
      end
      default: ;
    endcase
  endtask

  // Retire one line op in random order, some failed, a few before their data
  task automatic drive_retire();
    LineOp op;
    int slot;
    s_retire_valid <= 1'b0;
    s_retire_err   <= 1'b0;
    s_retire_tag   <= TAG_W'($urandom());
    op = null;
    if (!throughput_mode && chance(1)) begin
      slot = $urandom_range(NUM_WT - 1, 0);
      if (slot_busy[slot] && !slot_op[slot].wdone && !slot_op[slot].retired) begin
        op = slot_op[slot];
        cov_early_err++;
      end
    end
    if (op == null && retire_q.size() > 0 && chance(p_retire)) begin
      int k = $urandom_range(retire_q.size() - 1, 0);
      op = retire_q[k];
      retire_q.delete(k);
    end
    if (op != null) begin
      bit err = op.wdone ? chance(4) : 1'b1;

      s_retire_valid <= 1'b1;
      s_retire_tag   <= TAG_W'(op.owner.tag);
      s_retire_err   <= err;
      if (err) cov_err_retire++;
      op.retired = 1'b1;
      op.owner.ops_retired++;
      op.owner.err |= err;
      if (op.owner.ops_retired == op.owner.ops.size()) tag_busy[op.owner.tag] = 1'b0;
      release_slot(op);
    end
  endtask

  // Commit the oldest open write of a stream at random, one per stream and cycle, and show
  // the streams with an open write. A committed tracker may be freed for a younger write.
  task automatic drive_order();
    bit [NUM_STREAMS-1:0] busy = '0;
    bit [NUM_WT-1:0] commits = '0;
    /*verilator unroll_disable*/
    for (int s = 0; s < NUM_STREAMS; s++) begin
      while (commit_q[s].size() > 0 && commit_q[s][0].pass_cycle >= 0 &&
             commit_q[s][0].pass_cycle <= cycle) begin
        LineOp op = commit_q[s].pop_front();
        release_slot(op);
      end
      busy[s] = commit_q[s].size() > 0;
      if (busy[s] && commit_q[s][0].alloc_cycle < cycle && chance(p_pass)) begin
        commit_q[s][0].pass_cycle = cycle + 1;
        commits[commit_q[s][0].slot] = 1'b1;
      end
    end
    stream_busy <= busy;
    fence_vec   <= commits;
  endtask

  // Offer a free tracker index from registered state, the lowest at times so that a
  // committed tracker is soon reused
  task automatic drive_tracker();
    int idx = -1;
    int start = chance(p_low_slot) ? 0 : $urandom_range(NUM_WT - 1, 0);
    for (int k = 0; k < NUM_WT; k++) begin
      if (!slot_busy[(start+k)%NUM_WT]) begin
        idx = (start + k) % NUM_WT;
        break;
      end
    end
    m_alloc_ready <= (idx >= 0) && chance(p_alloc);
    m_alloc_idx   <= (idx >= 0) ? IDX_W'(idx) : IDX_W'(start);
  endtask

  // Offer a free operand entry from registered state, and free entries whose operand came
  task automatic drive_operand();
    int idx = -1;
    int start = $urandom_range(OPND_ENTRIES - 1, 0);
    int full = 1;
    for (int k = 0; k < OPND_ENTRIES; k++) begin
      int e = (start + k) % OPND_ENTRIES;
      if (opnd_busy[e] && opnd_has_data[e] && chance(p_opnd_free)) begin
        opnd_busy[e] = 1'b0;
        opnd_has_data[e] = 1'b0;
        opnd_owner[e] = null;
      end
    end
    for (int k = 0; k < OPND_ENTRIES; k++) begin
      if (!opnd_busy[(start+k)%OPND_ENTRIES]) begin
        idx  = (start + k) % OPND_ENTRIES;
        full = 0;
        break;
      end
    end
    if (full) cov_opnd_full++;
    m_aop_ready <= (idx >= 0) && chance(p_opnd_ready);
    m_aop_idx   <= (idx >= 0) ? OPND_W'(idx) : OPND_W'(start);
  endtask

  // Hold the directed fetch-add at the skid output, first with every operand
  // entry taken and then with the R order table full. The timed stall starts
  // only once an AR of its ID has been accepted behind it, because earlier ARs
  // can keep ARREADY low for hundreds of cycles.
  task automatic drive_stall();
    case (stall_state)
      STALL_IDLE: begin
        if (aw_cur != null && aw_cur.id == STALL_ID && aw_cur.addr == STALL_ADDR) begin
          stall_state = STALL_ARMED;
          stall_aw = aw_cur;
        end
      end
      STALL_ARMED: begin
        if (dut.aw_admit_wait && dut.aw_id == STALL_ID && dut.aw_addr == STALL_ADDR &&
            stall_ar != null && stall_ar.accepted) begin
          $display("ingress: cycle %0d, fetch-add held at the skid output", cycle);
          stall_state = STALL_OPERAND;
          stall_left  = STALL_CYCLES;
        end
      end
      STALL_OPERAND: begin
        check(dut.aw_admit_wait && !dut.aw_admit && dut.aw_id == STALL_ID,
              "held fetch-add left the skid output");
        cov_stall_operand++;
        stall_left--;
        if (stall_left == 0) begin
          stall_state = STALL_ROOM;
          stall_left  = STALL_CYCLES;
        end
      end
      STALL_ROOM: begin
        check(dut.aw_admit_wait && !dut.aw_admit && dut.aw_id == STALL_ID,
              "held fetch-add left the skid output");
        cov_stall_room++;
        stall_left--;
        if (stall_left == 0) stall_state = STALL_DONE;
      end
      default: ;
    endcase
    if (stall_state == STALL_ARMED || stall_state == STALL_OPERAND) m_aop_ready <= 1'b0;
    if (stall_state == STALL_OPERAND || stall_state == STALL_ROOM) begin
      if (s_axi_awvalid && !s_axi_awready && aw_cur != null && aw_cur.id != STALL_ID &&
          opcode_of(aw_cur) == 0)
        cov_stall_plain_wait++;
    end
  endtask

  // Order the held B and the bursts behind it by the round robin rule. Each
  // turn goes to the oldest burst of the first ID above the last one served,
  // wrapping at the top ID.
  function automatic void expect_turns();
    Burst left[$] = turn_q;
    bit [`TCB_AXI_ID_W-1:0] last = s_axi_bid;
    turn_exp.delete();
    foreach (left[k]) begin
      if (left[k].id == last) begin
        turn_exp.push_back(left[k]);
        left.delete(k);
        break;
      end
    end
    while (left.size() > 0) begin
      int best = -1;
      int best_turn = NUM_IDS;
      foreach (left[k]) begin
        bit oldest = 1;
        int turn = int'(`TCB_AXI_ID_W'(left[k].id - last - 1'b1));
        for (int j = 0; j < k; j++) if (left[j].id == left[k].id) oldest = 0;
        if (oldest && turn < best_turn) begin
          best = k;
          best_turn = turn;
        end
      end
      last = left[best].id;
      turn_exp.push_back(left[best]);
      left.delete(best);
    end
  endfunction

  function automatic bit turns_answerable();
    foreach (turn_q[k]) begin
      if (!turn_q[k].accepted || turn_q[k].beats_accepted != int'(turn_q[k].len) + 1 ||
          turn_q[k].ops_retired != turn_q[k].ops.size())
        return 0;
    end
    return 1;
  endfunction

  function automatic string turn_ids(Burst list[$]);
    string text = "";
    foreach (list[k]) text = {text, $sformatf(" %0d", list[k].id)};
    return text;
  endfunction

  // Hold BREADY low until the first B of ID 1 waits on the port and the
  // burst of ID 2 behind it has retired, then take every B and compare
  task automatic drive_turns();
    case (turn_state)
      TURN_FIRST: begin
        if (s_axi_bvalid) begin
          check(s_axi_bid == turn_q[0].id, $sformatf(
                "B of ID %0d held first in the turn case, expected ID %0d", s_axi_bid, turn_q[0].id
                ));
          $display("ingress: cycle %0d, B turns: B of ID %0d held, AW of ID %0d sent", cycle,
                   s_axi_bid, turn_q[TURN_BURSTS-1].id);
          turn_open  = TURN_BURSTS;
          turn_state = TURN_SECOND;
        end
      end
      TURN_SECOND: begin
        if (turns_answerable()) turn_settle++;
        if (turn_settle == TURN_SETTLE) begin
          expect_turns();
          $display("ingress: cycle %0d, B turns: every burst answerable, BREADY raised", cycle);
          turn_state = TURN_RUN;
        end
      end
      TURN_RUN: begin
        if (turn_seen.size() == TURN_BURSTS) begin
          foreach (turn_seen[k])
          check(turn_seen[k] == turn_exp[k], $sformatf(
                "B turn %0d went to burst %0d of ID %0d, expected burst %0d of ID %0d",
                k,
                turn_seen[k].serial,
                turn_seen[k].id,
                turn_exp[k].serial,
                turn_exp[k].id
                ));
          $display("ingress: cycle %0d, B turns: IDs%s, expected%s", cycle, turn_ids(turn_seen),
                   turn_ids(turn_exp));
          turn_state = TURN_DONE;
        end
      end
      default: ;
    endcase
    if (turn_state == TURN_FIRST || turn_state == TURN_SECOND) s_axi_bready <= 1'b0;
    if (turn_state == TURN_RUN) s_axi_bready <= 1'b1;
  endtask

  // Drive the map port: a random read word, and a write that rewrites the next word after
  // a reset or moves the ID of an AW in flight to another stream. An AW or AR keeps the
  // stream of the cycle in which it was accepted, and a write takes effect at the end of
  // its own cycle. Unused fields carry junk.
  task automatic drive_map();
    bit [  `TCB_AXI_ID_W-1:0] id;
    bit [  `TCB_STREAM_W-1:0] stream;
    bit [`TCB_APB_DATA_W-1:0] data;
    map_rd_word <= 6'($urandom());
    s_map_wr_valid <= 1'b0;
    s_map_wr_word <= 6'($urandom());
    s_map_wr_data <= $urandom();
    s_map_wr_strb <= 4'($urandom());
    if (throughput_mode || finishing || cycle % MAP_CHANGE_CYCLES != 0 || !dut.aw_valid) begin
      if (map_sweep_word < NUM_IDS / 4) begin
        s_map_wr_valid <= 1'b1;
        s_map_wr_word  <= 6'(map_sweep_word);
        if (chance(80)) s_map_wr_strb <= 4'hF;
        map_sweep_word++;
      end
      return;
    end
    id = dut.aw_id;
    stream = stream_map[id] + `TCB_STREAM_W'($urandom_range(NUM_STREAMS - 1, 1));
    data = $urandom();
    data[8*id[1:0]+:8] = {2'($urandom()), stream};
    s_map_wr_valid <= 1'b1;
    s_map_wr_word  <= id[7:2];
    s_map_wr_data  <= data;
    s_map_wr_strb  <= 4'b0001 << id[1:0];
    map_changed[id] = 1'b1;
    cov_map_change++;
    foreach (wr_live_q[k]) begin
      if (wr_live_q[k].id == id && wr_live_q[k].stream != stream) begin
        cov_map_change_inflight++;
        break;
      end
    end
    if (aw_cur != null && aw_cur.id == id && !aw_cur.accepted) cov_map_change_port++;
  endtask

  // Drive the next cycle
  task automatic drive();
    bit [NUM_STREAMS-1:0] space;
    bit stall_ar_due;

    // AW master
    if (aw_cur == null) begin
      if (!finishing && chance(p_aw)) aw_cur = burst_at(aw_index);
      // Hold later bursts while the B turn case runs
      if (aw_cur != null && turn_state != TURN_DONE && aw_index >= turn_open) aw_cur = null;
      // Hold the table fill and the throughput run until earlier traffic has drained
      if (aw_cur != null && !throughput_mode && aw_cur.serial >= TOTAL_BURSTS &&
          (fill_state == FILL_IDLE || aw_cur.serial >= TOTAL_BURSTS + FILL_BURSTS))
        aw_cur = null;
      if (aw_cur != null && aw_cur.accepted) aw_cur = null;
    end
    s_axi_awvalid <= (aw_cur != null);
    drive_aw(aw_cur);

    // W master, free to run ahead of AW
    if (!w_show && chance(p_w)) begin
      if (w_cur == null) w_cur = burst_at(w_index);
      w_show = (w_cur != null);
    end
    s_axi_wvalid <= w_show;
    if (w_show) drive_w(w_cur, w_beat);

    s_axi_bready <= chance(p_b);
    m_lbw_ready  <= chance(p_lbw);
    for (int s = 0; s < NUM_STREAMS; s++) space[s] = !ring_blocked[s] && chance(p_ring);
    ring_space <= space;
    drive_order();
    drive_tracker();
    drive_retire();
    drive_operand();
    drive_stall();
    drive_turns();
    if (fill_state == FILL_RUN) s_axi_bready <= 1'b0;

    // AR master, tracker and R return stand-ins. No random AR starts between
    // the offer of the directed fetch-add and the issue of an AR of its ID
    // behind it. Random ARs accepted behind the held fetch-add cannot take
    // their R order entries, and two of them fill the AR buffer for the whole
    // stall.
    stall_ar_due = stall_state == STALL_ARMED && stall_ar == null;
    if (ar_cur == null && stall_ar_due && stall_aw.accepted && !finishing) begin
      ar_cur = ar_at(ar_index);
      if (ar_cur != null) begin
        ar_cur.id = STALL_ID;
        stall_ar  = ar_cur;
        $display("ingress: cycle %0d, AR %0d of the fetch-add's ID issued behind it", cycle,
                 ar_cur.serial);
      end
    end
    if (ar_cur == null && !stall_ar_due && !finishing && chance(p_ar)) ar_cur = ar_at(ar_index);
    s_axi_arvalid <= (ar_cur != null);
    drive_ar(ar_cur);
    m_ralloc_ready <= chance(p_ralloc);
    ord_room <= (stall_state == STALL_ROOM) ? 1'b0 : chance(93);
    drive_map();
    ord_tag <= RTAG_W'($urandom());
    s_rcur_valid <= chance(30);
    s_rcur_rtag <= chance(50) ? m_ralloc_rtag : RTAG_W'($urandom());
  endtask

  // Start a reset in the middle of traffic
  task automatic start_reset(int cycles);
    $display("ingress: cycle %0d, reset for %0d cycles with %0d bursts outstanding", cycle, cycles,
             outstanding);
    rst_n <= 1'b0;
    reset_left = cycles;
    resets_done++;
    clear_model();
    reset_map();
  endtask

  task automatic drive_reset_cycle();
    // Junk on every input while in reset, which must not be taken
    s_axi_awvalid <= 1'b1;
    drive_aw(null);
    s_axi_wvalid <= 1'b1;
    drive_w(null, 0);
    s_axi_bready <= 1'($urandom());
    m_lbw_ready <= 1'($urandom());
    m_alloc_ready <= 1'($urandom());
    m_alloc_idx <= IDX_W'($urandom());
    s_retire_valid <= 1'b0;
    ring_space <= {$urandom(), $urandom()};
    stream_busy <= {$urandom(), $urandom()};
    fence_vec <= NUM_WT'({$urandom(), $urandom(), $urandom(), $urandom()});
    m_aop_ready <= 1'($urandom());
    m_aop_idx <= OPND_W'($urandom());
    s_axi_arvalid <= 1'b1;
    drive_ar(null);
    m_ralloc_ready <= 1'($urandom());
    ord_room <= 1'($urandom());
    ord_tag <= RTAG_W'($urandom());
    s_rcur_valid <= 1'($urandom());
    s_rcur_rtag <= RTAG_W'($urandom());
    s_map_wr_valid <= 1'($urandom());
    s_map_wr_word <= 6'($urandom());
    s_map_wr_data <= $urandom();
    s_map_wr_strb <= 4'($urandom());
    map_rd_word <= 6'($urandom());
  endtask

  // Present a new burst on AW and W in the first cycle after reset
  task automatic drive_after_reset();
    aw_cur = burst_at(aw_index);
    w_cur  = aw_cur;
    w_beat = 0;
    w_show = (w_cur != null);
    s_axi_awvalid <= (aw_cur != null);
    drive_aw(aw_cur);
    s_axi_wvalid <= w_show;
    if (w_cur != null) drive_w(w_cur, 0);
    s_axi_bready <= 1'b1;
    m_lbw_ready  <= 1'b1;
    ring_space   <= '1;
    stream_busy  <= '0;
    fence_vec    <= '0;
    drive_tracker();
    m_aop_ready <= 1'b1;
    m_aop_idx <= OPND_W'($urandom());
    s_retire_valid <= 1'b0;
    first_after_reset = (aw_cur != null);
    ar_cur = ar_at(ar_index);
    // Add an AR past the planned count if the plan has run out
    if (ar_cur == null) begin
      ar_gen_q.push_back(random_ar());
      ar_cur = ar_gen_q[ar_index];
      $display("ingress: cycle %0d, extra AR %0d for the first cycle after reset", cycle,
               ar_cur.serial);
    end
    s_axi_arvalid <= (ar_cur != null);
    drive_ar(ar_cur);
    ord_room <= 1'b1;
    ord_tag <= RTAG_W'($urandom());
    m_ralloc_ready <= 1'b1;
    s_rcur_valid <= 1'b0;
    drive_map();
    first_ar_after_reset = (ar_cur != null);
  endtask

  // Directed read fence cases. Each runs from its own reset with every input driven here,
  // and its expected fences come from the rule, not from the random run's model.
  localparam int CASE_LIMIT = 40;
  localparam bit [`TCB_AXI_USER_W-1:0] CASE_FETCH_ADD = 8'h10;
  longint case_cycle = 0;
  string case_name;
  bit [NUM_WT-1:0] case_open;
  bit [`TCB_STREAM_W-1:0] case_stream[NUM_WT];
  longint case_aw_cycle[$];
  longint case_ar_cycle[$];
  longint case_move_cycle[$];
  int case_alloc_idx[$];
  longint case_alloc_cycle[$];
  bit [`TCB_STREAM_W-1:0] case_alloc_stream[$];
  int case_rd_fence[$];
  bit [`TCB_STREAM_W-1:0] case_rd_stream[$];
  longint case_rd_cycle[$];
  bit [`TCB_AXI_ID_W-1:0] case_rd_id[$];
  Burst case_w;
  int case_w_beat = 0;
  bit case_aop_ready = 1'b1;
  int cases_done = 0;

  // Build a burst for a case without taking a serial number or a random value
  function automatic Burst case_burst(
      bit [`TCB_AXI_ID_W-1:0] id, bit [`TCB_AXI_ADDR_W-1:0] addr, bit [`TCB_AXI_LEN_W-1:0] len,
      bit [`TCB_AXI_SIZE_W-1:0] size, bit [`TCB_AXI_BURST_W-1:0] kind,
      bit [`TCB_AXI_USER_W-1:0] user, bit [`TCB_AXI_STRB_W-1:0] strobe);
    Burst b = new;
    b.id    = id;
    b.addr  = addr;
    b.len   = len;
    b.size  = size;
    b.kind  = kind;
    b.user  = user;
    b.wdata = new[int'(len) + 1];
    b.wstrb = new[int'(len) + 1];
    for (int n = 0; n <= len; n++) begin
      b.wdata[n] = {`TCB_AXI_DATA_W / 32{32'(n) ^ 32'hC0DE_0000}};
      b.wstrb[n] = strobe;
    end
    return b;
  endfunction

  // Drive every input of the next cycle to rest, with stream_busy from the open writes
  task automatic case_rest();
    bit [NUM_STREAMS-1:0] busy = '0;
    /*verilator unroll_disable*/
    for (int i = 0; i < NUM_WT; i++) if (case_open[i]) busy[case_stream[i]] = 1'b1;
    s_axi_awvalid  <= 1'b0;
    s_axi_arvalid  <= 1'b0;
    s_axi_bready   <= 1'b1;
    m_alloc_ready  <= 1'b0;
    m_lbw_ready    <= 1'b1;
    ring_space     <= '1;
    m_aop_ready    <= case_aop_ready;
    m_aop_idx      <= '0;
    s_retire_valid <= 1'b0;
    m_ralloc_ready <= 1'b1;
    ord_room       <= 1'b1;
    ord_tag        <= RTAG_W'(case_cycle);
    s_rcur_valid   <= 1'b0;
    fence_vec      <= '0;
    stream_busy    <= busy;
    s_map_wr_valid <= 1'b0;
    map_rd_word    <= 6'(case_cycle);
    s_axi_wvalid   <= (case_w != null);
    if (case_w != null) drive_w(case_w, case_w_beat);
  endtask

  // End the current cycle and record its handshakes
  task automatic case_step();
    @(posedge clk);
    if (rst_n) begin
      sample_map(s_axi_awvalid && s_axi_awready, s_axi_arvalid && s_axi_arready);
      if (s_axi_awvalid && s_axi_awready) case_aw_cycle.push_back(case_cycle);
      if (s_axi_arvalid && s_axi_arready) case_ar_cycle.push_back(case_cycle);
      if (dut.ar_valid && dut.ar_ready) case_move_cycle.push_back(case_cycle);
      case_open = case_open & ~fence_vec;
      if (m_alloc_valid && m_alloc_ready) begin
        case_alloc_idx.push_back(int'(m_alloc_idx));
        case_alloc_cycle.push_back(case_cycle);
        case_open[m_alloc_idx]   = 1'b1;
        case_stream[m_alloc_idx] = m_alloc_stream;
        case_alloc_stream.push_back(m_alloc_stream);
      end
      if (m_ralloc_valid && m_ralloc_ready) begin
        case_rd_fence.push_back(m_ralloc_fence_valid ? int'(m_ralloc_fence_idx) : -1);
        case_rd_stream.push_back(m_ralloc_stream);
        case_rd_cycle.push_back(case_cycle);
        case_rd_id.push_back(m_ralloc_id);
      end
      if (s_axi_wvalid && s_axi_wready && case_w != null) begin
        case_w_beat++;
        if (case_w_beat > int'(case_w.len)) case_w = null;
      end
      case_cycle++;
    end
    case_rest();
  endtask

  task automatic case_run(int cycles);
    repeat (cycles) case_step();
  endtask

  // Reset the unit and start a case at cycle 0
  task automatic case_start(string name);
    case_name = name;
    case_open = '0;
    case_w = null;
    case_w_beat = 0;
    case_aop_ready = 1'b1;
    rst_n <= 1'b0;
    case_rest();
    case_run(3);
    rst_n <= 1'b1;
    reset_map();
    case_cycle = 0;
    case_aw_cycle.delete();
    case_ar_cycle.delete();
    case_move_cycle.delete();
    case_alloc_idx.delete();
    case_alloc_cycle.delete();
    case_alloc_stream.delete();
    case_rd_fence.delete();
    case_rd_stream.delete();
    case_rd_cycle.delete();
    case_rd_id.delete();
  endtask

  // Present an AW, an AR or a write tracker for the current cycle
  task automatic case_aw(Burst b);
    s_axi_awvalid <= 1'b1;
    drive_aw(b);
  endtask

  task automatic case_ar(Burst b);
    s_axi_arvalid <= 1'b1;
    drive_ar(b);
  endtask

  task automatic case_alloc(int idx);
    m_alloc_ready <= 1'b1;
    m_alloc_idx   <= IDX_W'(idx);
  endtask

  task automatic case_pass(int idx);
    fence_vec <= NUM_WT'(1) << idx;
  endtask

  task automatic case_write(Burst b);
    case_w = b;
    case_w_beat = 0;
    s_axi_wvalid <= 1'b1;
    drive_w(b, 0);
  endtask

  // Check the handshake cycles a case was built on
  function automatic void case_setup(string what, longint seen[$], longint expected[$]);
    bit same = seen.size() == expected.size();
    foreach (expected[k]) if (same && seen[k] != expected[k]) same = 0;
    check(same, $sformatf(
          "fence case %s: %s in cycles %p, expected %p", case_name, what, seen, expected));
  endfunction

  // Check the read line op k: its AR's ID, its fence (-1 for none) and its cycle range
  function automatic void case_read(int k, bit [`TCB_AXI_ID_W-1:0] id, int fence, longint first,
                                    longint last);
    if (k >= case_rd_fence.size()) begin
      check(0, $sformatf(
            "fence case %s: read line op %0d never allocated (%0d seen)",
            case_name,
            k,
            case_rd_fence.size()
            ));
      return;
    end
    check(
        case_rd_id[k] == id && case_rd_fence[k] == fence && case_rd_cycle[k] >= first &&
          case_rd_cycle[k] <= last,
        $sformatf(
        "fence case %s: read line op %0d of ID %0d in cycle %0d with fence %0d, expected ID %0d in cycles %0d to %0d with fence %0d",
        case_name,
        k,
        case_rd_id[k],
        case_rd_cycle[k],
        case_rd_fence[k],
        id,
        first,
        last,
        fence
        ));
  endfunction

  function automatic void case_end(int reads);
    string fences = "";
    check(case_rd_fence.size() == reads, $sformatf(
          "fence case %s: %0d read line ops, expected %0d", case_name, case_rd_fence.size(), reads
          ));
    foreach (case_rd_fence[k])
    fences = {fences, case_rd_fence[k] < 0 ? " none" : $sformatf(" %0d", case_rd_fence[k])};
    $display("ingress: fence case %s, %0d read line ops, fences%s", case_name,
             case_rd_fence.size(), fences);
    cases_done++;
  endfunction

  // Run the cases of the count of older AWs
  task automatic fence_count_cases();
    Burst a, b, x, r0, r1;

    // AR accepted after the only line op of a two-beat burst has allocated
    case_start("AR after the last line op");
    a  = case_burst(1, 48'h0000_0081_0000, 1, 5, `TCB_BURST_INCR, 0, '1);
    r0 = case_burst(1, 48'h0000_0082_0000, 0, 6, `TCB_BURST_INCR, 0, '1);
    case_aw(a);
    case_write(a);
    case_run(2);
    case_alloc(7);
    case_step();
    case_ar(r0);
    case_run(CASE_LIMIT);
    case_setup("AR", case_ar_cycle, '{3});
    case_setup("write allocation", case_alloc_cycle, '{2});
    case_read(0, 1, 7, 4, 8);
    case_end(1);

    // AR accepted in the cycle of that allocation
    case_start("AR in the cycle of the last line op");
    a = case_burst(1, 48'h0000_0081_0000, 1, 5, `TCB_BURST_INCR, 0, '1);
    case_aw(a);
    case_run(2);
    case_alloc(7);
    case_ar(r0);
    case_run(CASE_LIMIT);
    case_setup("AR", case_ar_cycle, '{2});
    case_setup("write allocation", case_alloc_cycle, '{2});
    case_read(0, 1, 7, 4, 7);
    case_end(1);

    // AR accepted while another stream's AW allocates its last line op and an AW of its own
    // stream waits at the skid output
    case_start("AR behind another stream's last line op");
    b = case_burst(2, 48'h0000_0083_0000, 0, 6, `TCB_BURST_INCR, 0, '1);
    a = case_burst(1, 48'h0000_0084_0000, 0, 6, `TCB_BURST_INCR, 0, '1);
    case_aw(b);
    case_step();
    case_aw(a);
    case_run(2);
    case_alloc(5);
    case_ar(r0);
    case_step();
    case_alloc(7);
    case_run(CASE_LIMIT);
    case_setup("AW", case_aw_cycle, '{0, 1});
    case_setup("AR", case_ar_cycle, '{3});
    case_setup("write allocation", case_alloc_cycle, '{3, 4});
    case_read(0, 1, 7, 6, 9);
    case_end(1);

    // ARs accepted during and after the four line ops of a 256-beat burst of single bytes
    case_start("ARs during and after a narrow burst");
    a  = case_burst(1, 48'h0000_0085_0000, 255, 0, `TCB_BURST_INCR, 0, '1);
    r1 = case_burst(1, 48'h0000_0086_0000, 0, 6, `TCB_BURST_INCR, 0, '1);
    case_aw(a);
    case_run(2);
    case_alloc(10);
    case_step();
    case_alloc(11);
    case_step();
    case_alloc(12);
    case_ar(r0);
    case_step();
    case_alloc(13);
    case_step();
    case_ar(r1);
    case_run(CASE_LIMIT);
    case_setup("AR", case_ar_cycle, '{4, 6});
    case_setup("write allocation", case_alloc_cycle, '{2, 3, 4, 5});
    case_read(0, 1, 13, 7, 9);
    case_read(1, 1, 13, 8, 11);
    case_end(2);

    // ARs accepted with and after a refused AW of their stream, which never allocates
    case_start("ARs beside a refused AW");
    a = case_burst(1, 48'h0000_0081_0000, 0, 6, `TCB_BURST_INCR, 0, '1);
    x = case_burst(1, 48'h0000_0087_0000, 1, 6, 2'b11, 0, '1);
    case_aw(a);
    case_run(2);
    case_alloc(7);
    case_step();
    case_aw(x);
    case_ar(r0);
    case_step();
    case_ar(r1);
    case_run(CASE_LIMIT);
    case_setup("AW", case_aw_cycle, '{0, 3});
    case_setup("AR", case_ar_cycle, '{3, 4});
    case_read(0, 1, 7, 4, 8);
    case_read(1, 1, 7, 5, 9);
    case_end(2);

    // AR accepted behind an atomic that waits six cycles for an operand entry
    case_start("AR behind an atomic waiting for admission");
    x = case_burst(1, 48'h0000_0088_0008, 0, 3, `TCB_BURST_INCR, CASE_FETCH_ADD, '1);
    case_aop_ready = 1'b0;
    m_aop_ready <= 1'b0;
    case_aw(x);
    case_run(2);
    case_ar(r0);
    case_run(6);
    case_aop_ready = 1'b1;
    m_aop_ready <= 1'b1;
    case_step();
    case_alloc(7);
    case_run(CASE_LIMIT);
    case_setup("AR", case_ar_cycle, '{2});
    case_setup("write allocation", case_alloc_cycle, '{9});
    case_read(0, 1, 7, 11, 14);
    case_end(1);

    // AR accepted after a two-line write whose strobes are all low
    case_start("AR after a write with an empty byte mask");
    a = case_burst(1, 48'h0000_0089_0000, 1, 6, `TCB_BURST_INCR, 0, '0);
    case_aw(a);
    case_write(a);
    case_run(2);
    case_alloc(7);
    case_step();
    case_alloc(8);
    case_step();
    case_ar(r0);
    case_run(CASE_LIMIT);
    case_setup("write allocation", case_alloc_cycle, '{2, 3});
    check(case_w == null, "fence case AR after a write with an empty byte mask: W beats left");
    case_read(0, 1, 8, 5, 9);
    case_end(1);
  endtask

  // Run the cases of the fence handed to the read split and of the table read
  task automatic fence_move_cases();
    Burst w1, w2, wide, r0;
    w1   = case_burst(1, 48'h0000_008A_0000, 0, 6, `TCB_BURST_INCR, 0, '1);
    w2   = case_burst(1, 48'h0000_008B_0000, 0, 6, `TCB_BURST_INCR, 0, '1);
    wide = case_burst(3, 48'h0000_008C_0000, 15, 6, `TCB_BURST_INCR, 0, '1);
    r0   = case_burst(1, 48'h0000_008D_0000, 0, 6, `TCB_BURST_INCR, 0, '1);

    // Hold an AR of stream 1 with fence 9 in the buffer while a 16-line read splits. In the
    // second round tracker 9 passes in the cycle the AR moves to the read split, and a
    // younger write takes it in the next cycle.
    for (int round = 0; round < 2; round++) begin
      case_start(
          round == 0 ? "fence kept from the AR buffer to the read split" :
                 "fence event as the AR moves to the read split");
      case_aw(w1);
      case_run(2);
      case_alloc(9);
      case_step();
      case_ar(wide);
      case_step();
      case_ar(r0);
      case_run(2);
      case_aw(w2);
      case_run(14);
      if (round == 1) case_pass(9);
      case_step();
      if (round == 1) case_alloc(9);
      m_ralloc_ready <= 1'b0;
      case_step();
      m_ralloc_ready <= 1'b0;
      case_run(CASE_LIMIT);
      case_setup("AR", case_ar_cycle, '{3, 4});
      case_setup("AR move to the read split", case_move_cycle, '{4, 20});
      if (round == 1) case_setup("write allocation", case_alloc_cycle, '{2, 21});
      else case_setup("write allocation", case_alloc_cycle, '{2});
      /*verilator unroll_disable*/
      for (int k = 0; k < 16; k++) case_read(k, 3, -1, 5 + k, 5 + k);
      case_read(16, 1, round == 1 ? -1 : 9, 23, 23);
      case_end(17);
    end

    // Move an AR with no older AW left to the read split in the cycle of its table read. The
    // fence event comes never, in that cycle, in the handshake cycle or a cycle earlier.
    for (int round = 0; round < 4; round++) begin
      string names[4] = '{
          "table read in the cycle the AR moves",
          "fence event in the table read cycle",
          "fence event in the handshake cycle",
          "fence event before the handshake"
      };
      case_start(names[round]);
      case_aw(w1);
      case_run(2);
      case_alloc(9);
      case_step();
      if (round == 3) case_pass(9);
      case_step();
      if (round == 2) case_pass(9);
      case_ar(r0);
      case_step();
      if (round == 1) case_pass(9);
      case_run(CASE_LIMIT);
      case_setup("AR", case_ar_cycle, '{4});
      case_setup("AR move to the read split", case_move_cycle, '{5});
      case_read(0, 1, round == 0 ? 9 : -1, 6, 6);
      case_end(1);
    end
  endtask

  // Write the map entry of ID 5 in the cycle in which an AW and an AR of the ID are
  // accepted. Both keep stream 5 and fence on the AW, and the AW and AR of the next cycle
  // take stream 42. The write carries junk in the other lanes and in bits 7:6.
  task automatic fence_map_cases();
    Burst a0, a1, r0, r1;
    a0 = case_burst(5, 48'h0000_0090_0000, 0, 6, `TCB_BURST_INCR, 0, '1);
    a1 = case_burst(5, 48'h0000_0091_0000, 0, 6, `TCB_BURST_INCR, 0, '1);
    r0 = case_burst(5, 48'h0000_0092_0000, 0, 6, `TCB_BURST_INCR, 0, '1);
    r1 = case_burst(5, 48'h0000_0093_0000, 0, 6, `TCB_BURST_INCR, 0, '1);
    case_start("map write in the acceptance cycle");
    case_aw(a0);
    case_ar(r0);
    s_map_wr_valid <= 1'b1;
    s_map_wr_word  <= 6'd1;
    s_map_wr_data  <= 32'hC3D2_EA3C;
    s_map_wr_strb  <= 4'b0010;
    case_step();
    case_aw(a1);
    case_ar(r1);
    map_rd_word <= 6'd1;
    case_step();
    check(map_rd_data == 32'h0706_2A04, $sformatf(
          "fence case %s: map word 1 reads %h after the write", case_name, map_rd_data));
    case_alloc(7);
    case_step();
    case_alloc(8);
    case_run(CASE_LIMIT);
    case_setup("AW", case_aw_cycle, '{0, 1});
    case_setup("AR", case_ar_cycle, '{0, 1});
    case_setup("write allocation", case_alloc_cycle, '{2, 3});
    check(case_alloc_stream.size() == 2 && case_alloc_stream[0] == 5 && case_alloc_stream[1] == 42,
          $sformatf(
          "fence case %s: write streams %p, expected 5 then 42", case_name, case_alloc_stream));
    check(case_rd_stream.size() == 2 && case_rd_stream[0] == 5 && case_rd_stream[1] == 42,
          $sformatf("fence case %s: read streams %p, expected 5 then 42", case_name, case_rd_stream
          ));
    case_read(0, 5, 7, 3, 8);
    case_read(1, 5, 8, 4, 9);
    case_end(2);
  endtask

  task automatic fence_cases();
    fence_count_cases();
    fence_move_cases();
    fence_map_cases();
    rst_n <= 1'b0;
    case_rest();
    $display("ingress: %0d directed fence cases run", cases_done);
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Main loop
  initial begin
    rst_n = 1'b0;
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_bready = 1'b0;
    m_alloc_ready = 1'b0;
    m_alloc_idx = '0;
    m_lbw_ready = 1'b0;
    s_retire_valid = 1'b0;
    s_retire_tag = '0;
    s_retire_err = 1'b0;
    ring_space = '0;
    stream_busy = '0;
    fence_vec = '0;
    s_axi_arvalid = 1'b0;
    m_ralloc_ready = 1'b0;
    ord_room = 1'b0;
    ord_tag = '0;
    s_rcur_valid = 1'b0;
    s_rcur_rtag = '0;
    m_aop_ready = 1'b0;
    m_aop_idx = '0;
    s_map_wr_valid = 1'b0;
    s_map_wr_word = '0;
    s_map_wr_data = '0;
    s_map_wr_strb = '0;
    map_rd_word = '0;
    drive_ar(null);
    drive_aw(null);
    drive_w(null, 0);
    for (int id = 0; id < NUM_IDS; id++) b_exp[id] = new;
    fence_cases();
    reset_map();
    clear_model();
    set_phase(PHASE_FAST);
    add_directed();
    reset_left = 4;
    $display("ingress: %0d bursts and %0d ARs, %0d directed first, %0d resets in traffic",
             TOTAL_BURSTS, TOTAL_READS, gen_q.size(), 3);

    forever begin
      @(posedge clk);
      cycle++;

      // Cycle spent in reset: nothing may be taken
      if (!rst_n) begin
        check(!s_axi_awready && !s_axi_wready, "ready while in reset");
        reset_left--;
        if (reset_left <= 0) begin
          rst_n <= 1'b1;
          drive_after_reset();
        end else begin
          drive_reset_cycle();
        end
        continue;
      end

      sample ();

      // Phase, reset and end of run
      if (fill_state == FILL_IDLE && aw_index < gen_q.size() &&
          gen_q[aw_index].serial >= TOTAL_BURSTS && outstanding == 0) begin
        $display(
            "ingress: cycle %0d, BREADY held while %0d single-line bursts fill the burst table",
            cycle, FILL_BURSTS);
        fill_state = FILL_RUN;
        set_phase(PHASE_FAST);
      end
      if (!throughput_mode && fill_state == FILL_DONE && aw_index < gen_q.size() &&
          gen_q[aw_index].serial >= TOTAL_BURSTS + FILL_BURSTS && outstanding == 0) begin
        $display("ingress: cycle %0d, throughput run of %0d single-line bursts", cycle,
                 THROUGHPUT_BURSTS);
        throughput_mode  = 1;
        throughput_start = cycle;
        set_phase(PHASE_FAST);
      end
      if (!throughput_mode && fill_state == FILL_IDLE && cycle % PHASE_CYCLES == 0)
        set_phase($urandom_range(NUM_PHASES - 1, 0));
      if (resets_done < 3 && bursts_done >= reset_plan[resets_done] && outstanding >= 8 &&
          exp_op_q.size() > 0 && fill_state != FILL_RUN && fill_state != FILL_RESUMING) begin
        start_reset($urandom_range(4, 1));
        drive_reset_cycle();
        continue;
      end
      if (serial_count >= TOTAL_BURSTS + FILL_BURSTS + THROUGHPUT_BURSTS && aw_index >= gen_q.size() && w_index >= gen_q.size() &&
          outstanding == 0 && ar_serial >= TOTAL_READS && ar_index >= ar_gen_q.size() &&
          ar_pending == 0 && !finishing) begin
        finishing = 1;
        set_phase(PHASE_FAST);
      end
      if (finishing) begin
        finish_wait++;
        if (finish_wait > 20) break;
      end

      // Count cycles without progress, leaving out those in which the
      // testbench itself holds BREADY low against a waiting B. Back-to-back
      // B stall phases last longer than the watchdog with a full burst table.
      if (last_progress == cycle) begin
        wait_cycles   = 0;
        b_held_cycles = 0;
      end else if (b_held) begin
        b_held_cycles++;
      end else begin
        wait_cycles++;
      end
      if (wait_cycles > WATCHDOG_CYCLES || cycle > MAX_CYCLES) begin
        check(0, $sformatf(
              "watchdog: no progress for %0d cycles (%0d more with B held), %0d bursts outstanding, %0d line ops unallocated, %0d ARs outstanding",
              wait_cycles,
              b_held_cycles,
              outstanding,
              exp_op_q.size(),
              ar_pending
              ));
        break;
      end
      drive();
    end

    // End of run
    check(idle, "not idle at the end");
    check(exp_op_q.size() == 0 && err_exp_q.size() == 0, "expected traffic left over");
    check(bursts_done >= 2000, $sformatf("only %0d bursts answered", bursts_done));
    check(rd_exp_q.size() == 0 && ar_err_q.size() == 0, "expected read traffic left over");
    check(reads_done >= TOTAL_READS / 2, $sformatf("only %0d ARs split", reads_done));
    check(cov_ar_wait > 0 && cov_ar_tie > 0,
          "AR behind an older AW of its stream, and in one cycle");
    check(cov_ar_pass_younger > 0, "AR allocated ahead of a younger AW of its stream");
    check(cov_ar_refused > 0, "refused AR");
    check(cov_ar_wrap_revisit > 0 && cov_ar_fixed > 0 && cov_ar_narrow_multi > 0,
          "WRAP revisit, FIXED and narrow multi-line ARs");
    check(cov_ar_room_wait > 0, "AR waiting for room in the R order table");
    check(cov_ar_rcur > 0, "read allocation marked for the waiting burst");
    check(cov_fence_held > 0 && cov_fence_younger > 0 && cov_fence_burst > 0,
          "read line ops fenced, allocated behind younger writes, and in multi-line bursts");
    check(cov_fence_in_flight > 0 && cov_fence_reused > 0,
          "fence committed between the AR and its line op, and its tracker reused");
    check(cov_ar_first_cycle == resets_done + 1, $sformatf(
          "AR in the first cycle after every reset: %0d of %0d", cov_ar_first_cycle, resets_done + 1
          ));
    check(resets_done == 3, "resets in traffic");
    check(cov_cross_4k > 0, "no 4 KB crossing");
    check(cov_wrap_revisit > 0, "no WRAP revisiting its first line");
    check(cov_narrow > 0 && cov_unaligned > 0 && cov_fixed_multi > 0,
          "narrow, unaligned and FIXED bursts");
    check(cov_refused_atop > 0 && cov_refused_reserved_atop > 0 && cov_refused_other > 0,
          "refused bursts");
    for (int opcode = 1; opcode <= 3; opcode++) begin
      for (int size = 2; size <= 5; size++) begin
        if (opcode == 3 ? size < 3 : size > 3) continue;
        check(cov_atomic_good[opcode][size] > 0, $sformatf(
              "good atomic of opcode %0d and size %0d", opcode, size));
      end
    end
    check(cov_atomic_half[0] > 0 && cov_atomic_half[1] > 0, "operand in both halves of the line");
    for (int reason = 1; reason < NUM_REASONS; reason++)
    check(cov_refuse_reason[reason] > 0, $sformatf("atomic refused for reason %0d", reason));
    check(cov_opnd_full > 0 && cov_atomic_operand_wait > 0 && cov_plain_past_full > 0,
          "full operand buffer holding atomics and passing plain writes");
    check(cov_atomic_room_wait > 0, "atomic waiting for room in the R order table");
    check(cov_plain_behind_atomic > 0, "plain write of another ID waiting behind an atomic");
    check(cov_ar_behind_atomic > 0, "AR accepted behind an atomic without its R order entry");
    check(cov_atomic_behind_ar > 0, "atomic waiting for an older AR's R order entry");
    check(cov_order_tie > 0 && cov_order_tie_same_id > 0,
          "atomic and AR taking R order entries in one cycle");
    check(cov_refused_atomic_entry > 0 && cov_refused_atomic_tie > 0,
          "refused atomic taking an R order entry ahead of an AR in one cycle");
    check(cov_atomic_lb_busy > 0, "atomic beat taken while the line buffer stalls");
    check(stall_state == STALL_DONE && cov_stall_operand == STALL_CYCLES &&
              cov_stall_room == STALL_CYCLES, $sformatf(
          "fetch-add held %0d cycles for an operand entry and %0d for R order room",
          cov_stall_operand,
          cov_stall_room
          ));
    check(cov_stall_plain_wait > 0, "plain writes of other IDs waiting behind the held fetch-add");
    check(cov_stall_ar_behind == 1, "AR of the held fetch-add's ID ordered behind it");
    check(cov_map_change_inflight > 0 && cov_map_change_port > 0,
          "stream map changed with AWs of the ID in flight and at the port");
    check(cov_map_old_alloc > 0 && cov_map_new_alloc > 0,
          "bursts of a remapped ID allocated on the old and the new stream");
    check(cov_table_full > 0, "burst table never full");
    check(fill_state == FILL_DONE, "burst table fill case not finished");
    check(cov_slot_queue_full > 0, "slot queue never full");
    check(cov_early_err > 0 && cov_err_retire > 0 && cov_err_b > 0, "failed line ops");
    check(cov_first_cycle_aw == resets_done + 1, "AW in the first cycle after every reset");
    check(cov_alloc_wait > 0 && cov_ring_wait > 0 && cov_b_stall > 0, "backpressure");
    check(cov_w_before_aw > 0, "W presented before its AW");
    check(turn_state == TURN_DONE, "B turn case not finished");
    check(cov_link_leaving > 0 && cov_link_left > 0, "burst linked behind a tail that leaves");
    check(tp_alloc * 100 >= THROUGHPUT_MIN_PERCENT * THROUGHPUT_WINDOW, $sformatf(
          "allocation rate %0d per 1000 cycles", tp_alloc));
    check(tp_beats * 100 >= THROUGHPUT_MIN_PERCENT * THROUGHPUT_WINDOW, $sformatf(
          "W beat rate %0d per 1000 cycles", tp_beats));
    check(tp_b * 100 >= THROUGHPUT_MIN_PERCENT * THROUGHPUT_WINDOW, $sformatf(
          "B rate %0d per 1000 cycles", tp_b));
    $display("ingress: %0d bursts answered, %0d line ops, %0d beats, %0d cycles", bursts_done,
             cov_ops, cov_beats, cycle);
    $display(
        "ingress: cases: 4K crossings %0d, WRAP %0d (revisit %0d), narrow %0d, unaligned %0d, FIXED multi-beat %0d",
        cov_cross_4k, cov_wrap, cov_wrap_revisit, cov_narrow, cov_unaligned, cov_fixed_multi);
    $display(
        "ingress: cases: refused atomic %0d, reserved atomic %0d, malformed %0d, early failures %0d, failed retires %0d, SLVERR %0d",
        cov_refused_atop, cov_refused_reserved_atop, cov_refused_other, cov_early_err,
        cov_err_retire, cov_err_b);
    $display(
        "ingress: cases: table full %0d cycles, slot queue full %0d cycles, B stalled %0d cycles, resets %0d",
        cov_table_full, cov_slot_queue_full, cov_b_stall, resets_done);
    $display("ingress: burst table of %0d entries, at most %0d bursts unanswered", BURST_ENTRIES,
             unanswered_peak);
    $display("ingress: throughput over %0d cycles: %0d line ops, %0d W beats, %0d B",
             THROUGHPUT_WINDOW, tp_alloc, tp_beats, tp_b);
    $display("ingress: cases: linked behind a leaving tail %0d, behind a tail that just left %0d",
             cov_link_leaving, cov_link_left);
    $display("ingress: reads: %0d ARs split, %0d line ops, refused %0d", reads_done, cov_ar_ops,
             cov_ar_refused);
    $display(
        "ingress: reads: behind an older AW %0d (same cycle %0d), ahead of a younger AW %0d, WRAP revisit %0d, FIXED %0d, narrow multi-line %0d",
        cov_ar_wait, cov_ar_tie, cov_ar_pass_younger, cov_ar_wrap_revisit, cov_ar_fixed,
        cov_ar_narrow_multi);
    $display("ingress: reads: table full %0d cycles, rcur %0d", cov_ar_room_wait, cov_ar_rcur);
    $display(
        "ingress: fences: %0d line ops fenced, %0d behind a younger write (%0d fenced in multi-line bursts), %0d after the fence committed (%0d after the AR, %0d with its tracker reused)",
        cov_fence_held, cov_fence_younger, cov_fence_burst, cov_fence_passed, cov_fence_in_flight,
        cov_fence_reused);
    $display(
        "ingress: atomics: fetch-add 4/8 %0d/%0d, swap 4/8 %0d/%0d, CAS 4/8/16 %0d/%0d/%0d, low half %0d, high half %0d",
        cov_atomic_good[1][2], cov_atomic_good[1][3], cov_atomic_good[2][2], cov_atomic_good[2][3],
        cov_atomic_good[3][3], cov_atomic_good[3][4], cov_atomic_good[3][5], cov_atomic_half[0],
        cov_atomic_half[1]);
    $display(
        "ingress: atomics refused: reserved opcode %0d, no-snoop %0d, length %0d, size %0d, alignment %0d, burst %0d",
        cov_refuse_reason[REFUSE_RESERVED_OPCODE], cov_refuse_reason[REFUSE_NOSNOOP],
        cov_refuse_reason[REFUSE_LENGTH], cov_refuse_reason[REFUSE_SIZE],
        cov_refuse_reason[REFUSE_ALIGN], cov_refuse_reason[REFUSE_BURST]);
    $display(
        "ingress: atomics: operand buffer full %0d cycles, atomic held %0d, plain write past it %0d, room wait %0d, plain write behind %0d, AR behind %0d",
        cov_opnd_full, cov_atomic_operand_wait, cov_plain_past_full, cov_atomic_room_wait,
        cov_plain_behind_atomic, cov_ar_behind_atomic);
    $display("ingress: atomics: waiting for an older AR's R order entry %0d cycles",
             cov_atomic_behind_ar);
    $display(
        "ingress: atomics: tie with an AR %0d (same ID %0d), refused entries %0d (AR held %0d), beat past a busy line buffer %0d",
        cov_order_tie, cov_order_tie_same_id, cov_refused_atomic_entry, cov_refused_atomic_tie,
        cov_atomic_lb_busy);
    $display(
        "ingress: admission stall: operand %0d cycles, room %0d cycles, plain writes waiting %0d cycles, AR behind %0d",
        cov_stall_operand, cov_stall_room, cov_stall_plain_wait, cov_stall_ar_behind);
    $display(
        "ingress: stream map: %0d changes, %0d with the ID in flight, %0d with it at the port, bursts on the old stream %0d, new %0d",
        cov_map_change, cov_map_change_inflight, cov_map_change_port, cov_map_old_alloc,
        cov_map_new_alloc);
    $display(
        "ingress: stream map: %0d writes on the map port, %0d moving the ID of an AW or AR accepted in the write cycle",
        cov_map_writes, cov_map_same_cycle);
    $display("ingress: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ingress: %0d checks failed", failed);
    $finish;
  end

endmodule
