// Line buffer unit testbench

`include "tcb_defines.vh"

module tb_line_buffer;

  localparam CYCLES = 40000;
  localparam WATCHDOG = 200000;

  logic clk;
  logic done_large;
  logic done_layout;
  logic done_small;
  int   passed_large;
  int   failed_large;
  int   passed_layout;
  int   failed_layout;
  int   passed_small;
  int   failed_small;
  int   passed;
  int   failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Release size, built from 128x64 macros
  tb_line_buffer_bench #(
      .NUM(128),
      .FILL_DEPTH(`TCB_FILL_DEPTH),
      .CYCLES(CYCLES),
      .NAME("line_buffer[128]")
  ) u_large (
      .clk(clk),
      .done(done_large),
      .passed(passed_large),
      .failed(failed_large)
  );

  // Layout size, built from 64x64 macros
  tb_line_buffer_bench #(
      .NUM(32),
      .FILL_DEPTH(`TCB_FILL_DEPTH),
      .CYCLES(CYCLES / 2),
      .NAME("line_buffer[32]")
  ) u_layout (
      .clk(clk),
      .done(done_layout),
      .passed(passed_layout),
      .failed(failed_layout)
  );

  // Formal size, behavioural arrays
  tb_line_buffer_bench #(
      .NUM(4),
      .FILL_DEPTH(`TCB_FILL_DEPTH),
      .CYCLES(CYCLES / 2),
      .NAME("line_buffer[4]")
  ) u_small (
      .clk(clk),
      .done(done_small),
      .passed(passed_small),
      .failed(failed_small)
  );

  assign passed = passed_large + passed_layout + passed_small;
  assign failed = failed_large + failed_layout + failed_small;

  // Report when every bench finishes
  initial begin
    int cycle;
    cycle = 0;
    @(posedge clk);
    while (!(done_large === 1'b1 && done_layout === 1'b1 && done_small === 1'b1) &&
           cycle < WATCHDOG) begin
      @(posedge clk);
      cycle++;
    end
    if (cycle >= WATCHDOG) begin
      $display("line_buffer: watchdog expired after %0d cycles", cycle);
      $display("line_buffer: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
    $display("line_buffer: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

module tb_line_buffer_bench #(
    parameter NUM = 128,
    parameter FILL_DEPTH = 8,
    parameter CYCLES = 10000,
    parameter string NAME = "line_buffer"
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam IDX_W = $clog2(NUM);
  localparam LINE_W = `TCB_LINE_W;
  localparam MASK_W = `TCB_MASK_W;

  // DUT signals
  logic                       rst_n;
  logic                       s_w_valid;
  logic                       s_w_ready;
  logic [          IDX_W-1:0] s_w_slot;
  logic [         LINE_W-1:0] s_w_data;
  logic [         MASK_W-1:0] s_w_strb;
  logic                       s_fill_valid;
  logic [     `TCB_TXN_W-1:0] s_fill_txn;
  logic [         LINE_W-1:0] s_fill_data;
  logic [          IDX_W-1:0] fill_mask_idx;
  logic [         MASK_W-1:0] fill_mask;
  logic                       m_fill_done_valid;
  logic [          IDX_W-1:0] m_fill_done_idx;
  logic                       m_rfill_done_valid;
  logic [          IDX_W-1:0] m_rfill_done_idx;
  logic                       fill_free;
  logic                       s_copy_valid;
  logic                       s_copy_ready;
  logic                       s_copy_slot_free;
  logic [          IDX_W-1:0] s_copy_src;
  logic [          IDX_W-1:0] s_copy_dst;
  logic [         MASK_W-1:0] s_copy_mask;
  logic                       m_copy_done_valid;
  logic [          IDX_W-1:0] m_copy_done_dst;
  logic                       s_arw_valid;
  logic                       s_arw_ready;
  logic [          IDX_W-1:0] s_arw_slot;
  logic                       s_arw_armed;
  logic [         LINE_W-1:0] m_ard_data;
  logic [         LINE_W-1:0] s_awr_data;
  logic [         MASK_W-1:0] s_awr_mask;
  logic                       s_snprd_valid;
  logic [          IDX_W-1:0] s_snprd_slot;
  logic [  `TCB_SNP_ID_W-1:0] s_snprd_id;
  logic                       s_relrd_valid;
  logic                       s_relrd_ready;
  logic [          IDX_W-1:0] s_relrd_slot;
  logic [`TCB_DAT_KIND_W-1:0] s_relrd_kind;
  logic [     `TCB_TXN_W-1:0] s_relrd_txn;
  logic [         MASK_W-1:0] s_relrd_be;
  logic                       m_rdat_valid;
  logic [`TCB_DAT_KIND_W-1:0] m_rdat_kind;
  logic [     `TCB_TXN_W-1:0] m_rdat_id;
  logic [         LINE_W-1:0] m_rdat_data;
  logic [         MASK_W-1:0] m_rdat_be;
  logic                       s_rbeat_valid;
  logic [          IDX_W-1:0] s_rbeat_slot;
  logic                       m_rbeat_valid;
  logic [         LINE_W-1:0] m_rbeat_data;

  tcb_line_buffer #(
      .NUM_WT(NUM),
      .NUM_RT(NUM),
      .FILL_DEPTH(FILL_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_w_valid(s_w_valid),
      .s_w_ready(s_w_ready),
      .s_w_slot(s_w_slot),
      .s_w_data(s_w_data),
      .s_w_strb(s_w_strb),
      .s_fill_valid(s_fill_valid),
      .s_fill_txn(s_fill_txn),
      .s_fill_data(s_fill_data),
      .fill_mask_idx(fill_mask_idx),
      .fill_mask(fill_mask),
      .m_fill_done_valid(m_fill_done_valid),
      .m_fill_done_idx(m_fill_done_idx),
      .m_rfill_done_valid(m_rfill_done_valid),
      .m_rfill_done_idx(m_rfill_done_idx),
      .fill_free(fill_free),
      .s_copy_valid(s_copy_valid),
      .s_copy_ready(s_copy_ready),
      .s_copy_slot_free(s_copy_slot_free),
      .s_copy_src(s_copy_src),
      .s_copy_dst(s_copy_dst),
      .s_copy_mask(s_copy_mask),
      .m_copy_done_valid(m_copy_done_valid),
      .m_copy_done_dst(m_copy_done_dst),
      .s_arw_valid(s_arw_valid),
      .s_arw_ready(s_arw_ready),
      .s_arw_slot(s_arw_slot),
      .s_arw_armed(s_arw_armed),
      .m_ard_data(m_ard_data),
      .s_awr_data(s_awr_data),
      .s_awr_mask(s_awr_mask),
      .s_snprd_valid(s_snprd_valid),
      .s_snprd_slot(s_snprd_slot),
      .s_snprd_id(s_snprd_id),
      .s_relrd_valid(s_relrd_valid),
      .s_relrd_ready(s_relrd_ready),
      .s_relrd_slot(s_relrd_slot),
      .s_relrd_kind(s_relrd_kind),
      .s_relrd_txn(s_relrd_txn),
      .s_relrd_be(s_relrd_be),
      .m_rdat_valid(m_rdat_valid),
      .m_rdat_kind(m_rdat_kind),
      .m_rdat_id(m_rdat_id),
      .m_rdat_data(m_rdat_data),
      .m_rdat_be(m_rdat_be),
      .s_rbeat_valid(s_rbeat_valid),
      .s_rbeat_slot(s_rbeat_slot),
      .m_rbeat_valid(m_rbeat_valid),
      .m_rbeat_data(m_rbeat_data)
  );

  // Reference model: bytes and which of them are known
  logic [LINE_W-1:0] wmodel    [NUM];
  logic [MASK_W-1:0] wknown    [NUM];
  logic [LINE_W-1:0] rmodel    [NUM];
  logic [MASK_W-1:0] rknown    [NUM];
  logic [MASK_W-1:0] mask_table[NUM];

  // Pending writers per slot; a slot has one kind of writer at a time
  int                pend_fill [NUM];
  int                pend_copy [NUM];
  int                pend_atomic[NUM];

  typedef struct {
    int                slot;
    logic [LINE_W-1:0] data;
    int                cycle;
  } fill_t;
  typedef struct {
    int                cycle;
    int                dst;
    logic [MASK_W-1:0] mask;
    logic [LINE_W-1:0] data;
    logic [MASK_W-1:0] known;
  } copy_t;
  typedef struct {
    int                cycle;
    int                slot;
    logic [LINE_W-1:0] data;
    logic [MASK_W-1:0] mask;
    logic [LINE_W-1:0] old_line;
    logic [MASK_W-1:0] old_known;
  } atomic_t;
  typedef struct {
    int                         due;
    logic [`TCB_DAT_KIND_W-1:0] kind;
    logic [`TCB_TXN_W-1:0]      id;
    logic [MASK_W-1:0]          be;
    logic [LINE_W-1:0]          data;
    logic [MASK_W-1:0]          known;
  } read_t;

  fill_t              fill_queue         [$];
  copy_t              copy_queue         [$];
  atomic_t            atomic_queue       [$];
  read_t              rdat_expect        [$];
  int                 rfill_expect       [$];

  // Current W beat and its wait
  logic               w_present;
  int                 w_wait_plain;
  int                 w_wait_total;
  int                 w_wait_max;
  int                 w_wait_with_copy;

  // Data-in credits
  int                 credits;
  int                 credit_back_next;
  int                 fb_occupancy;

  // Read-side R beat of the previous cycle
  logic               rbeat_expect_valid;
  logic  [LINE_W-1:0] rbeat_expect_data;
  logic  [MASK_W-1:0] rbeat_expect_known;

  // Statistics
  int                 cycle;
  int                 n_w;
  int                 n_fill;
  int                 n_rfill;
  int                 n_copy;
  int                 n_snoop;
  int                 n_relrd;
  int                 n_rbeat;
  int                 n_atomic;
  int                 n_atomic_refused;
  int                 n_atomic_shared;
  int                 n_atomic_wait_max;
  int                 n_atomic_ahead;
  int                 n_copy_held_off;
  int                 n_relrd_armed;

  // Atomic refused for a snoop read, offered again until read
  bit                 arw_waiting;
  int                 arw_wait_slot;
  int                 arw_wait_cycles;
  bit                 snoop_last;
  int                 n_bypass_result;
  int                 n_bypass_land;
  int                 n_bypass_copy;
  bit                 atomic_write_now;
  int                 atomic_write_slot;
  int                 fill_latency_max;
  bit                 copy_write_now;
  int                 copy_write_dst;
  bit                 copy_write_prev;
  bit                 fill_head_seen;
  int                 fill_head_skips;

  // Traffic mix
  int                 p_w;
  int                 p_fill;
  int                 p_fill_read;
  int                 p_snoop;
  int                 p_copy;
  int                 p_relrd;
  int                 p_rbeat;
  int                 p_atomic;

  assign fill_mask = mask_table[fill_mask_idx];

  function automatic logic [LINE_W-1:0] rand_line();
    logic [LINE_W-1:0] value;
    for (int i = 0; i < LINE_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [MASK_W-1:0] rand_mask();
    int kind;
    kind = $urandom_range(0, 9);
    if (kind == 0) return '0;
    if (kind <= 2) return '1;
    return {$urandom, $urandom};
  endfunction

  function automatic logic [LINE_W-1:0] bits(input logic [MASK_W-1:0] bytes);
    logic [LINE_W-1:0] value;
    for (int i = 0; i < MASK_W; i++) value[i*8+:8] = {8{bytes[i]}};
    return value;
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  bit stop_on_fail = $test$plusargs("stop_on_fail");

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("%s: FAIL cycle %0d: %s", NAME, cycle, what);
      if (stop_on_fail) $fatal(1, "%s: stopped at the first failed check", NAME);
    end
  endtask

  function automatic bit same_known(input logic [LINE_W-1:0] got, input logic [LINE_W-1:0] want,
                                    input logic [MASK_W-1:0] known);
    return ((got ^ want) & bits(known)) == '0;
  endfunction

  // A slot is quiet when no write for it is pending or presented. An atomic
  // in flight does not count, because reads of its slot must see its result.
  function automatic bit quiet(input int slot);
    if (pend_fill[slot] != 0 || pend_copy[slot] != 0) return 0;
    if (w_present && int'(s_w_slot) == slot) return 0;
    return 1;
  endfunction

  // Age of the atomic on a slot, counted from its read, or -1
  function automatic int atomic_age(input int slot);
    foreach (atomic_queue[i]) if (atomic_queue[i].slot == slot) return cycle - atomic_queue[i].cycle;
    return -1;
  endfunction

  function automatic int pick_slot();
    return $urandom_range(0, NUM - 1);
  endfunction

  task automatic drop_state_on_reset();
    for (int s = 0; s < NUM; s++) begin
      if (pend_fill[s] != 0 || pend_copy[s] != 0) wknown[s] = '0;
      if (pend_atomic[s] != 0) wknown[s] = '0;
      pend_fill[s] = 0;
      pend_copy[s] = 0;
      pend_atomic[s] = 0;
    end
    fill_queue.delete();
    copy_queue.delete();
    atomic_queue.delete();
    rdat_expect.delete();
    arw_waiting = 0;
    snoop_last = 0;
    rfill_expect.delete();
    rbeat_expect_valid = 0;
    fill_head_seen = 0;
    fill_head_skips = 0;
    copy_write_prev = 0;
    w_present = 0;
    s_w_valid = 0;
    credits = FILL_DEPTH;
    credit_back_next = 0;
    fb_occupancy = 0;
  endtask

  task automatic idle_inputs();
    s_fill_valid  = 0;
    s_copy_valid  = 0;
    s_snprd_valid = 0;
    s_relrd_valid = 0;
    s_rbeat_valid = 0;
    s_arw_valid   = 0;
    s_arw_armed   = 0;
  endtask

  // Present an atomic result from a register, as the atomic unit does; the
  // lanes are noise outside the write cycle
  always @(posedge clk) begin
    s_awr_data <= rand_line();
    s_awr_mask <= {$urandom, $urandom};
    foreach (atomic_queue[i]) begin
      if (atomic_queue[i].cycle == cycle - 1) begin
        s_awr_data <= atomic_queue[i].data;
        s_awr_mask <= atomic_queue[i].mask;
      end
    end
  end

  // Check registered outputs of this cycle against earlier events
  task automatic check_outputs();
    read_t want;
    copy_t copy;
    fill_t fill;

    // Release data one cycle after its read, snoop data two cycles after
    if (rdat_expect.size() != 0 && rdat_expect[0].due <= cycle) begin
      want = rdat_expect.pop_front();
      check(want.due == cycle, "read data missing in its cycle");
      check(m_rdat_valid === 1'b1, "read data missing after the read");
      check(m_rdat_kind == want.kind && m_rdat_id == want.id && m_rdat_be == want.be,
            "read data kind, id or byte enables");
      check(same_known(m_rdat_data, want.data, want.known), "read data bytes");
      check(rdat_expect.size() == 0 || rdat_expect[0].due > cycle, "two reads due in one cycle");
    end else begin
      check(m_rdat_valid === 1'b0, "read data without a read");
    end

    // Raw slot data for the atomic, one cycle after its read
    foreach (atomic_queue[i]) begin
      if (atomic_queue[i].cycle + 1 == cycle) begin
        check(same_known(m_ard_data, atomic_queue[i].old_line, atomic_queue[i].old_known),
              "atomic read data bytes");
      end
    end
    atomic_write_now = atomic_queue.size() != 0 && atomic_queue[0].cycle + 2 == cycle;
    if (atomic_write_now) atomic_write_slot = atomic_queue[0].slot;

    copy_write_now = 0;
    if (copy_queue.size() != 0 && copy_queue[0].cycle + 2 == cycle) begin
      copy = copy_queue.pop_front();
      copy_write_now = 1;
      check(m_copy_done_valid === 1'b1 && int'(m_copy_done_dst) == copy.dst,
            "copy done two cycles after the copy read");
      wmodel[copy.dst] = (wmodel[copy.dst] & bits(copy.mask)) | (copy.data & ~bits(copy.mask));
      wknown[copy.dst] = (wknown[copy.dst] & copy.mask) | (copy.known & ~copy.mask);
      copy_write_dst   = copy.dst;
    end else begin
      check(m_copy_done_valid === 1'b0, "copy done without a copy");
    end

    if (m_fill_done_valid === 1'b1) begin
      check(fill_queue.size() != 0, "fill done with no fill pending");
      if (fill_queue.size() != 0) begin
        fill = fill_queue.pop_front();
        check(int'(m_fill_done_idx) == fill.slot, "fill done order");
        if (cycle - fill.cycle > fill_latency_max) fill_latency_max = cycle - fill.cycle;
        wmodel[fill.slot] = (wmodel[fill.slot] & bits(mask_table[fill.slot])) |
            (fill.data & ~bits(mask_table[fill.slot]));
        wknown[fill.slot] = wknown[fill.slot] | ~mask_table[fill.slot];
        pend_fill[fill.slot]--;
      end
    end
    check(fill_free === m_fill_done_valid, "fill_free pulses with fill done");
    if (fill_free === 1'b1) begin
      credits++;
      fb_occupancy--;
    end
    check(fb_occupancy >= 0 && fb_occupancy <= FILL_DEPTH, "fill buffer occupancy in range");
    // A fill at the head gives way to a W beat at most once between copy writes
    if (fill_head_seen && m_fill_done_valid !== 1'b1 && !copy_write_prev) begin
      fill_head_skips++;
      check(fill_head_skips <= 1, "fill at the head skipped twice");
    end
    if (m_fill_done_valid === 1'b1) fill_head_skips = 0;

    if (rfill_expect.size() != 0) begin
      check(m_rfill_done_valid === 1'b1 && int'(m_rfill_done_idx) == rfill_expect[0],
            "read-side fill done one cycle after the data");
      void'(rfill_expect.pop_front());
    end else begin
      check(m_rfill_done_valid === 1'b0, "read-side fill done without data");
    end

    if (rbeat_expect_valid) begin
      check(m_rbeat_valid === 1'b1, "R beat data one cycle after the read");
      check(same_known(m_rbeat_data, rbeat_expect_data, rbeat_expect_known), "R beat data bytes");
    end else begin
      check(m_rbeat_valid === 1'b0, "R beat data without a read");
    end
    rbeat_expect_valid = 0;

    credits += credit_back_next;
    credit_back_next = 0;
  endtask

  // Choose this cycle's inputs
  task automatic drive_inputs();
    int slot;
    bit filled_read;
    int read_fill_slot;

    // W beat, held until accepted
    if (!w_present && chance(p_w)) begin
      slot = pick_slot();
      if (pend_fill[slot] == 0 && pend_copy[slot] == 0 && pend_atomic[slot] == 0) begin
        w_present = 1;
        s_w_slot = slot[IDX_W-1:0];
        s_w_data = rand_line();
        s_w_strb = rand_mask();
        w_wait_plain = 0;
        w_wait_total = 0;
      end
    end
    s_w_valid = w_present;

    // Fabric data under credits
    s_fill_valid = 0;
    filled_read = 0;
    read_fill_slot = -1;
    if (credits > 0 && chance(p_fill)) begin
      slot = pick_slot();
      if (chance(p_fill_read)) begin
        s_fill_valid = 1;
        s_fill_txn = 8'h80 | 8'(slot);
        filled_read = 1;
        read_fill_slot = slot;
      end else if (pend_copy[slot] == 0 && pend_atomic[slot] == 0 &&
                   !(w_present && int'(s_w_slot) == slot)) begin
        s_fill_valid = 1;
        s_fill_txn   = 8'(slot);
      end
      s_fill_data = rand_line();
    end

    // Change the byte mask of a slot with no fill pending
    slot = pick_slot();
    if (pend_fill[slot] == 0 && !(s_fill_valid && !filled_read && s_fill_txn == 8'(slot))) begin
      if (chance(20)) mask_table[slot] = rand_mask();
    end

    // Snoop read, often of a slot whose atomic has not landed
    s_snprd_valid = 0;
    if (chance(p_snoop)) begin
      slot = pick_slot();
      if (chance(60) && atomic_queue.size() != 0) slot = atomic_queue[$urandom_range(atomic_queue.size()-1, 0)].slot;
      if (arw_waiting && chance(30)) slot = arw_wait_slot;
      if (quiet(slot)) begin
        s_snprd_valid = 1;
        s_snprd_slot = slot[IDX_W-1:0];
        s_snprd_id = 8'($urandom);
      end
    end

    // Inheritance copy, dropped and re-chosen every cycle
    s_copy_valid = 0;
    if (chance(p_copy)) begin
      int dst;
      slot = pick_slot();
      dst  = pick_slot();
      if (chance(50) && atomic_queue.size() != 0) slot = atomic_queue[$].slot;
      if (dst != slot && quiet(
              slot
          ) && pend_fill[dst] == 0 && pend_atomic[dst] == 0 &&
              !(w_present && int'(s_w_slot) == dst) &&
              !(s_fill_valid && !filled_read && s_fill_txn == 8'(dst))) begin
        s_copy_valid = 1;
        s_copy_src   = slot[IDX_W-1:0];
        s_copy_dst   = dst[IDX_W-1:0];
        s_copy_mask  = rand_mask();
      end
    end

    // Release read
    s_relrd_valid = 0;
    if (chance(p_relrd)) begin
      slot = pick_slot();
      if (chance(30) && atomic_queue.size() != 0) slot = atomic_queue[$].slot;
      if (quiet(slot)) begin
        s_relrd_valid = 1;
        s_relrd_slot = slot[IDX_W-1:0];
        s_relrd_kind = chance(50) ? `TCB_DAT_WRITE_BACK : `TCB_DAT_WRITE_NO_SNOOP;
        s_relrd_txn = 8'(slot);
        s_relrd_be = rand_mask();
      end
    end

    // Atomic read of a slot with no write pending, committed only on the copy
    // ready and then offered until it is read. A copy may still be offered
    // beside a waiting atomic, and another atomic may go ahead of it together
    // with the snoop read of its slot.
    s_arw_valid = 0;
    if (arw_waiting) begin
      s_arw_valid = 1;
      s_arw_slot  = arw_wait_slot[IDX_W-1:0];
      slot = pick_slot();
      if (chance(20) && slot != arw_wait_slot && quiet(slot) && pend_atomic[slot] == 0 &&
          !(s_fill_valid && !filled_read && s_fill_txn == 8'(slot))) begin
        s_arw_slot    = slot[IDX_W-1:0];
        s_snprd_valid = 1;
        s_snprd_slot  = slot[IDX_W-1:0];
        s_snprd_id    = 8'($urandom);
      end
    end else if (chance(p_atomic)) begin
      slot = pick_slot();
      if (quiet(slot) && pend_atomic[slot] == 0 &&
          !(s_fill_valid && !filled_read && s_fill_txn == 8'(slot))) begin
        s_arw_valid  = 1;
        s_arw_slot   = slot[IDX_W-1:0];
        s_copy_valid = 0;
      end
    end

    // Arm an atomic read in every atomic cycle, and every eighth cycle
    // without one, as a grant that does not commit does
    s_arw_armed = s_arw_valid || cycle % 8 == 5;

    // R beat on the read side
    s_rbeat_valid = 0;
    if (chance(p_rbeat)) begin
      slot = pick_slot();
      if (slot != read_fill_slot) begin
        s_rbeat_valid = 1;
        s_rbeat_slot  = slot[IDX_W-1:0];
      end
    end
  endtask

  // Record what the DUT took this cycle
  task automatic take_handshakes();
    read_t read;
    copy_t copy;
    fill_t fill;
    int slot;

    // Priorities on the write-side read port
    check(s_arw_ready === (!s_snprd_valid || s_snprd_slot == s_arw_slot),
          "atomic ready is low exactly when a snoop reads another slot");
    check(s_copy_ready === (!arw_waiting && !(s_copy_valid && s_snprd_valid)),
          "copy ready is low exactly for a waiting atomic or a copy that meets a snoop read");
    check(s_copy_slot_free === !arw_waiting,
          "copy slot free is low exactly for a waiting atomic");
    check(s_relrd_ready === (!s_snprd_valid && !snoop_last && !s_arw_armed &&
                             !(s_copy_valid && s_copy_ready)),
          "release read ready is low when a snoop or copy reads, an atomic read is armed or a snoop read before");
    if (arw_waiting && s_copy_valid) n_copy_held_off++;
    if (s_relrd_valid && s_arw_armed && !s_arw_valid && !s_snprd_valid && !snoop_last &&
        !(s_copy_valid && s_copy_ready))
      n_relrd_armed++;

    // Count reads that must take an atomic result by bypass
    begin
      int age;
      age = -1;
      if (s_snprd_valid) age = atomic_age(int'(s_snprd_slot));
      else if (s_relrd_valid && s_relrd_ready) age = atomic_age(int'(s_relrd_slot));
      if (age == 1) n_bypass_result++;
      if (age == 2) n_bypass_land++;
      if (!s_snprd_valid && !(s_arw_valid && s_arw_ready) && s_copy_valid && s_copy_ready &&
          atomic_age(int'(s_copy_src)) > 0)
        n_bypass_copy++;
    end

    // An atomic read shared with the snoop read comes first, so the snoop
    // data carries its result
    if (s_arw_valid && !s_arw_ready) begin
      check(!arw_waiting || int'(s_arw_slot) == arw_wait_slot, "second atomic refused");
      n_atomic_refused++;
      if (!arw_waiting) begin
        arw_waiting = 1;
        arw_wait_slot = int'(s_arw_slot);
        arw_wait_cycles = 0;
        pend_atomic[arw_wait_slot]++;
      end
      arw_wait_cycles++;
      if (arw_wait_cycles > n_atomic_wait_max) n_atomic_wait_max = arw_wait_cycles;
    end
    if (s_arw_valid && s_arw_ready) begin
      atomic_t atomic;
      slot = int'(s_arw_slot);
      atomic.cycle = cycle;
      atomic.slot = slot;
      atomic.data = rand_line();
      atomic.mask = rand_mask();
      atomic.old_line = wmodel[slot];
      atomic.old_known = wknown[slot];
      atomic_queue.push_back(atomic);
      if (arw_waiting && slot == arw_wait_slot) begin
        arw_waiting = 0;
      end else begin
        pend_atomic[slot]++;
        if (arw_waiting) n_atomic_ahead++;
      end
      if (s_snprd_valid) n_atomic_shared++;
      // Every later read of the slot sees the result, by bypass until it lands
      wmodel[slot] = (wmodel[slot] & ~bits(atomic.mask)) | (atomic.data & bits(atomic.mask));
      wknown[slot] = wknown[slot] | atomic.mask;
      n_atomic++;
    end

    if (s_snprd_valid) begin
      slot = int'(s_snprd_slot);
      read.due = cycle + 2;
      read.kind = `TCB_DAT_SNOOP;
      read.id = s_snprd_id;
      read.be = '1;
      read.data = wmodel[slot];
      read.known = wknown[slot];
      rdat_expect.push_back(read);
      n_snoop++;
    end else if (s_relrd_valid && s_relrd_ready) begin
      slot = int'(s_relrd_slot);
      read.due = cycle + 1;
      read.kind = s_relrd_kind;
      read.id = s_relrd_txn;
      read.be = s_relrd_be;
      read.data = wmodel[slot];
      read.known = wknown[slot];
      rdat_expect.push_back(read);
      n_relrd++;
    end

    snoop_last = s_snprd_valid;

    if (s_copy_valid && s_copy_ready) begin
      copy.cycle = cycle;
      copy.dst   = int'(s_copy_dst);
      copy.mask  = s_copy_mask;
      copy.data  = wmodel[s_copy_src];
      copy.known = wknown[s_copy_src];
      copy_queue.push_back(copy);
      pend_copy[s_copy_dst]++;
      n_copy++;
    end

    if (s_fill_valid) begin
      credits--;
      slot = int'(s_fill_txn[IDX_W-1:0]);
      if (s_fill_txn[7]) begin
        rmodel[slot] = s_fill_data;
        rknown[slot] = '1;
        rfill_expect.push_back(slot);
        credit_back_next++;
        n_rfill++;
      end else begin
        fill.slot  = slot;
        fill.data  = s_fill_data;
        fill.cycle = cycle;
        fill_queue.push_back(fill);
        pend_fill[slot]++;
        fb_occupancy++;
        n_fill++;
      end
    end

    if (s_rbeat_valid) begin
      rbeat_expect_valid = 1;
      // The read samples the array before this cycle's fill lands
      if (s_fill_valid && s_fill_txn[7] && s_fill_txn[IDX_W-1:0] == s_rbeat_slot) begin
        check(0, "testbench read a slot being filled");
      end
      rbeat_expect_data  = rmodel[s_rbeat_slot];
      rbeat_expect_known = rknown[s_rbeat_slot];
      n_rbeat++;
    end

    // W beat and its wait
    if (w_present) begin
      if (s_w_ready) begin
        slot = int'(s_w_slot);
        wmodel[slot] = (wmodel[slot] & ~bits(s_w_strb)) | (s_w_data & bits(s_w_strb));
        wknown[slot] = wknown[slot] | s_w_strb;
        check(w_wait_plain <= 1, "W beat waited more than one cycle for fills");
        if (w_wait_total > w_wait_max) w_wait_max = w_wait_total;
        if (w_wait_total > w_wait_plain) w_wait_with_copy++;
        w_present = 0;
        n_w++;
      end else begin
        w_wait_total++;
        if (!copy_write_now && !atomic_write_now) w_wait_plain++;
      end
    end

    // The copy or atomic write lands at the end of this cycle
    if (copy_write_now) pend_copy[copy_write_dst]--;
    if (atomic_write_now) begin
      pend_atomic[atomic_write_slot]--;
      void'(atomic_queue.pop_front());
    end
    copy_write_prev = copy_write_now || atomic_write_now;
    fill_head_seen  = fill_queue.size() != 0 && fill_queue[0].cycle < cycle;
  endtask

  task automatic set_mix(input int phase);
    case (phase % 5)
      0: begin
        p_w = 60;
        p_fill = 40;
        p_fill_read = 30;
        p_snoop = 15;
        p_copy = 15;
        p_relrd = 30;
        p_rbeat = 40;
        p_atomic = 10;
      end
      1: begin
        // W saturating with fills at full credit rate
        p_w = 100;
        p_fill = 100;
        p_fill_read = 10;
        p_snoop = 5;
        p_copy = 5;
        p_relrd = 10;
        p_rbeat = 20;
        p_atomic = 5;
      end
      2: begin
        // Read port contention
        p_w = 30;
        p_fill = 20;
        p_fill_read = 50;
        p_snoop = 50;
        p_copy = 50;
        p_relrd = 90;
        p_rbeat = 80;
        p_atomic = 30;
      end
      3: begin
        // Copies back to back against W beats
        p_w = 90;
        p_fill = 60;
        p_fill_read = 20;
        p_snoop = 10;
        p_copy = 90;
        p_relrd = 20;
        p_rbeat = 10;
        p_atomic = 15;
      end
      default: begin
        p_w = 20;
        p_fill = 90;
        p_fill_read = 50;
        p_snoop = 30;
        p_copy = 10;
        p_relrd = 40;
        p_rbeat = 60;
        p_atomic = 20;
      end
    endcase
  endtask

  task automatic apply_reset(input int length, input bit mid_traffic, input bit rbeat_in_reset);
    rst_n = 0;
    idle_inputs();
    s_w_valid = 0;

    // Request a beat in reset, as the read return stage can in a one-cycle reset
    if (rbeat_in_reset) begin
      s_rbeat_valid = 1;
      s_rbeat_slot  = IDX_W'(pick_slot());
    end
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      cycle++;
      #1;
      check(s_w_ready === 1'b0 && s_copy_ready === 1'b0 && s_relrd_ready === 1'b0,
            "no port ready in reset");
    end
    drop_state_on_reset();
    @(negedge clk);
    cycle++;
    s_rbeat_valid = 0;
    rst_n = 1;
    #1;
    check(
        m_rdat_valid === 1'b0 && m_fill_done_valid === 1'b0 && m_copy_done_valid === 1'b0 &&
          fill_free === 1'b0 && m_rbeat_valid === 1'b0,
        "no completion right after reset");
    // First cycle after reset: an access is taken at once
    if (mid_traffic) begin
      s_w_slot  = 0;
      s_w_data  = rand_line();
      s_w_strb  = '1;
      s_w_valid = 1;
      #1;
      check(s_w_ready === 1'b1, "W port ready in the first cycle after reset");
      wmodel[0] = s_w_data;
      wknown[0] = '1;
      n_w++;
      @(posedge clk);
      #1;
      s_w_valid = 0;
      w_present = 0;
    end
  endtask

  initial begin
    done = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    n_w = 0;
    n_fill = 0;
    n_rfill = 0;
    n_copy = 0;
    n_snoop = 0;
    n_relrd = 0;
    n_rbeat = 0;
    n_atomic = 0;
    n_atomic_refused = 0;
    n_atomic_shared = 0;
    n_atomic_wait_max = 0;
    n_atomic_ahead = 0;
    n_copy_held_off = 0;
    arw_waiting = 0;
    snoop_last = 0;
    n_bypass_result = 0;
    n_bypass_land = 0;
    n_bypass_copy = 0;
    atomic_write_now = 0;
    fill_latency_max = 0;
    w_wait_max = 0;
    w_wait_with_copy = 0;
    w_present = 0;
    copy_write_now = 0;
    copy_write_prev = 0;
    fill_head_seen = 0;
    fill_head_skips = 0;
    for (int s = 0; s < NUM; s++) begin
      wknown[s] = '0;
      rknown[s] = '0;
      wmodel[s] = '0;
      rmodel[s] = '0;
      mask_table[s] = rand_mask();
      pend_fill[s] = 0;
      pend_copy[s] = 0;
      pend_atomic[s] = 0;
    end
    s_w_slot = 0;
    s_w_data = '0;
    s_w_strb = '0;
    s_fill_txn = '0;
    s_fill_data = '0;
    s_copy_src = 0;
    s_copy_dst = 0;
    s_copy_mask = '0;
    s_snprd_slot = 0;
    s_snprd_id = '0;
    s_relrd_slot = 0;
    s_relrd_kind = '0;
    s_relrd_txn = '0;
    s_relrd_be = '0;
    s_rbeat_slot = 0;
    s_arw_slot = 0;
    set_mix(0);
    apply_reset(4, 0, 0);

    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle++;
      check_outputs();

      // Reset in mid-traffic once
      if (cycle == CYCLES / 2) begin
        $display("%s: reset in mid-traffic at cycle %0d", NAME, cycle);
        apply_reset(3, 1, 0);
        continue;
      end

      // One-cycle reset with an R beat requested in it
      if (cycle == CYCLES * 3 / 4 + 1) begin
        $display("%s: one-cycle reset with an R beat requested at cycle %0d", NAME, cycle);
        apply_reset(0, 1, 1);
        continue;
      end

      if (cycle % 2000 == 0) begin
        set_mix(cycle / 2000);
      end
      if (cycle % 10000 == 0) begin
        $display("%s: cycle %0d, %0d checks passed, %0d failed", NAME, cycle, passed, failed);
      end
      drive_inputs();
      #1;
      take_handshakes();
    end

    // Drain
    for (int i = 0; i < 8 * FILL_DEPTH + 8; i++) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      idle_inputs();
      s_w_valid = w_present;
      if (arw_waiting) begin
        s_arw_valid = 1;
        s_arw_slot  = arw_wait_slot[IDX_W-1:0];
      end
      s_arw_armed = s_arw_valid;
      #1;
      take_handshakes();
    end
    check(fill_queue.size() == 0 && copy_queue.size() == 0 && atomic_queue.size() == 0 &&
          !w_present && !arw_waiting, "everything drained");
    check(fb_occupancy == 0 && credits == FILL_DEPTH, "every data-in credit came back");

    $display("%s: %0d W beats, %0d fills, %0d read-side fills, %0d copies, %0d snoop reads", NAME,
             n_w, n_fill, n_rfill, n_copy, n_snoop);
    $display("%s: %0d release reads, %0d R beats, W wait max %0d (%0d waits included copies)",
             NAME, n_relrd, n_rbeat, w_wait_max, w_wait_with_copy);
    $display("%s: fill latency max %0d cycles", NAME, fill_latency_max);
    $display("%s: %0d atomics (%0d refused for a snoop read), bypassed reads %0d in the ALU cycle, %0d in the landing cycle, %0d copies from an atomic slot",
             NAME, n_atomic, n_atomic_refused, n_bypass_result, n_bypass_land, n_bypass_copy);
    check(n_w > 1000 && n_fill > 500 && n_copy > 100 && n_snoop > 100 && n_relrd > 100,
          "traffic covered every port");
    $display("%s: %0d atomic reads shared with a snoop read, %0d ahead of a waiting atomic, wait max %0d cycles, %0d copies held off",
             NAME, n_atomic_shared, n_atomic_ahead, n_atomic_wait_max, n_copy_held_off);
    check(n_atomic > 500 && n_atomic_refused > 10 && n_bypass_result > 50 && n_bypass_land > 50 &&
          n_bypass_copy > 10, "atomic traffic covered the bypass cases");
    check(n_atomic_shared > 10 && n_atomic_ahead > 5 && n_atomic_wait_max > 1 &&
          n_copy_held_off > 10, "waiting atomics covered the shared read and the held-off copy");
    $display("%s: %0d release reads held off by an armed atomic read alone", NAME, n_relrd_armed);
    check(n_relrd_armed > 10, "an armed atomic read without its valid held off release reads");
    done = 1;
  end

endmodule
