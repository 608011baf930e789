// Write ingress testbench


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
  bit [`TCB_STREAM_W-1:0] stream;
  bit [`TCB_AXI_DATA_W-1:0] wdata[];
  bit [`TCB_AXI_STRB_W-1:0] wstrb[];
  bit [`TCB_AXI_STRB_W-1:0] lanes[];
  int beat_op[];
  LineOp ops[$];
  int tag;
  int ops_retired;
  int beats_accepted;
  bit err;
  bit accepted;
endclass

// Bursts of one AXI ID awaiting B, oldest first
class IdQueue;
  Burst q[$];
endclass

module tb_ingress;

  localparam int NUM_WT = 128;
  localparam int NUM_STREAMS = 64;
  localparam int BURST_ENTRIES = 128;
  localparam int IDX_W = $clog2(NUM_WT);
  localparam int TAG_W = $clog2(BURST_ENTRIES);
  localparam int NUM_IDS = 1 << `TCB_AXI_ID_W;
  localparam int TOTAL_BURSTS = 4000;
  localparam int THROUGHPUT_BURSTS = 1600;
  localparam longint THROUGHPUT_WARMUP = 200;
  localparam longint THROUGHPUT_WINDOW = 1000;
  localparam int THROUGHPUT_MIN_PERCENT = 95;
  localparam longint PHASE_CYCLES = 1200;
  localparam longint WATCHDOG_CYCLES = 4000;
  localparam longint MAX_CYCLES = 600000;
  localparam int MAX_REPORTS = 30;
  localparam longint unsigned ADDR_MASK = (64'd1 << `TCB_AXI_ADDR_W) - 1;

  // Phases of the random run
  localparam int PHASE_FAST = 0;
  localparam int PHASE_MIXED = 1;
  localparam int PHASE_B_STALL = 2;
  localparam int PHASE_TRACKER_STARVE = 3;
  localparam int PHASE_W_LAG = 4;
  localparam int PHASE_RING_BLOCK = 5;
  localparam int PHASE_LB_SLOW = 6;
  localparam int NUM_PHASES = 7;

  logic                        clk;
  logic                        rst_n;

  logic [   `TCB_AXI_ID_W-1:0] s_axi_awid;
  logic [ `TCB_AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [  `TCB_AXI_LEN_W-1:0] s_axi_awlen;
  logic [ `TCB_AXI_SIZE_W-1:0] s_axi_awsize;
  logic [`TCB_AXI_BURST_W-1:0] s_axi_awburst;
  logic                        s_axi_awlock;
  logic [ `TCB_AXI_USER_W-1:0] s_axi_awuser;
  logic                        s_axi_awvalid;
  logic                        s_axi_awready;
  logic [ `TCB_AXI_DATA_W-1:0] s_axi_wdata;
  logic [ `TCB_AXI_STRB_W-1:0] s_axi_wstrb;
  logic                        s_axi_wlast;
  logic                        s_axi_wvalid;
  logic                        s_axi_wready;
  logic [   `TCB_AXI_ID_W-1:0] s_axi_bid;
  logic [ `TCB_AXI_RESP_W-1:0] s_axi_bresp;
  logic                        s_axi_bvalid;
  logic                        s_axi_bready;
  logic [   `TCB_AXI_ID_W-1:0] m_map_id;
  logic [   `TCB_STREAM_W-1:0] m_map_stream;
  logic                        m_alloc_valid;
  logic                        m_alloc_ready;
  logic [           IDX_W-1:0] m_alloc_idx;
  logic [   `TCB_STREAM_W-1:0] m_alloc_stream;
  logic [    `TCB_CLASS_W-1:0] m_alloc_class;
  logic                        m_alloc_relaxed;
  logic                        m_alloc_nosnoop;
  logic [     `TCB_ATOP_W-1:0] m_alloc_atop;
  logic [   `TCB_AXI_ID_W-1:0] m_alloc_id;
  logic [           TAG_W-1:0] m_alloc_tag;
  logic [`TCB_LINE_ADDR_W-1:0] m_alloc_addr;
  logic [     NUM_STREAMS-1:0] ring_space;
  logic                        m_wdone_valid;
  logic [           IDX_W-1:0] m_wdone_idx;
  logic [     `TCB_MASK_W-1:0] m_wdone_mask;
  logic                        m_lbw_valid;
  logic                        m_lbw_ready;
  logic [           IDX_W-1:0] m_lbw_slot;
  logic [ `TCB_AXI_DATA_W-1:0] m_lbw_data;
  logic [ `TCB_AXI_STRB_W-1:0] m_lbw_strb;
  logic                        s_retire_valid;
  logic [           TAG_W-1:0] s_retire_tag;
  logic                        s_retire_err;
  logic                        m_err_valid;
  logic [   `TCB_STREAM_W-1:0] m_err_stream;
  logic [   `TCB_AXI_ID_W-1:0] m_err_id;
  logic [ `TCB_AXI_ADDR_W-1:0] m_err_addr;
  logic [     NUM_STREAMS-1:0] aw_pending;
  logic                        idle;

  // Stream map, as the CSR block would hold it
  logic [   `TCB_STREAM_W-1:0] stream_map      [NUM_IDS];

  assign m_map_stream = stream_map[m_map_id];

  tcb_ingress #(
      .NUM_WT(NUM_WT),
      .NUM_STREAMS(NUM_STREAMS),
      .BURST_ENTRIES(BURST_ENTRIES)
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
      .m_map_id(m_map_id),
      .m_map_stream(m_map_stream),
      .m_alloc_valid(m_alloc_valid),
      .m_alloc_ready(m_alloc_ready),
      .m_alloc_idx(m_alloc_idx),
      .m_alloc_stream(m_alloc_stream),
      .m_alloc_class(m_alloc_class),
      .m_alloc_relaxed(m_alloc_relaxed),
      .m_alloc_nosnoop(m_alloc_nosnoop),
      .m_alloc_atop(m_alloc_atop),
      .m_alloc_id(m_alloc_id),
      .m_alloc_tag(m_alloc_tag),
      .m_alloc_addr(m_alloc_addr),
      .ring_space(ring_space),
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
      .aw_pending(aw_pending),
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
  Burst w_cur;
  bit w_show = 0;
  bit short_mode = 0;

  // Expected traffic
  LineOp exp_op_q[$];
  Burst err_exp_q[$];
  IdQueue b_exp[NUM_IDS];
  int pend_count[NUM_STREAMS];
  int outstanding = 0;
  bit tag_busy[BURST_ENTRIES];
  LineOp wdone_exp;

  // Write tracker and line buffer stand-ins
  LineOp slot_op[NUM_WT];
  bit slot_busy[NUM_WT];
  bit [`TCB_LINE_W-1:0] slot_data[NUM_WT];
  bit [`TCB_MASK_W-1:0] slot_written[NUM_WT];
  LineOp retire_q[$];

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

  // Throughput of single-line bursts with no backpressure
  bit throughput_mode = 0;
  longint throughput_start = 0;
  int tp_alloc = 0;
  int tp_beats = 0;
  int tp_b = 0;

  // Check and count
  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) $display("ingress: FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit [`TCB_AXI_DATA_W-1:0] random_line();
    bit [`TCB_AXI_DATA_W-1:0] value;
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

  // Refusal, from the bridge's AXI rules
  function automatic bit model_refused(Burst b);
    int beats = int'(b.len) + 1;
    if (b.user[`TCB_USER_ATOP_MSB:`TCB_USER_ATOP_LSB] != 0) return 1;
    if (b.kind == 2'b11) return 1;
    if (b.size > 6) return 1;
    if (b.kind == `TCB_BURST_WRAP && !(beats == 2 || beats == 4 || beats == 8 || beats == 16))
      return 1;
    return 0;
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
    b.refused = model_refused(b);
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
      for (int lane = 0; lane < 64; lane++) begin
        if (lanes[lane] && b.wstrb[n][lane]) begin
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

  // Directed cases first
  function automatic void add_directed();
    // INCR across a 4 KB boundary, full and narrow
    gen_q.push_back(directed(1, 48'h0000_1234_5F80, 7, 6, `TCB_BURST_INCR, 0));
    gen_q.push_back(directed(1, 48'h0000_0000_2FF3, 40, 2, `TCB_BURST_INCR, 0));
    gen_q.push_back(directed(2, 48'h0000_0000_3FC1, 3, 6, `TCB_BURST_INCR, 1));
    // WRAP over four lines from line 2, then a revisit of the first line
    gen_q.push_back(directed(3, 48'h0000_0040_0080, 3, 6, `TCB_BURST_WRAP, 2));
    gen_q.push_back(directed(3, 48'h0000_0040_0070, 15, 4, `TCB_BURST_WRAP, 0));
    gen_q.push_back(directed(3, 48'h0000_0040_0014, 7, 2, `TCB_BURST_WRAP, 0));
    // FIXED, full and narrow unaligned
    gen_q.push_back(directed(4, 48'h0000_0050_0000, 3, 6, `TCB_BURST_FIXED, 0));
    gen_q.push_back(directed(4, 48'h0000_0050_0107, 5, 1, `TCB_BURST_FIXED, 0));
    // Refused atomic, then a write of the same ID
    gen_q.push_back(directed(5, 48'h0000_0060_0000, 0, 3, `TCB_BURST_INCR, 8'h10));
    gen_q.push_back(directed(5, 48'h0000_0060_0040, 1, 6, `TCB_BURST_INCR, 0));
    gen_q.push_back(directed(5, 48'h0000_0060_0080, 2, 6, `TCB_BURST_INCR, 8'h50));
    gen_q.push_back(directed(6, 48'h0000_0060_00C0, 1, 6, 2'b11, 0));
    gen_q.push_back(directed(6, 48'h0000_0060_0100, 2, 4, `TCB_BURST_WRAP, 0));
    gen_q.push_back(directed(6, 48'h0000_0060_0140, 0, 7, `TCB_BURST_INCR, 0));
    // Longest burst
    gen_q.push_back(directed(7, 48'h0000_0070_0000, 255, 6, `TCB_BURST_INCR, 0));
    gen_q.push_back(directed(7, 48'h0000_0070_8000, 255, 0, `TCB_BURST_INCR, 0));
  endfunction

  // Burst at a position of the generated list, generated on demand
  function automatic Burst burst_at(int index);
    while (gen_q.size() <= index) begin
      if (serial_count >= TOTAL_BURSTS + THROUGHPUT_BURSTS) return null;
      if (serial_count < TOTAL_BURSTS) gen_q.push_back(random_burst());
      else gen_q.push_back(line_burst());
    end
    return gen_q[index];
  endfunction

  function automatic void record_coverage(Burst b);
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

  // Free a tracker once its line op is retired and its data landed
  function automatic void release_slot(LineOp op);
    if (op.retired && op.wdone) begin
      slot_busy[op.slot] = 1'b0;
      slot_op[op.slot]   = null;
    end
  endfunction

  function automatic void clear_model();
    exp_op_q.delete();
    err_exp_q.delete();
    for (int id = 0; id < NUM_IDS; id++) b_exp[id].q.delete();
    for (int s = 0; s < NUM_STREAMS; s++) pend_count[s] = 0;
    for (int t = 0; t < BURST_ENTRIES; t++) tag_busy[t] = 1'b0;
    for (int i = 0; i < NUM_WT; i++) begin
      slot_busy[i] = 1'b0;
      slot_op[i]   = null;
    end
    retire_q.delete();
    wdone_exp = null;
    outstanding = 0;
    aw_index = gen_q.size();
    w_index = gen_q.size();
    w_beat = 0;
    aw_cur = null;
    w_cur = null;
    w_show = 0;
  endfunction

  function automatic void randomize_map();
    for (int id = 0; id < NUM_IDS; id++) stream_map[id] = `TCB_STREAM_W'($urandom());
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
      end
      PHASE_B_STALL: begin
        p_b = 0;
        p_aw = 100;
        p_w = 100;
        p_retire = 100;
        p_lbw = 100;
        short_mode = 1;
      end
      PHASE_TRACKER_STARVE: p_alloc = 8;
      PHASE_W_LAG: p_w = 4;
      PHASE_RING_BLOCK: begin
        for (int k = 0; k < 16; k++) ring_blocked[$urandom_range(NUM_STREAMS-1, 0)] = 1'b1;
        p_ring = 70;
      end
      PHASE_LB_SLOW: p_lbw = 25;
      default: begin
        p_aw = 100;
        p_w = 100;
        p_b = 100;
        p_alloc = 100;
        p_retire = 100;
        p_lbw = 100;
        p_ring = 100;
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

  // Check outputs and handshakes of the cycle that ends at this edge
  task automatic sample ();
    bit [NUM_STREAMS-1:0] pending_exp;
    bit aw_fire = s_axi_awvalid && s_axi_awready;
    bit w_fire = s_axi_wvalid && s_axi_wready;
    bit lbw_fire = m_lbw_valid && m_lbw_ready;
    bit alloc_fire = m_alloc_valid && m_alloc_ready;
    bit b_fire = s_axi_bvalid && s_axi_bready;
    LineOp op;
    Burst b;

    // Streams with line ops still to allocate, and idle
    for (int s = 0; s < NUM_STREAMS; s++) pending_exp[s] = pend_count[s] > 0;
    check(aw_pending == pending_exp, $sformatf("aw_pending %h, expected %h", aw_pending, pending_exp
          ));
    check(idle == (outstanding == 0), $sformatf(
          "idle %0d with %0d bursts outstanding", idle, outstanding));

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
        check(m_alloc_class == b.user[`TCB_USER_CLASS_MSB:`TCB_USER_CLASS_LSB], "class");
        check(m_alloc_relaxed == b.user[`TCB_USER_RELAXED], "relaxed bit");
        check(m_alloc_nosnoop == b.user[`TCB_USER_NOSNOOP], "no-snoop bit");
        check(m_alloc_id == b.id, "allocation ID");
        check(m_alloc_atop == `TCB_ATOP_NONE, "atomic opcode on a write");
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
        slot_busy[op.slot] = 1'b1;
        slot_op[op.slot] = op;
        slot_written[op.slot] = '0;
        slot_data[op.slot] = random_line();
        if (op.index == b.ops.size() - 1) pend_count[b.stream]--;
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
        end else begin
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
      if (s_axi_wvalid && w_cur != null && !w_cur.accepted) cov_w_before_aw++;
    end

    // AW acceptance
    if (first_after_reset) begin
      check(aw_fire, "AW not accepted in the first cycle after reset");
      if (aw_fire) cov_first_cycle_aw++;
      first_after_reset = 0;
    end
    if (aw_fire) begin
      b = aw_cur;
      b.accepted = 1'b1;
      b.stream = stream_map[b.id];
      if (b.refused) begin
        err_exp_q.push_back(b);
      end else begin
        foreach (b.ops[k]) exp_op_q.push_back(b.ops[k]);
        pend_count[b.stream]++;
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
    if (s_axi_bvalid && !s_axi_bready) cov_b_stall++;
    if (b_fire) begin
      if (b_exp[s_axi_bid].q.size() == 0) begin
        check(0, $sformatf("B for ID %0d with no burst outstanding", s_axi_bid));
      end else begin
        b = b_exp[s_axi_bid].q.pop_front();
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

    // Refused bursts reported once, in order
    if (m_err_valid) begin
      if (err_exp_q.size() == 0) begin
        check(0, "error report with no refused burst");
      end else begin
        b = err_exp_q.pop_front();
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

    if (aw_fire || w_fire || alloc_fire) last_progress = cycle;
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

  // Offer a free tracker index from registered state
  task automatic drive_tracker();
    int idx = -1;
    int start = $urandom_range(NUM_WT - 1, 0);
    for (int k = 0; k < NUM_WT; k++) begin
      if (!slot_busy[(start+k)%NUM_WT]) begin
        idx = (start + k) % NUM_WT;
        break;
      end
    end
    m_alloc_ready <= (idx >= 0) && chance(p_alloc);
    m_alloc_idx   <= (idx >= 0) ? IDX_W'(idx) : IDX_W'(start);
  endtask

  // Drive the next cycle
  task automatic drive();
    bit [NUM_STREAMS-1:0] space;

    // AW master
    if (aw_cur == null) begin
      if (!finishing && chance(p_aw)) aw_cur = burst_at(aw_index);
      // Hold the throughput run until earlier traffic has drained
      if (aw_cur != null && !throughput_mode && aw_cur.serial >= TOTAL_BURSTS) aw_cur = null;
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
    drive_tracker();
    drive_retire();
  endtask

  // Start a reset in the middle of traffic
  task automatic start_reset(int cycles);
    $display("ingress: cycle %0d, reset for %0d cycles with %0d bursts outstanding", cycle, cycles,
             outstanding);
    rst_n <= 1'b0;
    reset_left = cycles;
    resets_done++;
    clear_model();
    randomize_map();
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
    drive_tracker();
    s_retire_valid <= 1'b0;
    first_after_reset = (aw_cur != null);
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
    drive_aw(null);
    drive_w(null, 0);
    for (int id = 0; id < NUM_IDS; id++) b_exp[id] = new;
    randomize_map();
    clear_model();
    set_phase(PHASE_FAST);
    add_directed();
    reset_left = 4;
    $display("ingress: %0d bursts, %0d directed first, %0d resets in traffic", TOTAL_BURSTS,
             gen_q.size(), 3);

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
      if (!throughput_mode && aw_index < gen_q.size() && gen_q[aw_index].serial >= TOTAL_BURSTS &&
          outstanding == 0) begin
        $display("ingress: cycle %0d, throughput run of %0d single-line bursts", cycle,
                 THROUGHPUT_BURSTS);
        throughput_mode  = 1;
        throughput_start = cycle;
        set_phase(PHASE_FAST);
      end
      if (!throughput_mode && cycle % PHASE_CYCLES == 0)
        set_phase($urandom_range(NUM_PHASES - 1, 0));
      if (resets_done < 3 && bursts_done >= reset_plan[resets_done] && outstanding >= 8 &&
          exp_op_q.size() > 0) begin
        start_reset($urandom_range(4, 1));
        drive_reset_cycle();
        continue;
      end
      if (serial_count >= TOTAL_BURSTS + THROUGHPUT_BURSTS && aw_index >= gen_q.size() && w_index >= gen_q.size() &&
          outstanding == 0 && !finishing) begin
        finishing = 1;
        set_phase(PHASE_FAST);
      end
      if (finishing) begin
        finish_wait++;
        if (finish_wait > 20) break;
      end
      if (cycle - last_progress > WATCHDOG_CYCLES || cycle > MAX_CYCLES) begin
        check(0, $sformatf(
              "watchdog: no progress for %0d cycles, %0d bursts outstanding, %0d line ops unallocated",
              cycle - last_progress,
              outstanding,
              exp_op_q.size()
              ));
        break;
      end
      drive();
    end

    // End of run
    check(idle, "not idle at the end");
    check(exp_op_q.size() == 0 && err_exp_q.size() == 0, "expected traffic left over");
    check(bursts_done >= 2000, $sformatf("only %0d bursts answered", bursts_done));
    check(resets_done == 3, "resets in traffic");
    check(cov_cross_4k > 0, "no 4 KB crossing");
    check(cov_wrap_revisit > 0, "no WRAP revisiting its first line");
    check(cov_narrow > 0 && cov_unaligned > 0 && cov_fixed_multi > 0,
          "narrow, unaligned and FIXED bursts");
    check(cov_refused_atop > 0 && cov_refused_reserved_atop > 0 && cov_refused_other > 0,
          "refused bursts");
    check(cov_table_full > 0, "burst table never full");
    check(cov_slot_queue_full > 0, "slot queue never full");
    check(cov_early_err > 0 && cov_err_retire > 0 && cov_err_b > 0, "failed line ops");
    check(cov_first_cycle_aw == resets_done + 1, "AW in the first cycle after every reset");
    check(cov_alloc_wait > 0 && cov_ring_wait > 0 && cov_b_stall > 0, "backpressure");
    check(cov_w_before_aw > 0, "W presented before its AW");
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
    $display("ingress: throughput over %0d cycles: %0d line ops, %0d W beats, %0d B",
             THROUGHPUT_WINDOW, tp_alloc, tp_beats, tp_b);
    $display("ingress: cases: linked behind a leaving tail %0d, behind a tail that just left %0d",
             cov_link_leaving, cov_link_left);
    $display("ingress: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ingress: %0d checks failed", failed);
    $finish;
  end

endmodule
