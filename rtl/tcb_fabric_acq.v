// Fabric acquire queues and retry

`include "tcb_defines.vh"

module tcb_fabric_acq #(
    parameter NUM = 128
) (
    input wire clk,
    input wire rst_n,

    // Acquires from the trackers of one side
    input  wire                        s_valid,
    output wire                        s_ready,
    input  wire [   `TCB_ACQ_OP_W-1:0] s_op,
    input  wire [     $clog2(NUM)-1:0] s_idx,
    input  wire [`TCB_LINE_ADDR_W-1:0] s_addr,
    input  wire                        s_latency,
    input  wire                        ack_block,

    // Retry answers, up to two per cycle
    input wire                   retry0_valid,
    input wire [$clog2(NUM)-1:0] retry0_idx,
    input wire                   retry1_valid,
    input wire [$clog2(NUM)-1:0] retry1_idx,

    // Best acquire of this side, sent when granted
    output wire                        cand_valid,
    output wire                        cand_latency,
    output wire                        cand_fresh,
    output wire [   `TCB_ACQ_OP_W-1:0] cand_op,
    output wire [     $clog2(NUM)-1:0] cand_idx,
    output wire [`TCB_LINE_ADDR_W-1:0] cand_addr,
    input  wire                        send,

    input wire [`TCB_BACKOFF_W-1:0] backoff
);

  localparam IDX_W = $clog2(NUM);
  localparam ENTRY_W = `TCB_ACQ_OP_W + IDX_W + `TCB_LINE_ADDR_W;
  localparam QUEUE_DEPTH = 2;
  localparam RETRY_DEPTH = 1 << IDX_W;
  localparam PTR_W = IDX_W + 1;
  localparam TIME_W = `TCB_BACKOFF_W + 2;
  localparam TABLE_W = 64;
  localparam RECORD_W = 1 + `TCB_ACQ_OP_W + `TCB_LINE_ADDR_W;

  // Fresh acquires, latency class apart so bulk never blocks it
  wire                lat_push;
  wire                lat_pop;
  wire                lat_empty;
  wire                lat_full;
  wire [ ENTRY_W-1:0] lat_head;
  wire                bulk_push;
  wire                bulk_pop;
  wire                bulk_empty;
  wire                bulk_full;
  wire [ ENTRY_W-1:0] bulk_head;
  wire [ ENTRY_W-1:0] entry_in;
  wire                accept;

  // Request table, read for resends
  wire [ TABLE_W-1:0] table_wr_data;
  wire [ TABLE_W-1:0] table_wr_mask;
  // verilator lint_off UNUSEDSIGNAL
  // Padding columns of the table word
  wire [ TABLE_W-1:0] table_rd_data;
  // verilator lint_on UNUSEDSIGNAL

  // Retry queue: head to ready holds entries whose backoff has passed
  reg  [   IDX_W-1:0] retry_idx_mem     [0:RETRY_DEPTH-1];
  reg  [  TIME_W-1:0] retry_time_mem    [0:RETRY_DEPTH-1];
  reg  [   PTR_W-1:0] retry_head_reg;
  reg  [   PTR_W-1:0] retry_head_next;
  reg  [   PTR_W-1:0] retry_ready_reg;
  reg  [   PTR_W-1:0] retry_ready_next;
  reg  [   PTR_W-1:0] retry_tail_reg;
  reg  [   PTR_W-1:0] retry_tail_next;
  reg  [  TIME_W-1:0] now_reg;
  reg  [  TIME_W-1:0] now_next;
  wire [  TIME_W-1:0] retry_ready_time;
  wire [  TIME_W-1:0] retry_elapsed;
  wire                retry_expired;
  wire                retry_pop;
  wire [   IDX_W-1:0] retry_tail_plus1;

  // Resend staging, loaded from the table one cycle after the pop
  reg                 load_reg;
  reg                 load_next;
  reg  [   IDX_W-1:0] load_idx_reg;
  reg  [   IDX_W-1:0] load_idx_next;
  reg                 stage_valid_reg;
  reg                 stage_valid_next;
  reg  [   IDX_W-1:0] stage_idx_reg;
  reg  [   IDX_W-1:0] stage_idx_next;
  reg  [RECORD_W-1:0] stage_record_reg;
  reg  [RECORD_W-1:0] stage_record_next;
  wire                stage_latency;
  wire                stage_send;

  // Candidate choice
  reg  [         3:0] choice;

  // Accept into the queue of the class
  assign s_ready   = rst_n & ~ack_block & (s_latency ? ~lat_full : ~bulk_full);
  assign accept    = s_valid & s_ready;
  assign entry_in  = {s_op, s_idx, s_addr};
  assign lat_push  = accept & s_latency;
  assign bulk_push = accept & ~s_latency;

  tcb_fabric_queue #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_lat_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(lat_push),
      .push_data(entry_in),
      .pop(lat_pop),
      .empty(lat_empty),
      .full(lat_full),
      .head_data(lat_head)
  );

  tcb_fabric_queue #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_bulk_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(bulk_push),
      .push_data(entry_in),
      .pop(bulk_pop),
      .empty(bulk_empty),
      .full(bulk_full),
      .head_data(bulk_head)
  );

  // Record the acquire for resends
  assign table_wr_data = {{(TABLE_W - RECORD_W) {1'b0}}, s_latency, s_op, s_addr};
  assign table_wr_mask = {TABLE_W{1'b1}};

  tcb_ram_1r1w #(
      .DEPTH(RETRY_DEPTH),
      .WIDTH(TABLE_W)
  ) u_table (
      .clk(clk),
      .wr_en(accept),
      .wr_addr(s_idx),
      .wr_data(table_wr_data),
      .wr_mask(table_wr_mask),
      .rd_en(retry_pop),
      .rd_addr(retry_idx_mem[retry_head_reg[IDX_W-1:0]]),
      .rd_data(table_rd_data)
  );

  // Age the entry at the ready pointer; stamps are never older than the
  // backoff plus the queue depth, so the narrow clock cannot wrap under them
  assign retry_ready_time = retry_time_mem[retry_ready_reg[IDX_W-1:0]];
  assign retry_elapsed = now_reg - retry_ready_time;
  assign retry_expired = (retry_ready_reg != retry_tail_reg) &&
      (retry_elapsed >= {{(TIME_W - `TCB_BACKOFF_W) {1'b0}}, backoff});
  assign retry_tail_plus1 = retry_tail_reg[IDX_W-1:0] + 1'b1;

  // Pop one expired retry when the staging register will be free
  assign retry_pop = (retry_head_reg != retry_ready_reg) & ~load_reg &
      (~stage_valid_reg | stage_send);

  always @(*) begin
    now_next = now_reg + 1'b1;
    retry_head_next = retry_head_reg + {{(PTR_W - 1) {1'b0}}, retry_pop};
    retry_ready_next = retry_ready_reg + {{(PTR_W - 1) {1'b0}}, retry_expired};
    retry_tail_next  = retry_tail_reg + {{(PTR_W - 1) {1'b0}}, retry0_valid} +
        {{(PTR_W - 1) {1'b0}}, retry1_valid};
  end

  // Store retries in arrival order
  always @(posedge clk) begin
    if (retry0_valid) begin
      retry_idx_mem[retry_tail_reg[IDX_W-1:0]]  <= retry0_idx;
      retry_time_mem[retry_tail_reg[IDX_W-1:0]] <= now_reg;
    end
    if (retry1_valid) begin
      retry_idx_mem[retry0_valid?retry_tail_plus1 : retry_tail_reg[IDX_W-1:0]]  <= retry1_idx;
      retry_time_mem[retry0_valid?retry_tail_plus1 : retry_tail_reg[IDX_W-1:0]] <= now_reg;
    end
  end

  // Stage the resend
  assign stage_latency = stage_record_reg[RECORD_W-1];

  always @(*) begin
    load_next         = retry_pop;
    load_idx_next     = retry_idx_mem[retry_head_reg[IDX_W-1:0]];
    stage_valid_next  = stage_valid_reg & ~stage_send;
    stage_idx_next    = stage_idx_reg;
    stage_record_next = stage_record_reg;
    if (load_reg) begin
      stage_valid_next  = 1'b1;
      stage_idx_next    = load_idx_reg;
      stage_record_next = table_rd_data[RECORD_W-1:0];
    end
  end

  // Pick: latency resend, latency queue, bulk resend, bulk queue
  always @(*) begin
    choice = 4'b0000;
    if (stage_valid_reg & stage_latency) begin
      choice = 4'b0001;
    end else if (~lat_empty) begin
      choice = 4'b0010;
    end else if (stage_valid_reg) begin
      choice = 4'b0100;
    end else if (~bulk_empty) begin
      choice = 4'b1000;
    end
  end

  assign stage_send = send & (choice[0] | choice[2]);
  assign lat_pop = send & choice[1];
  assign bulk_pop = send & choice[3];

  assign cand_valid = |choice;
  assign cand_latency = choice[0] | choice[1];
  assign cand_fresh = choice[1] | choice[3];
  assign cand_idx = (choice[0] | choice[2]) ? stage_idx_reg :
      choice[1] ? lat_head[`TCB_LINE_ADDR_W+:IDX_W] : bulk_head[`TCB_LINE_ADDR_W+:IDX_W];
  assign cand_op = (choice[0] | choice[2]) ? stage_record_reg[`TCB_LINE_ADDR_W+:`TCB_ACQ_OP_W] :
      choice[1] ? lat_head[ENTRY_W-1-:`TCB_ACQ_OP_W] : bulk_head[ENTRY_W-1-:`TCB_ACQ_OP_W];
  assign cand_addr = (choice[0] | choice[2]) ? stage_record_reg[`TCB_LINE_ADDR_W-1:0] :
      choice[1] ? lat_head[`TCB_LINE_ADDR_W-1:0] : bulk_head[`TCB_LINE_ADDR_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_head_reg  <= {PTR_W{1'b0}};
      retry_ready_reg <= {PTR_W{1'b0}};
      retry_tail_reg  <= {PTR_W{1'b0}};
      now_reg         <= {TIME_W{1'b0}};
      load_reg        <= 1'b0;
      stage_valid_reg <= 1'b0;
    end else begin
      retry_head_reg  <= retry_head_next;
      retry_ready_reg <= retry_ready_next;
      retry_tail_reg  <= retry_tail_next;
      now_reg         <= now_next;
      load_reg        <= load_next;
      stage_valid_reg <= stage_valid_next;
    end
  end

  always @(posedge clk) begin
    load_idx_reg     <= load_idx_next;
    stage_idx_reg    <= stage_idx_next;
    stage_record_reg <= stage_record_next;
  end

endmodule
