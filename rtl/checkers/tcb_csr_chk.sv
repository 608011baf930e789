// CSR checker

`include "tcb_defines.vh"

module tcb_csr_chk (
    input logic clk,
    input logic rst_n,

    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic s_apb_pready,
    input logic s_apb_pslverr,
    input logic [`TCB_APB_DATA_W-1:0] s_apb_prdata,
    input logic write,
    input logic m_ctx_wr_valid,
    input logic [`TCB_STREAM_W-1:0] m_ctx_wr_stream,
    input logic m_ctx_wr_ignored,
    input logic irq,
    input logic err_valid_reg,
    input logic err_log_clear,
    input logic [`TCB_ERR_TYPE_W-1:0] err_type_reg,
    input logic [`TCB_STREAM_W-1:0] err_stream_reg,
    input logic [`TCB_AXI_ID_W-1:0] err_id_reg,
    input logic [`TCB_AXI_ADDR_W-1:0] err_addr_reg,
    input logic [1:0] ctrl_reg,
    input logic [31:0] errors_reg,
    input logic s_wtrk_err_valid,
    input logic s_rtrk_err_valid,
    input logic s_ing_err_valid,
    input logic [63:0] slot_table,
    input logic ev_ordered,
    input logic [31:0] ordered_reg
);

  // APB master rules the slave relies on
  a_penable_psel :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  // No access errors, and one wait state for a read only
  a_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) !s_apb_pslverr);

  a_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable && s_apb_pwrite |=> s_apb_pready);

  a_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable && !s_apb_pwrite |=> !s_apb_pready ##1 s_apb_pready);

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !s_apb_psel |-> s_apb_pready);

  // Track an access that overlapped reset, and the first read that completes after it
  logic read_ends;
  logic overlap_reg;
  logic read_done_reg;

  assign read_ends = s_apb_psel && s_apb_penable && !s_apb_pwrite && s_apb_pready;

  always_ff @(posedge clk) begin
    overlap_reg   <= s_apb_psel && (!rst_n || overlap_reg && s_apb_penable && !s_apb_pready);
    read_done_reg <= rst_n && (read_done_reg || read_ends);
  end

  // PREADY is low in reset and high in the first cycle after it
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  a_ready_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> s_apb_pready);

  // PRDATA reads zero after reset until the first read completes
  a_prdata_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !read_done_reg && !read_ends |-> s_apb_prdata == '0);

  // An access that overlapped reset writes no register
  a_overlap_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) overlap_reg |-> !write);

  c_overlap_read :
  cover property (@(posedge clk) disable iff (!rst_n) overlap_reg && read_ends);

  c_overlap_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      overlap_reg && s_apb_psel && s_apb_penable && s_apb_pwrite);

  // A context push lasts one cycle, and only a push is ignored
  a_push_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_ctx_wr_valid |=> !m_ctx_wr_valid);

  a_ignored_push :
  assert property (@(posedge clk) disable iff (!rst_n) m_ctx_wr_ignored |-> m_ctx_wr_valid);

  // The first error stays until software clears it
  a_log_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid_reg && !err_log_clear |=> err_valid_reg && $stable(
      err_type_reg
  ) && $stable(
      err_stream_reg
  ) && $stable(
      err_id_reg
  ) && $stable(
      err_addr_reg
  ));

  // Ignored report as the log and the counter take it, one cycle late
  logic ctx_late_reg;

  always_ff @(posedge clk) begin
    ctx_late_reg <= rst_n && m_ctx_wr_ignored;
  end

  // The stream of an ignored push is still on the push bus when the log takes it
  a_ctx_late_stream :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_late_reg |-> $stable(m_ctx_wr_stream));

  // Reports that reach the log in one cycle, up to four
  logic [2:0] reports;
  assign reports = 3'(s_wtrk_err_valid) + 3'(s_rtrk_err_valid) + 3'(s_ing_err_valid) +
      3'(ctx_late_reg);

  a_log_opens :
  assert property (@(posedge clk) disable iff (!rst_n) reports != 0 |=> err_valid_reg);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == (err_valid_reg && ctrl_reg[1]));

  // Every report is counted
  a_errors_count :
  assert property (@(posedge clk) disable iff (!rst_n) reports != 0 |=> errors_reg != $past(
      errors_reg
  ));

  // An ignored context write neither opens the log nor counts in the cycle after its report
  a_ctx_log_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ctx_wr_ignored && !err_valid_reg && !s_wtrk_err_valid && !s_rtrk_err_valid &&
      !s_ing_err_valid && !ctx_late_reg |=> !err_valid_reg);

  a_ctx_count_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ctx_wr_ignored && !s_wtrk_err_valid && !s_rtrk_err_valid && !s_ing_err_valid &&
      !ctx_late_reg |=> errors_reg == $past(
      errors_reg
  ));

  // Slot bytes hold only a valid bit and a stream
  a_slot_fields :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_table & 64'h4040_4040_4040_4040) == '0);

  // Every entry into ordered mode is counted
  a_ordered_count :
  assert property (@(posedge clk) disable iff (!rst_n) ev_ordered |=> ordered_reg != $past(
      ordered_reg
  ));

endmodule

bind tcb_csr tcb_csr_chk u_tcb_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .s_apb_prdata(s_apb_prdata),
    .write(write),
    .m_ctx_wr_valid(m_ctx_wr_valid),
    .m_ctx_wr_stream(m_ctx_wr_stream),
    .m_ctx_wr_ignored(m_ctx_wr_ignored),
    .irq(irq),
    .err_valid_reg(err_valid_reg),
    .err_log_clear(err_log_clear),
    .err_type_reg(err_type_reg),
    .err_stream_reg(err_stream_reg),
    .err_id_reg(err_id_reg),
    .err_addr_reg(err_addr_reg),
    .ctrl_reg(ctrl_reg),
    .errors_reg(errors_reg),
    .s_wtrk_err_valid(s_wtrk_err_valid),
    .s_rtrk_err_valid(s_rtrk_err_valid),
    .s_ing_err_valid(s_ing_err_valid),
    .slot_table(slot_table),
    .ev_ordered(ev_ordered),
    .ordered_reg(ordered_reg)
);
