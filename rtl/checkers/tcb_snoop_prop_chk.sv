// Snoop answer bound properties at the fabric port

`include "tcb_defines.vh"

module tcb_snoop_prop_chk (
    input logic clk,
    input logic rst_n,

    input logic                         s_snp_valid,
    input logic [    `TCB_SNP_ID_W-1:0] s_snp_id,
    input logic [   `TCB_CRD_SNP_W-1:0] s_snp_credit,
    input logic                         m_rsp_snp_valid,
    input logic [ `TCB_SNPRSP_OP_W-1:0] m_rsp_snp_op,
    input logic [    `TCB_SNP_ID_W-1:0] m_rsp_snp_id,
    input logic [`TCB_CRD_SNPRSP_W-1:0] m_rsp_snp_credit,
    input logic                         m_dat_valid,
    input logic [  `TCB_DAT_KIND_W-1:0] m_dat_kind,
    input logic [       `TCB_TXN_W-1:0] m_dat_id,
    input logic [   `TCB_CRD_DAT_W-1:0] m_dat_credit
);

  localparam IDS = 1 << `TCB_SNP_ID_W;
  localparam ANSWER_BOUND = 8;
  localparam AGE_W = 4;
  localparam COUNT_W = 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Age of every outstanding snoop ID
  logic pending[IDS];
  logic [AGE_W-1:0] age[IDS];

  always_ff @(posedge clk) begin
    for (int id = 0; id < IDS; id++) begin
      if (!rst_n || (m_rsp_snp_valid && m_rsp_snp_id == `TCB_SNP_ID_W'(id))) begin
        pending[id] <= 1'b0;
        age[id] <= '0;
      end else if (s_snp_valid && s_snp_id == `TCB_SNP_ID_W'(id)) begin
        pending[id] <= 1'b1;
        age[id] <= AGE_W'(1);
      end else if (pending[id] && age[id] != '1) begin
        age[id] <= age[id] + 1'b1;
      end
    end
  end

  // Credits the bridge holds from the home, and snoop credits it has out
  logic [COUNT_W-1:0] snprsp_held;
  logic [COUNT_W-1:0] dat_held;
  logic [COUNT_W-1:0] snp_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snprsp_held <= '0;
      dat_held <= '0;
      snp_out <= '0;
    end else begin
      snprsp_held <= snprsp_held + COUNT_W'(m_rsp_snp_credit) - COUNT_W'(m_rsp_snp_valid);
      dat_held <= dat_held + COUNT_W'(m_dat_credit) - COUNT_W'(m_dat_valid);
      snp_out <= snp_out + COUNT_W'(s_snp_credit) - COUNT_W'(m_rsp_snp_valid);
    end
  end

  // Every accepted snoop is answered within the bound
  genvar id;
  generate
    for (id = 0; id < IDS; id = id + 1) begin : gen_id
      a_answer_bound :
      assert property (pending[id] && age[id] >= AGE_W'(ANSWER_BOUND) |->
          m_rsp_snp_valid && m_rsp_snp_id == `TCB_SNP_ID_W'(id));
    end
  endgenerate

  // An answer belongs to a snoop that waits for it
  a_answer_once :
  assert property (m_rsp_snp_valid |-> pending[m_rsp_snp_id]);

  // Snoop data leaves with its SnpRespData, and only then
  a_data_with_answer :
  assert property ((m_rsp_snp_valid && m_rsp_snp_op == `TCB_SNPRSP_DATA) ==
      (m_dat_valid && m_dat_kind == `TCB_DAT_SNOOP));
  a_data_id :
  assert property (m_rsp_snp_valid && m_dat_valid && m_dat_kind == `TCB_DAT_SNOOP |->
      m_dat_id == `TCB_TXN_W'(m_rsp_snp_id));

  // No flit without a credit, and at most 8 snoop credits out
  a_snprsp_credit :
  assert property (m_rsp_snp_valid |-> snprsp_held != '0);
  a_dat_credit :
  assert property (m_dat_valid |-> dat_held != '0);
  a_snp_credits_out :
  assert property (snp_out <= COUNT_W'(`TCB_SNP_CREDITS));

endmodule

bind tcb_iocb tcb_snoop_prop_chk u_tcb_snoop_prop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_snp_valid(s_snp_valid),
    .s_snp_id(s_snp_id),
    .s_snp_credit(s_snp_credit),
    .m_rsp_snp_valid(m_rsp_snp_valid),
    .m_rsp_snp_op(m_rsp_snp_op),
    .m_rsp_snp_id(m_rsp_snp_id),
    .m_rsp_snp_credit(m_rsp_snp_credit),
    .m_dat_valid(m_dat_valid),
    .m_dat_kind(m_dat_kind),
    .m_dat_id(m_dat_id),
    .m_dat_credit(m_dat_credit)
);
