// Fabric request ages and timeouts

module tcb_fabric_age #(
    parameter NUM   = 128,
    parameter AGE_W = 4
) (
    input wire clk,
    input wire rst_n,

    // Requests handed to the fabric interface
    input wire                   start0_valid,
    input wire [$clog2(NUM)-1:0] start0_idx,
    input wire                   start0_coherent,
    input wire                   start1_valid,
    input wire [$clog2(NUM)-1:0] start1_idx,
    input wire                   start1_coherent,

    // Final answers, up to three per cycle
    input wire                   final0_valid,
    input wire [$clog2(NUM)-1:0] final0_idx,
    input wire                   final1_valid,
    input wire [$clog2(NUM)-1:0] final1_idx,
    input wire                   final2_valid,
    input wire [$clog2(NUM)-1:0] final2_idx,

    // Prescaled age tick
    input wire tick,
    input wire enable,

    // Oldest pending timeout of this side, taken when granted
    output wire                   tmo_valid,
    output wire [$clog2(NUM)-1:0] tmo_idx,
    input  wire                   tmo_grant,

    // Timeout delivered to the tracker
    input wire                   reported_valid,
    input wire [$clog2(NUM)-1:0] reported_idx,

    // Reported bit of two entries as of the next cycle
    input  wire [$clog2(NUM)-1:0] lookup0_idx,
    output wire                   lookup0_reported,
    input  wire [$clog2(NUM)-1:0] lookup1_idx,
    output wire                   lookup1_reported,

    output wire [NUM-1:0] busy,
    output wire [NUM-1:0] coherent,
    output wire [NUM-1:0] reported
);

  localparam IDX_W = $clog2(NUM);
  localparam COUNT_W = AGE_W - 1;

  reg     [  NUM-1:0] busy_reg;
  reg     [  NUM-1:0] busy_next;
  reg     [  NUM-1:0] coherent_reg;
  reg     [  NUM-1:0] coherent_next;
  reg     [  NUM-1:0] expired_reg;
  reg     [  NUM-1:0] expired_next;
  reg     [  NUM-1:0] pending_reg;
  reg     [  NUM-1:0] pending_next;
  reg     [  NUM-1:0] reported_reg;
  reg     [  NUM-1:0] reported_next;
  reg     [AGE_W-1:0] age_reg       [0:NUM-1];
  reg     [AGE_W-1:0] age_next      [0:NUM-1];

  wire    [  NUM-1:0] start_vec;
  wire    [  NUM-1:0] start0_vec;
  wire    [  NUM-1:0] final_vec;
  wire    [  NUM-1:0] grant_vec;
  wire    [  NUM-1:0] reported_vec;
  wire    [  NUM-1:0] candidates;
  wire    [  NUM-1:0] pick;
  wire    [IDX_W-1:0] pick_idx;
  // verilator lint_off UNUSEDSIGNAL
  // The pick has no pointer to advance
  wire    [  NUM-1:0] pick_above;
  // verilator lint_on UNUSEDSIGNAL
  reg     [COUNT_W:0] age_plus;

  integer             entry;

  genvar i;

  // Reported bit of one entry after this cycle's events
  function lookup_next;
    input [$clog2(NUM)-1:0] index;
    begin
      lookup_next = (reported_reg[index] | (reported_valid & (reported_idx == index))) &
          ~(start0_valid & (start0_idx == index)) & ~(start1_valid & (start1_idx == index)) &
          ~(final0_valid & (final0_idx == index)) & ~(final1_valid & (final1_idx == index)) &
          ~(final2_valid & (final2_idx == index));
    end
  endfunction

  // Decode events per entry
  generate
    for (i = 0; i < NUM; i = i + 1) begin : g_decode
      assign start0_vec[i] = start0_valid & (start0_idx == i);
      assign start_vec[i] = start0_vec[i] | (start1_valid & (start1_idx == i));
      assign final_vec[i] = (final0_valid & (final0_idx == i)) | (final1_valid & (final1_idx == i)) |
          (final2_valid & (final2_idx == i));
      assign reported_vec[i] = reported_valid & (reported_idx == i);
    end
  endgenerate

  // Count ticks per busy entry. The top age bit is set after 2**(AGE_W-1)
  // ticks, and the tick after that expires the entry, so the first tick,
  // which ends a partial period, never counts toward the timeout.
  always @(*) begin
    for (entry = 0; entry < NUM; entry = entry + 1) begin
      busy_next[entry]     = busy_reg[entry];
      coherent_next[entry] = coherent_reg[entry];
      expired_next[entry]  = expired_reg[entry];
      pending_next[entry]  = pending_reg[entry] & ~grant_vec[entry];
      reported_next[entry] = reported_reg[entry] | reported_vec[entry];
      age_next[entry]      = age_reg[entry];
      age_plus             = {1'b0, age_reg[entry][COUNT_W-1:0]} + 1'b1;
      if (start_vec[entry]) begin
        busy_next[entry]     = 1'b1;
        coherent_next[entry] = start0_vec[entry] ? start0_coherent : start1_coherent;
        expired_next[entry]  = 1'b0;
        pending_next[entry]  = 1'b0;
        reported_next[entry] = 1'b0;
        age_next[entry]      = {AGE_W{1'b0}};
      end else if (final_vec[entry]) begin
        busy_next[entry]     = 1'b0;
        expired_next[entry]  = 1'b0;
        pending_next[entry]  = 1'b0;
        reported_next[entry] = 1'b0;
      end else if (tick & busy_reg[entry] & ~expired_reg[entry]) begin
        if (age_reg[entry][AGE_W-1]) begin
          expired_next[entry] = enable;
          pending_next[entry] = enable;
        end else begin
          age_next[entry] = age_plus;
        end
      end
    end
  end

  // Pick the lowest pending entry not answered this cycle
  assign candidates = pending_reg & ~final_vec;

  tcb_rr_pick #(
      .NUM(NUM)
  ) u_pick (
      .request(candidates),
      .mask({NUM{1'b1}}),
      .found(tmo_valid),
      .pick(pick),
      .pick_idx(pick_idx),
      .mask_next(pick_above)
  );

  assign grant_vec = {NUM{tmo_grant}} & pick;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg     <= {NUM{1'b0}};
      expired_reg  <= {NUM{1'b0}};
      pending_reg  <= {NUM{1'b0}};
      reported_reg <= {NUM{1'b0}};
    end else begin
      busy_reg     <= busy_next;
      expired_reg  <= expired_next;
      pending_reg  <= pending_next;
      reported_reg <= reported_next;
    end
  end

  always @(posedge clk) begin
    coherent_reg <= coherent_next;
  end

  generate
    for (i = 0; i < NUM; i = i + 1) begin : g_age
      always @(posedge clk) begin
        age_reg[i] <= age_next[i];
      end
    end
  endgenerate

  assign tmo_idx          = pick_idx;
  assign busy             = busy_reg;
  assign coherent         = coherent_reg;
  assign reported         = reported_reg;

  // Look up the reported bits for responses arriving this cycle, as they will
  // be next cycle. Compare this cycle's events with the index rather than look
  // up the next-state vector, because a start comes late in the cycle and the
  // vector put it in front of the lookup mux.
  assign lookup0_reported = lookup_next(lookup0_idx);
  assign lookup1_reported = lookup_next(lookup1_idx);

endmodule
