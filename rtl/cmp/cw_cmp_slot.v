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
    ntf_taken_epoch,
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
  output wire ntf_taken_epoch;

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

  // Split the descriptors into two banks by slot parity
  localparam integer LANES = 2;
  localparam integer ROWS = SLOTS / LANES;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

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
  reg  [   SLOT_W-1:0] retire_next_reg;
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

  // Retire up to two slots a cycle, oldest first
  // A retired slot waits in the lane of its parity until its reply is taken, so the oldest slot and
  // the next one always use different lanes and descriptor banks. The next slot retires in the same
  // cycle when it waits for nothing else, so a notification put released by a put's final B raises
  // its request one cycle after that B, like the put's own notification.
  reg [LANES-1:0] owed_reg;
  reg [CW_ERR_W-1:0] lane_err_reg[0:LANES-1];
  reg [CW_CTX_W-1:0] lane_ctx_reg[0:LANES-1];
  reg [LANES-1:0] lane_epoch_reg;
  reg [LANES-1:0] lane_rec_reg;
  reg ntf_valid_reg;
  reg ntf_lane_reg;
  reg mw_valid_reg;
  reg mw_busy_reg;
  reg mw_notify_reg;

  wire first_lane = retire_ptr_reg[0];
  wire second_lane = retire_next_reg[0];

  // Check the oldest slot
  wire first_hit = b_pop && (b_slot == retire_ptr_reg);
  wire [COUNT_W-1:0] first_count = b_count_reg[retire_ptr_reg];
  wire first_drained = (first_count == {COUNT_W{1'b0}}) ||
      ((first_count == {{(COUNT_W - 1) {1'b0}}, 1'b1}) && first_hit);
  wire first_ready = (used_reg != {USED_W{1'b0}}) && done_reg[retire_ptr_reg] && first_drained;
  wire [CW_ERR_W-1:0] first_stored_err = err_reg[retire_ptr_reg];
  wire [CW_ERR_W-1:0] first_err = ((first_stored_err == CW_ERR_NONE) && first_hit && b_error) ?
      CW_ERR_WRITE : first_stored_err;
  wire first_mgmt = mgmt_reg[retire_ptr_reg];
  wire first_raise = notify_reg[retire_ptr_reg] || rec_reg[retire_ptr_reg] || first_mgmt;

  // Check the slot behind it
  wire second_hit = b_pop && (b_slot == retire_next_reg);
  wire [COUNT_W-1:0] second_count = b_count_reg[retire_next_reg];
  wire second_drained = (second_count == {COUNT_W{1'b0}}) ||
      ((second_count == {{(COUNT_W - 1) {1'b0}}, 1'b1}) && second_hit);
  wire second_ready = (used_reg > {{(USED_W - 1) {1'b0}}, 1'b1}) && done_reg[retire_next_reg] &&
      second_drained;
  wire [CW_ERR_W-1:0] second_stored_err = err_reg[retire_next_reg];
  wire [CW_ERR_W-1:0] second_err = ((second_stored_err == CW_ERR_NONE) && second_hit && b_error) ?
      CW_ERR_WRITE : second_stored_err;
  wire second_mgmt = mgmt_reg[retire_next_reg];
  wire second_raise = notify_reg[retire_next_reg] || rec_reg[retire_next_reg] || second_mgmt;

  // Serve the older owed reply first
  // When both lanes owe a reply they hold the two slots retired last, and the older one has the
  // parity of the oldest live slot.
  wire reply_lane = (owed_reg[0] && owed_reg[1]) ? first_lane : owed_reg[1];
  wire [LANES-1:0] lane_open = ~owed_reg | ({LANES{ret_ready}} & (reply_lane ? 2'b10 : 2'b01));
  wire first_open = lane_open[first_lane];
  wire second_open = lane_open[second_lane];
  wire ntf_open = !ntf_valid_reg || m_ntf_ready;

  // Pick the oldest slot, and the next one with it
  // The pair raises at most one request and one release. A management write waits for both lanes,
  // so every older reply has been taken before the register is written.
  wire pick = first_ready && first_open && ntf_open && !mw_busy_reg && (!first_mgmt || second_open);
  wire pair_pick = pick && second_ready && second_open && !first_mgmt && !second_mgmt &&
      !(first_raise && second_raise) &&
      !(xlat_reg[retire_ptr_reg] && xlat_reg[retire_next_reg]);

  wire pick_mgmt = pick && (first_err == CW_ERR_NONE) && first_mgmt;
  wire pick_notify = (pick && (first_err == CW_ERR_NONE) && !first_mgmt &&
      notify_reg[retire_ptr_reg]) ||
      (pair_pick && (second_err == CW_ERR_NONE) && notify_reg[retire_next_reg]);

  // Write a record for every allocated receive slot, failed or not
  wire pick_record = (pick && rec_reg[retire_ptr_reg]) || (pair_pick && rec_reg[retire_next_reg]);

  // Name the one slot that may raise a request
  wire raise_pick = (pick && first_raise) || (pair_pick && second_raise);
  wire raise_lane = first_raise ? first_lane : second_lane;
  wire [SLOT_W-1:0] raise_slot = first_raise ? retire_ptr_reg : retire_next_reg;

  wire [LANES-1:0] lane_load = first_lane ? {pick, pair_pick} : {pair_pick, pick};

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
      ntf_lane_reg  <= 1'b0;
    end else begin
      if (pick_notify || pick_record || mw_notify) begin
        ntf_valid_reg <= 1'b1;
      end else if (m_ntf_ready) begin
        ntf_valid_reg <= 1'b0;
      end
      if (raise_pick) begin
        ntf_lane_reg <= raise_lane;
      end
    end
  end

  // Advance the pointers
  wire [SLOT_W-1:0] retire_step = {{(SLOT_W - 1) {1'b0}}, pick} +
      {{(SLOT_W - 1) {1'b0}}, pair_pick};

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg <= {SLOT_W{1'b0}};
      retire_ptr_reg <= {SLOT_W{1'b0}};
      retire_next_reg <= {{(SLOT_W - 1) {1'b0}}, 1'b1};
      used_reg <= {USED_W{1'b0}};
    end else begin
      if (alloc) begin
        alloc_ptr_reg <= alloc_ptr_reg + {{(SLOT_W - 1) {1'b0}}, 1'b1};
      end
      retire_ptr_reg <= retire_ptr_reg + retire_step;
      retire_next_reg <= retire_next_reg + retire_step;
      used_reg <= used_reg + {{(USED_W - 1) {1'b0}}, alloc} -
          {{(USED_W - 1) {1'b0}}, pick} - {{(USED_W - 1) {1'b0}}, pair_pick};
    end
  end

  // Keep the reply owed and the state of each retired slot per lane
  integer lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= {LANES{1'b0}};
      lane_rec_reg <= {LANES{1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if ((lane_load[lane] && !pick_mgmt) || (mw_end && (ntf_lane_reg == lane[0]))) begin
          owed_reg[lane] <= 1'b1;
        end else if (ret_ready && (reply_lane == lane[0])) begin
          owed_reg[lane] <= 1'b0;
        end

        if (lane_load[lane]) begin
          if (first_lane == lane[0]) begin
            lane_err_reg[lane]   <= first_err;
            lane_ctx_reg[lane]   <= ctx_reg[retire_ptr_reg];
            lane_epoch_reg[lane] <= epoch_reg[retire_ptr_reg];
            lane_rec_reg[lane]   <= rec_reg[retire_ptr_reg];
          end else begin
            lane_err_reg[lane]   <= second_err;
            lane_ctx_reg[lane]   <= ctx_reg[retire_next_reg];
            lane_epoch_reg[lane] <= epoch_reg[retire_next_reg];
            lane_rec_reg[lane]   <= rec_reg[retire_next_reg];
          end
        end else if (mw_end && (ntf_lane_reg == lane[0])) begin
          lane_err_reg[lane] <= s_mw_err ? CW_ERR_WRITE : CW_ERR_NONE;
        end
      end
    end
  end

  assign slot_free   = (used_reg != SLOTS[USED_W-1:0]);
  assign slot_next   = alloc_ptr_reg;
  assign retire_pick = pick;
  assign retire_slot = retire_ptr_reg;

  // Reply descriptor
  wire [DESC_W-1:0] desc_in;
  wire [DESC_W-1:0] desc_out[0:LANES-1];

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

  // Find the bank rows
  wire [ROW_W-1:0] alloc_row;
  wire [ROW_W-1:0] first_row;
  wire [ROW_W-1:0] second_row;

  generate
    if (ROWS > 1) begin : g_rows
      assign alloc_row  = alloc_ptr_reg[SLOT_W-1:1];
      assign first_row  = retire_ptr_reg[SLOT_W-1:1];
      assign second_row = retire_next_reg[SLOT_W-1:1];
    end else begin : g_one_row
      assign alloc_row  = 1'b0;
      assign first_row  = 1'b0;
      assign second_row = 1'b0;
    end
  endgenerate

  // Read each bank for its own lane
  genvar bank;

  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
      localparam [0:0] BANK_BIT = bank;

      cw_ram_1r1w #(
          .DEPTH (ROWS),
          .WIDTH (DESC_W),
          .ADDR_W(ROW_W)
      ) u_desc_ram (
          .clk    (clk),
          .wr_en  (alloc && (alloc_ptr_reg[0] == BANK_BIT)),
          .wr_addr(alloc_row),
          .wr_data(desc_in),
          .rd_en  (lane_load[bank]),
          .rd_addr((first_lane == BANK_BIT) ? first_row : second_row),
          .rd_data(desc_out[bank])
      );
    end
  endgenerate

  // Reply from the older owed lane
  wire [DESC_W-1:0] reply_desc = desc_out[reply_lane];
  wire reply_rec = lane_rec_reg[reply_lane];

  assign ret_valid = owed_reg[0] || owed_reg[1];
  assign ret_err = lane_err_reg[reply_lane];
  assign ret_ctx = lane_ctx_reg[reply_lane];
  assign ret_src_node = reply_desc[DESC_SRC_NODE_LSB+:CW_NODE_W];
  assign ret_src_ctx = reply_desc[DESC_SRC_CTX_LSB+:CW_CTX_W];
  assign ret_inc = reply_desc[DESC_INC_LSB+:CW_INC_W];
  assign ret_cmd = reply_desc[DESC_CMD_LSB+:CW_CMD_W];
  assign ret_tag = reply_desc[DESC_TAG_LSB+:CW_TAG_W];
  assign ret_gen = reply_desc[DESC_GEN_LSB+:CW_GEN_W];
  assign ret_len = reply_desc[DESC_LEN_LSB+:CW_LEN_W];

  // Keep the receiver's slot address out of the reply
  assign ret_addr = reply_rec ? {CW_ADDR_W{1'b0}} : reply_desc[DESC_ADDR_LSB+:CW_ADDR_W];

  assign ret_epoch = lane_epoch_reg[reply_lane];
  assign ret_irq = reply_desc[DESC_IRQ_BIT];
  assign ret_ntf_en = reply_desc[DESC_NTF_EN_LSB+:CW_NTF_EN_W];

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
      .rd_en  (raise_pick),
      .rd_addr(raise_slot),
      .rd_data(value_out)
  );

  // Build the completer entry or receive record
  // An error record carries no message data because the message is not trusted.
  wire [DESC_W-1:0] ntf_desc = desc_out[ntf_lane_reg];
  wire [CW_ADDR_W-1:0] ntf_addr = ntf_desc[DESC_ADDR_LSB+:CW_ADDR_W];
  wire [CW_ERR_W-1:0] ntf_err = lane_err_reg[ntf_lane_reg];
  wire ntf_rec = lane_rec_reg[ntf_lane_reg];
  wire ntf_put = ntf_desc[DESC_NTF_PUT_BIT];
  wire rec_ok = (ntf_err == CW_ERR_NONE);
  reg [CW_NE_W-1:0] entry;

  always @(*) begin
    entry = {CW_NE_W{1'b0}};
    if (ntf_rec) begin
      if (rec_ok) begin
        entry[CW_NE_DATA_LSB+:CW_WORD_W] = value_out[CW_WORD_W-1:0];
      end else begin
        entry[CW_NE_AUX_LSB+:CW_ERR_W] = ntf_err;
      end
      entry[CW_NE_LEN_LSB+:CW_LEN_W] = CW_SEND_BYTES[CW_LEN_W-1:0];
      entry[CW_NE_SLOT_LSB+:CW_NE_SLOT_W] = ntf_desc[DESC_REC_SLOT_LSB+:CW_NE_SLOT_W];
      entry[CW_NE_PHASE_BIT] = ntf_desc[DESC_REC_PHASE_BIT];
    end else if (ntf_put) begin
      entry[CW_NE_DATA_LSB+:CW_WORD_W] = value_out[CW_WORD_W-1:0];
      entry[CW_NE_AUX_LSB+:CW_AUX_W]   = value_out[CW_WORD_W+:CW_AUX_W];
    end else begin
      entry[CW_NE_DATA_LSB+:CW_ADDR_W] = ntf_addr;
      entry[CW_NE_LEN_LSB+:CW_LEN_W]   = ntf_desc[DESC_LEN_LSB+:CW_LEN_W];
    end
    entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W] = ntf_desc[DESC_SRC_NODE_LSB+:CW_NODE_W];
    entry[CW_NE_PEER_CTX_LSB+:CW_CTX_W] = ntf_desc[DESC_SRC_CTX_LSB+:CW_CTX_W];
    entry[CW_NE_CMD_LSB+:CW_CMD_W] = ntf_rec ? CW_CMD_SEND : ntf_desc[DESC_CMD_LSB+:CW_CMD_W];
    entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] = (ntf_rec && !rec_ok) ? CW_NE_KIND_ERR : CW_NE_KIND_CMP;
  end

  assign m_ntf_valid = ntf_valid_reg && rst_n;
  assign m_ntf_ctx = lane_ctx_reg[ntf_lane_reg];
  assign m_ntf_irq = ntf_desc[DESC_IRQ_BIT];
  assign m_ntf_entry = entry;
  assign m_ntf_rec = ntf_rec;
  assign m_ntf_rec_addr = {
    ntf_addr[CW_ADDR_W-1:CW_RECV_SLOT_LOG2], CW_RECV_REC_OFS[CW_RECV_SLOT_LOG2-1:0]
  };
  assign ntf_load = pick_notify || pick_record || mw_notify;
  assign ntf_epoch = raise_pick ? epoch_reg[raise_slot] : lane_epoch_reg[ntf_lane_reg];
  assign ntf_taken_epoch = lane_epoch_reg[ntf_lane_reg];

  assign m_mw_valid = mw_valid_reg && rst_n;
  assign m_mw_addr = {ntf_addr[CW_REG_ADDR_W-1:REG_BYTE_W], {REG_BYTE_W{1'b0}}};
  assign m_mw_data = value_out[CW_REG_DATA_W-1:0];
  assign m_mw_strb = {CW_REG_STRB_W{1'b1}};

  // Release at retire, at most one slot a cycle
  wire first_xlat = pick && xlat_reg[retire_ptr_reg];

  assign rel_valid = first_xlat || (pair_pick && xlat_reg[retire_next_reg]);
  assign rel_epoch = first_xlat ? xlat_epoch_reg[retire_ptr_reg] : xlat_epoch_reg[retire_next_reg];

endmodule
