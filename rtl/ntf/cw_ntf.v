// Notification engine

module cw_ntf (
    clk,
    rst_n,
    s_ntf_valid,
    s_ntf_ready,
    s_ntf_ctx,
    s_ntf_irq,
    s_ntf_entry,
    s_cmp_rec,
    s_cmp_rec_addr,
    m_recb_valid,
    m_recb_ctx,
    s_rop_valid,
    s_rop_ready,
    s_rop_write,
    s_rop_ctx,
    s_rop_index,
    s_rop_wdata,
    s_rop_wstrb,
    m_rop_valid,
    m_rop_rdata,
    msi_addr,
    overflow,
    write_err_valid,
    write_err_ctx,
    write_err_cmd,
    write_err_addr,
    td_ctx,
    td_idle,
    m_wr_awvalid,
    m_wr_awready,
    m_wr_awaddr,
    m_wr_awlen,
    m_wr_awid,
    m_wr_wvalid,
    m_wr_wready,
    m_wr_wdata,
    m_wr_wstrb,
    m_wr_wlast,
    s_wr_bvalid,
    s_wr_bid,
    s_wr_bresp
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [CW_NTF_SRCS-1:0] s_ntf_valid;
  output wire [CW_NTF_SRCS-1:0] s_ntf_ready;
  input wire [CW_NTF_SRCS*CW_CTX_W-1:0] s_ntf_ctx;
  input wire [CW_NTF_SRCS-1:0] s_ntf_irq;
  input wire [CW_NTF_SRCS*CW_NE_W-1:0] s_ntf_entry;
  input wire s_cmp_rec;
  input wire [CW_ADDR_W-1:0] s_cmp_rec_addr;
  output wire m_recb_valid;
  output wire [CW_CTX_W-1:0] m_recb_ctx;
  input wire s_rop_valid;
  output wire s_rop_ready;
  input wire s_rop_write;
  input wire [CW_CTX_W-1:0] s_rop_ctx;
  input wire [CW_ROP_INDEX_W-1:0] s_rop_index;
  input wire [CW_REG_DATA_W-1:0] s_rop_wdata;
  input wire [CW_REG_STRB_W-1:0] s_rop_wstrb;
  output wire m_rop_valid;
  output wire [CW_REG_DATA_W-1:0] m_rop_rdata;
  input wire [CW_ADDR_W-1:0] msi_addr;
  output wire overflow;
  output wire write_err_valid;
  output wire [CW_CTX_W-1:0] write_err_ctx;
  output wire [CW_CMD_W-1:0] write_err_cmd;
  output wire [CW_ADDR_W-1:0] write_err_addr;
  input wire [CW_CTX_W-1:0] td_ctx;
  output wire td_idle;
  output wire m_wr_awvalid;
  input wire m_wr_awready;
  output wire [CW_ADDR_W-1:0] m_wr_awaddr;
  output wire [CW_AXI_LEN_W-1:0] m_wr_awlen;
  output wire [CW_WR_SUB_ID_W-1:0] m_wr_awid;
  output wire m_wr_wvalid;
  input wire m_wr_wready;
  output wire [CW_BEAT_W-1:0] m_wr_wdata;
  output wire [CW_STRB_W-1:0] m_wr_wstrb;
  output wire m_wr_wlast;
  input wire s_wr_bvalid;
  input wire [CW_WR_SUB_ID_W-1:0] s_wr_bid;
  input wire [CW_AXI_RESP_W-1:0] s_wr_bresp;

  localparam integer BASE_W = CW_ADDR_W - CW_RING_BASE_LSB;

  // Arbitration and scanner
  wire                      scan_valid;
  wire [      CW_CTX_W-1:0] scan_ctx;
  wire                      scan_grant;
  wire                      others_valid;
  wire                      room;
  wire                      scan_room;
  wire                      scan_urgent;
  wire                      op_valid;
  wire                      op_ntf;
  wire                      op_rop;
  wire                      op_scan;
  wire [      CW_CTX_W-1:0] op_ctx;
  wire                      op_irq;
  wire [       CW_NE_W-1:0] op_entry;
  wire                      op_rec;
  wire [     CW_ADDR_W-1:0] op_rec_addr;
  wire                      op_write;
  wire [CW_ROP_INDEX_W-1:0] op_index;
  wire [ CW_REG_DATA_W-1:0] op_wdata;
  wire [ CW_REG_STRB_W-1:0] op_wstrb;
  wire                      op_td_match;

  // Operation arbiter
  cw_ntf_arb u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_ntf_valid   (s_ntf_valid),
      .s_ntf_ready   (s_ntf_ready),
      .s_ntf_ctx     (s_ntf_ctx),
      .s_ntf_irq     (s_ntf_irq),
      .s_ntf_entry   (s_ntf_entry),
      .s_cmp_rec     (s_cmp_rec),
      .s_cmp_rec_addr(s_cmp_rec_addr),
      .s_rop_valid   (s_rop_valid),
      .s_rop_ready   (s_rop_ready),
      .s_rop_write   (s_rop_write),
      .s_rop_ctx     (s_rop_ctx),
      .s_rop_index   (s_rop_index),
      .s_rop_wdata   (s_rop_wdata),
      .s_rop_wstrb   (s_rop_wstrb),
      .scan_valid    (scan_valid),
      .scan_urgent   (scan_urgent),
      .scan_ctx      (scan_ctx),
      .scan_grant    (scan_grant),
      .others_valid  (others_valid),
      .room          (room),
      .scan_room     (scan_room),
      .op_valid      (op_valid),
      .op_ntf        (op_ntf),
      .op_rop        (op_rop),
      .op_scan       (op_scan),
      .op_ctx        (op_ctx),
      .op_irq        (op_irq),
      .op_entry      (op_entry),
      .op_rec        (op_rec),
      .op_rec_addr   (op_rec_addr),
      .op_write      (op_write),
      .op_index      (op_index),
      .op_wdata      (op_wdata),
      .op_wstrb      (op_wstrb),
      .td_ctx        (td_ctx),
      .td_match      (op_td_match)
  );

  wire                  wb_valid;
  wire [  CW_CTX_W-1:0] wb_ctx;
  wire                  wb_armed;
  wire [CW_NUM_CTX-1:0] force_msi;

  // Holdoff scanner
  cw_ntf_scan u_scan (
      .clk         (clk),
      .rst_n       (rst_n),
      .others_valid(others_valid),
      .scan_valid  (scan_valid),
      .scan_urgent (scan_urgent),
      .scan_ctx    (scan_ctx),
      .scan_grant  (scan_grant),
      .wb_valid    (wb_valid),
      .wb_ctx      (wb_ctx),
      .wb_armed    (wb_armed),
      .force_msi   (force_msi)
  );

  // Ring-state pipeline
  wire                     ex_valid;
  wire [     CW_CTX_W-1:0] ex_ctx;
  wire                     entry_push;
  wire [     CW_CTX_W-1:0] entry_ctx;
  wire [       BASE_W-1:0] entry_addr;
  wire [      CW_NE_W-1:0] entry_data;
  wire                     entry_rec;
  wire                     msi_push;
  wire [     CW_CTX_W-1:0] msi_ctx;
  wire [CW_MSI_DATA_W-1:0] msi_data;
  wire                     fail_valid;
  wire                     fail_msi;
  wire                     fail_force;
  wire [     CW_CTX_W-1:0] fail_ctx;
  wire [     CW_CMD_W-1:0] fail_cmd;
  wire [    CW_ADDR_W-1:0] fail_addr;

  cw_ntf_pipe u_pipe (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_valid   (op_valid),
      .op_ntf     (op_ntf),
      .op_rop     (op_rop),
      .op_scan    (op_scan),
      .op_ctx     (op_ctx),
      .op_irq     (op_irq),
      .op_entry   (op_entry),
      .op_rec     (op_rec),
      .op_rec_addr(op_rec_addr),
      .op_write   (op_write),
      .op_index   (op_index),
      .op_wdata   (op_wdata),
      .op_wstrb   (op_wstrb),
      .ex_valid   (ex_valid),
      .ex_ctx     (ex_ctx),
      .wb_valid   (wb_valid),
      .wb_ctx     (wb_ctx),
      .wb_armed   (wb_armed),
      .entry_push (entry_push),
      .entry_ctx  (entry_ctx),
      .entry_addr (entry_addr),
      .entry_data (entry_data),
      .entry_rec  (entry_rec),
      .msi_push   (msi_push),
      .msi_ctx    (msi_ctx),
      .msi_data   (msi_data),
      .overflow   (overflow),
      .fail_valid (fail_valid),
      .fail_msi   (fail_msi),
      .fail_force (fail_force),
      .fail_ctx   (fail_ctx),
      .force_msi  (force_msi),
      .m_rop_valid(m_rop_valid),
      .m_rop_rdata(m_rop_rdata)
  );

  // Entry and MSI writes
  wire write_td_idle;

  cw_ntf_out u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .ex_valid    (ex_valid),
      .room        (room),
      .scan_room   (scan_room),
      .entry_push  (entry_push),
      .entry_ctx   (entry_ctx),
      .entry_addr  (entry_addr),
      .entry_data  (entry_data),
      .entry_rec   (entry_rec),
      .msi_push    (msi_push),
      .msi_ctx     (msi_ctx),
      .msi_data    (msi_data),
      .msi_addr    (msi_addr),
      .fail_valid  (fail_valid),
      .fail_msi    (fail_msi),
      .fail_force  (fail_force),
      .fail_ctx    (fail_ctx),
      .fail_cmd    (fail_cmd),
      .fail_addr   (fail_addr),
      .recb_valid  (m_recb_valid),
      .recb_ctx    (m_recb_ctx),
      .td_ctx      (td_ctx),
      .td_idle     (write_td_idle),
      .m_wr_awvalid(m_wr_awvalid),
      .m_wr_awready(m_wr_awready),
      .m_wr_awaddr (m_wr_awaddr),
      .m_wr_awlen  (m_wr_awlen),
      .m_wr_awid   (m_wr_awid),
      .m_wr_wvalid (m_wr_wvalid),
      .m_wr_wready (m_wr_wready),
      .m_wr_wdata  (m_wr_wdata),
      .m_wr_wstrb  (m_wr_wstrb),
      .m_wr_wlast  (m_wr_wlast),
      .s_wr_bvalid (s_wr_bvalid),
      .s_wr_bid    (s_wr_bid),
      .s_wr_bresp  (s_wr_bresp)
  );

  // Teardown view
  wire ex_td_match = ex_valid && (ex_ctx == td_ctx);
  wire wb_td_match = wb_valid && (wb_ctx == td_ctx);

  // A failure or record report still on its way and an owed MSI keep the context busy.
  wire fail_td_match = fail_valid && (fail_ctx == td_ctx);
  wire recb_td_match = m_recb_valid && (m_recb_ctx == td_ctx);

  assign td_idle = !op_td_match && !ex_td_match && !wb_td_match && write_td_idle &&
                   !fail_td_match && !recb_td_match && !force_msi[td_ctx];

  // Report failed writes
  assign write_err_valid = fail_valid;
  assign write_err_ctx = fail_ctx;
  assign write_err_cmd = fail_cmd;
  assign write_err_addr = fail_addr;

endmodule
