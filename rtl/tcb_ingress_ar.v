// Read address buffer

module tcb_ingress_ar #(
    parameter WIDTH       = 8,
    parameter WAIT_W      = 3,
    parameter ORDER_W     = 2,
    parameter TAG_W       = 7,
    parameter NUM_WT      = 128,
    parameter NUM_STREAMS = 64,
    parameter STREAM_W    = 6,
    parameter STREAM_LSB  = 0
) (
    input wire clk,
    input wire rst_n,

    // AR at the port, with the writes and atomics it must wait for
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    input  wire [ WAIT_W-1:0] s_wait,
    input  wire [ORDER_W-1:0] s_order,

    // Oldest write of the AW pipe allocated its last line op
    input wire write_done,

    // Write allocations, streams with an uncommitted write, and commit events
    input wire                      write_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Stream bits above the stream count are zero in builds with fewer streams
    input wire [      STREAM_W-1:0] write_stream,
    // verilator lint_on UNUSEDSIGNAL
    input wire [$clog2(NUM_WT)-1:0] write_idx,
    input wire [   NUM_STREAMS-1:0] stream_busy,
    input wire [        NUM_WT-1:0] fence_vec,

    // Oldest atomic of the AW pipe took its R order entry
    input wire order_done,

    // R order entry, taken by the oldest AR without one
    input  wire             order_room,
    input  wire [TAG_W-1:0] order_tag,
    output wire             m_order_valid,
    output reg  [WIDTH-1:0] m_order_data,
    output wire             order_first,

    // Oldest AR, free to leave once its wait is zero and it has its entry
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [TAG_W-1:0] m_tag,
    output wire             m_clear,
    output wire             m_ordered,

    // Fence of the oldest AR, with this cycle's commit event applied
    output wire                      m_fence_valid,
    output wire [$clog2(NUM_WT)-1:0] m_fence_idx,

    output wire hold_valid
);

  localparam [1:0] PICK_NONE = 2'd0;
  localparam [1:0] PICK_OUT = 2'd1;
  localparam [1:0] PICK_HOLD = 2'd2;
  localparam [1:0] PICK_IN = 2'd3;
  localparam FENCE_W = $clog2(NUM_WT);
  localparam SEL_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam [WAIT_W-1:0] WAIT_ONE = {{(WAIT_W - 1) {1'b0}}, 1'b1};

  reg                out_valid_reg;
  reg                out_valid_next;
  reg  [  WIDTH-1:0] out_data_reg;
  reg  [  WIDTH-1:0] out_data_next;
  reg  [ WAIT_W-1:0] out_wait_reg;
  reg  [ WAIT_W-1:0] out_wait_next;
  reg  [ORDER_W-1:0] out_order_reg;
  reg  [ORDER_W-1:0] out_order_next;
  reg                out_ordered_reg;
  reg                out_ordered_next;
  reg  [  TAG_W-1:0] out_tag_reg;
  reg  [  TAG_W-1:0] out_tag_next;
  reg                hold_valid_reg;
  reg                hold_valid_next;
  reg  [  WIDTH-1:0] hold_data_reg;
  reg  [  WIDTH-1:0] hold_data_next;
  reg  [ WAIT_W-1:0] hold_wait_reg;
  reg  [ WAIT_W-1:0] hold_wait_next;
  reg  [ORDER_W-1:0] hold_order_reg;
  reg  [ORDER_W-1:0] hold_order_next;
  reg                hold_ordered_reg;
  reg                hold_ordered_next;
  reg  [  TAG_W-1:0] hold_tag_reg;
  reg  [  TAG_W-1:0] hold_tag_next;

  // Fence of each entry, the youngest uncommitted write accepted no later than its AR, and
  // a table read due for an AR taken in the previous cycle
  reg  [FENCE_W-1:0] last_write_reg      [0:NUM_STREAMS-1];
  reg                out_fence_reg;
  reg                out_fence_next;
  reg  [FENCE_W-1:0] out_fence_idx_reg;
  reg  [FENCE_W-1:0] out_fence_idx_next;
  reg                out_lookup_reg;
  reg                out_lookup_next;
  reg                hold_fence_reg;
  reg                hold_fence_next;
  reg  [FENCE_W-1:0] hold_fence_idx_reg;
  reg  [FENCE_W-1:0] hold_fence_idx_next;
  reg                hold_lookup_reg;
  reg                hold_lookup_next;

  wire               in_fire;
  wire               out_fire;
  wire [ WAIT_W-1:0] in_left;
  wire [ WAIT_W-1:0] out_left;
  wire [ WAIT_W-1:0] hold_left;
  wire [ORDER_W-1:0] in_order_left;
  wire [ORDER_W-1:0] out_order_left;
  wire [ORDER_W-1:0] hold_order_left;
  reg  [        1:0] pick;
  wire               take_out;
  wire               take_hold;
  wire               take_in;
  wire               in_fence;
  wire               in_lookup;
  wire [  SEL_W-1:0] lookup_stream;
  wire [FENCE_W-1:0] lookup_idx;
  wire               lookup_fence;
  wire               out_capture;
  wire               out_fence;
  wire [FENCE_W-1:0] out_fence_idx;
  wire               hold_capture;
  wire               hold_fence;
  wire [FENCE_W-1:0] hold_fence_idx;

  // Count down without passing zero
  function [WAIT_W-1:0] count_down;
    input [WAIT_W-1:0] count;
    input step;
    begin
      count_down = count - {{(WAIT_W - 1) {1'b0}}, step & (count != {WAIT_W{1'b0}})};
    end
  endfunction

  function [ORDER_W-1:0] order_down;
    input [ORDER_W-1:0] count;
    input step;
    begin
      order_down = count - {{(ORDER_W - 1) {1'b0}}, step & (count != {ORDER_W{1'b0}})};
    end
  endfunction

  assign s_ready = rst_n & ~hold_valid_reg;
  assign in_fire = s_valid & s_ready;
  assign out_fire = out_valid_reg & m_ready;
  assign in_left = count_down(s_wait, write_done);
  assign out_left = count_down(out_wait_reg, write_done);
  assign hold_left = count_down(hold_wait_reg, write_done);
  assign in_order_left = order_down(s_order, order_done);
  assign out_order_left = order_down(out_order_reg, order_done);
  assign hold_order_left = order_down(hold_order_reg, order_done);

  // Pick the oldest AR without an R order entry once no older atomic waits
  always @(*) begin
    pick = PICK_NONE;
    m_order_data = s_data;
    if (out_valid_reg & ~out_ordered_reg) begin
      if (out_order_left == {ORDER_W{1'b0}}) pick = PICK_OUT;
      m_order_data = out_data_reg;
    end else if (hold_valid_reg & ~hold_ordered_reg) begin
      if (hold_order_left == {ORDER_W{1'b0}}) pick = PICK_HOLD;
      m_order_data = hold_data_reg;
    end else if (in_fire & (in_order_left == {ORDER_W{1'b0}})) begin
      pick = PICK_IN;
    end
  end

  assign m_order_valid = order_room & (pick != PICK_NONE);
  assign take_out = order_room & (pick == PICK_OUT);
  assign take_hold = order_room & (pick == PICK_HOLD);
  assign take_in = order_room & (pick == PICK_IN);

  // Hold back a younger atomic while an AR ahead of it has no entry
  assign order_first = (out_valid_reg & ~out_ordered_reg & (out_order_reg == {ORDER_W{1'b0}})) |
      (hold_valid_reg & ~hold_ordered_reg & (hold_order_reg == {ORDER_W{1'b0}}));

  // Move entries and count their waits down
  always @(*) begin
    out_valid_next    = out_valid_reg;
    out_data_next     = out_data_reg;
    out_wait_next     = out_left;
    out_order_next    = out_order_left;
    out_ordered_next  = out_ordered_reg | take_out;
    out_tag_next      = take_out ? order_tag : out_tag_reg;
    hold_valid_next   = hold_valid_reg;
    hold_data_next    = hold_data_reg;
    hold_wait_next    = hold_left;
    hold_order_next   = hold_order_left;
    hold_ordered_next = hold_ordered_reg | take_hold;
    hold_tag_next     = take_hold ? order_tag : hold_tag_reg;
    if (out_fire | ~out_valid_reg) begin
      if (hold_valid_reg) begin
        out_valid_next   = 1'b1;
        out_data_next    = hold_data_reg;
        out_wait_next    = hold_left;
        out_order_next   = hold_order_left;
        out_ordered_next = hold_ordered_reg | take_hold;
        out_tag_next     = take_hold ? order_tag : hold_tag_reg;
        hold_valid_next  = 1'b0;
      end else begin
        out_valid_next   = in_fire;
        out_data_next    = s_data;
        out_wait_next    = in_left;
        out_order_next   = in_order_left;
        out_ordered_next = take_in;
        out_tag_next     = order_tag;
      end
    end else if (in_fire) begin
      hold_valid_next   = 1'b1;
      hold_data_next    = s_data;
      hold_wait_next    = in_left;
      hold_order_next   = in_order_left;
      hold_ordered_next = take_in;
      hold_tag_next     = order_tag;
    end
  end

  // Update valid flags and counts
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg    <= 1'b0;
      out_ordered_reg  <= 1'b0;
      out_wait_reg     <= {WAIT_W{1'b0}};
      out_order_reg    <= {ORDER_W{1'b0}};
      hold_valid_reg   <= 1'b0;
      hold_ordered_reg <= 1'b0;
      hold_wait_reg    <= {WAIT_W{1'b0}};
      hold_order_reg   <= {ORDER_W{1'b0}};
    end else begin
      out_valid_reg    <= out_valid_next;
      out_ordered_reg  <= out_ordered_next;
      out_wait_reg     <= out_wait_next;
      out_order_reg    <= out_order_next;
      hold_valid_reg   <= hold_valid_next;
      hold_ordered_reg <= hold_ordered_next;
      hold_wait_reg    <= hold_wait_next;
      hold_order_reg   <= hold_order_next;
    end
  end

  // Load payload and tags
  always @(posedge clk) begin
    out_data_reg  <= out_data_next;
    out_tag_reg   <= out_tag_next;
    hold_data_reg <= hold_data_next;
    hold_tag_reg  <= hold_tag_next;
  end

  // Record the last write allocated in each stream
  always @(posedge clk) begin
    if (write_valid) begin
      last_write_reg[write_stream[SEL_W-1:0]] <= write_idx;
    end
  end

  // Take the write whose last line op brings the wait to zero. An AR with no older write
  // left to allocate reads the table one cycle after its handshake, which keeps the read off
  // the port. No write of its stream allocates in the handshake cycle or the next, so the
  // table still holds the youngest older write then.
  assign in_fence = write_done & (s_wait == WAIT_ONE);
  assign in_lookup = (s_wait == {WAIT_W{1'b0}});
  assign lookup_stream = hold_lookup_reg ? hold_data_reg[STREAM_LSB+:SEL_W] :
      out_data_reg[STREAM_LSB+:SEL_W];
  assign lookup_idx = last_write_reg[lookup_stream];
  assign lookup_fence = stream_busy[lookup_stream] & ~fence_vec[lookup_idx];

  // Drop a fence at its commit event, before its index can be reused
  assign out_capture = write_done & (out_wait_reg == WAIT_ONE);
  assign out_fence = out_capture | (out_lookup_reg ? lookup_fence :
      out_fence_reg & ~fence_vec[out_fence_idx_reg]);
  assign out_fence_idx = out_capture ? write_idx : out_lookup_reg ? lookup_idx : out_fence_idx_reg;
  assign hold_capture = write_done & (hold_wait_reg == WAIT_ONE);
  assign hold_fence = hold_capture | (hold_lookup_reg ? lookup_fence :
      hold_fence_reg & ~fence_vec[hold_fence_idx_reg]);
  assign hold_fence_idx = hold_capture ? write_idx : hold_lookup_reg ? lookup_idx :
      hold_fence_idx_reg;
  assign m_fence_valid = out_fence;
  assign m_fence_idx = out_fence_idx;

  // Move fences with their entries
  always @(*) begin
    out_fence_next      = out_fence;
    out_fence_idx_next  = out_fence_idx;
    out_lookup_next     = 1'b0;
    hold_fence_next     = hold_fence;
    hold_fence_idx_next = hold_fence_idx;
    hold_lookup_next    = 1'b0;
    if (out_fire | ~out_valid_reg) begin
      if (hold_valid_reg) begin
        out_fence_next     = hold_fence;
        out_fence_idx_next = hold_fence_idx;
      end else begin
        out_fence_next     = in_fence;
        out_fence_idx_next = write_idx;
        out_lookup_next    = in_fire & in_lookup;
      end
    end else if (in_fire) begin
      hold_fence_next     = in_fence;
      hold_fence_idx_next = write_idx;
      hold_lookup_next    = in_lookup;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_fence_reg   <= 1'b0;
      out_lookup_reg  <= 1'b0;
      hold_fence_reg  <= 1'b0;
      hold_lookup_reg <= 1'b0;
    end else begin
      out_fence_reg   <= out_fence_next;
      out_lookup_reg  <= out_lookup_next;
      hold_fence_reg  <= hold_fence_next;
      hold_lookup_reg <= hold_lookup_next;
    end
  end

  always @(posedge clk) begin
    out_fence_idx_reg  <= out_fence_idx_next;
    hold_fence_idx_reg <= hold_fence_idx_next;
  end

  assign m_valid    = out_valid_reg;
  assign m_data     = out_data_reg;
  assign m_tag      = out_ordered_reg ? out_tag_reg : order_tag;
  assign m_clear    = (out_wait_reg == {WAIT_W{1'b0}});
  assign m_ordered  = out_ordered_reg | take_out;
  assign hold_valid = hold_valid_reg;

endmodule
