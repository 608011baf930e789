// One-hot to index encoder

module tcb_cam_encode #(
    parameter ENTRIES = 256,
    parameter INDEX_W = 8
) (
    input  wire [ENTRIES-1:0] onehot,
    output wire               any,
    output wire [INDEX_W-1:0] index
);

  genvar b;
  genvar e;
  generate
    for (b = 0; b < INDEX_W; b = b + 1) begin : g_bit
      wire [ENTRIES-1:0] select;
      for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
        localparam [INDEX_W-1:0] ENTRY = e;
        assign select[e] = onehot[e] & ENTRY[b];
      end
      assign index[b] = |select;
    end
  endgenerate

  assign any = |onehot;

endmodule
