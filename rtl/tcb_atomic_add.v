// Atomic lane adder

module tcb_atomic_add #(
    parameter WIDTH = 64,
    parameter SPLIT = 32,
    parameter BLOCK = 4
) (
    input wire [WIDTH-1:0] a,
    input wire [WIDTH-1:0] b,
    input wire             join_words,

    output wire [WIDTH-1:0] sum
);

  localparam BLOCKS = WIDTH / BLOCK;
  localparam SPLIT_BLOCK = SPLIT / BLOCK;

  // verilator lint_off UNUSEDSIGNAL
  // The carry out of the top block is dropped, because the add wraps
  wire [BLOCKS-1:0] carry_zero;
  wire [BLOCKS-1:0] carry_one;
  // verilator lint_on UNUSEDSIGNAL
  wire [BLOCKS-1:0] carry_in;

  // Add each block for both carries in
  // Synthesis turns a wide add into a ripple chain that does not fit the
  // stage, so the lane is built as a carry-select adder of short blocks.
  genvar block;
  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
      wire [BLOCK-1:0] a_block = a[block*BLOCK+:BLOCK];
      wire [BLOCK-1:0] b_block = b[block*BLOCK+:BLOCK];
      wire [  BLOCK:0] sum_zero = {1'b0, a_block} + {1'b0, b_block};
      wire [  BLOCK:0] sum_one = {1'b0, a_block} + {1'b0, b_block} + 1'b1;

      assign carry_zero[block] = sum_zero[BLOCK];
      assign carry_one[block] = sum_one[BLOCK];
      assign sum[block*BLOCK+:BLOCK] = carry_in[block] ? sum_one[BLOCK-1:0] : sum_zero[BLOCK-1:0];
    end
  endgenerate

  // Chain the block carries; the carry into the upper word passes only for
  // an 8-byte add
  generate
    for (block = 0; block + 1 < BLOCKS; block = block + 1) begin : g_chain
      wire carry_out = carry_zero[block] | (carry_one[block] & carry_in[block]);

      if (block + 1 == SPLIT_BLOCK) begin : g_split
        assign carry_in[block+1] = carry_out & join_words;
      end else begin : g_pass
        assign carry_in[block+1] = carry_out;
      end
    end
  endgenerate

  assign carry_in[0] = 1'b0;

endmodule
