// Skid buffer

module tcb_skid #(
    parameter WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,

    // Second entry, younger than the output entry
    output wire             hold_valid,
    output wire [WIDTH-1:0] hold_data
);

  reg              out_valid_reg;
  reg              out_valid_next;
  reg  [WIDTH-1:0] out_data_reg;
  reg  [WIDTH-1:0] out_data_next;
  reg              hold_valid_reg;
  reg              hold_valid_next;
  reg  [WIDTH-1:0] hold_data_reg;
  reg  [WIDTH-1:0] hold_data_next;

  wire             in_fire;
  wire             out_fire;

  // Take input while the hold entry is empty, so ready is registered
  assign s_ready    = rst_n & ~hold_valid_reg;
  assign m_valid    = out_valid_reg;
  assign m_data     = out_data_reg;
  assign hold_valid = hold_valid_reg;
  assign hold_data  = hold_data_reg;

  assign in_fire    = s_valid & s_ready;
  assign out_fire   = out_valid_reg & m_ready;

  // Compute next state
  always @(*) begin
    out_valid_next  = out_valid_reg;
    out_data_next   = out_data_reg;
    hold_valid_next = hold_valid_reg;
    hold_data_next  = hold_data_reg;
    if (out_fire | ~out_valid_reg) begin
      if (hold_valid_reg) begin
        out_valid_next  = 1'b1;
        out_data_next   = hold_data_reg;
        hold_valid_next = 1'b0;
      end else begin
        out_valid_next = in_fire;
        out_data_next  = s_data;
      end
    end else if (in_fire) begin
      hold_valid_next = 1'b1;
      hold_data_next  = s_data;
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

  // Load payload
  always @(posedge clk) begin
    out_data_reg  <= out_data_next;
    hold_data_reg <= hold_data_next;
  end

endmodule
