// Control and status registers

`include "tcb_defines.vh"

module tcb_csr #(
    parameter NUM_STREAMS  = 64,
    parameter RING_ENTRIES = 512
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    // verilator lint_off UNUSEDSIGNAL
    // Byte address bits 1:0 are ignored because every register is a word
    input  wire [`TCB_APB_ADDR_W-1:0] s_apb_paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [`TCB_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Protection attributes do not restrict any register
    input  wire [                2:0] s_apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output wire [`TCB_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // Stream map, held in the ingress, four IDs per word
    output wire                       m_map_wr_valid,
    output wire [                5:0] m_map_wr_word,
    output wire [`TCB_APB_DATA_W-1:0] m_map_wr_data,
    output wire [                3:0] m_map_wr_strb,
    output wire [                5:0] map_rd_word,
    input  wire [`TCB_APB_DATA_W-1:0] map_rd_data,

    // Ring contexts
    output wire                             m_ctx_wr_valid,
    output wire [        `TCB_STREAM_W-1:0] m_ctx_wr_stream,
    output wire [ $clog2(RING_ENTRIES)-1:0] m_ctx_wr_base,
    output wire [`TCB_RING_SIZE_LOG2_W-1:0] m_ctx_wr_size_log2,
    input  wire                             m_ctx_wr_ignored,
    output wire [        `TCB_STREAM_W-1:0] ctx_rd_stream,
    input  wire [ $clog2(RING_ENTRIES)-1:0] ctx_rd_base,
    input  wire [`TCB_RING_SIZE_LOG2_W-1:0] ctx_rd_size_log2,

    // Control outputs
    output wire                                    drain,
    output wire [               `TCB_WINDOW_W-1:0] window,
    output wire [              `TCB_TIMEOUT_W-1:0] timeout,
    output wire [              `TCB_BACKOFF_W-1:0] backoff,
    output wire [                             3:0] credit_reserve,
    output wire [       `TCB_LOSS_THRESHOLD_W-1:0] loss_threshold,
    output wire [`TCB_NUM_CLASSES*`TCB_RESV_W-1:0] resv_wr,
    output wire [`TCB_NUM_CLASSES*`TCB_RESV_W-1:0] resv_rd,
    output wire [                `TCB_SLOTS*8-1:0] slot_table,
    output wire [                 NUM_STREAMS-1:0] stream_err,
    output wire                                    irq,

    // Stream error set by a retiring failed write
    input wire                     s_err_set_valid,
    input wire [`TCB_STREAM_W-1:0] s_err_set_stream,

    // Error reports: write trackers, read trackers, ingress
    input wire                       s_wtrk_err_valid,
    input wire [`TCB_ERR_TYPE_W-1:0] s_wtrk_err_type,
    input wire [  `TCB_STREAM_W-1:0] s_wtrk_err_stream,
    input wire [  `TCB_AXI_ID_W-1:0] s_wtrk_err_id,
    input wire [`TCB_AXI_ADDR_W-1:0] s_wtrk_err_addr,
    input wire                       s_rtrk_err_valid,
    input wire [`TCB_ERR_TYPE_W-1:0] s_rtrk_err_type,
    input wire [  `TCB_STREAM_W-1:0] s_rtrk_err_stream,
    input wire [  `TCB_AXI_ID_W-1:0] s_rtrk_err_id,
    input wire [`TCB_AXI_ADDR_W-1:0] s_rtrk_err_addr,
    input wire                       s_ing_err_valid,
    input wire [  `TCB_STREAM_W-1:0] s_ing_err_stream,
    input wire [  `TCB_AXI_ID_W-1:0] s_ing_err_id,
    input wire [`TCB_AXI_ADDR_W-1:0] s_ing_err_addr,

    // Status inputs
    input wire                   bridge_idle,
    input wire [NUM_STREAMS-1:0] ordered_mode,

    // Event counts
    input wire       ev_commit,
    input wire       ev_writeback,
    input wire       ev_snoop,
    input wire       ev_loss,
    input wire       ev_replay,
    input wire [1:0] ev_retry,
    input wire       ev_timeout,
    input wire       ev_ordered
);

  localparam DATA_W = `TCB_APB_DATA_W;
  localparam POOL_W = $clog2(RING_ENTRIES);
  localparam SIZE_W = `TCB_RING_SIZE_LOG2_W;
  localparam MAX_STREAMS = 1 << `TCB_STREAM_W;
  localparam ERR_TYPE_W = `TCB_ERR_TYPE_W;
  localparam ADDR_W = `TCB_AXI_ADDR_W;
  localparam ID_W = `TCB_AXI_ID_W;
  localparam STREAM_W = `TCB_STREAM_W;
  localparam LOSS_THRESHOLD_W = `TCB_LOSS_THRESHOLD_W;
  localparam CREDIT_RESERVE_W = 4;
  localparam COUNT_W = 32;
  localparam [STREAM_W:0] STREAM_COUNT = NUM_STREAMS[STREAM_W:0];
  localparam WORD_W = `TCB_APB_ADDR_W - 2;

  // Register offsets
  localparam [11:0] ADDR_VERSION = `TCB_CSR_VERSION;
  localparam [11:0] ADDR_CTRL = `TCB_CSR_CTRL;
  localparam [11:0] ADDR_STATUS = `TCB_CSR_STATUS;
  localparam [11:0] ADDR_STREAM_ERR_LO = `TCB_CSR_STREAM_ERR_LO;
  localparam [11:0] ADDR_STREAM_ERR_HI = `TCB_CSR_STREAM_ERR_HI;
  localparam [11:0] ADDR_ORDERED_LO = `TCB_CSR_ORDERED_LO;
  localparam [11:0] ADDR_ORDERED_HI = `TCB_CSR_ORDERED_HI;
  localparam [11:0] ADDR_WINDOW = `TCB_CSR_WINDOW;
  localparam [11:0] ADDR_TIMEOUT = `TCB_CSR_TIMEOUT;
  localparam [11:0] ADDR_BACKOFF = `TCB_CSR_BACKOFF;
  localparam [11:0] ADDR_LOSS_THRESHOLD = `TCB_CSR_LOSS_THRESHOLD;
  localparam [11:0] ADDR_CREDIT_RESERVE = `TCB_CSR_CREDIT_RESERVE;
  localparam [11:0] ADDR_ERR_TYPE = `TCB_CSR_ERR_TYPE;
  localparam [11:0] ADDR_ERR_STREAM = `TCB_CSR_ERR_STREAM;
  localparam [11:0] ADDR_ERR_ID = `TCB_CSR_ERR_ID;
  localparam [11:0] ADDR_ERR_ADDR_LO = `TCB_CSR_ERR_ADDR_LO;
  localparam [11:0] ADDR_ERR_ADDR_HI = `TCB_CSR_ERR_ADDR_HI;
  localparam [11:0] ADDR_RESV_WR = `TCB_CSR_RESV_WR;
  localparam [11:0] ADDR_RESV_RD = `TCB_CSR_RESV_RD;
  localparam [11:0] ADDR_SLOT_TABLE_LO = `TCB_CSR_SLOT_TABLE_LO;
  localparam [11:0] ADDR_SLOT_TABLE_HI = `TCB_CSR_SLOT_TABLE_HI;
  localparam [11:0] ADDR_CNT_COMMITS = `TCB_CSR_CNT_COMMITS;
  localparam [11:0] ADDR_CNT_WRITEBACKS = `TCB_CSR_CNT_WRITEBACKS;
  localparam [11:0] ADDR_CNT_SNOOPS = `TCB_CSR_CNT_SNOOPS;
  localparam [11:0] ADDR_CNT_LOSSES = `TCB_CSR_CNT_LOSSES;
  localparam [11:0] ADDR_CNT_REPLAYS = `TCB_CSR_CNT_REPLAYS;
  localparam [11:0] ADDR_CNT_RETRIES = `TCB_CSR_CNT_RETRIES;
  localparam [11:0] ADDR_CNT_TIMEOUTS = `TCB_CSR_CNT_TIMEOUTS;
  localparam [11:0] ADDR_CNT_ERRORS = `TCB_CSR_CNT_ERRORS;
  localparam [11:0] ADDR_CNT_ORDERED = `TCB_CSR_CNT_ORDERED;
  localparam [11:0] ADDR_STREAM_MAP = `TCB_CSR_STREAM_MAP_BASE;
  localparam [11:0] ADDR_RING_CTX = `TCB_CSR_RING_CTX_BASE;

  // Fields
  localparam CTRL_DRAIN = 0;
  localparam CTRL_IRQ_EN = 1;
  localparam CTRL_W = 2;
  localparam ERR_VALID_BIT = 31;
  localparam CTX_SIZE_LSB = 16;
  localparam [DATA_W-1:0] SLOT_TABLE_MASK = 32'hBFBF_BFBF;

  // Reset values
  localparam [`TCB_WINDOW_W-1:0] WINDOW_RESET = 16;
  localparam [`TCB_TIMEOUT_W-1:0] TIMEOUT_RESET = 4096;
  localparam [`TCB_BACKOFF_W-1:0] BACKOFF_RESET = 16;
  localparam [LOSS_THRESHOLD_W-1:0] LOSS_THRESHOLD_RESET = 8;
  localparam [CREDIT_RESERVE_W-1:0] CREDIT_RESERVE_RESET = 2;
  localparam [DATA_W-1:0] RESV_RESET = 32'h0400_0000;

  // Capture the word address in the setup phase
  wire setup = s_apb_psel & ~s_apb_penable;
  reg [WORD_W-1:0] word_reg;
  reg [WORD_W-1:0] word_next;

  always @(*) begin
    word_next = word_reg;
    if (setup) word_next = s_apb_paddr[`TCB_APB_ADDR_W-1:2];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      word_reg <= {WORD_W{1'b0}};
    end else begin
      word_reg <= word_next;
    end
  end

  // Hold the read wait state
  reg read_wait_reg;
  reg read_wait_next;

  always @(*) begin
    read_wait_next = setup & ~s_apb_pwrite;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_wait_reg <= 1'b0;
    end else begin
      read_wait_reg <= read_wait_next;
    end
  end

  // Mark the first cycle after reset. An access phase in that cycle belongs to
  // an access that overlapped reset, so it completes without a register write.
  reg after_reset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      after_reset_reg <= 1'b1;
    end else begin
      after_reset_reg <= 1'b0;
    end
  end

  // Decode the access from the captured address
  wire access = s_apb_psel & s_apb_penable;
  wire write = access & s_apb_pwrite & ~after_reset_reg;
  wire [WORD_W-1:0] word = word_reg;
  wire in_map = word_reg[9:6] == ADDR_STREAM_MAP[11:8];
  wire in_ctx = word_reg[9:6] == ADDR_RING_CTX[11:8];
  wire [STREAM_W-1:0] ctx_stream = word_reg[STREAM_W-1:0];
  wire ctx_exists = {1'b0, ctx_stream} < STREAM_COUNT;
  wire [DATA_W-1:0] byte_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  // Stream vectors padded to the register width
  wire [MAX_STREAMS-1:0] ordered_all;
  wire [MAX_STREAMS-1:0] stream_err_all;
  reg [NUM_STREAMS-1:0] stream_err_reg;
  reg [NUM_STREAMS-1:0] stream_err_next;

  generate
    if (NUM_STREAMS < MAX_STREAMS) begin : gen_pad
      assign ordered_all = {{(MAX_STREAMS - NUM_STREAMS) {1'b0}}, ordered_mode};
      assign stream_err_all = {{(MAX_STREAMS - NUM_STREAMS) {1'b0}}, stream_err_reg};
    end else begin : gen_full
      assign ordered_all = ordered_mode;
      assign stream_err_all = stream_err_reg;
    end
  endgenerate

  // Plain registers
  reg [CTRL_W-1:0] ctrl_reg;
  reg [CTRL_W-1:0] ctrl_next;
  reg [`TCB_WINDOW_W-1:0] window_reg;
  reg [`TCB_WINDOW_W-1:0] window_next;
  reg [`TCB_TIMEOUT_W-1:0] timeout_reg;
  reg [`TCB_TIMEOUT_W-1:0] timeout_next;
  reg [`TCB_BACKOFF_W-1:0] backoff_reg;
  reg [`TCB_BACKOFF_W-1:0] backoff_next;
  reg [LOSS_THRESHOLD_W-1:0] loss_threshold_reg;
  reg [LOSS_THRESHOLD_W-1:0] loss_threshold_next;
  reg [CREDIT_RESERVE_W-1:0] credit_reserve_reg;
  reg [CREDIT_RESERVE_W-1:0] credit_reserve_next;
  reg [DATA_W-1:0] resv_wr_reg;
  reg [DATA_W-1:0] resv_wr_next;
  reg [DATA_W-1:0] resv_rd_reg;
  reg [DATA_W-1:0] resv_rd_next;
  reg [DATA_W-1:0] slot_table_lo_reg;
  reg [DATA_W-1:0] slot_table_lo_next;
  reg [DATA_W-1:0] slot_table_hi_reg;
  reg [DATA_W-1:0] slot_table_hi_next;

  // Read views of the plain registers
  wire [DATA_W-1:0] ctrl_word = {{(DATA_W - CTRL_W) {1'b0}}, ctrl_reg};
  wire [DATA_W-1:0] window_word = {{(DATA_W - `TCB_WINDOW_W) {1'b0}}, window_reg};
  wire [DATA_W-1:0] timeout_word = {{(DATA_W - `TCB_TIMEOUT_W) {1'b0}}, timeout_reg};
  wire [DATA_W-1:0] backoff_word = {{(DATA_W - `TCB_BACKOFF_W) {1'b0}}, backoff_reg};
  wire [DATA_W-1:0] loss_threshold_word = {
    {(DATA_W - LOSS_THRESHOLD_W) {1'b0}}, loss_threshold_reg
  };
  wire [DATA_W-1:0] credit_reserve_word = {
    {(DATA_W - CREDIT_RESERVE_W) {1'b0}}, credit_reserve_reg
  };

  // Merge the write data into a register's own read view under the byte strobes
  function [DATA_W-1:0] merge;
    input [DATA_W-1:0] old_word;
    input [DATA_W-1:0] new_word;
    input [DATA_W-1:0] mask;
    begin
      merge = (old_word & ~mask) | (new_word & mask);
    end
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The narrow registers take only their own bits of the merged word
  wire [DATA_W-1:0] ctrl_merged = merge(ctrl_word, s_apb_pwdata, byte_mask);
  wire [DATA_W-1:0] window_merged = merge(window_word, s_apb_pwdata, byte_mask);
  wire [DATA_W-1:0] timeout_merged = merge(timeout_word, s_apb_pwdata, byte_mask);
  wire [DATA_W-1:0] backoff_merged = merge(backoff_word, s_apb_pwdata, byte_mask);
  wire [DATA_W-1:0] loss_threshold_merged = merge(loss_threshold_word, s_apb_pwdata, byte_mask);
  wire [DATA_W-1:0] credit_reserve_merged = merge(credit_reserve_word, s_apb_pwdata, byte_mask);
  // verilator lint_on UNUSEDSIGNAL
  wire [DATA_W-1:0] resv_wr_merged = merge(resv_wr_reg, s_apb_pwdata, byte_mask);
  wire [DATA_W-1:0] resv_rd_merged = merge(resv_rd_reg, s_apb_pwdata, byte_mask);
  wire [DATA_W-1:0] slot_table_lo_merged = merge(slot_table_lo_reg, s_apb_pwdata, byte_mask);
  wire [DATA_W-1:0] slot_table_hi_merged = merge(slot_table_hi_reg, s_apb_pwdata, byte_mask);
  reg  [DATA_W-1:0] read_data;

  always @(*) begin
    ctrl_next = ctrl_reg;
    window_next = window_reg;
    timeout_next = timeout_reg;
    backoff_next = backoff_reg;
    loss_threshold_next = loss_threshold_reg;
    credit_reserve_next = credit_reserve_reg;
    resv_wr_next = resv_wr_reg;
    resv_rd_next = resv_rd_reg;
    slot_table_lo_next = slot_table_lo_reg;
    slot_table_hi_next = slot_table_hi_reg;
    if (write) begin
      case (word)
        ADDR_CTRL[11:2]: ctrl_next = ctrl_merged[CTRL_W-1:0];
        ADDR_WINDOW[11:2]: window_next = window_merged[`TCB_WINDOW_W-1:0];
        ADDR_TIMEOUT[11:2]: timeout_next = timeout_merged[`TCB_TIMEOUT_W-1:0];
        ADDR_BACKOFF[11:2]: backoff_next = backoff_merged[`TCB_BACKOFF_W-1:0];
        ADDR_LOSS_THRESHOLD[11:2]:
        loss_threshold_next = loss_threshold_merged[LOSS_THRESHOLD_W-1:0];
        ADDR_CREDIT_RESERVE[11:2]:
        credit_reserve_next = credit_reserve_merged[CREDIT_RESERVE_W-1:0];
        ADDR_RESV_WR[11:2]: resv_wr_next = resv_wr_merged;
        ADDR_RESV_RD[11:2]: resv_rd_next = resv_rd_merged;
        ADDR_SLOT_TABLE_LO[11:2]: slot_table_lo_next = slot_table_lo_merged & SLOT_TABLE_MASK;
        ADDR_SLOT_TABLE_HI[11:2]: slot_table_hi_next = slot_table_hi_merged & SLOT_TABLE_MASK;
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg <= {CTRL_W{1'b0}};
      window_reg <= WINDOW_RESET;
      timeout_reg <= TIMEOUT_RESET;
      backoff_reg <= BACKOFF_RESET;
      loss_threshold_reg <= LOSS_THRESHOLD_RESET;
      credit_reserve_reg <= CREDIT_RESERVE_RESET;
      resv_wr_reg <= RESV_RESET;
      resv_rd_reg <= RESV_RESET;
      slot_table_lo_reg <= {DATA_W{1'b0}};
      slot_table_hi_reg <= {DATA_W{1'b0}};
    end else begin
      ctrl_reg <= ctrl_next;
      window_reg <= window_next;
      timeout_reg <= timeout_next;
      backoff_reg <= backoff_next;
      loss_threshold_reg <= loss_threshold_next;
      credit_reserve_reg <= credit_reserve_next;
      resv_wr_reg <= resv_wr_next;
      resv_rd_reg <= resv_rd_next;
      slot_table_lo_reg <= slot_table_lo_next;
      slot_table_hi_reg <= slot_table_hi_next;
    end
  end

  // Stream errors: a set in the same cycle as a clear wins
  wire [MAX_STREAMS-1:0] err_clear_all = {
    (write && word == ADDR_STREAM_ERR_HI[11:2]) ? s_apb_pwdata & byte_mask : {DATA_W{1'b0}},
    (write && word == ADDR_STREAM_ERR_LO[11:2]) ? s_apb_pwdata & byte_mask : {DATA_W{1'b0}}
  };
  integer stream;

  always @(*) begin
    for (stream = 0; stream < NUM_STREAMS; stream = stream + 1) begin
      stream_err_next[stream] = (stream_err_reg[stream] & ~err_clear_all[stream]) |
          (s_err_set_valid & (s_err_set_stream == stream[STREAM_W-1:0]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_err_reg <= {NUM_STREAMS{1'b0}};
    end else begin
      stream_err_reg <= stream_err_next;
    end
  end

  // Ring context push registers
  reg ctx_wr_valid_reg;
  reg ctx_wr_valid_next;
  reg [STREAM_W-1:0] ctx_wr_stream_reg;
  reg [STREAM_W-1:0] ctx_wr_stream_next;
  reg [POOL_W-1:0] ctx_wr_base_reg;
  reg [POOL_W-1:0] ctx_wr_base_next;
  reg [SIZE_W-1:0] ctx_wr_size_log2_reg;
  reg [SIZE_W-1:0] ctx_wr_size_log2_next;

  // First-error log
  reg err_valid_reg;
  reg err_valid_next;
  reg [ERR_TYPE_W-1:0] err_type_reg;
  reg [ERR_TYPE_W-1:0] err_type_next;
  reg [STREAM_W-1:0] err_stream_reg;
  reg [STREAM_W-1:0] err_stream_next;
  reg [ID_W-1:0] err_id_reg;
  reg [ID_W-1:0] err_id_next;
  reg [ADDR_W-1:0] err_addr_reg;
  reg [ADDR_W-1:0] err_addr_next;
  reg irq_reg;
  reg irq_next;

  // Register the ignored report before the log and the counter take it. The engine
  // forms it from a write allocation of the same cycle, so it arrives too late for the
  // counter's adder.
  reg ctx_ignored_reg;
  reg ctx_ignored_next;

  always @(*) begin
    ctx_ignored_next = m_ctx_wr_ignored;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_ignored_reg <= 1'b0;
    end else begin
      ctx_ignored_reg <= ctx_ignored_next;
    end
  end

  wire ctx_err_valid = ctx_ignored_reg;
  wire err_log_clear = write && word == ADDR_ERR_TYPE[11:2] && s_apb_pstrb[3] &&
      s_apb_pwdata[ERR_VALID_BIT];

  // The clear happens first, so an error in the clearing cycle opens a new log. Of the
  // reports in one cycle the log takes the write trackers, the read trackers, ingress and the
  // ring context, in that order. The ring context report is the registered one, and
  // ctx_wr_stream_reg still holds its stream, because a write to another context needs a
  // setup cycle first and so loads it one cycle later at the earliest.
  always @(*) begin
    err_valid_next = err_valid_reg & ~err_log_clear;
    err_type_next = err_type_reg;
    err_stream_next = err_stream_reg;
    err_id_next = err_id_reg;
    err_addr_next = err_addr_reg;
    if (err_log_clear) begin
      err_type_next = `TCB_ERR_NONE;
      err_stream_next = {STREAM_W{1'b0}};
      err_id_next = {ID_W{1'b0}};
      err_addr_next = {ADDR_W{1'b0}};
    end
    if (!err_valid_next) begin
      if (s_wtrk_err_valid) begin
        err_valid_next = 1'b1;
        err_type_next = s_wtrk_err_type;
        err_stream_next = s_wtrk_err_stream;
        err_id_next = s_wtrk_err_id;
        err_addr_next = s_wtrk_err_addr;
      end else if (s_rtrk_err_valid) begin
        err_valid_next = 1'b1;
        err_type_next = s_rtrk_err_type;
        err_stream_next = s_rtrk_err_stream;
        err_id_next = s_rtrk_err_id;
        err_addr_next = s_rtrk_err_addr;
      end else if (s_ing_err_valid) begin
        err_valid_next = 1'b1;
        err_type_next = `TCB_ERR_REFUSED;
        err_stream_next = s_ing_err_stream;
        err_id_next = s_ing_err_id;
        err_addr_next = s_ing_err_addr;
      end else if (ctx_err_valid) begin
        err_valid_next = 1'b1;
        err_type_next = `TCB_ERR_CTX_IGNORED;
        err_stream_next = ctx_wr_stream_reg;
        err_id_next = {ID_W{1'b0}};
        err_addr_next = {ADDR_W{1'b0}};
      end
    end
    irq_next = err_valid_next & ctrl_next[CTRL_IRQ_EN];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_type_reg <= `TCB_ERR_NONE;
      err_stream_reg <= {STREAM_W{1'b0}};
      err_id_reg <= {ID_W{1'b0}};
      err_addr_reg <= {ADDR_W{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      err_valid_reg <= err_valid_next;
      err_type_reg <= err_type_next;
      err_stream_reg <= err_stream_next;
      err_id_reg <= err_id_next;
      err_addr_reg <= err_addr_next;
      irq_reg <= irq_next;
    end
  end

  // Count events
  reg [COUNT_W-1:0] commits_reg;
  reg [COUNT_W-1:0] writebacks_reg;
  reg [COUNT_W-1:0] snoops_reg;
  reg [COUNT_W-1:0] losses_reg;
  reg [COUNT_W-1:0] replays_reg;
  reg [COUNT_W-1:0] retries_reg;
  reg [COUNT_W-1:0] timeouts_reg;
  reg [COUNT_W-1:0] errors_reg;
  reg [COUNT_W-1:0] ordered_reg;
  reg [COUNT_W-1:0] commits_next;
  reg [COUNT_W-1:0] writebacks_next;
  reg [COUNT_W-1:0] snoops_next;
  reg [COUNT_W-1:0] losses_next;
  reg [COUNT_W-1:0] replays_next;
  reg [COUNT_W-1:0] retries_next;
  reg [COUNT_W-1:0] timeouts_next;
  reg [COUNT_W-1:0] errors_next;
  reg [COUNT_W-1:0] ordered_next;

  // Count every report of the cycle, up to four
  wire [2:0] error_reports = {2'b00, s_wtrk_err_valid} + {2'b00, s_rtrk_err_valid} +
      {2'b00, s_ing_err_valid} + {2'b00, ctx_err_valid};

  always @(*) begin
    commits_next = commits_reg + {{(COUNT_W - 1) {1'b0}}, ev_commit};
    writebacks_next = writebacks_reg + {{(COUNT_W - 1) {1'b0}}, ev_writeback};
    snoops_next = snoops_reg + {{(COUNT_W - 1) {1'b0}}, ev_snoop};
    losses_next = losses_reg + {{(COUNT_W - 1) {1'b0}}, ev_loss};
    replays_next = replays_reg + {{(COUNT_W - 1) {1'b0}}, ev_replay};
    retries_next = retries_reg + {{(COUNT_W - 2) {1'b0}}, ev_retry};
    timeouts_next = timeouts_reg + {{(COUNT_W - 1) {1'b0}}, ev_timeout};
    errors_next = errors_reg + {{(COUNT_W - 3) {1'b0}}, error_reports};
    ordered_next = ordered_reg + {{(COUNT_W - 1) {1'b0}}, ev_ordered};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      commits_reg <= {COUNT_W{1'b0}};
      writebacks_reg <= {COUNT_W{1'b0}};
      snoops_reg <= {COUNT_W{1'b0}};
      losses_reg <= {COUNT_W{1'b0}};
      replays_reg <= {COUNT_W{1'b0}};
      retries_reg <= {COUNT_W{1'b0}};
      timeouts_reg <= {COUNT_W{1'b0}};
      errors_reg <= {COUNT_W{1'b0}};
      ordered_reg <= {COUNT_W{1'b0}};
    end else begin
      commits_reg <= commits_next;
      writebacks_reg <= writebacks_next;
      snoops_reg <= snoops_next;
      losses_reg <= losses_next;
      replays_reg <= replays_next;
      retries_reg <= retries_next;
      timeouts_reg <= timeouts_next;
      errors_reg <= errors_next;
      ordered_reg <= ordered_next;
    end
  end

  // Drive the stream map port. The write leaves unregistered in the access cycle, so
  // the map changes at the end of the access like the registers here.
  assign m_map_wr_valid = write & in_map;
  assign m_map_wr_word = word_reg[5:0];
  assign m_map_wr_data = s_apb_pwdata;
  assign m_map_wr_strb = s_apb_pstrb;
  assign map_rd_word = word_reg[5:0];

  // Push a ring context, merged with the engine's effective context
  reg  [DATA_W-1:0] ctx_word;
  // verilator lint_off UNUSEDSIGNAL
  wire [DATA_W-1:0] ctx_merged = merge(ctx_word, s_apb_pwdata, byte_mask);
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    ctx_word = {DATA_W{1'b0}};
    ctx_word[POOL_W-1:0] = ctx_rd_base;
    ctx_word[CTX_SIZE_LSB+:SIZE_W] = ctx_rd_size_log2;
  end

  always @(*) begin
    ctx_wr_valid_next = write & in_ctx & ctx_exists & (|s_apb_pstrb);
    ctx_wr_stream_next = ctx_wr_stream_reg;
    ctx_wr_base_next = ctx_wr_base_reg;
    ctx_wr_size_log2_next = ctx_wr_size_log2_reg;
    if (ctx_wr_valid_next) begin
      ctx_wr_stream_next = ctx_stream;
      ctx_wr_base_next = ctx_merged[POOL_W-1:0];
      ctx_wr_size_log2_next = ctx_merged[CTX_SIZE_LSB+:SIZE_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_wr_valid_reg <= 1'b0;
      ctx_wr_stream_reg <= {STREAM_W{1'b0}};
      ctx_wr_base_reg <= {POOL_W{1'b0}};
      ctx_wr_size_log2_reg <= {SIZE_W{1'b0}};
    end else begin
      ctx_wr_valid_reg <= ctx_wr_valid_next;
      ctx_wr_stream_reg <= ctx_wr_stream_next;
      ctx_wr_base_reg <= ctx_wr_base_next;
      ctx_wr_size_log2_reg <= ctx_wr_size_log2_next;
    end
  end

  assign m_ctx_wr_valid = ctx_wr_valid_reg;
  assign m_ctx_wr_stream = ctx_wr_stream_reg;
  assign m_ctx_wr_base = ctx_wr_base_reg;
  assign m_ctx_wr_size_log2 = ctx_wr_size_log2_reg;
  assign ctx_rd_stream = ctx_stream;

  // Select the read data
  always @(*) begin
    read_data = {DATA_W{1'b0}};
    if (in_map) begin
      read_data = map_rd_data;
    end else if (in_ctx) begin
      if (ctx_exists) read_data = ctx_word;
    end else begin
      case (word)
        ADDR_VERSION[11:2]: read_data = `TCB_VERSION;
        ADDR_CTRL[11:2]: read_data = ctrl_word;
        ADDR_STATUS[11:2]: read_data = {{(DATA_W - 1) {1'b0}}, bridge_idle};
        ADDR_STREAM_ERR_LO[11:2]: read_data = stream_err_all[DATA_W-1:0];
        ADDR_STREAM_ERR_HI[11:2]: read_data = stream_err_all[2*DATA_W-1:DATA_W];
        ADDR_ORDERED_LO[11:2]: read_data = ordered_all[DATA_W-1:0];
        ADDR_ORDERED_HI[11:2]: read_data = ordered_all[2*DATA_W-1:DATA_W];
        ADDR_WINDOW[11:2]: read_data = window_word;
        ADDR_TIMEOUT[11:2]: read_data = timeout_word;
        ADDR_BACKOFF[11:2]: read_data = backoff_word;
        ADDR_LOSS_THRESHOLD[11:2]: read_data = loss_threshold_word;
        ADDR_CREDIT_RESERVE[11:2]: read_data = credit_reserve_word;
        ADDR_ERR_TYPE[11:2]:
        read_data = {err_valid_reg, {(DATA_W - 1 - ERR_TYPE_W) {1'b0}}, err_type_reg};
        ADDR_ERR_STREAM[11:2]: read_data = {{(DATA_W - STREAM_W) {1'b0}}, err_stream_reg};
        ADDR_ERR_ID[11:2]: read_data = {{(DATA_W - ID_W) {1'b0}}, err_id_reg};
        ADDR_ERR_ADDR_LO[11:2]: read_data = err_addr_reg[DATA_W-1:0];
        ADDR_ERR_ADDR_HI[11:2]:
        read_data = {{(2 * DATA_W - ADDR_W) {1'b0}}, err_addr_reg[ADDR_W-1:DATA_W]};
        ADDR_RESV_WR[11:2]: read_data = resv_wr_reg;
        ADDR_RESV_RD[11:2]: read_data = resv_rd_reg;
        ADDR_SLOT_TABLE_LO[11:2]: read_data = slot_table_lo_reg;
        ADDR_SLOT_TABLE_HI[11:2]: read_data = slot_table_hi_reg;
        ADDR_CNT_COMMITS[11:2]: read_data = commits_reg;
        ADDR_CNT_WRITEBACKS[11:2]: read_data = writebacks_reg;
        ADDR_CNT_SNOOPS[11:2]: read_data = snoops_reg;
        ADDR_CNT_LOSSES[11:2]: read_data = losses_reg;
        ADDR_CNT_REPLAYS[11:2]: read_data = replays_reg;
        ADDR_CNT_RETRIES[11:2]: read_data = retries_reg;
        ADDR_CNT_TIMEOUTS[11:2]: read_data = timeouts_reg;
        ADDR_CNT_ERRORS[11:2]: read_data = errors_reg;
        ADDR_CNT_ORDERED[11:2]: read_data = ordered_reg;
        default: ;
      endcase
    end
  end

  // Load the read data in the read's first access cycle, which is its wait
  // state, so PRDATA and PREADY come from registers
  wire read_load = access & read_wait_reg;
  reg [DATA_W-1:0] prdata_reg;
  reg [DATA_W-1:0] prdata_next;

  always @(*) begin
    prdata_next = prdata_reg;
    if (read_load) prdata_next = read_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prdata_reg <= {DATA_W{1'b0}};
    end else begin
      prdata_reg <= prdata_next;
    end
  end

  // Only reads wait, and no access gives an error
  assign s_apb_prdata = prdata_reg;
  assign s_apb_pready = rst_n & ~read_wait_reg;
  assign s_apb_pslverr = 1'b0;

  // Control outputs
  assign drain = ctrl_reg[CTRL_DRAIN];
  assign window = window_reg;
  assign timeout = timeout_reg;
  assign backoff = backoff_reg;
  assign credit_reserve = credit_reserve_reg;
  assign loss_threshold = loss_threshold_reg;
  assign resv_wr = resv_wr_reg;
  assign resv_rd = resv_rd_reg;
  assign slot_table = {slot_table_hi_reg, slot_table_lo_reg};
  assign stream_err = stream_err_reg;
  assign irq = irq_reg;

endmodule
