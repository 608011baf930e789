// Index to one-hot decoder

module tcb_cam_decode #(
    parameter ENTRIES = 256,
    parameter INDEX_W = 8
) (
    input  wire               valid,
    input  wire [INDEX_W-1:0] index,
    output wire [ENTRIES-1:0] onehot
);

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      localparam [INDEX_W-1:0] ENTRY = e;
      assign onehot[e] = valid & (index == ENTRY);
    end
  endgenerate

endmodule
