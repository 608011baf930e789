// Acquire hold checker

module tcb_acq_hold_chk #(
    parameter NUM = 128,
    parameter PAYLOAD_W = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [        NUM-1:0] want_vec,
    input logic [        NUM-1:0] req_vec,
    input logic                   pick_valid,
    input logic [$clog2(NUM)-1:0] pick_idx,
    input logic                   pick_latency,
    input logic                   pick_ready,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [$clog2(NUM)-1:0] m_idx,
    input logic [  PAYLOAD_W-1:0] m_payload,
    input logic                   m_latency,
    input logic                   hold_valid
);

  logic bulk_refused;
  logic lat_offered;

  assign bulk_refused = m_valid && !m_ready && !m_latency;
  assign lat_offered  = pick_valid && pick_latency && req_vec[pick_idx];

  // The held tracker is never offered to the arbiter
  a_hold_hidden :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> !req_vec[m_idx]);

  // A refused bulk acquire gives way to an offered latency pick at once
  a_bulk_gives_way :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_refused && lat_offered |-> pick_ready);

  a_latency_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bulk_refused && lat_offered |=> hold_valid && m_latency && m_idx == $past(
      pick_idx
  ));

  // The displaced tracker asks again if it still wants its acquire
  a_bulk_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      bulk_refused && lat_offered |=> req_vec[$past(
      m_idx
  )] == want_vec[$past(
      m_idx
  )]);

  // Any other refused acquire stays unchanged
  a_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_ready && !(bulk_refused && lat_offered) |=> hold_valid && $stable(
      m_idx
  ) && $stable(
      m_payload
  ) && $stable(
      m_latency
  ));

  // A pick is taken only into a free, sent or displaced hold
  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_ready == (!m_valid || m_ready || (bulk_refused && lat_offered)));

endmodule

bind tcb_acq_hold tcb_acq_hold_chk #(
    .NUM(NUM),
    .PAYLOAD_W(PAYLOAD_W)
) u_tcb_acq_hold_chk (
    .clk(clk),
    .rst_n(rst_n),
    .want_vec(want_vec),
    .req_vec(req_vec),
    .pick_valid(pick_valid),
    .pick_idx(pick_idx),
    .pick_latency(pick_latency),
    .pick_ready(pick_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_idx(m_idx),
    .m_payload(m_payload),
    .m_latency(m_latency),
    .hold_valid(hold_valid_reg)
);
