// CAM compare array

module tcb_cam_compare #(
    parameter ENTRIES = 256,
    parameter KEY_W   = 42
) (
    input  wire [        KEY_W-1:0] key,
    input  wire [ENTRIES*KEY_W-1:0] entry_keys,
    input  wire [      ENTRIES-1:0] entry_valid,
    output wire [      ENTRIES-1:0] match
);

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      assign match[e] = entry_valid[e] & (entry_keys[e*KEY_W+:KEY_W] == key);
    end
  endgenerate

endmodule
