// Write burst split

`include "tcb_defines.vh"

module tcb_ingress_split #(
    parameter NUM_STREAMS   = 64,
    parameter BURST_ENTRIES = 128
) (
    input wire clk,
    input wire rst_n,

    // Accepted AW
    input  wire                        s_aw_valid,
    output wire                        s_aw_ready,
    input  wire [   `TCB_AXI_ID_W-1:0] s_aw_id,
    input  wire [ `TCB_AXI_ADDR_W-1:0] s_aw_addr,
    input  wire [  `TCB_AXI_LEN_W-1:0] s_aw_len,
    input  wire [ `TCB_AXI_SIZE_W-1:0] s_aw_size,
    input  wire [`TCB_AXI_BURST_W-1:0] s_aw_burst,
    input  wire [    `TCB_CLASS_W-1:0] s_aw_class,
    input  wire                        s_aw_relaxed,
    input  wire                        s_aw_nosnoop,
    input  wire [   `TCB_STREAM_W-1:0] s_aw_stream,
    input  wire                        s_aw_refused,
    input  wire [     `TCB_ATOP_W-1:0] s_aw_atop,
    input  wire [     `TCB_OPND_W-1:0] s_aw_opnd,

    // Burst table entry
    input  wire                             bt_free_valid,
    input  wire [$clog2(BURST_ENTRIES)-1:0] bt_free_tag,
    output wire                             m_bt_valid,
    output wire [        `TCB_AXI_ID_W-1:0] m_bt_id,
    output wire [         `TCB_AXI_LEN_W:0] m_bt_ops,
    output wire                             m_bt_err,

    // Beat walk descriptor
    output wire                             m_walk_valid,
    output wire [   `TCB_LINE_OFFSET_W+3:0] m_walk_addr,
    output wire [       `TCB_AXI_LEN_W-1:0] m_walk_len,
    output wire [      `TCB_AXI_SIZE_W-1:0] m_walk_size,
    output wire [     `TCB_AXI_BURST_W-1:0] m_walk_burst,
    output wire                             m_walk_refused,
    output wire                             m_walk_atomic,
    output wire [          `TCB_OPND_W-1:0] m_walk_opnd,
    output wire [$clog2(BURST_ENTRIES)-1:0] m_walk_tag,

    // Write tracker allocation
    output wire                             m_alloc_valid,
    input  wire                             m_alloc_ready,
    output wire [        `TCB_STREAM_W-1:0] m_alloc_stream,
    output wire [         `TCB_CLASS_W-1:0] m_alloc_class,
    output wire                             m_alloc_relaxed,
    output wire                             m_alloc_nosnoop,
    output wire [          `TCB_ATOP_W-1:0] m_alloc_atop,
    output wire [          `TCB_OPND_W-1:0] m_alloc_opnd,
    output wire [        `TCB_AXI_ID_W-1:0] m_alloc_id,
    output wire [$clog2(BURST_ENTRIES)-1:0] m_alloc_tag,
    output wire [     `TCB_LINE_ADDR_W-1:0] m_alloc_addr,
    input  wire [          NUM_STREAMS-1:0] ring_space,
    input  wire                             slot_queue_space,

    // Line op in the split register, and its burst's last allocation
    output wire                     op_valid,
    output wire [`TCB_STREAM_W-1:0] op_stream,
    output wire                     op_done,

    // Refused bursts
    output wire                       m_err_valid,
    output wire [  `TCB_STREAM_W-1:0] m_err_stream,
    output wire [  `TCB_AXI_ID_W-1:0] m_err_id,
    output wire [`TCB_AXI_ADDR_W-1:0] m_err_addr
);

  localparam TAG_W = $clog2(BURST_ENTRIES);
  localparam OPS_W = `TCB_AXI_LEN_W + 1;
  localparam OFFSET_W = `TCB_LINE_OFFSET_W;
  localparam WALK_ADDR_W = `TCB_LINE_OFFSET_W + 4;
  localparam WRAP_LINES_W = 4;
  localparam TOTAL_W = OPS_W + `TCB_LINE_OFFSET_W;
  localparam LINE_W = `TCB_LINE_ADDR_W;
  localparam STREAM_IDX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  // Split register
  reg                        op_valid_reg;
  reg                        op_valid_next;
  reg  [         LINE_W-1:0] op_line_reg;
  reg  [         LINE_W-1:0] op_line_next;
  reg  [          OPS_W-1:0] op_left_reg;
  reg  [          OPS_W-1:0] op_left_next;
  reg                        op_wrap_reg;
  reg                        op_wrap_next;
  reg  [   WRAP_LINES_W-1:0] op_wrap_lines_reg;
  reg  [   WRAP_LINES_W-1:0] op_wrap_lines_next;
  reg  [  `TCB_STREAM_W-1:0] op_stream_reg;
  reg  [  `TCB_STREAM_W-1:0] op_stream_next;
  reg  [   `TCB_CLASS_W-1:0] op_class_reg;
  reg  [   `TCB_CLASS_W-1:0] op_class_next;
  reg                        op_relaxed_reg;
  reg                        op_relaxed_next;
  reg                        op_nosnoop_reg;
  reg                        op_nosnoop_next;
  reg  [    `TCB_ATOP_W-1:0] op_atop_reg;
  reg  [    `TCB_ATOP_W-1:0] op_atop_next;
  reg  [    `TCB_OPND_W-1:0] op_opnd_reg;
  reg  [    `TCB_OPND_W-1:0] op_opnd_next;
  reg  [  `TCB_AXI_ID_W-1:0] op_id_reg;
  reg  [  `TCB_AXI_ID_W-1:0] op_id_next;
  reg  [          TAG_W-1:0] op_tag_reg;
  reg  [          TAG_W-1:0] op_tag_next;

  // Refused burst report
  reg                        err_valid_reg;
  reg                        err_valid_next;
  reg  [  `TCB_STREAM_W-1:0] err_stream_reg;
  reg  [  `TCB_STREAM_W-1:0] err_stream_next;
  reg  [  `TCB_AXI_ID_W-1:0] err_id_reg;
  reg  [  `TCB_AXI_ID_W-1:0] err_id_next;
  reg  [`TCB_AXI_ADDR_W-1:0] err_addr_reg;
  reg  [`TCB_AXI_ADDR_W-1:0] err_addr_next;

  wire [       OFFSET_W-1:0] size_low;
  wire [       OFFSET_W-1:0] aligned_offset;
  wire [          OPS_W-1:0] beats;
  wire [        TOTAL_W-1:0] total_bytes;
  wire [        TOTAL_W-1:0] last_byte;
  // verilator lint_off UNUSEDSIGNAL
  // Only the line bits of the last byte count lines
  wire [        TOTAL_W-1:0] incr_end;
  // verilator lint_on UNUSEDSIGNAL
  wire [          OPS_W-1:0] incr_ops;
  wire                       revisit;
  wire [          OPS_W-1:0] wrap_ops;
  wire [   WRAP_LINES_W-1:0] wrap_lines;
  reg  [          OPS_W-1:0] burst_ops;

  wire                       last_op;
  wire                       alloc_fire;
  wire                       split_free;
  wire                       aw_take;
  wire                       aw_load;
  wire [         LINE_W-1:0] next_line;
  wire [   WRAP_LINES_W-1:0] wrap_step;

  // Measure the burst
  assign size_low = ~({OFFSET_W{1'b1}} << s_aw_size);
  assign aligned_offset = s_aw_addr[OFFSET_W-1:0] & ~size_low;
  assign beats = {1'b0, s_aw_len} + 1'b1;
  assign total_bytes = {{OFFSET_W{1'b0}}, beats} << s_aw_size;
  assign last_byte = total_bytes - 1'b1;
  assign incr_end = {{(TOTAL_W - OFFSET_W) {1'b0}}, aligned_offset} + last_byte;
  assign incr_ops = incr_end[TOTAL_W-1:OFFSET_W] + 1'b1;
  assign wrap_lines = last_byte[OFFSET_W+WRAP_LINES_W-1:OFFSET_W];

  // A wrap larger than a line that starts inside a line visits that line twice
  assign revisit = (aligned_offset != {OFFSET_W{1'b0}});
  assign wrap_ops = (wrap_lines == {WRAP_LINES_W{1'b0}}) ? {{(OPS_W - 1) {1'b0}}, 1'b1} :
      total_bytes[TOTAL_W-1:OFFSET_W] + {{(OPS_W - 1) {1'b0}}, revisit};

  // Count line ops per burst
  always @(*) begin
    case (s_aw_burst)
      `TCB_BURST_FIXED: burst_ops = {{(OPS_W - 1) {1'b0}}, 1'b1};
      `TCB_BURST_WRAP:  burst_ops = wrap_ops;
      default:          burst_ops = incr_ops;
    endcase
  end

  // Take an AW when the split register frees
  assign alloc_fire = m_alloc_valid & m_alloc_ready;
  assign last_op = (op_left_reg == {{(OPS_W - 1) {1'b0}}, 1'b1});
  assign split_free = ~op_valid_reg | (alloc_fire & last_op);
  assign s_aw_ready = bt_free_valid & (s_aw_refused | split_free);
  assign aw_take = s_aw_valid & s_aw_ready;
  assign aw_load = aw_take & ~s_aw_refused;

  // Step to the next line inside the wrap container
  assign wrap_step = op_line_reg[WRAP_LINES_W-1:0] + 1'b1;
  assign next_line = op_wrap_reg ?
      {op_line_reg[LINE_W-1:WRAP_LINES_W],
       (op_line_reg[WRAP_LINES_W-1:0] & ~op_wrap_lines_reg) | (wrap_step & op_wrap_lines_reg)} :
      op_line_reg + 1'b1;

  // Advance the split register
  always @(*) begin
    op_valid_next      = op_valid_reg;
    op_line_next       = op_line_reg;
    op_left_next       = op_left_reg;
    op_wrap_next       = op_wrap_reg;
    op_wrap_lines_next = op_wrap_lines_reg;
    op_stream_next     = op_stream_reg;
    op_class_next      = op_class_reg;
    op_relaxed_next    = op_relaxed_reg;
    op_nosnoop_next    = op_nosnoop_reg;
    op_atop_next       = op_atop_reg;
    op_opnd_next       = op_opnd_reg;
    op_id_next         = op_id_reg;
    op_tag_next        = op_tag_reg;
    if (aw_load) begin
      op_valid_next      = 1'b1;
      op_line_next       = s_aw_addr[`TCB_AXI_ADDR_W-1:OFFSET_W];
      op_left_next       = burst_ops;
      op_wrap_next       = (s_aw_burst == `TCB_BURST_WRAP);
      op_wrap_lines_next = wrap_lines;
      op_stream_next     = s_aw_stream;
      op_class_next      = s_aw_class;
      op_relaxed_next    = s_aw_relaxed;
      op_nosnoop_next    = s_aw_nosnoop;
      op_atop_next       = s_aw_atop;
      op_opnd_next       = s_aw_opnd;
      op_id_next         = s_aw_id;
      op_tag_next        = bt_free_tag;
    end else if (alloc_fire) begin
      if (last_op) begin
        op_valid_next = 1'b0;
      end else begin
        op_left_next = op_left_reg - 1'b1;
        op_line_next = next_line;
      end
    end
  end

  // Report refused bursts
  always @(*) begin
    err_valid_next  = aw_take & s_aw_refused;
    err_stream_next = err_stream_reg;
    err_id_next     = err_id_reg;
    err_addr_next   = err_addr_reg;
    if (aw_take & s_aw_refused) begin
      err_stream_next = s_aw_stream;
      err_id_next     = s_aw_id;
      err_addr_next   = s_aw_addr;
    end
  end

  // Update control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg  <= 1'b0;
      err_valid_reg <= 1'b0;
    end else begin
      op_valid_reg  <= op_valid_next;
      err_valid_reg <= err_valid_next;
    end
  end

  // Update line op fields
  always @(posedge clk) begin
    op_line_reg       <= op_line_next;
    op_left_reg       <= op_left_next;
    op_wrap_reg       <= op_wrap_next;
    op_wrap_lines_reg <= op_wrap_lines_next;
    op_stream_reg     <= op_stream_next;
    op_class_reg      <= op_class_next;
    op_relaxed_reg    <= op_relaxed_next;
    op_nosnoop_reg    <= op_nosnoop_next;
    op_atop_reg       <= op_atop_next;
    op_opnd_reg       <= op_opnd_next;
    op_id_reg         <= op_id_next;
    op_tag_reg        <= op_tag_next;
  end

  // Update error report fields
  always @(posedge clk) begin
    err_stream_reg <= err_stream_next;
    err_id_reg     <= err_id_next;
    err_addr_reg   <= err_addr_next;
  end

  // Claim a burst table entry with the AW
  assign m_bt_valid = aw_take;
  assign m_bt_id = s_aw_id;
  assign m_bt_ops = s_aw_refused ? {OPS_W{1'b0}} : burst_ops;
  assign m_bt_err = s_aw_refused;

  // Queue the beat walk in AW order
  assign m_walk_valid = aw_take;
  assign m_walk_addr = s_aw_addr[WALK_ADDR_W-1:0];
  assign m_walk_len = s_aw_len;
  assign m_walk_size = s_aw_size;
  assign m_walk_burst = s_aw_burst;
  assign m_walk_refused = s_aw_refused;
  assign m_walk_atomic = ~s_aw_refused & (s_aw_atop != `TCB_ATOP_NONE);
  assign m_walk_opnd = s_aw_opnd;
  assign m_walk_tag = bt_free_tag;

  // Request a write tracker
  // Index the ring space with the bits a stream number of this build has
  assign m_alloc_valid = op_valid_reg & ring_space[op_stream_reg[STREAM_IDX_W-1:0]] &
      slot_queue_space;
  assign m_alloc_stream = op_stream_reg;
  assign m_alloc_class = op_class_reg;
  assign m_alloc_relaxed = op_relaxed_reg;
  assign m_alloc_nosnoop = op_nosnoop_reg;
  assign m_alloc_atop = op_atop_reg;
  assign m_alloc_opnd = op_opnd_reg;
  assign m_alloc_id = op_id_reg;
  assign m_alloc_tag = op_tag_reg;
  assign m_alloc_addr = op_line_reg;

  assign op_valid = op_valid_reg;
  assign op_stream = op_stream_reg;
  assign op_done = alloc_fire & last_op;

  assign m_err_valid = err_valid_reg;
  assign m_err_stream = err_stream_reg;
  assign m_err_id = err_id_reg;
  assign m_err_addr = err_addr_reg;

endmodule
