// Engine outcome and pin cover points

module cw_rma_cov (
    clk,
    rst_n,
    ntf_valid,
    ntf_ready,
    ntf_entry,
    ntf_overflow,
    node_id,
    cmdq_space,
    s_db_awvalid,
    s_db_awready,
    m_axi_awvalid,
    m_axi_arvalid,
    m_net_valid,
    m_net_abort,
    s_net_valid,
    s_net_abort
);

  `include "cw_rma_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [CW_NTF_SRCS-1:0] ntf_valid;
  input logic [CW_NTF_SRCS-1:0] ntf_ready;
  input logic [CW_NTF_SRCS*CW_NE_W-1:0] ntf_entry;
  input logic ntf_overflow;
  input logic [CW_NODE_W-1:0] node_id;
  input logic cmdq_space;
  input logic s_db_awvalid;
  input logic s_db_awready;
  input logic m_axi_awvalid;
  input logic m_axi_arvalid;
  input logic m_net_valid;
  input logic m_net_abort;
  input logic s_net_valid;
  input logic s_net_abort;

  // Decode the notifications taken this cycle
  logic [3:0] kind_seen;
  logic [7:0] success_seen;
  logic [7:0][15:0] error_seen;

  always_comb begin
    kind_seen    = '0;
    success_seen = '0;
    error_seen   = '0;
    for (int source = 0; source < CW_NTF_SRCS; source++) begin
      logic [CW_NE_W-1:0] entry;
      logic [1:0] kind;
      logic [2:0] command;
      entry   = ntf_entry[source*CW_NE_W+:CW_NE_W];
      kind    = entry[CW_NE_KIND_LSB+:CW_NE_KIND_W];
      command = entry[CW_NE_CMD_LSB+:CW_CMD_W];
      if (ntf_valid[source] && ntf_ready[source]) begin
        kind_seen[kind] = 1'b1;
        if (kind == CW_NE_KIND_CMP) begin
          success_seen[command] = 1'b1;
        end
        if (kind == CW_NE_KIND_ERR) begin
          error_seen[command][entry[CW_NE_AUX_LSB+:CW_ERR_W]] = 1'b1;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Notification kinds
  kind_requester: cover property (disable iff (!rst_n) kind_seen[CW_NE_KIND_REQ]);
  kind_responder: cover property (disable iff (!rst_n) kind_seen[CW_NE_KIND_RSP]);
  kind_completer: cover property (disable iff (!rst_n) kind_seen[CW_NE_KIND_CMP]);
  kind_error: cover property (disable iff (!rst_n) kind_seen[CW_NE_KIND_ERR]);
  ring_overflow: cover property (disable iff (!rst_n) ntf_overflow);

  // Put outcomes
  put_success: cover property (disable iff (!rst_n) success_seen[CW_CMD_PUT]);
  put_bad_length: cover property (disable iff (!rst_n) error_seen[CW_CMD_PUT][CW_ERR_BAD_LENGTH]);
  put_page_cross: cover property (disable iff (!rst_n) error_seen[CW_CMD_PUT][CW_ERR_PAGE_CROSS]);
  put_xlat_fault: cover property (disable iff (!rst_n) error_seen[CW_CMD_PUT][CW_ERR_XLAT_FAULT]);
  put_read: cover property (disable iff (!rst_n) error_seen[CW_CMD_PUT][CW_ERR_READ]);
  put_write: cover property (disable iff (!rst_n) error_seen[CW_CMD_PUT][CW_ERR_WRITE]);
  put_timeout: cover property (disable iff (!rst_n) error_seen[CW_CMD_PUT][CW_ERR_TIMEOUT]);
  put_aborted: cover property (disable iff (!rst_n) error_seen[CW_CMD_PUT][CW_ERR_ABORTED]);
  put_ctx_disabled: cover property (disable iff (!rst_n) error_seen[CW_CMD_PUT][CW_ERR_CTX_DISABLED]);
  put_node_disabled: cover property (disable iff (!rst_n) error_seen[CW_CMD_PUT][CW_ERR_NODE_DISABLED]);

  // Get outcomes
  get_success: cover property (disable iff (!rst_n) success_seen[CW_CMD_GET]);
  get_bad_length: cover property (disable iff (!rst_n) error_seen[CW_CMD_GET][CW_ERR_BAD_LENGTH]);
  get_page_cross: cover property (disable iff (!rst_n) error_seen[CW_CMD_GET][CW_ERR_PAGE_CROSS]);
  get_xlat_fault: cover property (disable iff (!rst_n) error_seen[CW_CMD_GET][CW_ERR_XLAT_FAULT]);
  get_read: cover property (disable iff (!rst_n) error_seen[CW_CMD_GET][CW_ERR_READ]);
  get_write: cover property (disable iff (!rst_n) error_seen[CW_CMD_GET][CW_ERR_WRITE]);
  get_timeout: cover property (disable iff (!rst_n) error_seen[CW_CMD_GET][CW_ERR_TIMEOUT]);
  get_aborted: cover property (disable iff (!rst_n) error_seen[CW_CMD_GET][CW_ERR_ABORTED]);
  get_ctx_disabled: cover property (disable iff (!rst_n) error_seen[CW_CMD_GET][CW_ERR_CTX_DISABLED]);
  get_mgmt_denied: cover property (disable iff (!rst_n) error_seen[CW_CMD_GET][CW_ERR_MGMT_DENIED]);
  get_node_disabled: cover property (disable iff (!rst_n) error_seen[CW_CMD_GET][CW_ERR_NODE_DISABLED]);

  // Immediate put outcomes
  imm_put_success: cover property (disable iff (!rst_n) success_seen[CW_CMD_IMM_PUT]);
  imm_put_bad_length: cover property (disable iff (!rst_n) error_seen[CW_CMD_IMM_PUT][CW_ERR_BAD_LENGTH]);
  imm_put_xlat_fault: cover property (disable iff (!rst_n) error_seen[CW_CMD_IMM_PUT][CW_ERR_XLAT_FAULT]);
  imm_put_write: cover property (disable iff (!rst_n) error_seen[CW_CMD_IMM_PUT][CW_ERR_WRITE]);
  imm_put_timeout: cover property (disable iff (!rst_n) error_seen[CW_CMD_IMM_PUT][CW_ERR_TIMEOUT]);
  imm_put_aborted: cover property (disable iff (!rst_n) error_seen[CW_CMD_IMM_PUT][CW_ERR_ABORTED]);
  imm_put_ctx_disabled: cover property (disable iff (!rst_n) error_seen[CW_CMD_IMM_PUT][CW_ERR_CTX_DISABLED]);
  imm_put_mgmt_denied: cover property (disable iff (!rst_n) error_seen[CW_CMD_IMM_PUT][CW_ERR_MGMT_DENIED]);
  imm_put_node_disabled: cover property (disable iff (!rst_n) error_seen[CW_CMD_IMM_PUT][CW_ERR_NODE_DISABLED]);

  // Notification put outcomes
  ntf_put_success: cover property (disable iff (!rst_n) success_seen[CW_CMD_NTF_PUT]);
  ntf_put_timeout: cover property (disable iff (!rst_n) error_seen[CW_CMD_NTF_PUT][CW_ERR_TIMEOUT]);
  ntf_put_aborted: cover property (disable iff (!rst_n) error_seen[CW_CMD_NTF_PUT][CW_ERR_ABORTED]);
  ntf_put_ctx_disabled: cover property (disable iff (!rst_n) error_seen[CW_CMD_NTF_PUT][CW_ERR_CTX_DISABLED]);
  ntf_put_node_disabled: cover property (disable iff (!rst_n) error_seen[CW_CMD_NTF_PUT][CW_ERR_NODE_DISABLED]);

  // Fetch-add outcomes
  fadd_success: cover property (disable iff (!rst_n) success_seen[CW_CMD_FADD]);
  fadd_bad_align: cover property (disable iff (!rst_n) error_seen[CW_CMD_FADD][CW_ERR_BAD_ALIGN]);
  fadd_xlat_fault: cover property (disable iff (!rst_n) error_seen[CW_CMD_FADD][CW_ERR_XLAT_FAULT]);
  fadd_read: cover property (disable iff (!rst_n) error_seen[CW_CMD_FADD][CW_ERR_READ]);
  fadd_write: cover property (disable iff (!rst_n) error_seen[CW_CMD_FADD][CW_ERR_WRITE]);
  fadd_timeout: cover property (disable iff (!rst_n) error_seen[CW_CMD_FADD][CW_ERR_TIMEOUT]);
  fadd_aborted: cover property (disable iff (!rst_n) error_seen[CW_CMD_FADD][CW_ERR_ABORTED]);
  fadd_ctx_disabled: cover property (disable iff (!rst_n) error_seen[CW_CMD_FADD][CW_ERR_CTX_DISABLED]);
  fadd_node_disabled: cover property (disable iff (!rst_n) error_seen[CW_CMD_FADD][CW_ERR_NODE_DISABLED]);

  // Swap outcomes
  swap_success: cover property (disable iff (!rst_n) success_seen[CW_CMD_SWAP]);
  swap_bad_align: cover property (disable iff (!rst_n) error_seen[CW_CMD_SWAP][CW_ERR_BAD_ALIGN]);
  swap_xlat_fault: cover property (disable iff (!rst_n) error_seen[CW_CMD_SWAP][CW_ERR_XLAT_FAULT]);
  swap_read: cover property (disable iff (!rst_n) error_seen[CW_CMD_SWAP][CW_ERR_READ]);
  swap_write: cover property (disable iff (!rst_n) error_seen[CW_CMD_SWAP][CW_ERR_WRITE]);
  swap_timeout: cover property (disable iff (!rst_n) error_seen[CW_CMD_SWAP][CW_ERR_TIMEOUT]);
  swap_aborted: cover property (disable iff (!rst_n) error_seen[CW_CMD_SWAP][CW_ERR_ABORTED]);
  swap_ctx_disabled: cover property (disable iff (!rst_n) error_seen[CW_CMD_SWAP][CW_ERR_CTX_DISABLED]);
  swap_node_disabled: cover property (disable iff (!rst_n) error_seen[CW_CMD_SWAP][CW_ERR_NODE_DISABLED]);

  // Compare-and-swap outcomes
  cas_success: cover property (disable iff (!rst_n) success_seen[CW_CMD_CAS]);
  cas_bad_align: cover property (disable iff (!rst_n) error_seen[CW_CMD_CAS][CW_ERR_BAD_ALIGN]);
  cas_xlat_fault: cover property (disable iff (!rst_n) error_seen[CW_CMD_CAS][CW_ERR_XLAT_FAULT]);
  cas_read: cover property (disable iff (!rst_n) error_seen[CW_CMD_CAS][CW_ERR_READ]);
  cas_write: cover property (disable iff (!rst_n) error_seen[CW_CMD_CAS][CW_ERR_WRITE]);
  cas_timeout: cover property (disable iff (!rst_n) error_seen[CW_CMD_CAS][CW_ERR_TIMEOUT]);
  cas_aborted: cover property (disable iff (!rst_n) error_seen[CW_CMD_CAS][CW_ERR_ABORTED]);
  cas_ctx_disabled: cover property (disable iff (!rst_n) error_seen[CW_CMD_CAS][CW_ERR_CTX_DISABLED]);
  cas_node_disabled: cover property (disable iff (!rst_n) error_seen[CW_CMD_CAS][CW_ERR_NODE_DISABLED]);

  // Flits and the doorbell port
  abort_flit_out: cover property (disable iff (!rst_n) m_net_valid && m_net_abort);
  abort_flit_in: cover property (disable iff (!rst_n) s_net_valid && s_net_abort);
  queue_full_awready_low: cover property (disable iff (!rst_n) s_db_awvalid && !s_db_awready && !cmdq_space);

  // Reset with traffic on the pins. The node number is the one software set before the reset.
  logic traffic;
  assign traffic = m_axi_awvalid || m_axi_arvalid || m_net_valid || s_net_valid || s_db_awvalid;

  reset_mid_traffic_node0: cover property ($fell(rst_n) && $past(traffic) && $past(node_id) == 0);
  reset_mid_traffic_node1: cover property ($fell(rst_n) && $past(traffic) && $past(node_id) == 1);

endmodule

bind cw_rma cw_rma_cov u_cov_rma (
    .clk          (clk),
    .rst_n        (rst_n),
    .ntf_valid    (ntf_valid),
    .ntf_ready    (ntf_ready),
    .ntf_entry    (ntf_entry),
    .ntf_overflow (ntf_overflow),
    .node_id      (node_id),
    .cmdq_space   (cmdq_space),
    .s_db_awvalid (s_db_awvalid),
    .s_db_awready (s_db_awready),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_net_valid  (m_net_valid),
    .m_net_abort  (m_net_abort),
    .s_net_valid  (s_net_valid),
    .s_net_abort  (s_net_abort)
);
