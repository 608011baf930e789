// Round-robin pick

module tcb_rr_pick #(
    parameter NUM = 128
) (
    input  wire [        NUM-1:0] request,
    input  wire [        NUM-1:0] mask,
    output wire                   found,
    output wire [        NUM-1:0] pick,
    output wire [$clog2(NUM)-1:0] pick_idx,
    output wire [        NUM-1:0] mask_next
);

  localparam IDX_W = $clog2(NUM);
  localparam SIZE = 1 << IDX_W;

  // Find-first trees as heaps, leaves at SIZE to 2*SIZE-1. A prefix OR is
  // avoided because ABC shares its terms into a linear chain.
  wire [             NUM-1:0] upper;
  wire [          2*SIZE-1:1] upper_found;
  wire [2*SIZE*IDX_W-1:IDX_W] upper_node;
  wire [          2*SIZE-1:1] all_found;
  wire [2*SIZE*IDX_W-1:IDX_W] all_node;

  assign upper = request & mask;

  genvar node;

  // Load the leaves
  generate
    for (node = 0; node < SIZE; node = node + 1) begin : g_leaf
      if (node < NUM) begin : g_request
        assign upper_found[SIZE+node] = upper[node];
        assign all_found[SIZE+node]   = request[node];
      end else begin : g_pad
        assign upper_found[SIZE+node] = 1'b0;
        assign all_found[SIZE+node]   = 1'b0;
      end
      assign upper_node[(SIZE+node)*IDX_W+:IDX_W] = node[IDX_W-1:0];
      assign all_node[(SIZE+node)*IDX_W+:IDX_W]   = node[IDX_W-1:0];
    end

    // Let the lower index win at every node
    for (node = 1; node < SIZE; node = node + 1) begin : g_node
      assign upper_found[node] = upper_found[2*node] | upper_found[2*node+1];
      assign upper_node[node*IDX_W+:IDX_W] = upper_found[2*node] ?
          upper_node[2*node*IDX_W+:IDX_W] : upper_node[(2*node+1)*IDX_W+:IDX_W];
      assign all_found[node] = all_found[2*node] | all_found[2*node+1];
      assign all_node[node*IDX_W+:IDX_W] = all_found[2*node] ?
          all_node[2*node*IDX_W+:IDX_W] : all_node[(2*node+1)*IDX_W+:IDX_W];
    end
  endgenerate

  // Take the first request at or above the pointer, else the first of all
  assign found    = all_found[1];
  assign pick_idx = upper_found[1] ? upper_node[IDX_W+:IDX_W] : all_node[IDX_W+:IDX_W];

  // Decode the pick and the entries above it
  generate
    for (node = 0; node < NUM; node = node + 1) begin : g_decode
      assign pick[node] = request[node] & (pick_idx == node);
      if (node == 0) begin : g_first
        assign mask_next[node] = 1'b0;
      end else begin : g_above
        assign mask_next[node] = (pick_idx < node);
      end
    end
  endgenerate

endmodule
