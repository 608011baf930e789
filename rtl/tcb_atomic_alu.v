// Atomic ALU

`include "tcb_defines.vh"

module tcb_atomic_alu (
    input wire [       `TCB_ATOP_W-1:0] atop,
    input wire                          wide,
    input wire                          half,
    input wire [`TCB_OPND_DATA_W/8-1:0] location,
    input wire [  `TCB_OPND_DATA_W-1:0] operand,
    input wire [  `TCB_OPND_DATA_W-1:0] swap,
    input wire [       `TCB_LINE_W-1:0] line,

    output wire [`TCB_OPND_DATA_W-1:0] old_value,
    output reg  [`TCB_OPND_DATA_W-1:0] new_value,
    output wire                        equal
);

  localparam HALF_W = `TCB_OPND_DATA_W;
  localparam LANE_W = 64;
  localparam LANES = HALF_W / LANE_W;

  wire [HALF_W-1:0] location_bits;
  wire [HALF_W-1:0] old_half;
  wire [HALF_W-1:0] sum;

  genvar byte_index;
  genvar lane;

  // Expand the location to bits
  generate
    for (byte_index = 0; byte_index < HALF_W / 8; byte_index = byte_index + 1) begin : g_bits
      assign location_bits[byte_index*8+:8] = {8{location[byte_index]}};
    end
  endgenerate

  // Select the half that holds the location
  assign old_half = half ? line[`TCB_LINE_W-1:HALF_W] : line[HALF_W-1:0];

  // Add in 64-bit lanes, joining the two words of a lane for 8 bytes
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      tcb_atomic_add #(
          .WIDTH(LANE_W),
          .SPLIT(LANE_W / 2)
      ) u_add (
          .a(old_half[lane*LANE_W+:LANE_W]),
          .b(operand[lane*LANE_W+:LANE_W]),
          .join_words(wide),
          .sum(sum[lane*LANE_W+:LANE_W])
      );
    end
  endgenerate

  // Compare within the location only
  assign equal = ~|((old_half ^ operand) & location_bits);

  // Pick the new value
  always @(*) begin
    case (atop)
      `TCB_ATOP_FETCH_ADD: new_value = sum;
      `TCB_ATOP_SWAP: new_value = operand;
      default: new_value = equal ? swap : old_half;
    endcase
  end

  assign old_value = old_half & location_bits;

endmodule
