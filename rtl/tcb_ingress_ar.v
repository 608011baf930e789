// Read address buffer

module tcb_ingress_ar #(
    parameter WIDTH  = 8,
    parameter WAIT_W = 3
) (
    input wire clk,
    input wire rst_n,

    // AR at the port, with the writes it must wait for
    input  wire              s_valid,
    output wire              s_ready,
    input  wire [ WIDTH-1:0] s_data,
    input  wire [WAIT_W-1:0] s_wait,

    // Oldest write of the AW pipe allocated its last line op
    input wire write_done,

    // Oldest AR, free to leave once its wait is zero
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire             m_clear,

    output wire hold_valid
);

  reg               out_valid_reg;
  reg               out_valid_next;
  reg  [ WIDTH-1:0] out_data_reg;
  reg  [ WIDTH-1:0] out_data_next;
  reg  [WAIT_W-1:0] out_wait_reg;
  reg  [WAIT_W-1:0] out_wait_next;
  reg               hold_valid_reg;
  reg               hold_valid_next;
  reg  [ WIDTH-1:0] hold_data_reg;
  reg  [ WIDTH-1:0] hold_data_next;
  reg  [WAIT_W-1:0] hold_wait_reg;
  reg  [WAIT_W-1:0] hold_wait_next;

  wire              in_fire;
  wire              out_fire;
  wire [WAIT_W-1:0] in_left;
  wire [WAIT_W-1:0] out_left;
  wire [WAIT_W-1:0] hold_left;

  // Count down without passing zero
  function [WAIT_W-1:0] count_down;
    input [WAIT_W-1:0] count;
    input step;
    begin
      count_down = count - {{(WAIT_W - 1) {1'b0}}, step & (count != {WAIT_W{1'b0}})};
    end
  endfunction

  assign s_ready   = rst_n & ~hold_valid_reg;
  assign in_fire   = s_valid & s_ready;
  assign out_fire  = out_valid_reg & m_ready;
  assign in_left   = count_down(s_wait, write_done);
  assign out_left  = count_down(out_wait_reg, write_done);
  assign hold_left = count_down(hold_wait_reg, write_done);

  // Move entries and count their waits down
  always @(*) begin
    out_valid_next  = out_valid_reg;
    out_data_next   = out_data_reg;
    out_wait_next   = out_left;
    hold_valid_next = hold_valid_reg;
    hold_data_next  = hold_data_reg;
    hold_wait_next  = hold_left;
    if (out_fire | ~out_valid_reg) begin
      if (hold_valid_reg) begin
        out_valid_next  = 1'b1;
        out_data_next   = hold_data_reg;
        out_wait_next   = hold_left;
        hold_valid_next = 1'b0;
      end else begin
        out_valid_next = in_fire;
        out_data_next  = s_data;
        out_wait_next  = in_left;
      end
    end else if (in_fire) begin
      hold_valid_next = 1'b1;
      hold_data_next  = s_data;
      hold_wait_next  = in_left;
    end
  end

  // Update valid flags
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      hold_valid_reg <= 1'b0;
    end else begin
      out_valid_reg  <= out_valid_next;
      hold_valid_reg <= hold_valid_next;
    end
  end

  // Load payload and waits
  always @(posedge clk) begin
    out_data_reg  <= out_data_next;
    out_wait_reg  <= out_wait_next;
    hold_data_reg <= hold_data_next;
    hold_wait_reg <= hold_wait_next;
  end

  assign m_valid    = out_valid_reg;
  assign m_data     = out_data_reg;
  assign m_clear    = (out_wait_reg == {WAIT_W{1'b0}});
  assign hold_valid = hold_valid_reg;

endmodule
