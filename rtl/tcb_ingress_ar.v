// Read address buffer

module tcb_ingress_ar #(
    parameter WIDTH   = 8,
    parameter WAIT_W  = 3,
    parameter ORDER_W = 2,
    parameter TAG_W   = 7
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

    output wire hold_valid
);

  localparam [1:0] PICK_NONE = 2'd0;
  localparam [1:0] PICK_OUT = 2'd1;
  localparam [1:0] PICK_HOLD = 2'd2;
  localparam [1:0] PICK_IN = 2'd3;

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

  assign m_valid    = out_valid_reg;
  assign m_data     = out_data_reg;
  assign m_tag      = out_ordered_reg ? out_tag_reg : order_tag;
  assign m_clear    = (out_wait_reg == {WAIT_W{1'b0}});
  assign m_ordered  = out_ordered_reg | take_out;
  assign hold_valid = hold_valid_reg;

endmodule
