// QoS arbiter

`include "tcb_defines.vh"

module tcb_qos_arb #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128,
    parameter NUM_STREAMS = 64,
    parameter AGE_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // Registers
    input wire [`TCB_NUM_CLASSES*`TCB_RESV_W-1:0] resv_wr,
    input wire [`TCB_NUM_CLASSES*`TCB_RESV_W-1:0] resv_rd,
    input wire [                `TCB_SLOTS*8-1:0] slot_table,

    // Write tracker reservations
    input  wire [                 $clog2(NUM_WT+1)-1:0] wt_free_count,
    input  wire [`TCB_NUM_CLASSES*$clog2(NUM_WT+1)-1:0] wt_class_held,
    input  wire                                         wt_alloc_valid,
    input  wire [                     `TCB_CLASS_W-1:0] wt_alloc_class,
    output wire [                 `TCB_NUM_CLASSES-1:0] wt_class_allow,

    // Write acquire pick
    input  wire [              NUM_WT-1:0] wt_acq_req_vec,
    input  wire [              NUM_WT-1:0] wt_acq_lat_vec,
    input  wire [NUM_WT*`TCB_STREAM_W-1:0] wt_acq_stream_bus,
    output wire                            wt_acq_pick_valid,
    output wire [      $clog2(NUM_WT)-1:0] wt_acq_pick_idx,
    input  wire                            wt_acq_pick_take,

    // Read tracker reservations
    input  wire [                 $clog2(NUM_RT+1)-1:0] rt_free_count,
    input  wire [`TCB_NUM_CLASSES*$clog2(NUM_RT+1)-1:0] rt_class_held,
    input  wire                                         rt_alloc_valid,
    input  wire [                     `TCB_CLASS_W-1:0] rt_alloc_class,
    output wire [                 `TCB_NUM_CLASSES-1:0] rt_class_allow,

    // Read acquire pick
    input  wire [              NUM_RT-1:0] rt_acq_req_vec,
    input  wire [              NUM_RT-1:0] rt_acq_lat_vec,
    input  wire [NUM_RT*`TCB_STREAM_W-1:0] rt_acq_stream_bus,
    output wire                            rt_acq_pick_valid,
    output wire [      $clog2(NUM_RT)-1:0] rt_acq_pick_idx,
    input  wire                            rt_acq_pick_take
);

  localparam SLOT_PTR_W = $clog2(`TCB_SLOTS);
  localparam SLOT_W = 8;
  localparam STREAM_W = `TCB_STREAM_W;

  // Step the slot pointer every cycle and register the slot it reaches.
  // It moves whether or not an acquire is sent, a fixed-cycle service after
  // "A Predictable Communication Assist", section 3, so a slot's stream waits
  // at most one turn of the table.
  reg [SLOT_PTR_W-1:0] slot_ptr_reg;
  reg slot_valid_reg;
  reg [STREAM_W-1:0] slot_stream_reg;
  wire [SLOT_PTR_W-1:0] slot_ptr_next = slot_ptr_reg + 1'b1;
  // verilator lint_off UNUSEDSIGNAL
  // Bit 6 of a slot byte is not a field; the CSR block reads it as zero
  wire [SLOT_W-1:0] slot_entry_next = slot_table[slot_ptr_next*SLOT_W+:SLOT_W];
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_ptr_reg <= {SLOT_PTR_W{1'b0}};
      slot_valid_reg <= 1'b0;
      slot_stream_reg <= {STREAM_W{1'b0}};
    end else begin
      slot_ptr_reg <= slot_ptr_next;
      slot_valid_reg <= slot_entry_next[`TCB_SLOT_VALID_BIT];
      slot_stream_reg <= slot_entry_next[STREAM_W-1:0];
    end
  end

  // Compute the class allows
  tcb_qos_arb_resv #(
      .NUM(NUM_WT)
  ) u_wt_resv (
      .clk        (clk),
      .rst_n      (rst_n),
      .free_count (wt_free_count),
      .class_held (wt_class_held),
      .alloc_valid(wt_alloc_valid),
      .alloc_class(wt_alloc_class),
      .resv       (resv_wr),
      .class_allow(wt_class_allow)
  );

  tcb_qos_arb_resv #(
      .NUM(NUM_RT)
  ) u_rt_resv (
      .clk        (clk),
      .rst_n      (rst_n),
      .free_count (rt_free_count),
      .class_held (rt_class_held),
      .alloc_valid(rt_alloc_valid),
      .alloc_class(rt_alloc_class),
      .resv       (resv_rd),
      .class_allow(rt_class_allow)
  );

  // Pick the acquires
  tcb_qos_arb_pick #(
      .NUM        (NUM_WT),
      .NUM_STREAMS(NUM_STREAMS),
      .AGE_DEPTH  (AGE_DEPTH)
  ) u_wt_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .acq_req_vec   (wt_acq_req_vec),
      .acq_lat_vec   (wt_acq_lat_vec),
      .acq_stream_bus(wt_acq_stream_bus),
      .slot_valid    (slot_valid_reg),
      .slot_stream   (slot_stream_reg),
      .acq_pick_valid(wt_acq_pick_valid),
      .acq_pick_idx  (wt_acq_pick_idx),
      .acq_pick_take (wt_acq_pick_take)
  );

  tcb_qos_arb_pick #(
      .NUM        (NUM_RT),
      .NUM_STREAMS(NUM_STREAMS),
      .AGE_DEPTH  (AGE_DEPTH)
  ) u_rt_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .acq_req_vec   (rt_acq_req_vec),
      .acq_lat_vec   (rt_acq_lat_vec),
      .acq_stream_bus(rt_acq_stream_bus),
      .slot_valid    (slot_valid_reg),
      .slot_stream   (slot_stream_reg),
      .acq_pick_valid(rt_acq_pick_valid),
      .acq_pick_idx  (rt_acq_pick_idx),
      .acq_pick_take (rt_acq_pick_take)
  );

endmodule
