// Completer retire proof harness

module cw_cmp_slot_fv (
    clk,
    rst_n,
    alloc,
    alloc_err,
    alloc_ctx,
    alloc_src_node,
    alloc_src_ctx,
    alloc_inc,
    alloc_cmd,
    alloc_tag,
    alloc_gen,
    alloc_len,
    alloc_addr,
    alloc_notify,
    alloc_ntf_put,
    alloc_mgmt,
    alloc_irq,
    alloc_ntf_en,
    alloc_epoch,
    alloc_xlat,
    alloc_xlat_epoch,
    alloc_rec,
    alloc_rec_slot,
    alloc_rec_phase,
    value_valid,
    value_slot,
    value_data,
    issue_valid,
    issue_slot,
    fail_valid,
    fail_slot,
    close_valid,
    close_slot,
    close_cut,
    s_wr_bvalid,
    s_wr_bresp,
    ret_ready,
    m_ntf_ready,
    m_mw_ready,
    s_mw_done,
    s_mw_err
);

  `include "cw_rma_defs.vh"

  localparam integer SLOTS = CW_CMP_SLOTS;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer B_LEVEL_W = $clog2(SLOTS + 1);

  input wire clk;
  input wire rst_n;
  input wire alloc;
  input wire [CW_ERR_W-1:0] alloc_err;
  input wire [CW_CTX_W-1:0] alloc_ctx;
  input wire [CW_NODE_W-1:0] alloc_src_node;
  input wire [CW_CTX_W-1:0] alloc_src_ctx;
  input wire [CW_INC_W-1:0] alloc_inc;
  input wire [CW_CMD_W-1:0] alloc_cmd;
  input wire [CW_TAG_W-1:0] alloc_tag;
  input wire [CW_GEN_W-1:0] alloc_gen;
  input wire [CW_LEN_W-1:0] alloc_len;
  input wire [CW_ADDR_W-1:0] alloc_addr;
  input wire alloc_notify;
  input wire alloc_ntf_put;
  input wire alloc_mgmt;
  input wire alloc_irq;
  input wire [CW_NTF_EN_W-1:0] alloc_ntf_en;
  input wire alloc_epoch;
  input wire alloc_xlat;
  input wire alloc_xlat_epoch;
  input wire alloc_rec;
  input wire [CW_NE_SLOT_W-1:0] alloc_rec_slot;
  input wire alloc_rec_phase;
  input wire value_valid;
  input wire [SLOT_W-1:0] value_slot;
  input wire [CW_WORD_W+CW_AUX_W-1:0] value_data;
  input wire issue_valid;
  input wire [SLOT_W-1:0] issue_slot;
  input wire fail_valid;
  input wire [SLOT_W-1:0] fail_slot;
  input wire close_valid;
  input wire [SLOT_W-1:0] close_slot;
  input wire close_cut;
  input wire s_wr_bvalid;
  input wire [CW_AXI_RESP_W-1:0] s_wr_bresp;
  input wire ret_ready;
  input wire m_ntf_ready;
  input wire m_mw_ready;
  input wire s_mw_done;
  input wire s_mw_err;

  wire slot_free;
  wire [SLOT_W-1:0] slot_next;
  wire issue_space;
  wire [SLOT_W-1:0] b_slot;
  wire b_queued;
  wire [B_LEVEL_W-1:0] b_level;
  wire write_error;
  wire retire_pick;
  wire [SLOT_W-1:0] retire_slot;
  wire ret_valid;
  wire [CW_ERR_W-1:0] ret_err;
  wire [CW_CTX_W-1:0] ret_ctx;
  wire [CW_NODE_W-1:0] ret_src_node;
  wire [CW_CTX_W-1:0] ret_src_ctx;
  wire [CW_INC_W-1:0] ret_inc;
  wire [CW_CMD_W-1:0] ret_cmd;
  wire [CW_TAG_W-1:0] ret_tag;
  wire [CW_GEN_W-1:0] ret_gen;
  wire [CW_LEN_W-1:0] ret_len;
  wire [CW_ADDR_W-1:0] ret_addr;
  wire ret_epoch;
  wire ret_irq;
  wire [CW_NTF_EN_W-1:0] ret_ntf_en;
  wire m_ntf_valid;
  wire [CW_CTX_W-1:0] m_ntf_ctx;
  wire m_ntf_irq;
  wire [CW_NE_W-1:0] m_ntf_entry;
  wire m_ntf_rec;
  wire [CW_ADDR_W-1:0] m_ntf_rec_addr;
  wire ntf_load;
  wire ntf_epoch;
  wire ntf_taken_epoch;
  wire m_mw_valid;
  wire [CW_REG_ADDR_W-1:0] m_mw_addr;
  wire [CW_REG_DATA_W-1:0] m_mw_data;
  wire [CW_REG_STRB_W-1:0] m_mw_strb;
  wire rel_valid;
  wire rel_epoch;

  cw_cmp_slot u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc),
      .slot_free(slot_free),
      .slot_next(slot_next),
      .alloc_err(alloc_err),
      .alloc_ctx(alloc_ctx),
      .alloc_src_node(alloc_src_node),
      .alloc_src_ctx(alloc_src_ctx),
      .alloc_inc(alloc_inc),
      .alloc_cmd(alloc_cmd),
      .alloc_tag(alloc_tag),
      .alloc_gen(alloc_gen),
      .alloc_len(alloc_len),
      .alloc_addr(alloc_addr),
      .alloc_notify(alloc_notify),
      .alloc_ntf_put(alloc_ntf_put),
      .alloc_mgmt(alloc_mgmt),
      .alloc_irq(alloc_irq),
      .alloc_ntf_en(alloc_ntf_en),
      .alloc_epoch(alloc_epoch),
      .alloc_xlat(alloc_xlat),
      .alloc_xlat_epoch(alloc_xlat_epoch),
      .alloc_rec(alloc_rec),
      .alloc_rec_slot(alloc_rec_slot),
      .alloc_rec_phase(alloc_rec_phase),
      .value_valid(value_valid),
      .value_slot(value_slot),
      .value_data(value_data),
      .issue_space(issue_space),
      .issue_valid(issue_valid),
      .issue_slot(issue_slot),
      .fail_valid(fail_valid),
      .fail_slot(fail_slot),
      .close_valid(close_valid),
      .close_slot(close_slot),
      .close_cut(close_cut),
      .s_wr_bvalid(s_wr_bvalid),
      .s_wr_bresp(s_wr_bresp),
      .b_slot(b_slot),
      .b_queued(b_queued),
      .b_level(b_level),
      .write_error(write_error),
      .retire_pick(retire_pick),
      .retire_slot(retire_slot),
      .ret_valid(ret_valid),
      .ret_ready(ret_ready),
      .ret_err(ret_err),
      .ret_ctx(ret_ctx),
      .ret_src_node(ret_src_node),
      .ret_src_ctx(ret_src_ctx),
      .ret_inc(ret_inc),
      .ret_cmd(ret_cmd),
      .ret_tag(ret_tag),
      .ret_gen(ret_gen),
      .ret_len(ret_len),
      .ret_addr(ret_addr),
      .ret_epoch(ret_epoch),
      .ret_irq(ret_irq),
      .ret_ntf_en(ret_ntf_en),
      .m_ntf_valid(m_ntf_valid),
      .m_ntf_ready(m_ntf_ready),
      .m_ntf_ctx(m_ntf_ctx),
      .m_ntf_irq(m_ntf_irq),
      .m_ntf_entry(m_ntf_entry),
      .m_ntf_rec(m_ntf_rec),
      .m_ntf_rec_addr(m_ntf_rec_addr),
      .ntf_load(ntf_load),
      .ntf_epoch(ntf_epoch),
      .ntf_taken_epoch(ntf_taken_epoch),
      .m_mw_valid(m_mw_valid),
      .m_mw_ready(m_mw_ready),
      .m_mw_addr(m_mw_addr),
      .m_mw_data(m_mw_data),
      .m_mw_strb(m_mw_strb),
      .s_mw_done(s_mw_done),
      .s_mw_err(s_mw_err),
      .rel_valid(rel_valid),
      .rel_epoch(rel_epoch)
  );

  // Start in reset
  reg start_reg = 1'b1;

  always @(posedge clk) begin
    start_reg <= 1'b0;
  end

  always @* begin
    if (start_reg) begin
      assume (!rst_n);
    end
  end

  // Follow the live and closed slots
  reg [SLOTS-1:0] live_reg;
  reg [SLOTS-1:0] closed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg   <= {SLOTS{1'b0}};
      closed_reg <= {SLOTS{1'b0}};
    end else begin
      if (retire_pick) begin
        live_reg[retire_slot] <= 1'b0;
      end
      if (close_valid) begin
        closed_reg[close_slot] <= 1'b1;
      end
      if (fail_valid) begin
        closed_reg[fail_slot] <= 1'b1;
      end
      if (alloc) begin
        live_reg[slot_next]   <= 1'b1;
        closed_reg[slot_next] <= (alloc_err != CW_ERR_NONE);
      end
    end
  end

  // Drive the slots the way the write engine does
  always @* begin
    if (rst_n) begin
      assume (!alloc || slot_free);
      assume (!issue_valid || (issue_space && live_reg[issue_slot] && !closed_reg[issue_slot]));
      assume (!close_valid || (live_reg[close_slot] && !closed_reg[close_slot]));
      assume (!fail_valid || (live_reg[fail_slot] && !closed_reg[fail_slot]));
      assume (!close_valid || !fail_valid || (close_slot != fail_slot));
      assume (!issue_valid || !close_valid || (issue_slot != close_slot));
      assume (!issue_valid || !fail_valid || (issue_slot != fail_slot));
      assume (!s_wr_bvalid || b_queued);
    end
  end

endmodule
