// Acquire pick of one tracker array

`include "tcb_defines.vh"

module tcb_qos_arb_pick #(
    parameter NUM = 128,
    parameter NUM_STREAMS = 64,
    parameter AGE_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // Requests from the tracker array
    input wire [              NUM-1:0] acq_req_vec,
    input wire [              NUM-1:0] acq_lat_vec,
    input wire [NUM*`TCB_STREAM_W-1:0] acq_stream_bus,

    // Current slot of the slot table
    input wire                     slot_valid,
    input wire [`TCB_STREAM_W-1:0] slot_stream,

    // Pick to the tracker's hold register
    output wire                   acq_pick_valid,
    output wire [$clog2(NUM)-1:0] acq_pick_idx,
    input  wire                   acq_pick_take
);

  localparam IDX_W = $clog2(NUM);

  wire lat_valid;
  wire [IDX_W-1:0] lat_idx;
  wire bulk_valid;
  wire [IDX_W-1:0] bulk_idx;

  // Pick latency-class acquires by slot, then by age
  tcb_qos_arb_lat #(
      .NUM      (NUM),
      .AGE_DEPTH(AGE_DEPTH)
  ) u_lat (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (acq_req_vec & acq_lat_vec),
      .stream_bus (acq_stream_bus),
      .slot_valid (slot_valid),
      .slot_stream(slot_stream),
      .pick_valid (lat_valid),
      .pick_idx   (lat_idx),
      .take       (acq_pick_take & lat_valid)
  );

  // Pick bulk acquires round robin by stream
  tcb_qos_arb_bulk #(
      .NUM        (NUM),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_bulk (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (acq_req_vec & ~acq_lat_vec),
      .stream_bus(acq_stream_bus),
      .cand_valid(bulk_valid),
      .cand_idx  (bulk_idx),
      .take      (acq_pick_take & ~lat_valid)
  );

  // Offer a latency pick ahead of the bulk candidate
  assign acq_pick_valid = lat_valid | bulk_valid;
  assign acq_pick_idx   = lat_valid ? lat_idx : bulk_idx;

endmodule
