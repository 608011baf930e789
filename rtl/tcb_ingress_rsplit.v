// Read burst split

`include "tcb_defines.vh"

module tcb_ingress_rsplit #(
    parameter NUM_WT       = 128,
    parameter RTAG_ENTRIES = 128
) (
    input wire clk,
    input wire rst_n,

    // AR leaving the AR buffer
    input  wire                            s_ar_valid,
    output wire                            s_ar_ready,
    input  wire [       `TCB_AXI_ID_W-1:0] s_ar_id,
    input  wire [     `TCB_AXI_ADDR_W-1:0] s_ar_addr,
    input  wire [      `TCB_AXI_LEN_W-1:0] s_ar_len,
    input  wire [     `TCB_AXI_SIZE_W-1:0] s_ar_size,
    input  wire [    `TCB_AXI_BURST_W-1:0] s_ar_burst,
    input  wire [        `TCB_CLASS_W-1:0] s_ar_class,
    input  wire                            s_ar_nosnoop,
    input  wire [       `TCB_STREAM_W-1:0] s_ar_stream,
    input  wire [$clog2(RTAG_ENTRIES)-1:0] s_ar_rtag,
    input  wire                            s_ar_fence_valid,
    input  wire [      $clog2(NUM_WT)-1:0] s_ar_fence_idx,

    // Commit events
    input wire [NUM_WT-1:0] fence_vec,

    // Read tracker allocation
    output wire                            m_ralloc_valid,
    input  wire                            m_ralloc_ready,
    output wire [       `TCB_STREAM_W-1:0] m_ralloc_stream,
    output wire [        `TCB_CLASS_W-1:0] m_ralloc_class,
    output wire                            m_ralloc_nosnoop,
    output wire [       `TCB_AXI_ID_W-1:0] m_ralloc_id,
    output wire [$clog2(RTAG_ENTRIES)-1:0] m_ralloc_rtag,
    output wire                            m_ralloc_first,
    output wire                            m_ralloc_last,
    output wire [      `TCB_AXI_LEN_W-1:0] m_ralloc_beats,
    output wire [    `TCB_LINE_ADDR_W-1:0] m_ralloc_addr,
    output wire                            m_ralloc_fence_valid,
    output wire [      $clog2(NUM_WT)-1:0] m_ralloc_fence_idx,

    output wire op_valid
);

  localparam OFFSET_W = `TCB_LINE_OFFSET_W;
  localparam LINE_W = `TCB_LINE_ADDR_W;
  localparam COUNT_W = `TCB_AXI_LEN_W + 1;
  localparam SPAN_W = OFFSET_W + 1;
  localparam WRAP_W = 4;
  localparam BYTES_W = COUNT_W + OFFSET_W;
  localparam [SPAN_W-1:0] LINE_BYTES = `TCB_LINE_BYTES;
  localparam FENCE_W = $clog2(NUM_WT);

  // Line op register
  reg                             valid_reg;
  reg                             valid_next;
  reg  [              LINE_W-1:0] line_reg;
  reg  [              LINE_W-1:0] line_next;
  reg  [             COUNT_W-1:0] left_reg;
  reg  [             COUNT_W-1:0] left_next;
  reg  [     `TCB_AXI_SIZE_W-1:0] size_reg;
  reg  [     `TCB_AXI_SIZE_W-1:0] size_next;
  reg  [            OFFSET_W-1:0] start_reg;
  reg  [            OFFSET_W-1:0] start_next;
  reg                             first_reg;
  reg                             first_next;
  reg                             whole_reg;
  reg                             whole_next;
  reg                             wrap_reg;
  reg                             wrap_next;
  reg  [              WRAP_W-1:0] wrap_mask_reg;
  reg  [              WRAP_W-1:0] wrap_mask_next;
  reg  [       `TCB_STREAM_W-1:0] stream_reg;
  reg  [       `TCB_STREAM_W-1:0] stream_next;
  reg  [        `TCB_CLASS_W-1:0] class_reg;
  reg  [        `TCB_CLASS_W-1:0] class_next;
  reg                             nosnoop_reg;
  reg                             nosnoop_next;
  reg  [       `TCB_AXI_ID_W-1:0] id_reg;
  reg  [       `TCB_AXI_ID_W-1:0] id_next;
  reg  [$clog2(RTAG_ENTRIES)-1:0] rtag_reg;
  reg  [$clog2(RTAG_ENTRIES)-1:0] rtag_next;
  reg                             fence_reg;
  reg                             fence_next;
  reg  [             FENCE_W-1:0] fence_idx_reg;
  reg  [             FENCE_W-1:0] fence_idx_next;

  wire [             COUNT_W-1:0] in_beats;
  // verilator lint_off UNUSEDSIGNAL
  // The wrap container is counted in whole lines
  wire [             BYTES_W-1:0] in_bytes;
  // verilator lint_on UNUSEDSIGNAL
  wire [            OFFSET_W-1:0] in_size_low;
  wire                            in_wrap;
  wire                            in_whole;
  wire [              WRAP_W-1:0] in_wrap_mask;

  wire [              SPAN_W-1:0] span;
  wire [              SPAN_W-1:0] fit;
  wire [             COUNT_W-1:0] fit_beats;
  wire                            last_op;
  wire [             COUNT_W-1:0] op_beats;
  wire [              WRAP_W-1:0] line_step;
  wire [              LINE_W-1:0] line_after;
  wire                            fire;
  wire                            take;

  // Size the new burst. A wrap container of at most one line, or any FIXED
  // burst, stays one line op however its beats fall.
  assign in_beats = {1'b0, s_ar_len} + 1'b1;
  assign in_bytes = {{OFFSET_W{1'b0}}, in_beats} << s_ar_size;
  assign in_size_low = ~({OFFSET_W{1'b1}} << s_ar_size);
  assign in_wrap = (s_ar_burst == `TCB_BURST_WRAP);
  assign in_wrap_mask = in_bytes[OFFSET_W+WRAP_W-1:OFFSET_W] - {{(WRAP_W - 1) {1'b0}}, 1'b1};
  assign in_whole = (s_ar_burst == `TCB_BURST_FIXED) |
      (in_wrap & (in_bytes[BYTES_W-1:OFFSET_W] <= {{(COUNT_W - 1) {1'b0}}, 1'b1}));

  // Count the beats that fit in the rest of this line
  assign span = LINE_BYTES - {1'b0, first_reg ? start_reg : {OFFSET_W{1'b0}}};
  assign fit = span >> size_reg;
  assign fit_beats = {{(COUNT_W - SPAN_W) {1'b0}}, fit};
  assign last_op = whole_reg | (left_reg <= fit_beats);
  assign op_beats = last_op ? left_reg : fit_beats;

  // Step to the next line, inside the wrap container for WRAP
  assign line_step = line_reg[WRAP_W-1:0] + 1'b1;
  assign line_after = {
    line_reg[LINE_W-1:WRAP_W], (line_reg[WRAP_W-1:0] & ~wrap_mask_reg) | (line_step & wrap_mask_reg)
  };

  assign fire = valid_reg & m_ralloc_ready;
  assign s_ar_ready = ~valid_reg | (fire & last_op);
  assign take = s_ar_valid & s_ar_ready;

  // Keep the burst's fence for all its line ops until the fence's commit event
  always @(*) begin
    fence_next = fence_reg & ~fence_vec[fence_idx_reg];
    fence_idx_next = fence_idx_reg;
    if (take) begin
      fence_next = s_ar_fence_valid;
      fence_idx_next = s_ar_fence_idx;
    end
  end

  // Load a burst or advance by one line op
  always @(*) begin
    valid_next     = valid_reg;
    line_next      = line_reg;
    left_next      = left_reg;
    size_next      = size_reg;
    start_next     = start_reg;
    first_next     = first_reg;
    whole_next     = whole_reg;
    wrap_next      = wrap_reg;
    wrap_mask_next = wrap_mask_reg;
    stream_next    = stream_reg;
    class_next     = class_reg;
    nosnoop_next   = nosnoop_reg;
    id_next        = id_reg;
    rtag_next      = rtag_reg;
    if (take) begin
      valid_next     = 1'b1;
      line_next      = s_ar_addr[`TCB_AXI_ADDR_W-1:OFFSET_W];
      left_next      = in_beats;
      size_next      = s_ar_size;
      start_next     = s_ar_addr[OFFSET_W-1:0] & ~in_size_low;
      first_next     = 1'b1;
      whole_next     = in_whole;
      wrap_next      = in_wrap;
      wrap_mask_next = in_wrap_mask;
      stream_next    = s_ar_stream;
      class_next     = s_ar_class;
      nosnoop_next   = s_ar_nosnoop;
      id_next        = s_ar_id;
      rtag_next      = s_ar_rtag;
    end else if (fire) begin
      if (last_op) begin
        valid_next = 1'b0;
      end else begin
        line_next  = wrap_reg ? line_after : line_reg + 1'b1;
        left_next  = left_reg - op_beats;
        first_next = 1'b0;
      end
    end
  end

  // Update control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      fence_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      fence_reg <= fence_next;
    end
  end

  // Update line op fields
  always @(posedge clk) begin
    line_reg      <= line_next;
    left_reg      <= left_next;
    size_reg      <= size_next;
    start_reg     <= start_next;
    first_reg     <= first_next;
    whole_reg     <= whole_next;
    wrap_reg      <= wrap_next;
    wrap_mask_reg <= wrap_mask_next;
    stream_reg    <= stream_next;
    class_reg     <= class_next;
    nosnoop_reg   <= nosnoop_next;
    id_reg        <= id_next;
    rtag_reg      <= rtag_next;
    fence_idx_reg <= fence_idx_next;
  end

  assign m_ralloc_valid = valid_reg;
  assign m_ralloc_stream = stream_reg;
  assign m_ralloc_class = class_reg;
  assign m_ralloc_nosnoop = nosnoop_reg;
  assign m_ralloc_id = id_reg;
  assign m_ralloc_rtag = rtag_reg;
  assign m_ralloc_first = first_reg;
  assign m_ralloc_last = last_op;
  assign m_ralloc_beats = op_beats[`TCB_AXI_LEN_W-1:0] - 1'b1;
  assign m_ralloc_addr = line_reg;
  assign m_ralloc_fence_valid = fence_reg;
  assign m_ralloc_fence_idx = fence_idx_reg;
  assign op_valid = valid_reg;

endmodule
