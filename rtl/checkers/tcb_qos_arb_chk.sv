// QoS arbiter checker

module tcb_qos_arb_chk #(
    parameter NUM = 128,
    parameter AGE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [        NUM-1:0] acq_req_vec,
    input logic [        NUM-1:0] acq_lat_vec,
    input logic                   acq_pick_valid,
    input logic [$clog2(NUM)-1:0] acq_pick_idx,
    input logic                   acq_pick_take,
    input logic                   lat_valid,
    input logic [  AGE_DEPTH-1:0] age_valid,
    input logic [        NUM-1:0] queued
);

  logic started;
  logic [NUM-1:0] req_prev;
  logic [NUM-1:0] lat_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b0;
    else started <= 1'b1;
    req_prev <= acq_req_vec;
    lat_prev <= acq_lat_vec;
  end

  // The age queue is packed and names each queued tracker once
  a_age_packed :
  assert property (@(posedge clk) disable iff (!rst_n) (age_valid & (age_valid + 1'b1)) == '0);

  a_age_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(queued) == $countones(age_valid));

  // A latency pick requested as latency class in the cycle before
  a_lat_pick :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      lat_valid |-> req_prev[acq_pick_idx] && lat_prev[acq_pick_idx]);

  // A bulk pick requested as bulk class in the cycle before
  a_bulk_pick :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      acq_pick_valid && !lat_valid |-> req_prev[acq_pick_idx] && !lat_prev[acq_pick_idx]);

  // A taken pick is not offered again in the next cycle
  a_no_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_pick_valid && acq_pick_take |=> !(acq_pick_valid && acq_pick_idx == $past(
      acq_pick_idx
  )));

endmodule

bind tcb_qos_arb_pick tcb_qos_arb_chk #(
    .NUM(NUM),
    .AGE_DEPTH(AGE_DEPTH)
) u_tcb_qos_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .acq_req_vec(acq_req_vec),
    .acq_lat_vec(acq_lat_vec),
    .acq_pick_valid(acq_pick_valid),
    .acq_pick_idx(acq_pick_idx),
    .acq_pick_take(acq_pick_take),
    .lat_valid(lat_valid),
    .age_valid(u_lat.age_valid_reg),
    .queued(u_lat.queued_reg)
);
