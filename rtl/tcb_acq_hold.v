// Acquire hold register

module tcb_acq_hold #(
    parameter NUM = 128,
    parameter PAYLOAD_W = 8
) (
    input wire clk,
    input wire rst_n,

    // Trackers wanting an acquire, and the requests shown to the arbiter
    input  wire [NUM-1:0] want_vec,
    output wire [NUM-1:0] req_vec,

    // Arbiter pick with its tracker's payload and class
    input  wire                   pick_valid,
    input  wire [$clog2(NUM)-1:0] pick_idx,
    input  wire [  PAYLOAD_W-1:0] pick_payload,
    input  wire                   pick_latency,
    output wire                   pick_ready,

    // Held acquire to the fabric interface
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [$clog2(NUM)-1:0] m_idx,
    output wire [  PAYLOAD_W-1:0] m_payload,
    output wire                   m_latency
);

  localparam IDX_W = $clog2(NUM);

  reg hold_valid_reg;
  reg [IDX_W-1:0] hold_idx_reg;
  reg [PAYLOAD_W-1:0] hold_payload_reg;
  reg hold_latency_reg;

  // Hide the held tracker from the arbiter. The valid is ANDed in after the shift, because
  // the index has no reset and holds the arbiter's unknown pick until its first bulk load.
  wire [NUM-1:0] hold_onehot = {NUM{hold_valid_reg}} & ({{(NUM - 1) {1'b0}}, 1'b1} << hold_idx_reg);

  assign req_vec = want_vec & ~hold_onehot;

  // Load on a free or sent hold, or when a latency pick displaces a refused bulk acquire.
  // The displaced tracker shows its request again and is picked later, so a full bulk
  // queue in the fabric interface never holds up a latency acquire.
  wire pick_live = pick_valid & req_vec[pick_idx];
  wire fire = m_valid & m_ready;
  wire displace = m_valid & ~m_ready & ~hold_latency_reg & pick_live & pick_latency;
  wire load = ~m_valid | fire | displace;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else if (load) begin
      hold_valid_reg <= pick_live;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      hold_idx_reg <= pick_idx;
      hold_payload_reg <= pick_payload;
      hold_latency_reg <= pick_latency;
    end
  end

  // Offer the acquire while its tracker still wants it
  assign pick_ready = load;
  assign m_valid = hold_valid_reg & want_vec[hold_idx_reg];
  assign m_idx = hold_idx_reg;
  assign m_payload = hold_payload_reg;
  assign m_latency = hold_latency_reg;

endmodule
