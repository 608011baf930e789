// Tracker reservations per class

`include "tcb_defines.vh"

module tcb_qos_arb_resv #(
    parameter NUM = 128
) (
    input wire clk,
    input wire rst_n,

    // Tracker counts, and the allocation of this cycle
    input wire [                 $clog2(NUM+1)-1:0] free_count,
    input wire [`TCB_NUM_CLASSES*$clog2(NUM+1)-1:0] class_held,
    input wire                                      alloc_valid,
    input wire [                  `TCB_CLASS_W-1:0] alloc_class,

    // Register fields and the result
    input  wire [`TCB_NUM_CLASSES*`TCB_RESV_W-1:0] resv,
    output wire [            `TCB_NUM_CLASSES-1:0] class_allow
);

  localparam CNT_W = $clog2(NUM + 1);
  localparam RESV_W = `TCB_RESV_W;
  localparam CLASSES = `TCB_NUM_CLASSES;
  localparam FIELD_W = ((CNT_W > RESV_W) ? CNT_W : RESV_W) + 1;
  localparam SUM_W = FIELD_W + 2;

  // Work out the allows both without and with the allocation of this cycle,
  // counted as held already. The allocation arrives late from the tracker
  // array, so it only selects between the two results.
  wire [CLASSES-1:0] allow_case[0:1];

  genvar with_alloc;
  generate
    for (with_alloc = 0; with_alloc < 2; with_alloc = with_alloc + 1) begin : g_case
      reg [FIELD_W-1:0] free;
      reg [FIELD_W-1:0] held[0:CLASSES-1];
      reg [FIELD_W-1:0] reserved[0:CLASSES-1];
      reg [FIELD_W-1:0] unused[0:CLASSES-1];
      integer c;

      always @(*) begin
        free = {FIELD_W{1'b0}};
        free[CNT_W-1:0] = free_count;
        free = free - with_alloc;
        for (c = 0; c < CLASSES; c = c + 1) begin
          held[c] = {FIELD_W{1'b0}};
          reserved[c] = {FIELD_W{1'b0}};
          held[c][CNT_W-1:0] = class_held[c*CNT_W+:CNT_W];
          held[c] = held[c] + {{(FIELD_W - 1) {1'b0}}, with_alloc == 1 && alloc_class == c[1:0]};
          reserved[c][RESV_W-1:0] = resv[c*RESV_W+:RESV_W];
          unused[c] = (reserved[c] > held[c]) ? reserved[c] - held[c] : {FIELD_W{1'b0}};
        end
      end

      // Sum the unused reservations of the other classes
      wire [SUM_W-1:0] unused_ext0 = {2'b00, unused[0]};
      wire [SUM_W-1:0] unused_ext1 = {2'b00, unused[1]};
      wire [SUM_W-1:0] unused_ext2 = {2'b00, unused[2]};
      wire [SUM_W-1:0] unused_ext3 = {2'b00, unused[3]};
      wire [SUM_W-1:0] others0 = unused_ext1 + unused_ext2 + unused_ext3;
      wire [SUM_W-1:0] others1 = unused_ext0 + unused_ext2 + unused_ext3;
      wire [SUM_W-1:0] others2 = unused_ext0 + unused_ext1 + unused_ext3;

      // Refuse the bulk classes if the count wraps, which needs an allocation with none free
      wire free_ok = ~free[FIELD_W-1];
      wire [SUM_W-1:0] free_ext = {2'b00, free};

      // Bulk classes leave the others' reservations free, class 3 stays within its own
      assign allow_case[with_alloc] = {
        held[3] < reserved[3],
        free_ok & (free_ext > others2),
        free_ok & (free_ext > others1),
        free_ok & (free_ext > others0)
      };
    end
  endgenerate

  reg  [CLASSES-1:0] allow_reg;
  wire [CLASSES-1:0] allow_next = alloc_valid ? allow_case[1] : allow_case[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      allow_reg <= {CLASSES{1'b0}};
    end else begin
      allow_reg <= allow_next;
    end
  end

  assign class_allow = allow_reg;

endmodule
