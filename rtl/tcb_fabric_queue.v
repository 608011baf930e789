// Fabric request queue

module tcb_fabric_queue #(
    parameter DEPTH = 2,
    parameter WIDTH = 51
) (
    input wire clk,
    input wire rst_n,

    input wire             push,
    input wire [WIDTH-1:0] push_data,

    input  wire             pop,
    output wire             empty,
    output wire             full,
    output wire [WIDTH-1:0] head_data
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam integer DEPTH_INDEX = DEPTH;
  localparam [CNT_W-1:0] COUNT_FULL = DEPTH_INDEX[CNT_W-1:0];

  reg [WIDTH-1:0] entry_mem  [0:DEPTH-1];

  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] head_next;
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W-1:0] tail_next;
  reg [CNT_W-1:0] count_reg;
  reg [CNT_W-1:0] count_next;

  // Advance pointers
  always @(*) begin
    head_next  = head_reg;
    tail_next  = tail_reg;
    count_next = count_reg;
    if (push) begin
      tail_next = (tail_reg == LAST) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
    end
    if (pop) begin
      head_next = (head_reg == LAST) ? {PTR_W{1'b0}} : head_reg + 1'b1;
    end
    case ({
      push, pop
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
    if (push) begin
      entry_mem[tail_reg] <= push_data;
    end
  end

  assign empty     = (count_reg == {CNT_W{1'b0}});
  assign full      = (count_reg == COUNT_FULL);
  assign head_data = entry_mem[head_reg];

endmodule
