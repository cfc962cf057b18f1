// Completer operation slots

module cw_cmp_slot (
    clk,
    rst_n,
    alloc,
    slot_free,
    slot_next,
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
    issue_space,
    issue_valid,
    issue_slot,
    fail_valid,
    fail_slot,
    close_valid,
    close_slot,
    close_cut,
    s_wr_bvalid,
    s_wr_bresp,
    b_slot,
    b_queued,
    b_level,
    write_error,
    retire_pick,
    retire_slot,
    ret_valid,
    ret_ready,
    ret_err,
    ret_ctx,
    ret_src_node,
    ret_src_ctx,
    ret_inc,
    ret_cmd,
    ret_tag,
    ret_gen,
    ret_len,
    ret_addr,
    ret_epoch,
    ret_irq,
    ret_ntf_en,
    m_ntf_valid,
    m_ntf_ready,
    m_ntf_ctx,
    m_ntf_irq,
    m_ntf_entry,
    m_ntf_rec,
    m_ntf_rec_addr,
    ntf_load,
    ntf_epoch,
    m_mw_valid,
    m_mw_ready,
    m_mw_addr,
    m_mw_data,
    m_mw_strb,
    s_mw_done,
    s_mw_err,
    rel_valid,
    rel_epoch
);

  `include "cw_rma_defs.vh"

  localparam integer SLOTS = CW_CMP_SLOTS;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer USED_W = SLOT_W + 1;
  localparam integer B_FIFO_DEPTH = SLOTS;
  localparam integer B_LEVEL_W = $clog2(B_FIFO_DEPTH + 1);
  localparam integer REG_BYTE_W = $clog2(CW_REG_STRB_W);

  input wire clk;
  input wire rst_n;

  // Allocation in arrival order
  input wire alloc;
  output wire slot_free;
  output wire [SLOT_W-1:0] slot_next;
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

  // Second header beat
  input wire value_valid;
  input wire [SLOT_W-1:0] value_slot;
  input wire [CW_WORD_W+CW_AUX_W-1:0] value_data;

  // Write engine progress
  output wire issue_space;
  input wire issue_valid;
  input wire [SLOT_W-1:0] issue_slot;
  input wire fail_valid;
  input wire [SLOT_W-1:0] fail_slot;
  input wire close_valid;
  input wire [SLOT_W-1:0] close_slot;
  input wire close_cut;

  // Write responses
  input wire s_wr_bvalid;
  input wire [CW_AXI_RESP_W-1:0] s_wr_bresp;
  output wire [SLOT_W-1:0] b_slot;
  output wire b_queued;
  output wire [B_LEVEL_W-1:0] b_level;
  output wire write_error;

  // Retired operation
  output wire retire_pick;
  output wire [SLOT_W-1:0] retire_slot;
  output wire ret_valid;
  input wire ret_ready;
  output wire [CW_ERR_W-1:0] ret_err;
  output wire [CW_CTX_W-1:0] ret_ctx;
  output wire [CW_NODE_W-1:0] ret_src_node;
  output wire [CW_CTX_W-1:0] ret_src_ctx;
  output wire [CW_INC_W-1:0] ret_inc;
  output wire [CW_CMD_W-1:0] ret_cmd;
  output wire [CW_TAG_W-1:0] ret_tag;
  output wire [CW_GEN_W-1:0] ret_gen;
  output wire [CW_LEN_W-1:0] ret_len;
  output wire [CW_ADDR_W-1:0] ret_addr;
  output wire ret_epoch;
  output wire ret_irq;
  output wire [CW_NTF_EN_W-1:0] ret_ntf_en;

  // Completer notification request
  output wire m_ntf_valid;
  input wire m_ntf_ready;
  output wire [CW_CTX_W-1:0] m_ntf_ctx;
  output wire m_ntf_irq;
  output wire [CW_NE_W-1:0] m_ntf_entry;
  output wire m_ntf_rec;
  output wire [CW_ADDR_W-1:0] m_ntf_rec_addr;
  output wire ntf_load;
  output wire ntf_epoch;

  // Management register write
  output wire m_mw_valid;
  input wire m_mw_ready;
  output wire [CW_REG_ADDR_W-1:0] m_mw_addr;
  output wire [CW_REG_DATA_W-1:0] m_mw_data;
  output wire [CW_REG_STRB_W-1:0] m_mw_strb;
  input wire s_mw_done;
  input wire s_mw_err;

  // Held translation release
  output wire rel_valid;
  output wire rel_epoch;

  localparam integer COUNT_W = 5;

  // Lay out the retire descriptor
  localparam integer DESC_SRC_NODE_LSB = 0;
  localparam integer DESC_SRC_CTX_LSB = DESC_SRC_NODE_LSB + CW_NODE_W;
  localparam integer DESC_INC_LSB = DESC_SRC_CTX_LSB + CW_CTX_W;
  localparam integer DESC_CMD_LSB = DESC_INC_LSB + CW_INC_W;
  localparam integer DESC_TAG_LSB = DESC_CMD_LSB + CW_CMD_W;
  localparam integer DESC_GEN_LSB = DESC_TAG_LSB + CW_TAG_W;
  localparam integer DESC_LEN_LSB = DESC_GEN_LSB + CW_GEN_W;
  localparam integer DESC_ADDR_LSB = DESC_LEN_LSB + CW_LEN_W;
  localparam integer DESC_IRQ_BIT = DESC_ADDR_LSB + CW_ADDR_W;
  localparam integer DESC_NTF_PUT_BIT = DESC_IRQ_BIT + 1;
  localparam integer DESC_NTF_EN_LSB = DESC_NTF_PUT_BIT + 1;
  localparam integer DESC_REC_SLOT_LSB = DESC_NTF_EN_LSB + CW_NTF_EN_W;
  localparam integer DESC_REC_PHASE_BIT = DESC_REC_SLOT_LSB + CW_NE_SLOT_W;
  localparam integer DESC_W = DESC_REC_PHASE_BIT + 1;

  reg  [   SLOT_W-1:0] alloc_ptr_reg;
  reg  [   SLOT_W-1:0] retire_ptr_reg;
  reg  [   USED_W-1:0] used_reg;

  // Keep per-slot state in flops
  reg  [  COUNT_W-1:0] b_count_reg                                [0:SLOTS-1];
  reg  [    SLOTS-1:0] done_reg;
  reg  [ CW_ERR_W-1:0] err_reg                                    [0:SLOTS-1];
  reg  [ CW_CTX_W-1:0] ctx_reg                                    [0:SLOTS-1];
  reg  [    SLOTS-1:0] notify_reg;
  reg  [    SLOTS-1:0] mgmt_reg;
  reg  [    SLOTS-1:0] epoch_reg;
  reg  [    SLOTS-1:0] xlat_reg;
  reg  [    SLOTS-1:0] xlat_epoch_reg;
  reg  [    SLOTS-1:0] rec_reg;

  // Slot numbers in AW order
  wire                 b_fifo_valid;
  wire [B_LEVEL_W-1:0] b_fifo_count;
  wire                 b_pop = s_wr_bvalid;
  wire                 b_error = (s_wr_bresp != CW_AXI_RESP_OKAY);

  cw_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(B_FIFO_DEPTH)
  ) u_b_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_valid),
      .s_ready(issue_space),
      .s_data (issue_slot),
      .m_valid(b_fifo_valid),
      .m_ready(b_pop),
      .m_data (b_slot),
      .count  (b_fifo_count)
  );

  assign b_queued    = b_fifo_valid;
  assign b_level     = b_fifo_count;
  assign write_error = b_pop && b_error;

  // Update slot counters and flags
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        b_count_reg[i] <= {COUNT_W{1'b0}};
        err_reg[i] <= CW_ERR_NONE;
        ctx_reg[i] <= {CW_CTX_W{1'b0}};
      end
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (alloc && (slot_next == i[SLOT_W-1:0])) begin
          b_count_reg[i] <= {COUNT_W{1'b0}};
          done_reg[i] <= (alloc_err != CW_ERR_NONE);
          err_reg[i] <= alloc_err;
          ctx_reg[i] <= alloc_ctx;
        end else begin
          b_count_reg[i] <= b_count_reg[i] +
              {{(COUNT_W - 1) {1'b0}}, issue_valid && (issue_slot == i[SLOT_W-1:0])} -
              {{(COUNT_W - 1) {1'b0}}, b_pop && (b_slot == i[SLOT_W-1:0])};
          if ((close_valid && (close_slot == i[SLOT_W-1:0])) ||
              (fail_valid && (fail_slot == i[SLOT_W-1:0]))) begin
            done_reg[i] <= 1'b1;
          end
          if (err_reg[i] == CW_ERR_NONE) begin
            if ((fail_valid && (fail_slot == i[SLOT_W-1:0])) ||
                (close_valid && close_cut && (close_slot == i[SLOT_W-1:0]))) begin
              err_reg[i] <= CW_ERR_READ;
            end else if (b_pop && b_error && (b_slot == i[SLOT_W-1:0])) begin
              err_reg[i] <= CW_ERR_WRITE;
            end
          end
        end
      end
    end
  end

  // Keep per-slot retire flags
  always @(posedge clk) begin
    if (!rst_n) begin
      notify_reg <= {SLOTS{1'b0}};
      mgmt_reg <= {SLOTS{1'b0}};
      epoch_reg <= {SLOTS{1'b0}};
      xlat_reg <= {SLOTS{1'b0}};
      xlat_epoch_reg <= {SLOTS{1'b0}};
      rec_reg <= {SLOTS{1'b0}};
    end else if (alloc) begin
      notify_reg[slot_next] <= alloc_notify;
      mgmt_reg[slot_next] <= alloc_mgmt;
      epoch_reg[slot_next] <= alloc_epoch;
      xlat_reg[slot_next] <= alloc_xlat;
      xlat_epoch_reg[slot_next] <= alloc_xlat_epoch;
      rec_reg[slot_next] <= alloc_rec;
    end
  end

  // Retire the oldest slot once every write has its B
  // The slot's B is forwarded. The final B then retires the slot in its own cycle, and the
  // notification request is raised in the next.
  reg ret_valid_reg;
  reg [CW_ERR_W-1:0] ret_err_reg;
  reg [CW_CTX_W-1:0] ret_ctx_reg;
  reg ret_epoch_reg;
  reg ret_rec_reg;
  reg ntf_valid_reg;
  reg mw_valid_reg;
  reg mw_busy_reg;
  reg mw_notify_reg;

  wire b_hit = b_pop && (b_slot == retire_ptr_reg);
  wire [COUNT_W-1:0] oldest_count = b_count_reg[retire_ptr_reg];
  wire oldest_drained = (oldest_count == {COUNT_W{1'b0}}) ||
      ((oldest_count == {{(COUNT_W - 1) {1'b0}}, 1'b1}) && b_hit);
  wire oldest_ready = (used_reg != {USED_W{1'b0}}) && done_reg[retire_ptr_reg] && oldest_drained;
  wire stage_free = (!ret_valid_reg || ret_ready) && (!ntf_valid_reg || m_ntf_ready) &&
      !mw_busy_reg;
  wire pick = oldest_ready && stage_free;

  wire [CW_ERR_W-1:0] oldest_err = err_reg[retire_ptr_reg];
  wire [CW_ERR_W-1:0] pick_err = ((oldest_err == CW_ERR_NONE) && b_hit && b_error) ?
      CW_ERR_WRITE : oldest_err;
  wire pick_ok = (pick_err == CW_ERR_NONE);
  wire pick_mgmt = pick && pick_ok && mgmt_reg[retire_ptr_reg];
  wire pick_notify = pick && pick_ok && !mgmt_reg[retire_ptr_reg] && notify_reg[retire_ptr_reg];

  // Write a record for every allocated receive slot, failed or not
  wire pick_record = pick && rec_reg[retire_ptr_reg];

  // Write management register, then reply
  wire mw_take = mw_valid_reg && m_mw_ready;
  wire mw_end = mw_busy_reg && !mw_valid_reg && s_mw_done;
  wire mw_notify = mw_end && !s_mw_err && mw_notify_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mw_valid_reg <= 1'b0;
      mw_busy_reg  <= 1'b0;
    end else begin
      if (pick_mgmt) begin
        mw_valid_reg <= 1'b1;
        mw_busy_reg  <= 1'b1;
      end else begin
        if (mw_take) begin
          mw_valid_reg <= 1'b0;
        end
        if (mw_end) begin
          mw_busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pick_mgmt) begin
      mw_notify_reg <= notify_reg[retire_ptr_reg];
    end
  end

  // Raise the notification request
  always @(posedge clk) begin
    if (!rst_n) begin
      ntf_valid_reg <= 1'b0;
    end else if (pick_notify || pick_record || mw_notify) begin
      ntf_valid_reg <= 1'b1;
    end else if (m_ntf_ready) begin
      ntf_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg <= {SLOT_W{1'b0}};
      retire_ptr_reg <= {SLOT_W{1'b0}};
      used_reg <= {USED_W{1'b0}};
      ret_valid_reg <= 1'b0;
    end else begin
      if (alloc) begin
        alloc_ptr_reg <= alloc_ptr_reg + {{(SLOT_W - 1) {1'b0}}, 1'b1};
      end
      if (pick) begin
        retire_ptr_reg <= retire_ptr_reg + {{(SLOT_W - 1) {1'b0}}, 1'b1};
      end
      used_reg <= used_reg + {{(USED_W - 1) {1'b0}}, alloc} - {{(USED_W - 1) {1'b0}}, pick};

      if ((pick && !pick_mgmt) || mw_end) begin
        ret_valid_reg <= 1'b1;
      end else if (ret_ready) begin
        ret_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pick) begin
      ret_err_reg   <= pick_err;
      ret_ctx_reg   <= ctx_reg[retire_ptr_reg];
      ret_epoch_reg <= epoch_reg[retire_ptr_reg];
    end else if (mw_end) begin
      ret_err_reg <= s_mw_err ? CW_ERR_WRITE : CW_ERR_NONE;
    end
  end

  // Mark a retired send that writes its record
  always @(posedge clk) begin
    if (!rst_n) begin
      ret_rec_reg <= 1'b0;
    end else if (pick) begin
      ret_rec_reg <= rec_reg[retire_ptr_reg];
    end
  end

  assign slot_free   = (used_reg != SLOTS[USED_W-1:0]);
  assign slot_next   = alloc_ptr_reg;
  assign retire_pick = pick;
  assign retire_slot = retire_ptr_reg;

  // Reply descriptor
  wire [DESC_W-1:0] desc_in;
  wire [DESC_W-1:0] desc_out;

  assign desc_in[DESC_SRC_NODE_LSB+:CW_NODE_W] = alloc_src_node;
  assign desc_in[DESC_SRC_CTX_LSB+:CW_CTX_W] = alloc_src_ctx;
  assign desc_in[DESC_INC_LSB+:CW_INC_W] = alloc_inc;
  assign desc_in[DESC_CMD_LSB+:CW_CMD_W] = alloc_cmd;
  assign desc_in[DESC_TAG_LSB+:CW_TAG_W] = alloc_tag;
  assign desc_in[DESC_GEN_LSB+:CW_GEN_W] = alloc_gen;
  assign desc_in[DESC_LEN_LSB+:CW_LEN_W] = alloc_len;
  assign desc_in[DESC_ADDR_LSB+:CW_ADDR_W] = alloc_addr;
  assign desc_in[DESC_IRQ_BIT] = alloc_irq;
  assign desc_in[DESC_NTF_PUT_BIT] = alloc_ntf_put;
  assign desc_in[DESC_NTF_EN_LSB+:CW_NTF_EN_W] = alloc_ntf_en;
  assign desc_in[DESC_REC_SLOT_LSB+:CW_NE_SLOT_W] = alloc_rec_slot;
  assign desc_in[DESC_REC_PHASE_BIT] = alloc_rec_phase;

  cw_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk    (clk),
      .wr_en  (alloc),
      .wr_addr(alloc_ptr_reg),
      .wr_data(desc_in),
      .rd_en  (pick),
      .rd_addr(retire_ptr_reg),
      .rd_data(desc_out)
  );

  assign ret_valid = ret_valid_reg;
  assign ret_err = ret_err_reg;
  assign ret_ctx = ret_ctx_reg;
  assign ret_src_node = desc_out[DESC_SRC_NODE_LSB+:CW_NODE_W];
  assign ret_src_ctx = desc_out[DESC_SRC_CTX_LSB+:CW_CTX_W];
  assign ret_inc = desc_out[DESC_INC_LSB+:CW_INC_W];
  assign ret_cmd = desc_out[DESC_CMD_LSB+:CW_CMD_W];
  assign ret_tag = desc_out[DESC_TAG_LSB+:CW_TAG_W];
  assign ret_gen = desc_out[DESC_GEN_LSB+:CW_GEN_W];
  assign ret_len = desc_out[DESC_LEN_LSB+:CW_LEN_W];

  // Keep the receiver's slot address out of the reply
  wire [CW_ADDR_W-1:0] desc_addr = desc_out[DESC_ADDR_LSB+:CW_ADDR_W];

  assign ret_addr = ret_rec_reg ? {CW_ADDR_W{1'b0}} : desc_addr;

  assign ret_epoch = ret_epoch_reg;
  assign ret_irq = desc_out[DESC_IRQ_BIT];
  assign ret_ntf_en = desc_out[DESC_NTF_EN_LSB+:CW_NTF_EN_W];

  // Notification and management values
  wire [CW_WORD_W+CW_AUX_W-1:0] value_out;

  cw_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(CW_WORD_W + CW_AUX_W)
  ) u_value_ram (
      .clk    (clk),
      .wr_en  (value_valid),
      .wr_addr(value_slot),
      .wr_data(value_data),
      .rd_en  (pick),
      .rd_addr(retire_ptr_reg),
      .rd_data(value_out)
  );

  // Build the completer entry or receive record
  // An error record carries no message data because the message is not trusted.
  wire ntf_put = desc_out[DESC_NTF_PUT_BIT];
  wire rec_ok = (ret_err_reg == CW_ERR_NONE);
  reg [CW_NE_W-1:0] entry;

  always @(*) begin
    entry = {CW_NE_W{1'b0}};
    if (ret_rec_reg) begin
      if (rec_ok) begin
        entry[CW_NE_DATA_LSB+:CW_WORD_W] = value_out[CW_WORD_W-1:0];
      end else begin
        entry[CW_NE_AUX_LSB+:CW_ERR_W] = ret_err_reg;
      end
      entry[CW_NE_LEN_LSB+:CW_LEN_W] = CW_SEND_BYTES[CW_LEN_W-1:0];
      entry[CW_NE_SLOT_LSB+:CW_NE_SLOT_W] = desc_out[DESC_REC_SLOT_LSB+:CW_NE_SLOT_W];
      entry[CW_NE_PHASE_BIT] = desc_out[DESC_REC_PHASE_BIT];
    end else if (ntf_put) begin
      entry[CW_NE_DATA_LSB+:CW_WORD_W] = value_out[CW_WORD_W-1:0];
      entry[CW_NE_AUX_LSB+:CW_AUX_W]   = value_out[CW_WORD_W+:CW_AUX_W];
    end else begin
      entry[CW_NE_DATA_LSB+:CW_ADDR_W] = ret_addr;
      entry[CW_NE_LEN_LSB+:CW_LEN_W]   = ret_len;
    end
    entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W] = ret_src_node;
    entry[CW_NE_PEER_CTX_LSB+:CW_CTX_W] = ret_src_ctx;
    entry[CW_NE_CMD_LSB+:CW_CMD_W] = ret_rec_reg ? CW_CMD_SEND : ret_cmd;
    entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] = (ret_rec_reg && !rec_ok) ? CW_NE_KIND_ERR :
        CW_NE_KIND_CMP;
  end

  assign m_ntf_valid = ntf_valid_reg && rst_n;
  assign m_ntf_ctx = ret_ctx_reg;
  assign m_ntf_irq = desc_out[DESC_IRQ_BIT];
  assign m_ntf_entry = entry;
  assign m_ntf_rec = ret_rec_reg;
  assign m_ntf_rec_addr = {
    desc_addr[CW_ADDR_W-1:CW_RECV_SLOT_LOG2], CW_RECV_REC_OFS[CW_RECV_SLOT_LOG2-1:0]
  };
  assign ntf_load = pick_notify || pick_record || mw_notify;
  assign ntf_epoch = (pick_notify || pick_record) ? epoch_reg[retire_ptr_reg] : ret_epoch_reg;

  assign m_mw_valid = mw_valid_reg && rst_n;
  assign m_mw_addr = {ret_addr[CW_REG_ADDR_W-1:REG_BYTE_W], {REG_BYTE_W{1'b0}}};
  assign m_mw_data = value_out[CW_REG_DATA_W-1:0];
  assign m_mw_strb = {CW_REG_STRB_W{1'b1}};

  // Release at retire
  assign rel_valid = pick && xlat_reg[retire_ptr_reg];
  assign rel_epoch = xlat_epoch_reg[retire_ptr_reg];

endmodule
