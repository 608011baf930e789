// Fill buffer

module tcb_fill_buffer #(
    parameter DEPTH  = 8,
    parameter IDX_W  = 7,
    parameter DATA_W = 512
) (
    input wire clk,
    input wire rst_n,

    // Push, never refused
    input wire              s_push,
    input wire [ IDX_W-1:0] s_idx,
    input wire [DATA_W-1:0] s_data,

    // Head entry, popped when written into the array
    input  wire              pop,
    output wire              m_valid,
    output wire [ IDX_W-1:0] m_idx,
    output wire [DATA_W-1:0] m_data,

    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];

  reg  [ IDX_W-1:0] idx_mem    [0:DEPTH-1];
  reg  [DATA_W-1:0] data_mem   [0:DEPTH-1];

  reg  [ PTR_W-1:0] head_reg;
  reg  [ PTR_W-1:0] head_next;
  reg  [ PTR_W-1:0] tail_reg;
  reg  [ PTR_W-1:0] tail_next;
  reg  [ CNT_W-1:0] count_reg;
  reg  [ CNT_W-1:0] count_next;

  wire              do_pop;

  assign do_pop = pop & (count_reg != {CNT_W{1'b0}});

  // Advance pointers
  always @(*) begin
    head_next  = head_reg;
    tail_next  = tail_reg;
    count_next = count_reg;
    if (s_push) begin
      tail_next = (tail_reg == LAST) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
    end
    if (do_pop) begin
      head_next = (head_reg == LAST) ? {PTR_W{1'b0}} : head_reg + 1'b1;
    end
    case ({
      s_push, do_pop
    })
      2'b10:   count_next = count_reg + 1'b1;
      2'b01:   count_next = count_reg - 1'b1;
      default: count_next = count_reg;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
    end else begin
      head_reg  <= head_next;
      tail_reg  <= tail_next;
      count_reg <= count_next;
    end
  end

  // Store entry
  always @(posedge clk) begin
    if (s_push) begin
      idx_mem[tail_reg]  <= s_idx;
      data_mem[tail_reg] <= s_data;
    end
  end

  assign m_valid = (count_reg != {CNT_W{1'b0}});
  assign m_idx   = idx_mem[head_reg];
  assign m_data  = data_mem[head_reg];
  assign count   = count_reg;

endmodule
