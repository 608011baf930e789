// Find-first tree

module tcb_find_first #(
    parameter N = 128
) (
    input  wire [        N-1:0] req,
    output wire                 found,
    output wire [$clog2(N)-1:0] idx
);

  localparam W = $clog2(N);
  localparam P = 1 << W;

  // Heap of nodes, leaves at P to 2P-1
  wire [  2*P-1:1] node_found;
  wire [2*P*W-1:W] node_idx;

  genvar k;
  generate
    for (k = 0; k < P; k = k + 1) begin : g_leaf
      if (k < N) begin : g_req
        assign node_found[P+k] = req[k];
      end else begin : g_pad
        assign node_found[P+k] = 1'b0;
      end
      assign node_idx[(P+k)*W+:W] = k[W-1:0];
    end

    // Lower index wins at every node
    for (k = 1; k < P; k = k + 1) begin : g_node
      assign node_found[k] = node_found[2*k] | node_found[2*k+1];
      assign node_idx[k*W+:W] = node_found[2*k] ? node_idx[2*k*W+:W] : node_idx[(2*k+1)*W+:W];
    end
  endgenerate

  assign found = node_found[1];
  assign idx   = node_idx[W+:W];

endmodule
