// Round-robin pick

module tcb_fabric_rr_pick #(
    parameter NUM = 128
) (
    input  wire [        NUM-1:0] request,
    input  wire [$clog2(NUM)-1:0] pointer,
    output reg  [$clog2(NUM)-1:0] pick
);

  localparam IDX_W = $clog2(NUM);

  reg     [NUM-1:0] upper;
  integer           entry;

  // Take the first request at or above the pointer, else the first of all
  always @(*) begin
    for (entry = 0; entry < NUM; entry = entry + 1) begin
      upper[entry] = request[entry] & (entry >= pointer);
    end
    pick = {IDX_W{1'b0}};
    for (entry = NUM - 1; entry >= 0; entry = entry - 1) begin
      if (request[entry]) begin
        pick = entry[IDX_W-1:0];
      end
    end
    if (|upper) begin
      for (entry = NUM - 1; entry >= 0; entry = entry - 1) begin
        if (upper[entry]) begin
          pick = entry[IDX_W-1:0];
        end
      end
    end
  end

endmodule
