// CSR testbench

`include "tcb_defines.vh"

module tb_csr;

  localparam NUM_STREAMS = 64;
  localparam RING_ENTRIES = 512;
  localparam POOL_W = $clog2(RING_ENTRIES);
  localparam SIZE_W = `TCB_RING_SIZE_LOG2_W;
  localparam NUM_IDS = 256;

  // Register offsets, typed in from the register map
  localparam int VERSION = 'h000;
  localparam int CTRL = 'h004;
  localparam int STATUS = 'h008;
  localparam int STREAM_ERR_LO = 'h010;
  localparam int STREAM_ERR_HI = 'h014;
  localparam int ORDERED_LO = 'h018;
  localparam int ORDERED_HI = 'h01C;
  localparam int WINDOW = 'h020;
  localparam int TIMEOUT = 'h024;
  localparam int BACKOFF = 'h028;
  localparam int LOSS_THRESHOLD = 'h02C;
  localparam int CREDIT_RESERVE = 'h030;
  localparam int ERR_TYPE = 'h040;
  localparam int ERR_STREAM = 'h044;
  localparam int ERR_ID = 'h048;
  localparam int ERR_ADDR_LO = 'h04C;
  localparam int ERR_ADDR_HI = 'h050;
  localparam int RESV_WR = 'h060;
  localparam int RESV_RD = 'h064;
  localparam int SLOT_TABLE_LO = 'h070;
  localparam int SLOT_TABLE_HI = 'h074;
  localparam int CNT_BASE = 'h100;
  localparam int NUM_COUNTERS = 9;
  localparam int STREAM_MAP = 'h400;
  localparam int RING_CTX = 'h600;
  localparam int UNMAPPED[6] = '{'h00C, 'h034, 'h054, 'h078, 'h124, 'h7FC};

  localparam int SCALARS[30] = '{
      VERSION,
      CTRL,
      STATUS,
      STREAM_ERR_LO,
      STREAM_ERR_HI,
      ORDERED_LO,
      ORDERED_HI,
      WINDOW,
      TIMEOUT,
      BACKOFF,
      LOSS_THRESHOLD,
      CREDIT_RESERVE,
      ERR_TYPE,
      ERR_STREAM,
      ERR_ID,
      ERR_ADDR_LO,
      ERR_ADDR_HI,
      RESV_WR,
      RESV_RD,
      SLOT_TABLE_LO,
      SLOT_TABLE_HI,
      CNT_BASE + 'h00,
      CNT_BASE + 'h04,
      CNT_BASE + 'h08,
      CNT_BASE + 'h0C,
      CNT_BASE + 'h10,
      CNT_BASE + 'h14,
      CNT_BASE + 'h18,
      CNT_BASE + 'h1C,
      CNT_BASE + 'h20
  };

  // Reset values from the register map; STATUS reads 1 while the bridge is idle
  localparam logic [31:0] RESETS[30] = '{
      32'h0001_0000,
      32'h0,
      32'h1,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'd16,
      32'd4096,
      32'd16,
      32'd8,
      32'd2,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0400_0000,
      32'h0400_0000,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0
  };

  // Writable fields of the read-write registers, from the register map
  localparam int RW_REGS[10] = '{
      CTRL,
      WINDOW,
      TIMEOUT,
      BACKOFF,
      LOSS_THRESHOLD,
      CREDIT_RESERVE,
      RESV_WR,
      RESV_RD,
      SLOT_TABLE_LO,
      SLOT_TABLE_HI
  };
  localparam logic [31:0] RW_FIELDS[10] = '{
      32'h0000_0003,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_00FF,
      32'h0000_00FF,
      32'h0000_000F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hBFBF_BFBF,
      32'hBFBF_BFBF
  };

  logic clk = 0;
  logic rst_n;

  always #5 clk = ~clk;

  // DUT ports
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic m_map_wr_valid;
  logic [5:0] m_map_wr_word;
  logic [31:0] m_map_wr_data;
  logic [3:0] m_map_wr_strb;
  logic [5:0] map_rd_word;
  logic [31:0] map_rd_data;
  logic m_ctx_wr_valid;
  logic [5:0] m_ctx_wr_stream;
  logic [POOL_W-1:0] m_ctx_wr_base;
  logic [SIZE_W-1:0] m_ctx_wr_size_log2;
  logic m_ctx_wr_ignored;
  logic [5:0] ctx_rd_stream;
  logic [POOL_W-1:0] ctx_rd_base;
  logic [SIZE_W-1:0] ctx_rd_size_log2;
  logic drain;
  logic [15:0] window;
  logic [15:0] timeout;
  logic [7:0] backoff;
  logic [3:0] credit_reserve;
  logic [7:0] loss_threshold;
  logic [31:0] resv_wr;
  logic [31:0] resv_rd;
  logic [63:0] slot_table;
  logic [NUM_STREAMS-1:0] stream_err;
  logic irq;
  logic s_err_set_valid;
  logic [5:0] s_err_set_stream;
  logic s_wtrk_err_valid;
  logic [3:0] s_wtrk_err_type;
  logic [5:0] s_wtrk_err_stream;
  logic [7:0] s_wtrk_err_id;
  logic [47:0] s_wtrk_err_addr;
  logic s_rtrk_err_valid;
  logic [3:0] s_rtrk_err_type;
  logic [5:0] s_rtrk_err_stream;
  logic [7:0] s_rtrk_err_id;
  logic [47:0] s_rtrk_err_addr;
  logic s_ing_err_valid;
  logic [5:0] s_ing_err_stream;
  logic [7:0] s_ing_err_id;
  logic [47:0] s_ing_err_addr;
  logic bridge_idle;
  logic [NUM_STREAMS-1:0] ordered_mode;
  logic ev_commit;
  logic ev_writeback;
  logic ev_snoop;
  logic ev_loss;
  logic ev_replay;
  logic [1:0] ev_retry;
  logic ev_timeout;
  logic ev_ordered;

  tcb_csr #(
      .NUM_STREAMS (NUM_STREAMS),
      .RING_ENTRIES(RING_ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(pprot),
      .s_apb_prdata(prdata),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
      .m_map_wr_valid(m_map_wr_valid),
      .m_map_wr_word(m_map_wr_word),
      .m_map_wr_data(m_map_wr_data),
      .m_map_wr_strb(m_map_wr_strb),
      .map_rd_word(map_rd_word),
      .map_rd_data(map_rd_data),
      .m_ctx_wr_valid(m_ctx_wr_valid),
      .m_ctx_wr_stream(m_ctx_wr_stream),
      .m_ctx_wr_base(m_ctx_wr_base),
      .m_ctx_wr_size_log2(m_ctx_wr_size_log2),
      .m_ctx_wr_ignored(m_ctx_wr_ignored),
      .ctx_rd_stream(ctx_rd_stream),
      .ctx_rd_base(ctx_rd_base),
      .ctx_rd_size_log2(ctx_rd_size_log2),
      .drain(drain),
      .window(window),
      .timeout(timeout),
      .backoff(backoff),
      .credit_reserve(credit_reserve),
      .loss_threshold(loss_threshold),
      .resv_wr(resv_wr),
      .resv_rd(resv_rd),
      .slot_table(slot_table),
      .stream_err(stream_err),
      .irq(irq),
      .s_err_set_valid(s_err_set_valid),
      .s_err_set_stream(s_err_set_stream),
      .s_wtrk_err_valid(s_wtrk_err_valid),
      .s_wtrk_err_type(s_wtrk_err_type),
      .s_wtrk_err_stream(s_wtrk_err_stream),
      .s_wtrk_err_id(s_wtrk_err_id),
      .s_wtrk_err_addr(s_wtrk_err_addr),
      .s_rtrk_err_valid(s_rtrk_err_valid),
      .s_rtrk_err_type(s_rtrk_err_type),
      .s_rtrk_err_stream(s_rtrk_err_stream),
      .s_rtrk_err_id(s_rtrk_err_id),
      .s_rtrk_err_addr(s_rtrk_err_addr),
      .s_ing_err_valid(s_ing_err_valid),
      .s_ing_err_stream(s_ing_err_stream),
      .s_ing_err_id(s_ing_err_id),
      .s_ing_err_addr(s_ing_err_addr),
      .bridge_idle(bridge_idle),
      .ordered_mode(ordered_mode),
      .ev_commit(ev_commit),
      .ev_writeback(ev_writeback),
      .ev_snoop(ev_snoop),
      .ev_loss(ev_loss),
      .ev_replay(ev_replay),
      .ev_retry(ev_retry),
      .ev_timeout(ev_timeout),
      .ev_ordered(ev_ordered)
  );

  // Ordering engine stand-in: contexts apply unless the engine is busy
  int sb_base[NUM_STREAMS];
  int sb_log2[NUM_STREAMS];
  bit engine_busy;

  assign m_ctx_wr_ignored = m_ctx_wr_valid && engine_busy;
  assign ctx_rd_base = (ctx_rd_stream < NUM_STREAMS) ? sb_base[ctx_rd_stream] : 0;
  assign ctx_rd_size_log2 = (ctx_rd_stream < NUM_STREAMS) ? sb_log2[ctx_rd_stream] : 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        sb_base[s] <= 8 * s;
        sb_log2[s] <= 3;
      end
    end else if (m_ctx_wr_valid && !engine_busy) begin
      sb_base[m_ctx_wr_stream] <= m_ctx_wr_base;
      sb_log2[m_ctx_wr_stream] <= (m_ctx_wr_size_log2 > 8) ? 8 : m_ctx_wr_size_log2;
    end
  end

  // Stream map stand-in, held as the ingress holds it: the low six bits of each byte lane
  logic [5:0] sb_map[NUM_IDS];

  always_comb begin
    map_rd_data = '0;
    for (int lane = 0; lane < 4; lane++) map_rd_data[8*lane+:6] = sb_map[{map_rd_word, 2'(lane)}];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_IDS; i++) sb_map[i] <= 6'(i % NUM_STREAMS);
    end else if (m_map_wr_valid) begin
      for (int lane = 0; lane < 4; lane++)
      if (m_map_wr_strb[lane]) sb_map[{m_map_wr_word, 2'(lane)}] <= m_map_wr_data[8*lane+:6];
    end
  end

  // Register model
  int m_ctrl;
  int m_window;
  int m_timeout;
  int m_backoff;
  int m_loss_threshold;
  int m_credit_reserve;
  logic [31:0] m_resv_wr;
  logic [31:0] m_resv_rd;
  logic [31:0] m_slot_lo;
  logic [31:0] m_slot_hi;
  logic [63:0] m_stream_err;
  bit m_err_valid;
  int m_err_type;
  int m_err_stream;
  int m_err_id;
  logic [47:0] m_err_addr;
  logic [31:0] m_count[NUM_COUNTERS];
  int m_map[NUM_IDS];
  bit m_push_valid;
  int m_push_stream;
  int m_push_base;
  int m_push_log2;

  // An ignored push reaches the error log and the counter one cycle after its report
  bit m_ctx_late;
  int m_ctx_late_stream;

  // Values computed before the clock edge, applied after it
  bit n_push_valid;
  int n_push_stream;
  int n_push_base;
  int n_push_log2;

  // Background activity
  bit ev_on;
  bit err_on;
  int passed;
  int failed;
  int cycle;
  int reads;
  int writes;
  int errors_logged;
  logic [31:0] last_read;
  bit last_ready;
  logic [31:0] last_prdata;
  int waited_reads;
  int map_writes;
  int map_reads;
  int reset_reads;
  int reset_writes;

  // Counter events as driven, kept apart from the model
  logic [31:0] tally[NUM_COUNTERS];
  logic [31:0] count_base[NUM_COUNTERS];
  logic [31:0] count_read[NUM_COUNTERS];

  // Read data register model. A read loads it in its one wait state. An access
  // that overlapped reset is not performed, PREADY is high in the first cycle
  // after reset, and PRDATA reads zero until the first read completes.
  bit m_read_wait;
  bit m_after_reset;
  logic [31:0] m_read_data;

  // Compile the coin once rather than at every draw
  function automatic bit coin(int permille);  /*verilator no_inline_task*/
    return $urandom_range(999, 0) < permille;
  endfunction

  bit stop_on_fail = $test$plusargs("stop_on_fail");

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("csr: FAIL cycle %0d: %s", cycle, what);
      if (stop_on_fail) $fatal(1, "csr: stopped at the first failed check");
    end
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] ctx_word(int s);
    return (sb_log2[s] << 16) | sb_base[s];
  endfunction

  function automatic bit in_stream_map(int a);
    return a >= STREAM_MAP && a < STREAM_MAP + 'h100;
  endfunction

  function automatic bit in_ring_ctx(int a);
    return a >= RING_CTX && a < RING_CTX + 4 * NUM_STREAMS;
  endfunction

  function automatic void model_reset();
    m_ctrl = 0;
    m_window = 16;
    m_timeout = 4096;
    m_backoff = 16;
    m_loss_threshold = 8;
    m_credit_reserve = 2;
    m_resv_wr = 32'h0400_0000;
    m_resv_rd = 32'h0400_0000;
    m_slot_lo = 0;
    m_slot_hi = 0;
    m_stream_err = 0;
    m_err_valid = 0;
    m_err_type = 0;
    m_err_stream = 0;
    m_err_id = 0;
    m_err_addr = 0;
    for (int c = 0; c < NUM_COUNTERS; c++) m_count[c] = 0;
    for (int i = 0; i < NUM_IDS; i++) m_map[i] = i % 64;
    m_push_valid = 0;
    m_ctx_late   = 0;
    m_read_data  = 0;
  endfunction

  // Expected read data of an address, from the model and current inputs
  function automatic logic [31:0] expect_read(logic [11:0] addr);
    int word;
    word = {addr[11:2], 2'b00};
    if (word >= STREAM_MAP && word < STREAM_MAP + 'h100) begin
      int id;
      id = (word - STREAM_MAP);
      return {8'(m_map[id+3]), 8'(m_map[id+2]), 8'(m_map[id+1]), 8'(m_map[id])};
    end
    if (word >= RING_CTX && word < RING_CTX + 4 * NUM_STREAMS)
      return ctx_word((word - RING_CTX) / 4);
    if (word >= CNT_BASE && word < CNT_BASE + 4 * NUM_COUNTERS) return m_count[(word-CNT_BASE)/4];
    case (word)
      VERSION: return 32'h0001_0000;
      CTRL: return m_ctrl;
      STATUS: return {31'b0, bridge_idle};
      STREAM_ERR_LO: return m_stream_err[31:0];
      STREAM_ERR_HI: return m_stream_err[63:32];
      ORDERED_LO: return ordered_mode[31:0];
      ORDERED_HI: return ordered_mode[63:32];
      WINDOW: return m_window;
      TIMEOUT: return m_timeout;
      BACKOFF: return m_backoff;
      LOSS_THRESHOLD: return m_loss_threshold;
      CREDIT_RESERVE: return m_credit_reserve;
      ERR_TYPE: return {m_err_valid, 27'b0, 4'(m_err_type)};
      ERR_STREAM: return m_err_stream;
      ERR_ID: return m_err_id;
      ERR_ADDR_LO: return m_err_addr[31:0];
      ERR_ADDR_HI: return {16'b0, m_err_addr[47:32]};
      RESV_WR: return m_resv_wr;
      RESV_RD: return m_resv_rd;
      SLOT_TABLE_LO: return m_slot_lo;
      SLOT_TABLE_HI: return m_slot_hi;
      default: return 0;
    endcase
  endfunction

  function automatic int merge_field(int current, logic [31:0] bm, int field_mask);
    return ((current & ~bm) | (pwdata & bm)) & field_mask;
  endfunction

  // Model of one clock edge; inputs are the values driven in the cycle
  function automatic void model_edge(bit wr, logic [11:0] addr, logic [31:0] data,
                                     logic [3:0] strb);
    logic [31:0] bm;
    bit clear_log;
    int word;
    int reports;
    logic [63:0] err_clear;
    bm = strobe_mask(strb);
    word = {addr[11:2], 2'b00};
    clear_log = 0;
    err_clear = 0;

    if (wr) begin
      writes++;
      case (word)
        CTRL: m_ctrl = merge_field(m_ctrl, bm, 'h3);
        WINDOW: m_window = merge_field(m_window, bm, 'hFFFF);
        TIMEOUT: m_timeout = merge_field(m_timeout, bm, 'hFFFF);
        BACKOFF: m_backoff = merge_field(m_backoff, bm, 'hFF);
        LOSS_THRESHOLD: m_loss_threshold = merge_field(m_loss_threshold, bm, 'hFF);
        CREDIT_RESERVE: m_credit_reserve = merge_field(m_credit_reserve, bm, 'hF);
        RESV_WR: m_resv_wr = (m_resv_wr & ~bm) | (data & bm);
        RESV_RD: m_resv_rd = (m_resv_rd & ~bm) | (data & bm);
        SLOT_TABLE_LO: m_slot_lo = ((m_slot_lo & ~bm) | (data & bm)) & 32'hBFBF_BFBF;
        SLOT_TABLE_HI: m_slot_hi = ((m_slot_hi & ~bm) | (data & bm)) & 32'hBFBF_BFBF;
        STREAM_ERR_LO: err_clear[31:0] = data & bm;
        STREAM_ERR_HI: err_clear[63:32] = data & bm;
        ERR_TYPE: clear_log = strb[3] && data[31];
        default: begin
          if (word >= STREAM_MAP && word < STREAM_MAP + 'h100) begin
            for (int lane = 0; lane < 4; lane++)
            if (strb[lane]) m_map[word-STREAM_MAP+lane] = (data >> (8 * lane)) & 'h3F;
          end
        end
      endcase
    end

    // Stream errors: the clear, then the set
    m_stream_err = m_stream_err & ~err_clear;
    if (s_err_set_valid) m_stream_err[s_err_set_stream] = 1;

    // Error log: clear first, then the first report by priority (write trackers, read
    // trackers, ingress, ring context of the cycle before)
    if (clear_log) begin
      m_err_valid = 0;
      m_err_type = 0;
      m_err_stream = 0;
      m_err_id = 0;
      m_err_addr = 0;
    end
    if (!m_err_valid) begin
      if (s_wtrk_err_valid) begin
        m_err_valid = 1;
        m_err_type = s_wtrk_err_type;
        m_err_stream = s_wtrk_err_stream;
        m_err_id = s_wtrk_err_id;
        m_err_addr = s_wtrk_err_addr;
        errors_logged++;
      end else if (s_rtrk_err_valid) begin
        m_err_valid = 1;
        m_err_type = s_rtrk_err_type;
        m_err_stream = s_rtrk_err_stream;
        m_err_id = s_rtrk_err_id;
        m_err_addr = s_rtrk_err_addr;
        errors_logged++;
      end else if (s_ing_err_valid) begin
        m_err_valid = 1;
        m_err_type = 4;
        m_err_stream = s_ing_err_stream;
        m_err_id = s_ing_err_id;
        m_err_addr = s_ing_err_addr;
        errors_logged++;
      end else if (m_ctx_late) begin
        m_err_valid = 1;
        m_err_type = 5;
        m_err_stream = m_ctx_late_stream;
        m_err_id = 0;
        m_err_addr = 0;
        errors_logged++;
      end
    end

    // Counters wrap at 32 bits
    reports = s_wtrk_err_valid + s_rtrk_err_valid + s_ing_err_valid + m_ctx_late;
    m_count[0] += ev_commit;
    m_count[1] += ev_writeback;
    m_count[2] += ev_snoop;
    m_count[3] += ev_loss;
    m_count[4] += ev_replay;
    m_count[5] += ev_retry;
    m_count[6] += ev_timeout;
    m_count[7] += reports;
    m_count[8] += ev_ordered;

    m_ctx_late = m_push_valid && engine_busy;
    m_ctx_late_stream = m_push_stream;

    m_push_valid = n_push_valid;
    m_push_stream = n_push_stream;
    m_push_base = n_push_base;
    m_push_log2 = n_push_log2;
  endfunction

  // Random background inputs; directed tests drive them by hand
  function automatic void drive_background();
    if (ev_on) begin
      ev_commit = coin(400);
      ev_writeback = coin(300);
      ev_snoop = coin(200);
      ev_loss = coin(50);
      ev_replay = coin(50);
      ev_retry = $urandom_range(2, 0);
      ev_timeout = coin(20);
      ev_ordered = coin(30);
      if (coin(50)) bridge_idle = !bridge_idle;
      if (coin(20)) ordered_mode = {$urandom, $urandom};
    end
    if (err_on) begin
      s_err_set_valid = coin(30);
      s_err_set_stream = $urandom;
      s_wtrk_err_valid = coin(20);
      s_wtrk_err_type = $urandom_range(3, 1);
      s_wtrk_err_stream = $urandom;
      s_wtrk_err_id = $urandom;
      s_wtrk_err_addr = {$urandom, $urandom};
      s_rtrk_err_valid = coin(20);
      s_rtrk_err_type = $urandom_range(3, 1);
      s_rtrk_err_stream = $urandom;
      s_rtrk_err_id = $urandom;
      s_rtrk_err_addr = {$urandom, $urandom};
      s_ing_err_valid = coin(20);
      s_ing_err_stream = $urandom;
      s_ing_err_id = $urandom;
      s_ing_err_addr = {$urandom, $urandom};
    end
  endfunction

  // Add the events applied at this edge to the tally
  function automatic void tally_events();
    tally[0] += ev_commit;
    tally[1] += ev_writeback;
    tally[2] += ev_snoop;
    tally[3] += ev_loss;
    tally[4] += ev_replay;
    tally[5] += ev_retry;
    tally[6] += ev_timeout;
    tally[7] += s_wtrk_err_valid + s_rtrk_err_valid + s_ing_err_valid + (m_push_valid && engine_busy);
    tally[8] += ev_ordered;
  endfunction

  // Raise every counter event and error report for one cycle
  function automatic void every_event();
    ev_commit = 1;
    ev_writeback = 1;
    ev_snoop = 1;
    ev_loss = 1;
    ev_replay = 1;
    ev_retry = 2;
    ev_timeout = 1;
    ev_ordered = 1;
    s_wtrk_err_valid = 1;
    s_rtrk_err_valid = 1;
    s_ing_err_valid = 1;
  endfunction

  function automatic void quiet_inputs();
    ev_commit = 0;
    ev_writeback = 0;
    ev_snoop = 0;
    ev_loss = 0;
    ev_replay = 0;
    ev_retry = 0;
    ev_timeout = 0;
    ev_ordered = 0;
    s_err_set_valid = 0;
    s_wtrk_err_valid = 0;
    s_rtrk_err_valid = 0;
    s_ing_err_valid = 0;
  endfunction

  // Cycle state carried from the sampling to the clock edge
  bit n_read_wait;
  bit n_read_load;
  logic [31:0] n_read_data;
  bit n_wr;
  logic [11:0] n_addr;
  logic [31:0] n_data;
  logic [3:0] n_strb;

  // Check the outputs of this cycle and capture the access for the model
  function automatic void cycle_sample();
    check(pready == (rst_n && !m_read_wait), $sformatf(
          "pready=%0d in reset state %0d, read wait %0d", pready, rst_n, m_read_wait));
    last_ready  = pready;
    last_prdata = prdata;
    check(pslverr == 0, "pslverr raised");
    if (rst_n) begin
      check(prdata == m_read_data, $sformatf("prdata 0x%08x, model 0x%08x", prdata, m_read_data));
      check(m_ctx_wr_ignored == (m_push_valid && engine_busy), "ignored pulse differs");
    end

    n_wr = rst_n && psel && penable && pwrite && !m_after_reset;
    n_addr = paddr;
    n_data = pwdata;
    n_strb = pstrb;
    n_push_valid = 0;
    n_read_load = 0;
    if (rst_n && psel && penable) begin
      if (pwrite && m_after_reset) begin
        reset_writes++;
      end else if (!pwrite && m_read_wait) begin
        n_read_load = 1;
        n_read_data = expect_read(paddr);
        waited_reads++;
      end else if (!pwrite) begin
        reads++;
        if (m_after_reset) reset_reads++;
        last_read = prdata;
        check(prdata == m_read_data, $sformatf(
              "read 0x%03x = 0x%08x, expected 0x%08x", paddr, prdata, m_read_data));
      end else if (in_ring_ctx(paddr) && n_strb != 0) begin
        logic [31:0] merged;
        int s;
        s = paddr[7:2];
        merged = (ctx_word(s) & ~strobe_mask(n_strb)) | (pwdata & strobe_mask(n_strb));
        n_push_valid = 1;
        n_push_stream = s;
        n_push_base = merged[8:0];
        n_push_log2 = merged[19:16];
      end
    end

    n_read_wait = rst_n && psel && !penable && !pwrite;

    // Stream map port: the write of an access phase as it happens, and the word of a read
    if (rst_n) begin
      check(m_map_wr_valid == (n_wr && in_stream_map(paddr)), $sformatf(
            "map write valid %0d in an access to 0x%03x, write %0d", m_map_wr_valid, paddr, n_wr));
      if (m_map_wr_valid) begin
        map_writes++;
        check(m_map_wr_word == paddr[7:2] && m_map_wr_data == pwdata && m_map_wr_strb == pstrb,
              $sformatf(
              "map write word %0d data 0x%08x strobes %b, expected %0d 0x%08x %b",
              m_map_wr_word,
              m_map_wr_data,
              m_map_wr_strb,
              paddr[7:2],
              pwdata,
              pstrb
              ));
      end
      if (n_read_load && in_stream_map(paddr)) begin
        map_reads++;
        check(map_rd_word == paddr[7:2], $sformatf(
              "map read word %0d for 0x%03x", map_rd_word, paddr));
      end
    end
  endfunction

  // Update the model at the rising edge
  function automatic void cycle_edge();
    m_read_wait   = n_read_wait;
    m_after_reset = !rst_n;
    if (n_read_load) m_read_data = n_read_data;
    if (!rst_n) begin
      model_reset();
    end else begin
      tally_events();
      model_edge(n_wr, n_addr, n_data, n_strb);
    end
    cycle++;
  endfunction

  // Check the registered outputs after the edge
  function automatic void cycle_check();
    check(
        drain == m_ctrl[0] && window == m_window && timeout == m_timeout &&
              backoff == m_backoff && credit_reserve == m_credit_reserve &&
              loss_threshold == m_loss_threshold,
        "control outputs differ from the model");
    check(resv_wr == m_resv_wr && resv_rd == m_resv_rd && slot_table == {m_slot_hi, m_slot_lo},
          $sformatf(
          "QoS outputs %08x %08x %016x, expected %08x %08x %08x%08x",
          resv_wr,
          resv_rd,
          slot_table,
          m_resv_wr,
          m_resv_rd,
          m_slot_hi,
          m_slot_lo
          ));
    check(stream_err == m_stream_err, $sformatf(
          "stream_err %016x, expected %016x", stream_err, m_stream_err));
    check(irq == (m_err_valid && m_ctrl[1]), $sformatf("irq=%0d", irq));
    check(m_ctx_wr_valid == m_push_valid, $sformatf(
          "m_ctx_wr_valid=%0d, expected %0d", m_ctx_wr_valid, m_push_valid));
    if (m_push_valid)
      check(
          m_ctx_wr_stream == m_push_stream && m_ctx_wr_base == m_push_base &&
                m_ctx_wr_size_log2 == m_push_log2,
          $sformatf(
          "push %0d/%0d/%0d, expected %0d/%0d/%0d",
          m_ctx_wr_stream,
          m_ctx_wr_base,
          m_ctx_wr_size_log2,
          m_push_stream,
          m_push_base,
          m_push_log2
          ));
  endfunction

  // Run the work of every cycle from two processes beside the stimulus, which only waits
  // in step. Verilator copies a task into every call, and step is called from several
  // hundred places. At each falling edge the registered outputs must be checked before
  // the stimulus resumes, and the inputs drawn after it has drawn its own, so that a seed
  // keeps its random sequence. The processes waiting on an edge are resumed in the order
  // in which they began to wait, and the initial processes start in source order, so the
  // check process must stay above the stimulus and the cycle process below it. Both stop
  // the run if the order ever changes.
  int released_cycle = -1;
  int closed_cycle = -1;

  // Check the registered outputs at the falling edge, before the stimulus resumes
  initial begin
    forever begin
      @(negedge clk);
      cycle_check();
      closed_cycle = cycle;
    end
  end

  // One clock cycle, run by the cycle and check processes
  task automatic step();
    released_cycle = cycle;
    @(negedge clk);
    if (closed_cycle != cycle) $fatal(1, "csr: cycle %0d not checked before the stimulus", cycle);
  endtask

  // APB transfer: setup, access, then an optional idle cycle. Its cycles share one
  // step call, and apb_more sets up each next one.
  int apb_cycles;

  function automatic bit apb_more();
    apb_cycles++;

    // Stop after the idle cycle
    if (!psel) return 0;

    // Raise PENABLE, then wait for PREADY through at most two wait states
    if (apb_cycles == 1) begin
      penable = 1;
      return 1;
    end
    if (!last_ready && apb_cycles < 4) return 1;

    // End the transfer, and add an idle cycle half the time
    psel = 0;
    penable = 0;
    paddr = $urandom;
    pwdata = $urandom;
    pwrite = $urandom;
    return coin(500);
  endfunction

  task automatic apb(input bit wr, input int addr, input logic [31:0] data = 0,
                     input logic [3:0] strb = 4'hF);
    psel = 1;
    penable = 0;
    pwrite = wr;
    paddr = addr[11:0];
    pwdata = wr ? data : $urandom;
    pstrb = wr ? strb : 4'h0;
    pprot = $urandom;
    apb_cycles = 0;
    do step(); while (apb_more());
  endtask

  // Set up a full-word write to a ring context
  task automatic ctx_write_setup(input int s, input logic [31:0] data);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = 12'(RING_CTX + 4 * s);
    pwdata = data;
    pstrb = 4'hF;
    step();
  endtask

  // Read the counters as the base of a tally; inputs must be quiet
  task automatic start_tally();
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      apb(0, CNT_BASE + 4 * c);
      count_base[c] = last_read;
      tally[c] = 0;
    end
  endtask

  // Every counter must have moved by exactly the events driven since the base
  task automatic check_tally(string when);
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      apb(0, CNT_BASE + 4 * c);
      count_read[c] = last_read;
      check(last_read == count_base[c] + tally[c], $sformatf(
            "counter %0d reads 0x%08x %s, expected 0x%08x plus %0d events",
            c,
            last_read,
            when,
            count_base[c],
            tally[c]
            ));
    end
  endtask

  task automatic read_all_mapped();
    foreach (SCALARS[k]) apb(0, SCALARS[k]);
    for (int w = 0; w < 64; w++) apb(0, STREAM_MAP + 4 * w);
    for (int s = 0; s < NUM_STREAMS; s++) apb(0, RING_CTX + 4 * s);
  endtask

  task automatic do_reset(int cycles);
    rst_n = 0;
    repeat (cycles) step();
    rst_n = 1;
  endtask

  // Access with reset asserted in its setup or its access phase. The access
  // phase is held into the first cycle after reset, where it must complete.
  task automatic reset_access(input bit wr, input int addr, input logic [31:0] data,
                              input bit in_access, input int cycles);
    psel = 1;
    penable = 0;
    pwrite = wr;
    paddr = addr[11:0];
    pwdata = wr ? data : $urandom;
    pstrb = wr ? 4'hF : 4'h0;
    if (in_access) begin
      step();
      penable = 1;
      do_reset(cycles);
    end else begin
      do_reset(cycles);
      penable = 1;
    end
    step();
    check(last_ready && last_prdata == 0, $sformatf(
          "%s of 0x%03x across reset: ready %0d, prdata 0x%08x in the first cycle after reset",
          wr ? "write" : "read",
          addr,
          last_ready,
          last_prdata
          ));
    psel = 0;
    penable = 0;
    paddr = $urandom;
    pwdata = $urandom;
    step();
  endtask

  // Words with a write effect: read-write, write-1-to-clear and pushes
  function automatic bit writable(int a);
    if (a >= STREAM_MAP && a < STREAM_MAP + 'h100) return 1;
    if (a >= RING_CTX && a < RING_CTX + 4 * NUM_STREAMS) return 1;
    case (a)
      CTRL, WINDOW, TIMEOUT, BACKOFF, LOSS_THRESHOLD, CREDIT_RESERVE, RESV_WR, RESV_RD,
      SLOT_TABLE_LO, SLOT_TABLE_HI, STREAM_ERR_LO, STREAM_ERR_HI, ERR_TYPE:
      return 1;
      default: return 0;
    endcase
  endfunction

  function automatic int random_address();
    int pick;
    pick = $urandom_range(9, 0);
    if (pick < 5) return SCALARS[$urandom_range(29, 0)];
    if (pick < 7) return STREAM_MAP + 4 * $urandom_range(63, 0);
    if (pick < 9) return RING_CTX + 4 * $urandom_range(NUM_STREAMS - 1, 0);
    return 4 * $urandom_range(1023, 0);
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    reads = 0;
    waited_reads = 0;
    map_writes = 0;
    map_reads = 0;
    reset_reads = 0;
    reset_writes = 0;
    m_read_wait = 0;
    m_after_reset = 0;
    writes = 0;
    errors_logged = 0;
    ev_on = 0;
    err_on = 0;
    engine_busy = 0;
    bridge_idle = 1;
    ordered_mode = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    quiet_inputs();
    model_reset();

    // Access in the first cycle after reset
    $display("csr: reset and first access");
    do_reset(3);
    apb(0, WINDOW);
    do_reset(2);
    apb(1, TIMEOUT, 32'h0000_1234);
    apb(0, TIMEOUT);

    // Reset values of every register, and unmapped words
    $display("csr: reset values");
    do_reset(1);
    read_all_mapped();
    for (int w = 0; w < 1024; w++) apb(0, 4 * w);

    // Reset values against the register map
    foreach (SCALARS[k]) begin
      apb(0, SCALARS[k]);
      check(last_read == RESETS[k], $sformatf(
            "reset value of 0x%03x is 0x%08x, expected 0x%08x", SCALARS[k], last_read, RESETS[k]));
    end
    for (int w = 0; w < 64; w++) begin
      apb(0, STREAM_MAP + 4 * w);
      check(
          last_read == {2'b0, 6'(4 * w + 3), 2'b0, 6'(4 * w + 2), 2'b0, 6'(4 * w + 1), 2'b0, 6'(4 * w)},
          $sformatf("stream map word %0d resets to 0x%08x", w, last_read));
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      apb(0, RING_CTX + 4 * s);
      check(last_read == 32'h0003_0000 + 8 * s, $sformatf(
            "ring context %0d resets to 0x%08x", s, last_read));
    end

    // Every field of the read-write registers: ones, then zeros, then the reset value
    $display("csr: read-write fields");
    foreach (RW_REGS[k]) begin
      logic [31:0] reset_value;
      apb(0, RW_REGS[k]);
      reset_value = last_read;
      apb(1, RW_REGS[k], 32'hFFFF_FFFF, 4'hF);
      apb(0, RW_REGS[k]);
      check(last_read == RW_FIELDS[k], $sformatf(
            "0x%03x with every bit written reads 0x%08x, expected 0x%08x",
            RW_REGS[k],
            last_read,
            RW_FIELDS[k]
            ));
      apb(1, RW_REGS[k], 32'h0, 4'hF);
      apb(0, RW_REGS[k]);
      check(last_read == 0, $sformatf(
            "0x%03x with zeros written reads 0x%08x", RW_REGS[k], last_read));
      apb(1, RW_REGS[k], reset_value, 4'hF);
    end

    // A read-only register and an unmapped word keep their documented values
    $display("csr: read-only field and unmapped word");
    foreach (SCALARS[k]) begin
      if (!writable(SCALARS[k])) begin
        apb(1, SCALARS[k], 32'hFFFF_FFFF, 4'hF);
        apb(0, SCALARS[k]);
        check(last_read == RESETS[k], $sformatf(
              "read-only 0x%03x changed to 0x%08x by a write", SCALARS[k], last_read));
      end
    end
    apb(1, ERR_TYPE, 32'h7FFF_FFFF, 4'hF);
    apb(0, ERR_TYPE);
    check(last_read == 0, $sformatf("ERR_TYPE type field written, reads 0x%08x", last_read));
    foreach (UNMAPPED[k]) begin
      apb(1, UNMAPPED[k], 32'hFFFF_FFFF, 4'hF);
      apb(0, UNMAPPED[k]);
      check(last_read == 0 && pslverr == 0, $sformatf(
            "unmapped 0x%03x reads 0x%08x after a write", UNMAPPED[k], last_read));
    end

    // Writes to read-only and unmapped words change nothing
    $display("csr: read-only and unmapped writes");
    for (int w = 0; w < 1024; w++) if (!writable(4 * w)) apb(1, 4 * w, $urandom, $urandom);
    read_all_mapped();

    // Read, write and byte strobes
    $display("csr: read and write with strobes");
    foreach (SCALARS[k]) begin
      apb(1, SCALARS[k], $urandom, $urandom);
      apb(0, SCALARS[k]);
    end
    for (int w = 0; w < 64; w++) begin
      apb(1, STREAM_MAP + 4 * w, $urandom, $urandom);
      apb(0, STREAM_MAP + 4 * w);
    end

    // Stream error bits: set, write 1 to clear, set wins over clear
    $display("csr: stream error bits");
    for (int s = 0; s < NUM_STREAMS; s += 3) begin
      s_err_set_valid  = 1;
      s_err_set_stream = s;
      step();
    end
    s_err_set_valid = 0;
    apb(0, STREAM_ERR_LO);
    apb(0, STREAM_ERR_HI);
    apb(1, STREAM_ERR_LO, 32'h0000_FFFF, 4'b0011);
    apb(1, STREAM_ERR_HI, 32'hFFFF_FFFF, 4'b1000);
    apb(0, STREAM_ERR_LO);
    apb(0, STREAM_ERR_HI);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = STREAM_ERR_LO;
    pwdata = 32'hFFFF_FFFF;
    pstrb = 4'hF;
    step();
    penable = 1;
    s_err_set_valid = 1;
    s_err_set_stream = 5;
    step();
    psel = 0;
    penable = 0;
    s_err_set_valid = 0;
    apb(0, STREAM_ERR_LO);
    check(m_stream_err[5] == 1, "stream error set lost to a same-cycle clear");

    // Error log: first wins, priority, clear, irq
    $display("csr: error log and irq");
    apb(1, CTRL, 32'h0, 4'hF);
    s_wtrk_err_valid = 1;
    s_wtrk_err_type = 2;
    s_wtrk_err_stream = 7;
    s_wtrk_err_id = 8'hA5;
    s_wtrk_err_addr = 48'h1234_5678_9AC0;
    step();
    s_wtrk_err_valid = 0;
    s_ing_err_valid = 1;
    s_ing_err_stream = 9;
    s_ing_err_id = 8'h11;
    s_ing_err_addr = 48'hFFFF_0000_0040;
    step();
    s_ing_err_valid = 0;
    for (int a = ERR_TYPE; a <= ERR_ADDR_HI; a += 4) apb(0, a);
    check(m_err_type == 2 && m_err_stream == 7, "first error was not kept");
    check(irq == 0, "irq without IRQ_EN");
    apb(1, CTRL, 32'h2, 4'h1);
    check(irq == 1, "irq missing with IRQ_EN");
    apb(1, ERR_TYPE, 32'h8000_0000, 4'h7);
    check(m_err_valid == 1, "log cleared without the byte-3 strobe");
    apb(1, ERR_TYPE, 32'h8000_0000, 4'h8);
    check(irq == 0 && m_err_valid == 0, "log not cleared");
    for (int a = ERR_TYPE; a <= ERR_ADDR_HI; a += 4) apb(0, a);

    // Two tracker reports in one cycle: both counted, the write trackers' report logged
    begin
      logic [31:0] count_before;
      apb(0, CNT_BASE + 'h1C);
      count_before = last_read;
      s_wtrk_err_valid = 1;
      s_wtrk_err_type = 3;
      s_wtrk_err_stream = 12;
      s_wtrk_err_id = 8'h3C;
      s_wtrk_err_addr = 48'h0000_2222_4440;
      s_rtrk_err_valid = 1;
      s_rtrk_err_type = 1;
      s_rtrk_err_stream = 40;
      s_rtrk_err_id = 8'hC3;
      s_rtrk_err_addr = 48'h0000_8888_0080;
      step();
      quiet_inputs();
      apb(0, CNT_BASE + 'h1C);
      check(last_read == count_before + 2, $sformatf(
            "two tracker reports in one cycle counted %0d", last_read - count_before));
      apb(0, ERR_TYPE);
      check(last_read == 32'h8000_0003, $sformatf(
            "ERR_TYPE 0x%08x after two tracker reports, expected the write trackers' type 3",
            last_read
            ));
      apb(0, ERR_STREAM);
      check(last_read == 12, $sformatf("ERR_STREAM %0d, expected 12", last_read));
      apb(0, ERR_ID);
      check(last_read == 'h3C, $sformatf("ERR_ID 0x%02x, expected 0x3C", last_read));
      apb(0, ERR_ADDR_LO);
      check(last_read == 32'h2222_4440, $sformatf("ERR_ADDR_LO 0x%08x", last_read));
      apb(1, ERR_TYPE, 32'h8000_0000, 4'h8);

      // A read tracker report alone, and ahead of ingress in one cycle
      s_rtrk_err_valid = 1;
      s_ing_err_valid = 1;
      s_ing_err_stream = 2;
      s_ing_err_id = 8'h02;
      s_ing_err_addr = 48'h0000_0000_1000;
      step();
      quiet_inputs();
      apb(0, CNT_BASE + 'h1C);
      check(last_read == count_before + 4, $sformatf(
            "a read tracker report and an ingress report counted %0d", last_read - count_before - 2
            ));
      apb(0, ERR_TYPE);
      check(last_read == 32'h8000_0001, $sformatf(
            "ERR_TYPE 0x%08x, expected the read trackers' type 1 ahead of ingress", last_read));
      apb(0, ERR_STREAM);
      check(last_read == 40, $sformatf("ERR_STREAM %0d, expected 40", last_read));
      apb(0, ERR_ID);
      check(last_read == 'hC3, $sformatf("ERR_ID 0x%02x, expected 0xC3", last_read));
      apb(0, ERR_ADDR_LO);
      check(last_read == 32'h8888_0080, $sformatf("ERR_ADDR_LO 0x%08x", last_read));
      apb(1, ERR_TYPE, 32'h8000_0000, 4'h8);
    end

    // Four reports at the log in one cycle: both trackers, then ingress, then the context
    // ignored in the cycle before
    engine_busy = 1;
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = RING_CTX + 4 * 3;
    pwdata = 32'h0001_0010;
    pstrb = 4'hF;
    step();
    penable = 1;
    step();
    psel = 0;
    penable = 0;
    step();
    s_wtrk_err_valid = 1;
    s_rtrk_err_valid = 1;
    s_ing_err_valid  = 1;
    step();
    check(m_count[7] == 10, $sformatf("four reports in one cycle, error count %0d", m_count[7]));
    engine_busy = 0;
    quiet_inputs();
    apb(0, ERR_TYPE);
    apb(0, ERR_STREAM);
    apb(0, CNT_BASE + 'h1C);
    apb(1, ERR_TYPE, 32'h8000_0000, 4'h8);

    // A report in the clearing cycle opens a new log
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = ERR_TYPE;
    pwdata = 32'h8000_0000;
    pstrb = 4'hF;
    step();
    penable = 1;
    s_ing_err_valid = 1;
    s_ing_err_stream = 33;
    step();
    psel = 0;
    penable = 0;
    quiet_inputs();
    apb(0, ERR_TYPE);
    apb(0, ERR_STREAM);
    check(m_err_valid && m_err_type == 4 && m_err_stream == 33,
          "report in the clearing cycle lost");
    apb(1, ERR_TYPE, 32'h8000_0000, 4'h8);

    // Ring contexts: push, read-back, strobes, ignored while busy
    $display("csr: ring contexts");
    for (int s = 0; s < NUM_STREAMS; s++) begin
      apb(1, RING_CTX + 4 * s, ($urandom_range(15, 0) << 16) | $urandom_range(511, 0), 4'hF);
      apb(0, RING_CTX + 4 * s);
    end
    apb(1, RING_CTX + 4 * 10, 32'h0005_0000, 4'b0100);
    apb(0, RING_CTX + 4 * 10);
    apb(1, RING_CTX + 4 * 11, 32'h000F_01FF, 4'b0011);
    apb(0, RING_CTX + 4 * 11);
    apb(1, RING_CTX + 4 * 12, 32'h000F_01FF, 4'b0000);
    engine_busy = 1;
    apb(1, RING_CTX + 4 * 20, 32'h0002_0100, 4'hF);
    step();
    engine_busy = 0;
    apb(0, RING_CTX + 4 * 20);
    for (int a = ERR_TYPE; a <= ERR_ADDR_HI; a += 4) apb(0, a);
    check(m_err_valid && m_err_type == 5 && m_err_stream == 20, "ignored context write not logged");
    apb(0, CNT_BASE + 'h1C);

    // Ignored context writes reach the log and the counter one cycle after the report
    $display("csr: ignored context write one cycle late");
    begin
      logic [31:0] count_before;

      // Alone: VALID, irq and CNT_ERRORS change in the third cycle after the access
      apb(1, CTRL, 32'h2, 4'h1);
      apb(1, ERR_TYPE, 32'h8000_0000, 4'h8);
      apb(0, CNT_BASE + 'h1C);
      count_before = last_read;
      engine_busy  = 1;
      ctx_write_setup(17, 32'h0001_0044);
      penable = 1;
      step();
      check(m_ctx_wr_valid && m_ctx_wr_ignored, "context push not ignored while busy");
      pwrite  = 0;
      paddr   = CNT_BASE + 'h1C;
      penable = 0;
      step();
      check(irq == 0, "irq rose in the second cycle after the ignored context write's access");
      penable = 1;
      step();
      check(irq == 1, "irq low in the third cycle after the ignored context write's access");
      step();
      check(last_read == count_before, $sformatf(
            "CNT_ERRORS read in the cycle after the ignored report moved by %0d",
            last_read - count_before
            ));
      psel = 0;
      penable = 0;
      engine_busy = 0;
      step();
      apb(0, CNT_BASE + 'h1C);
      check(last_read == count_before + 1, $sformatf(
            "ignored context write counted %0d times", last_read - count_before));
      apb(0, ERR_TYPE);
      check(last_read == 32'h8000_0005, $sformatf(
            "ERR_TYPE 0x%08x after an ignored context write", last_read));
      apb(0, ERR_STREAM);
      check(last_read == 17, $sformatf("ERR_STREAM %0d, expected 17", last_read));
      apb(0, ERR_ID);
      check(last_read == 0, $sformatf("ERR_ID 0x%02x for an ignored context write", last_read));
      apb(0, ERR_ADDR_LO);
      check(last_read == 0, $sformatf("ERR_ADDR_LO 0x%08x, expected 0", last_read));
      apb(1, ERR_TYPE, 32'h8000_0000, 4'h8);

      // A write tracker report in the cycle after the push meets it at the log and wins
      apb(0, CNT_BASE + 'h1C);
      count_before = last_read;
      engine_busy  = 1;
      ctx_write_setup(18, 32'h0002_0050);
      penable = 1;
      step();
      pwrite  = 0;
      paddr   = CNT_BASE + 'h1C;
      penable = 0;
      step();
      engine_busy = 0;
      penable = 1;
      s_wtrk_err_valid = 1;
      s_wtrk_err_type = 1;
      s_wtrk_err_stream = 44;
      s_wtrk_err_id = 8'h5A;
      s_wtrk_err_addr = 48'h0000_1357_9BC0;
      step();
      quiet_inputs();
      step();
      check(last_read == count_before, $sformatf(
            "CNT_ERRORS read beside the tracker report moved by %0d", last_read - count_before));
      psel = 0;
      penable = 0;
      step();
      apb(0, CNT_BASE + 'h1C);
      check(last_read == count_before + 2, $sformatf(
            "ignored context write and the tracker report after it counted %0d",
            last_read - count_before
            ));
      apb(0, ERR_TYPE);
      check(last_read == 32'h8000_0001, $sformatf(
            "ERR_TYPE 0x%08x, expected the write trackers' type 1 ahead of the context", last_read
            ));
      apb(0, ERR_STREAM);
      check(last_read == 44, $sformatf("ERR_STREAM %0d, expected 44", last_read));
      apb(0, ERR_ID);
      check(last_read == 'h5A, $sformatf("ERR_ID 0x%02x, expected 0x5A", last_read));
      apb(0, ERR_ADDR_LO);
      check(last_read == 32'h1357_9BC0, $sformatf("ERR_ADDR_LO 0x%08x", last_read));
      apb(1, ERR_TYPE, 32'h8000_0000, 4'h8);

      // A read tracker report in the push cycle reaches the log first
      apb(0, CNT_BASE + 'h1C);
      count_before = last_read;
      engine_busy  = 1;
      ctx_write_setup(19, 32'h0003_0060);
      penable = 1;
      step();
      psel = 0;
      penable = 0;
      s_rtrk_err_valid = 1;
      s_rtrk_err_type = 3;
      s_rtrk_err_stream = 50;
      s_rtrk_err_id = 8'h66;
      s_rtrk_err_addr = 48'h0000_0246_8AC0;
      step();
      engine_busy = 0;
      quiet_inputs();
      step();
      apb(0, CNT_BASE + 'h1C);
      check(last_read == count_before + 2, $sformatf(
            "tracker report and ignored context write of one cycle counted %0d",
            last_read - count_before
            ));
      apb(0, ERR_TYPE);
      check(last_read == 32'h8000_0003, $sformatf(
            "ERR_TYPE 0x%08x, expected the read trackers' type 3 of the push cycle", last_read));
      apb(0, ERR_STREAM);
      check(last_read == 50, $sformatf("ERR_STREAM %0d, expected 50", last_read));

      // Cleared in the cycle in which the ignored write reaches the log, which then takes it
      engine_busy = 1;
      ctx_write_setup(21, 32'h0004_0070);
      penable = 1;
      step();
      paddr   = ERR_TYPE;
      pwdata  = 32'h8000_0000;
      pstrb   = 4'h8;
      penable = 0;
      step();
      engine_busy = 0;
      penable = 1;
      step();
      psel = 0;
      penable = 0;
      step();
      apb(0, ERR_TYPE);
      check(last_read == 32'h8000_0005, $sformatf(
            "ERR_TYPE 0x%08x, expected the context ignored as the log was cleared", last_read));
      apb(0, ERR_STREAM);
      check(last_read == 21, $sformatf("ERR_STREAM %0d, expected 21", last_read));
      apb(1, ERR_TYPE, 32'h8000_0000, 4'h8);
      apb(1, CTRL, 32'h0, 4'hF);
    end

    // Counters
    $display("csr: counters");
    quiet_inputs();
    start_tally();
    ev_on = 1;
    repeat (500) step();
    ev_on = 0;

    // Raise every event once more, so that a stuck counter shows whatever the draw
    every_event();
    step();
    quiet_inputs();
    check_tally("after 500 cycles of events");
    $display("csr: %0d commits, %0d retries, %0d timeouts and %0d ordered passes counted",
             tally[0], tally[5], tally[6], tally[8]);

    // Counters wrap: preset near the top through the hierarchy
    dut.commits_reg = 32'hFFFF_FFFE;
    dut.retries_reg = 32'hFFFF_FFFF;
    dut.errors_reg = 32'hFFFF_FFFD;
    dut.ordered_reg = 32'hFFFF_FFFF;
    m_count[8] = 32'hFFFF_FFFF;
    m_count[0] = 32'hFFFF_FFFE;
    m_count[5] = 32'hFFFF_FFFF;
    m_count[7] = 32'hFFFF_FFFD;
    start_tally();
    ev_on  = 1;
    err_on = 1;
    repeat (20) step();
    ev_on  = 0;
    err_on = 0;

    // Raise every event twice, which carries each preset counter past the top
    repeat (2) begin
      every_event();
      step();
    end
    quiet_inputs();
    check_tally("after the wrap");
    check(
        count_read[0] < 32'h100 && count_read[5] < 32'h100 && count_read[7] < 32'h100 &&
              count_read[8] < 32'h100,
        "counters did not wrap");

    // Random accesses with background events, errors and busy contexts
    $display("csr: random accesses");
    ev_on  = 1;
    err_on = 1;
    for (int n = 0; n < 6000; n++) begin
      int a;
      engine_busy = coin(300);
      a = random_address();
      if (coin(500)) apb(1, a, (coin(100) && a == ERR_TYPE) ? 32'h8000_0000 : $urandom, $urandom);
      else apb(0, a);

      // Reset in mid-transfer, then an access in the first cycle after it
      if (n % 1500 == 1499) begin
        psel = 1;
        penable = 0;
        pwrite = 1;
        paddr = WINDOW;
        pwdata = $urandom;
        pstrb = 4'hF;
        step();
        penable = 1;
        do_reset($urandom_range(3, 1));
        psel = 0;
        penable = 0;
        apb(0, WINDOW);
        $display("csr: %0d random accesses, %0d failed", n + 1, failed);
      end
    end
    ev_on = 0;
    err_on = 0;
    engine_busy = 0;
    quiet_inputs();
    read_all_mapped();

    // Reset values again after traffic
    do_reset(2);
    read_all_mapped();

    // Reset in the setup phase and in the access phase of reads and writes
    $display("csr: accesses across reset");
    for (int in_access = 0; in_access < 2; in_access++) begin
      for (int cycles = 1; cycles <= 2; cycles++) begin
        apb(0, VERSION);
        reset_access(0, VERSION, 0, in_access, cycles);
        apb(0, VERSION);
        check(last_read == 32'h0001_0000, $sformatf("VERSION reads 0x%08x", last_read));
        apb(0, TIMEOUT);
        reset_access(0, TIMEOUT, 0, in_access, cycles);
        apb(0, TIMEOUT);
        check(last_read == 4096, $sformatf("TIMEOUT read after reset is %0d", last_read));

        apb(0, BACKOFF);
        reset_access(1, WINDOW, 32'h0000_0023, in_access, cycles);
        check(window == 16, $sformatf("WINDOW written by an overlapped write, window %0d", window));
        apb(1, WINDOW, 32'h0000_0023);
        apb(0, WINDOW);
        check(last_read == 32'h23, $sformatf("WINDOW write after reset reads %0d", last_read));

        reset_access(1, RING_CTX + 4 * 5, 32'h0004_0100, in_access, cycles);
        check(sb_base[5] == 40 && sb_log2[5] == 3, "ring context pushed by an overlapped write");
        apb(1, RING_CTX + 4 * 5, 32'h0004_0100);
        apb(0, RING_CTX + 4 * 5);
        check(last_read == 32'h0004_0100, $sformatf(
              "ring context write after reset reads 0x%08x", last_read));

        reset_access(1, STREAM_MAP + 4 * 2, 32'h2A2A_2A2A, in_access, cycles);
        apb(0, STREAM_MAP + 4 * 2);
        check(last_read == 32'h0B0A_0908, $sformatf(
              "stream map word 2 after an overlapped write reads 0x%08x", last_read));
        apb(1, STREAM_MAP + 4 * 2, 32'h2A2A_2A2A);
        apb(0, STREAM_MAP + 4 * 2);
        check(last_read == 32'h2A2A_2A2A, $sformatf(
              "stream map write after reset reads 0x%08x", last_read));
      end
    end

    // A write set up in the first cycle after reset, by a master that held PSEL through reset
    psel = 1;
    penable = 1;
    pwrite = 1;
    paddr = WINDOW;
    pwdata = 32'h0000_0031;
    pstrb = 4'hF;
    do_reset(1);
    penable = 0;
    step();
    penable = 1;
    step();
    check(last_ready && window == 32'h31, $sformatf(
          "write set up right after reset: ready %0d, window %0d", last_ready, window));
    psel = 0;
    penable = 0;
    step();

    check(waited_reads > 0 && reset_reads == 8 && reset_writes == 12, $sformatf(
          "%0d overlapped reads and %0d overlapped writes completed after reset",
          reset_reads,
          reset_writes
          ));

    check(map_writes > 0 && map_reads > 0, $sformatf(
          "%0d map writes and %0d map reads seen on the map port", map_writes, map_reads));

    $display("csr: %0d cycles, %0d reads (%0d with a wait state), %0d writes, %0d errors logged",
             cycle, reads, waited_reads, writes, errors_logged);
    $display("csr: %0d reads and %0d writes overlapped reset", reset_reads, reset_writes);
    $display("csr: %0d stream map writes and %0d map reads on the map port", map_writes, map_reads);
    $display("csr: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Cycle process: draw the inputs once the stimulus has set up the cycle, sample one
  // time unit later, then clock the model. The order is checked after the draws, because
  // this process resumes once more after the final $finish.
  initial begin
    bit in_order;
    forever begin
      in_order = released_cycle == cycle;
      drive_background();
      #1;
      if (!in_order) $fatal(1, "csr: inputs of cycle %0d drawn before the stimulus", cycle);
      cycle_sample();
      @(posedge clk);
      cycle_edge();
      @(negedge clk);
    end
  end

  // Watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $display("csr: watchdog expired");
    $display("csr: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
