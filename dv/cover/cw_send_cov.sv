// Send queue and receive record cover points

module cw_send_cov (
    clk,
    rst_n,
    s_db_wvalid,
    s_db_wready,
    cmdq_space_send,
    cmdq_reserve,
    cq_cmd_valid,
    cq_cmd_ready,
    cq_cmd_data,
    ntf_valid,
    ntf_ready,
    ntf_irq,
    ntf_entry,
    ntf_cmp_rec
);

  `include "cw_rma_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_db_wvalid;
  input logic s_db_wready;
  input logic cmdq_space_send;
  input logic [2:0] cmdq_reserve;
  input logic cq_cmd_valid;
  input logic cq_cmd_ready;
  input logic [CW_CQ_W-1:0] cq_cmd_data;
  input logic [CW_NTF_SRCS-1:0] ntf_valid;
  input logic [CW_NTF_SRCS-1:0] ntf_ready;
  input logic [CW_NTF_SRCS-1:0] ntf_irq;
  input logic [CW_NTF_SRCS*CW_NE_W-1:0] ntf_entry;
  input logic ntf_cmp_rec;

  // Decode the queue entry taken by the requester
  logic entry_taken;
  logic [CW_CQ_KIND_W-1:0] entry_kind;

  assign entry_taken = cq_cmd_valid && cq_cmd_ready;
  assign entry_kind = cq_cmd_data[CW_CQ_KIND_LSB+:CW_CQ_KIND_W];

  // Decode the record taken by the notification engine
  logic record_taken;
  logic [CW_NE_W-1:0] record;
  logic [1:0] record_kind;
  logic [CW_ERR_W-1:0] record_code;

  assign record_taken = ntf_valid[CW_NTF_SRC_CMP] && ntf_ready[CW_NTF_SRC_CMP] && ntf_cmp_rec;
  assign record = ntf_entry[CW_NTF_SRC_CMP*CW_NE_W+:CW_NE_W];
  assign record_kind = record[CW_NE_KIND_LSB+:CW_NE_KIND_W];
  assign record_code = record[CW_NE_AUX_LSB+:CW_ERR_W];

  default clocking cb @(posedge clk);
  endclocking

  // Queue entry kinds at the requester
  queue_command: cover property (disable iff (!rst_n) entry_taken && entry_kind == CW_CQ_KIND_CMD);
  queue_send_data: cover property (disable iff (!rst_n)
      entry_taken && entry_kind == CW_CQ_KIND_SEND_DATA);
  queue_marker: cover property (disable iff (!rst_n) entry_taken && entry_kind == CW_CQ_KIND_MARKER);

  // A send's first beat held until the queue has its other three entries. The head doorbell
  // cannot change while its beat waits, so the reservation that follows is that send's.
  send_waits_for_queue: cover property (disable iff (!rst_n)
      $past(s_db_wvalid && !s_db_wready && !cmdq_space_send) &&
      cmdq_reserve == 3'(CW_SEND_ENTRIES - 1));

  // Receive records
  record_delivered: cover property (disable iff (!rst_n) record_taken && record_kind == CW_NE_KIND_CMP);
  record_error_read: cover property (disable iff (!rst_n)
      record_taken && record_kind == CW_NE_KIND_ERR && record_code == CW_ERR_READ);
  record_error_write: cover property (disable iff (!rst_n)
      record_taken && record_kind == CW_NE_KIND_ERR && record_code == CW_ERR_WRITE);
  record_interrupt: cover property (disable iff (!rst_n) record_taken && ntf_irq[CW_NTF_SRC_CMP]);

  // Only the kind fields of an entry and the code of a record matter here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, cq_cmd_data, ntf_entry, record};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind cw_rma cw_send_cov u_cov_send (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_db_wvalid    (s_db_wvalid),
    .s_db_wready    (s_db_wready),
    .cmdq_space_send(cmdq_space_send),
    .cmdq_reserve   (cmdq_reserve),
    .cq_cmd_valid   (cq_cmd_valid),
    .cq_cmd_ready   (cq_cmd_ready),
    .cq_cmd_data    (cq_cmd_data),
    .ntf_valid      (ntf_valid),
    .ntf_ready      (ntf_ready),
    .ntf_irq        (ntf_irq),
    .ntf_entry      (ntf_entry),
    .ntf_cmp_rec    (ntf_cmp_rec)
);
