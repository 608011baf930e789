// R order and R channel

`include "tcb_defines.vh"

module tcb_rd_return #(
    parameter NUM_RT = 128,
    parameter RTAG_ENTRIES = NUM_RT
) (
    input wire clk,
    input wire rst_n,

    // R order entries, taken at AR and atomic AW acceptance
    output wire                            ord_room,
    output wire [$clog2(RTAG_ENTRIES)-1:0] ord_tag,
    input  wire                            s_ord_valid,
    input  wire [       `TCB_AXI_ID_W-1:0] s_ord_id,
    input  wire                            s_ord_refused,
    input  wire [      `TCB_AXI_LEN_W-1:0] s_ord_len,
    output wire [$clog2(RTAG_ENTRIES)-1:0] aord_tag,
    input  wire                            s_aord_valid,
    input  wire [       `TCB_AXI_ID_W-1:0] s_aord_id,
    input  wire                            s_aord_refused,
    input  wire [         `TCB_OPND_W-1:0] s_aord_opnd,

    // Read allocation handshake
    input wire                            s_ralloc_valid,
    input wire [      $clog2(NUM_RT)-1:0] s_ralloc_idx,
    input wire [$clog2(RTAG_ENTRIES)-1:0] s_ralloc_rtag,
    input wire                            s_ralloc_first,

    // Begun burst, on R or parked, whose next line op is not allocated
    output wire                            m_rcur_valid,
    output wire [$clog2(RTAG_ENTRIES)-1:0] m_rcur_rtag,

    // Read tracker occupancy
    input wire [$clog2(NUM_RT+1)-1:0] rt_free_count,
    input wire                        rt_quarantined,

    // Read tracker lookup and line op done
    input  wire [        NUM_RT-1:0] ret_ready_vec,
    output wire [$clog2(NUM_RT)-1:0] ret_idx,
    input  wire [`TCB_AXI_LEN_W-1:0] ret_beats,
    input  wire                      ret_err,
    input  wire                      ret_last,
    input  wire                      ret_next_valid,
    input  wire [$clog2(NUM_RT)-1:0] ret_next_idx,
    output wire                      m_ret_done_valid,
    output wire [$clog2(NUM_RT)-1:0] m_ret_done_idx,

    // Read-side line buffer beat read, data one cycle later
    output wire                      m_rbeat_valid,
    output wire [$clog2(NUM_RT)-1:0] m_rbeat_slot,
    input  wire [   `TCB_LINE_W-1:0] rbeat_data,

    // Atomic old values, read in the cycle aret_idx names the entry
    input  wire [`TCB_OPND_ENTRIES-1:0] s_aret_ready_vec,
    output wire [      `TCB_OPND_W-1:0] aret_idx,
    input  wire [      `TCB_LINE_W-1:0] aret_data,
    input  wire                         aret_err,
    output wire                         m_aret_done_valid,
    output wire [      `TCB_OPND_W-1:0] m_aret_done_idx,

    // AXI read data
    output wire [  `TCB_AXI_ID_W-1:0] s_axi_rid,
    output wire [`TCB_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [`TCB_AXI_RESP_W-1:0] s_axi_rresp,
    output wire                       s_axi_rlast,
    output wire                       s_axi_rvalid,
    input  wire                       s_axi_rready,

    output wire idle
);

  localparam RT_IDX_W = $clog2(NUM_RT);
  localparam RT_CNT_W = $clog2(NUM_RT + 1);
  localparam TAG_W = $clog2(RTAG_ENTRIES);
  localparam ID_W = `TCB_AXI_ID_W;
  localparam LEN_W = `TCB_AXI_LEN_W;
  localparam KIND_W = `TCB_RKIND_W;
  localparam OPND_W = `TCB_OPND_W;
  localparam DATA_W = `TCB_AXI_DATA_W;
  localparam QUEUE = 3;

  // R order table
  wire                    table_empty;
  wire                    start_valid;
  wire                    start_take;
  wire [      KIND_W-1:0] start_kind;
  wire [       TAG_W-1:0] start_rtag;
  wire [        ID_W-1:0] start_id;
  wire [    RT_IDX_W-1:0] start_idx;
  wire [       LEN_W-1:0] start_len;
  wire [      OPND_W-1:0] start_opnd;
  wire                    leave_valid;
  wire [       TAG_W-1:0] leave_rtag;
  wire                    burst_end;

  // Line op stage, whose tracker is looked up
  reg                     op_valid_reg;
  reg                     op_valid_next;
  reg  [      KIND_W-1:0] op_kind_reg;
  reg  [      KIND_W-1:0] op_kind_next;
  reg  [       TAG_W-1:0] op_rtag_reg;
  reg  [       TAG_W-1:0] op_rtag_next;
  reg  [        ID_W-1:0] op_id_reg;
  reg  [        ID_W-1:0] op_id_next;
  reg  [    RT_IDX_W-1:0] op_idx_reg;
  reg  [    RT_IDX_W-1:0] op_idx_next;
  reg                     op_wait_reg;
  reg                     op_wait_next;
  reg  [       LEN_W-1:0] op_len_reg;
  reg  [       LEN_W-1:0] op_len_next;
  reg  [      OPND_W-1:0] op_opnd_reg;
  reg  [      OPND_W-1:0] op_opnd_next;

  // Park register, a begun burst that gave up R
  reg                     park_valid_reg;
  reg                     park_valid_next;
  reg                     park_wait_reg;
  reg                     park_wait_next;
  reg  [       TAG_W-1:0] park_rtag_reg;
  reg  [       TAG_W-1:0] park_rtag_next;
  reg  [        ID_W-1:0] park_id_reg;
  reg  [        ID_W-1:0] park_id_next;
  reg  [    RT_IDX_W-1:0] park_idx_reg;
  reg  [    RT_IDX_W-1:0] park_idx_next;

  // Burst waiting for its next line op, registered from the next state. Its tag
  // reaches the read tracker's class counts, which were the worst path at
  // 128/128 while the tag came from the line op stage.
  reg                     rcur_valid_reg;
  reg  [       TAG_W-1:0] rcur_rtag_reg;

  // Beat stage, whose beats are issued
  reg                     beat_valid_reg;
  reg                     beat_valid_next;
  reg  [      KIND_W-1:0] beat_kind_reg;
  reg  [      KIND_W-1:0] beat_kind_next;
  reg  [        ID_W-1:0] beat_id_reg;
  reg  [        ID_W-1:0] beat_id_next;
  reg  [    RT_IDX_W-1:0] beat_idx_reg;
  reg  [    RT_IDX_W-1:0] beat_idx_next;
  reg  [       LEN_W-1:0] beat_left_reg;
  reg  [       LEN_W-1:0] beat_left_next;
  reg                     beat_err_reg;
  reg                     beat_err_next;
  reg                     beat_end_reg;
  reg                     beat_end_next;
  reg  [      OPND_W-1:0] beat_opnd_reg;
  reg  [      OPND_W-1:0] beat_opnd_next;

  // Beat in flight, its data arriving this cycle
  reg                     fly_valid_reg;
  reg  [      KIND_W-1:0] fly_kind_reg;
  reg  [        ID_W-1:0] fly_id_reg;
  reg                     fly_zero_reg;
  reg                     fly_last_reg;
  reg                     fly_op_end_reg;
  reg  [    RT_IDX_W-1:0] fly_idx_reg;
  reg  [      OPND_W-1:0] fly_opnd_reg;

  // R output queue, entry 0 on the port
  reg  [       QUEUE-1:0] queue_valid_reg;
  reg  [       QUEUE-1:0] queue_valid_next;
  reg  [QUEUE*DATA_W-1:0] queue_data_reg;
  reg  [QUEUE*DATA_W-1:0] queue_data_next;
  reg  [  QUEUE*ID_W-1:0] queue_id_reg;
  reg  [  QUEUE*ID_W-1:0] queue_id_next;
  reg  [       QUEUE-1:0] queue_err_reg;
  reg  [       QUEUE-1:0] queue_err_next;
  reg  [       QUEUE-1:0] queue_last_reg;
  reg  [       QUEUE-1:0] queue_last_next;

  wire                    op_read;
  wire                    op_ready;
  wire                    op_go;
  wire                    op_more;
  wire                    op_free;
  wire                    alloc_match;
  wire                    park;
  wire                    park_match;
  wire                    resume;
  wire                    beat_take;
  wire                    issue;
  wire                    beat_finish;
  wire                    fly_atomic;
  wire [      DATA_W-1:0] arrive_data;
  wire                    arrive_err;
  wire                    pop;
  wire [       QUEUE-1:0] shifted_valid;
  wire [QUEUE*DATA_W-1:0] shifted_data;
  wire [  QUEUE*ID_W-1:0] shifted_id;
  wire [       QUEUE-1:0] shifted_err;
  wire [       QUEUE-1:0] shifted_last;
  wire [       QUEUE-1:0] push_at;

  tcb_rd_return_table #(
      .NUM_RT (NUM_RT),
      .ENTRIES(RTAG_ENTRIES)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .ord_room(ord_room),
      .ord_tag(ord_tag),
      .s_ord_valid(s_ord_valid),
      .s_ord_id(s_ord_id),
      .s_ord_refused(s_ord_refused),
      .s_ord_len(s_ord_len),
      .aord_tag(aord_tag),
      .s_aord_valid(s_aord_valid),
      .s_aord_id(s_aord_id),
      .s_aord_refused(s_aord_refused),
      .s_aord_opnd(s_aord_opnd),
      .s_first_valid(s_ralloc_valid & s_ralloc_first),
      .s_first_rtag(s_ralloc_rtag),
      .s_first_idx(s_ralloc_idx),
      .ret_ready_vec(ret_ready_vec),
      .aret_ready_vec(s_aret_ready_vec),
      .m_start_valid(start_valid),
      .m_start_take(start_take),
      .m_start_kind(start_kind),
      .m_start_rtag(start_rtag),
      .m_start_id(start_id),
      .m_start_idx(start_idx),
      .m_start_len(start_len),
      .m_start_opnd(start_opnd),
      .s_leave_valid(leave_valid),
      .s_leave_tag(leave_rtag),
      .empty(table_empty)
  );

  // Pass a line op on once its data is ready and the beat stage frees
  assign op_read = (op_kind_reg == `TCB_RKIND_READ);
  assign op_ready = op_valid_reg & ~op_wait_reg & (~op_read | ret_ready_vec[op_idx_reg]);
  assign beat_take = ~beat_valid_reg | beat_finish;
  assign op_go = op_ready & beat_take;
  assign op_more = op_read & ~ret_last;
  assign op_free = ~op_valid_reg | (op_go & ~op_more);
  assign start_take = start_valid & (op_free | park) & ~resume;
  assign ret_idx = op_idx_reg;

  // Free the table entry as the last line op moves on, not at its last beat.
  // The successor burst of the ID can then take the line op stage in the same
  // cycle, which keeps R busy across bursts. The beat stage keeps its own copy
  // of the ID.
  assign leave_valid = op_go & ~op_more;
  assign leave_rtag = op_rtag_reg;

  // Catch the next line op of the burst at its allocation if the tracker
  // has not linked it yet
  assign alloc_match = s_ralloc_valid & ~s_ralloc_first & (s_ralloc_rtag == op_rtag_reg);

  // Park a begun burst whose next line op finds every read tracker busy while
  // one is quarantined. A quarantined tracker may never free, and every other
  // tracker can hold a read that waits for R, so R would stop for every ID.
  assign park = op_valid_reg & op_wait_reg & ~park_valid_reg & rt_quarantined &
      (rt_free_count == {RT_CNT_W{1'b0}});
  assign park_match = s_ralloc_valid & ~s_ralloc_first & (s_ralloc_rtag == park_rtag_reg);

  // Resume at the first burst boundary after the allocation, ahead of new
  // bursts, without waiting for the data. Once the allocation has passed, a new
  // burst could be partly allocated and wait for a tracker itself, and a second
  // burst would then need parking.
  assign resume = park_valid_reg & ~park_wait_reg & op_free;

  always @(*) begin
    op_valid_next = op_valid_reg;
    op_kind_next  = op_kind_reg;
    op_rtag_next  = op_rtag_reg;
    op_id_next    = op_id_reg;
    op_idx_next   = op_idx_reg;
    op_wait_next  = op_wait_reg;
    op_len_next   = op_len_reg;
    op_opnd_next  = op_opnd_reg;
    if (op_go & op_more) begin
      op_idx_next  = ret_next_valid ? ret_next_idx : s_ralloc_idx;
      op_wait_next = ~ret_next_valid & ~alloc_match;
    end else if (op_wait_reg & alloc_match) begin
      op_idx_next  = s_ralloc_idx;
      op_wait_next = 1'b0;
    end
    if (op_free | park) begin
      op_valid_next = start_take;
      op_kind_next  = start_kind;
      op_rtag_next  = start_rtag;
      op_id_next    = start_id;
      op_idx_next   = start_idx;
      op_wait_next  = 1'b0;
      op_len_next   = start_len;
      op_opnd_next  = start_opnd;
    end
    if (resume) begin
      op_valid_next = 1'b1;
      op_kind_next  = `TCB_RKIND_READ;
      op_rtag_next  = park_rtag_reg;
      op_id_next    = park_id_reg;
      op_idx_next   = park_idx_reg;
    end
  end

  // Move the burst into the park register and catch its next line op there
  always @(*) begin
    park_valid_next = park_valid_reg & ~resume;
    park_wait_next  = park_wait_reg;
    park_rtag_next  = park_rtag_reg;
    park_id_next    = park_id_reg;
    park_idx_next   = park_idx_reg;
    if (park) begin
      park_valid_next = 1'b1;
      park_wait_next  = ~alloc_match;
      park_rtag_next  = op_rtag_reg;
      park_id_next    = op_id_reg;
      park_idx_next   = s_ralloc_idx;
    end else if (park_wait_reg & park_match) begin
      park_wait_next = 1'b0;
      park_idx_next  = s_ralloc_idx;
    end
  end

  assign m_rcur_valid = rcur_valid_reg;
  assign m_rcur_rtag = rcur_rtag_reg;

  // Issue a beat while the queue has room for it and the beat in flight
  assign issue = beat_valid_reg & ~queue_valid_reg[2] & ~(queue_valid_reg[1] & fly_valid_reg);
  assign beat_finish = issue & (beat_left_reg == {LEN_W{1'b0}});
  assign burst_end = beat_finish & beat_end_reg;

  always @(*) begin
    beat_valid_next = beat_valid_reg;
    beat_kind_next  = beat_kind_reg;
    beat_id_next    = beat_id_reg;
    beat_idx_next   = beat_idx_reg;
    beat_left_next  = beat_left_reg;
    beat_err_next   = beat_err_reg;
    beat_end_next   = beat_end_reg;
    beat_opnd_next  = beat_opnd_reg;
    if (issue) begin
      beat_valid_next = ~beat_finish;
      beat_left_next  = beat_left_reg - 1'b1;
    end
    if (op_go) begin
      beat_valid_next = 1'b1;
      beat_kind_next  = op_kind_reg;
      beat_id_next    = op_id_reg;
      beat_idx_next   = op_idx_reg;
      beat_opnd_next  = op_opnd_reg;
      beat_end_next   = ~op_more;
      case (op_kind_reg)
        `TCB_RKIND_READ: begin
          beat_left_next = ret_beats;
          beat_err_next  = ret_err;
        end
        `TCB_RKIND_REFUSED: begin
          beat_left_next = op_len_reg;
          beat_err_next  = 1'b1;
        end
        default: begin
          beat_left_next = {LEN_W{1'b0}};
          beat_err_next  = 1'b0;
        end
      endcase
    end
  end

  // Read the slot of a good read beat
  assign m_rbeat_valid = issue & (beat_kind_reg == `TCB_RKIND_READ) & ~beat_err_reg;
  assign m_rbeat_slot = beat_idx_reg;

  // Collect the beat data one cycle after the issue
  assign fly_atomic = (fly_kind_reg == `TCB_RKIND_ATOMIC);
  assign arrive_err = fly_zero_reg | (fly_atomic & aret_err);
  assign arrive_data = arrive_err ? {DATA_W{1'b0}} : fly_atomic ? aret_data : rbeat_data;
  assign aret_idx = fly_opnd_reg;
  assign m_ret_done_valid = fly_valid_reg & fly_op_end_reg & (fly_kind_reg == `TCB_RKIND_READ);
  assign m_ret_done_idx = fly_idx_reg;
  assign m_aret_done_valid = fly_valid_reg & fly_atomic;
  assign m_aret_done_idx = fly_opnd_reg;

  // Shift the queue on a pop, then append behind the valid entries
  assign pop = queue_valid_reg[0] & s_axi_rready;
  assign shifted_valid = pop ? {1'b0, queue_valid_reg[QUEUE-1:1]} : queue_valid_reg;
  assign shifted_data = pop ? {{DATA_W{1'b0}}, queue_data_reg[QUEUE*DATA_W-1:DATA_W]} :
      queue_data_reg;
  assign shifted_id = pop ? {{ID_W{1'b0}}, queue_id_reg[QUEUE*ID_W-1:ID_W]} : queue_id_reg;
  assign shifted_err = pop ? {1'b0, queue_err_reg[QUEUE-1:1]} : queue_err_reg;
  assign shifted_last = pop ? {1'b0, queue_last_reg[QUEUE-1:1]} : queue_last_reg;
  assign push_at = {QUEUE{fly_valid_reg}} & ~shifted_valid & {shifted_valid[QUEUE-2:0], 1'b1};

  integer slot;
  always @(*) begin
    queue_valid_next = shifted_valid | push_at;
    queue_data_next  = shifted_data;
    queue_id_next    = shifted_id;
    queue_err_next   = shifted_err;
    queue_last_next  = shifted_last;
    for (slot = 0; slot < QUEUE; slot = slot + 1) begin
      if (push_at[slot]) begin
        queue_data_next[slot*DATA_W+:DATA_W] = arrive_data;
        queue_id_next[slot*ID_W+:ID_W]       = fly_id_reg;
        queue_err_next[slot]                 = arrive_err;
        queue_last_next[slot]                = fly_last_reg;
      end
    end
  end

  // Update control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg    <= 1'b0;
      op_wait_reg     <= 1'b0;
      park_valid_reg  <= 1'b0;
      park_wait_reg   <= 1'b0;
      rcur_valid_reg  <= 1'b0;
      beat_valid_reg  <= 1'b0;
      fly_valid_reg   <= 1'b0;
      queue_valid_reg <= {QUEUE{1'b0}};
    end else begin
      op_valid_reg    <= op_valid_next;
      op_wait_reg     <= op_wait_next;
      park_valid_reg  <= park_valid_next;
      park_wait_reg   <= park_wait_next;
      rcur_valid_reg  <= (op_valid_next & op_wait_next) | (park_valid_next & park_wait_next);
      beat_valid_reg  <= beat_valid_next;
      fly_valid_reg   <= issue;
      queue_valid_reg <= queue_valid_next;
    end
  end

  // Update stage fields
  always @(posedge clk) begin
    op_kind_reg    <= op_kind_next;
    op_rtag_reg    <= op_rtag_next;
    op_id_reg      <= op_id_next;
    op_idx_reg     <= op_idx_next;
    op_len_reg     <= op_len_next;
    op_opnd_reg    <= op_opnd_next;
    park_rtag_reg  <= park_rtag_next;
    park_id_reg    <= park_id_next;
    park_idx_reg   <= park_idx_next;
    rcur_rtag_reg  <= (park_valid_next & park_wait_next) ? park_rtag_next : op_rtag_next;
    beat_kind_reg  <= beat_kind_next;
    beat_id_reg    <= beat_id_next;
    beat_idx_reg   <= beat_idx_next;
    beat_left_reg  <= beat_left_next;
    beat_err_reg   <= beat_err_next;
    beat_end_reg   <= beat_end_next;
    beat_opnd_reg  <= beat_opnd_next;
    fly_kind_reg   <= beat_kind_reg;
    fly_id_reg     <= beat_id_reg;
    fly_zero_reg   <= beat_err_reg;
    fly_last_reg   <= burst_end;
    fly_op_end_reg <= beat_finish;
    fly_idx_reg    <= beat_idx_reg;
    fly_opnd_reg   <= beat_opnd_reg;
  end

  // Update the queue
  always @(posedge clk) begin
    queue_data_reg <= queue_data_next;
    queue_id_reg   <= queue_id_next;
    queue_err_reg  <= queue_err_next;
    queue_last_reg <= queue_last_next;
  end

  assign s_axi_rvalid = queue_valid_reg[0];
  assign s_axi_rid = queue_id_reg[ID_W-1:0];
  assign s_axi_rdata = queue_data_reg[DATA_W-1:0];
  assign s_axi_rresp = queue_err_reg[0] ? `TCB_RESP_SLVERR : `TCB_RESP_OKAY;
  assign s_axi_rlast = queue_last_reg[0];

  assign idle = table_empty & ~op_valid_reg & ~park_valid_reg & ~beat_valid_reg &
      ~fly_valid_reg & ~queue_valid_reg[0];

endmodule
