// AXI ID to stream map

`include "tcb_defines.vh"

module tcb_ingress_stream_map #(
    parameter NUM_STREAMS = 64
) (
    input wire clk,
    input wire rst_n,

    // Register access, four IDs per word
    input  wire                       wr_en,
    input  wire [                5:0] wr_word,
    input  wire [`TCB_APB_DATA_W-1:0] wr_data,
    input  wire [                3:0] wr_strb,
    input  wire [                5:0] rd_word,
    output wire [`TCB_APB_DATA_W-1:0] rd_data,

    // Lookups
    input  wire [`TCB_AXI_ID_W-1:0] wmap_id,
    output wire [`TCB_STREAM_W-1:0] wmap_stream,
    input  wire [`TCB_AXI_ID_W-1:0] rmap_id,
    output wire [`TCB_STREAM_W-1:0] rmap_stream
);

  localparam NUM_IDS = 1 << `TCB_AXI_ID_W;

  // Only the bits that can name a stream are kept
  localparam MAP_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam BYTE_W = 8;
  localparam LANES = 4;

  reg [NUM_IDS*MAP_W-1:0] map_reg;
  reg [NUM_IDS*MAP_W-1:0] map_next;

  // Write by byte lane
  integer id;

  always @(*) begin
    map_next = map_reg;
    for (id = 0; id < NUM_IDS; id = id + 1) begin
      if (wr_en && wr_word == id[7:2] && wr_strb[id[1:0]]) begin
        map_next[id*MAP_W+:MAP_W] = wr_data[id[1:0]*BYTE_W+:MAP_W];
      end
    end
  end

  // Reset: stream = ID modulo the stream count
  integer reset_id;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (reset_id = 0; reset_id < NUM_IDS; reset_id = reset_id + 1) begin
        map_reg[reset_id*MAP_W+:MAP_W] <= reset_id[MAP_W-1:0];
      end
    end else begin
      map_reg <= map_next;
    end
  end

  // Read back a word
  reg [`TCB_APB_DATA_W-1:0] rd_word_data;
  integer lane;

  always @(*) begin
    rd_word_data = {`TCB_APB_DATA_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      rd_word_data[lane*BYTE_W+:MAP_W] = map_reg[{rd_word, lane[1:0]}*MAP_W+:MAP_W];
    end
  end

  assign rd_data = rd_word_data;

  // Lookups
  wire [MAP_W-1:0] wmap_entry = map_reg[wmap_id*MAP_W+:MAP_W];
  wire [MAP_W-1:0] rmap_entry = map_reg[rmap_id*MAP_W+:MAP_W];

  generate
    if (MAP_W < `TCB_STREAM_W) begin : gen_pad
      assign wmap_stream = {{(`TCB_STREAM_W - MAP_W) {1'b0}}, wmap_entry};
      assign rmap_stream = {{(`TCB_STREAM_W - MAP_W) {1'b0}}, rmap_entry};
    end else begin : gen_full
      assign wmap_stream = wmap_entry;
      assign rmap_stream = rmap_entry;
    end
  endgenerate

endmodule
