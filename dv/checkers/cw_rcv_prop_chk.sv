// Receive unit properties

module cw_rcv_prop_chk (
    clk,
    rst_n,
    s_slot_valid,
    s_slot_ready,
    s_slot_ctx,
    m_ans_valid,
    m_ans_code,
    m_ans_addr,
    m_ans_slot,
    m_ans_phase,
    s_recb_valid,
    s_recb_ctx,
    s_rcvop_valid,
    s_rcvop_ready,
    s_rcvop_write,
    s_rcvop_ctx,
    s_rcvop_index,
    s_rcvop_wdata,
    s_rcvop_wstrb,
    m_rcvop_valid,
    m_rcvop_rdata,
    td_start,
    td_ctx,
    recv_full,
    recb_counted,
    recb_counted_ctx
);

  `include "cw_rma_defs.vh"

  localparam integer BASE_W = CW_ADDR_W - CW_RECV_BASE_LSB;
  localparam integer BASE_LO_W = CW_REG_DATA_W - CW_RECV_BASE_LSB;
  localparam integer BASE_HI_W = BASE_W - BASE_LO_W;
  localparam integer IDX_W = CW_RECV_IDX_W;
  localparam integer LOG_W = CW_RECV_LOG_W;
  localparam integer COUNT_W = CW_RECV_COUNT_W + 1;
  localparam integer STATUS_COUNT_LSB = 16;

  input wire clk;
  input wire rst_n;
  input wire s_slot_valid;
  input wire s_slot_ready;
  input wire [CW_CTX_W-1:0] s_slot_ctx;
  input wire m_ans_valid;
  input wire [CW_ERR_W-1:0] m_ans_code;
  input wire [CW_ADDR_W-1:0] m_ans_addr;
  input wire [CW_NE_SLOT_W-1:0] m_ans_slot;
  input wire m_ans_phase;
  input wire s_recb_valid;
  input wire [CW_CTX_W-1:0] s_recb_ctx;
  input wire s_rcvop_valid;
  input wire s_rcvop_ready;
  input wire s_rcvop_write;
  input wire [CW_CTX_W-1:0] s_rcvop_ctx;
  input wire [CW_RCVOP_INDEX_W-1:0] s_rcvop_index;
  input wire [CW_REG_DATA_W-1:0] s_rcvop_wdata;
  input wire [CW_REG_STRB_W-1:0] s_rcvop_wstrb;
  input wire m_rcvop_valid;
  input wire [CW_REG_DATA_W-1:0] m_rcvop_rdata;
  input wire td_start;
  input wire [CW_CTX_W-1:0] td_ctx;
  input wire recv_full;
  input wire recb_counted;
  input wire [CW_CTX_W-1:0] recb_counted_ctx;

  // Name the operation taken this cycle
  wire pick_td = rst_n && td_start;
  wire pick_reg = rst_n && !td_start && s_rcvop_valid;
  wire pick_slot = s_slot_valid && s_slot_ready;
  wire pick = pick_td || pick_reg || pick_slot;
  wire [CW_CTX_W-1:0] pick_ctx = pick_td ? td_ctx : pick_reg ? s_rcvop_ctx : s_slot_ctx;

  // Follow each record report to its count
  reg [1:0] recb_stage_reg;
  reg [CW_CTX_W-1:0] recb_ex_ctx_reg;
  reg [CW_CTX_W-1:0] recb_wb_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      recb_stage_reg <= 2'd0;
    end else begin
      recb_stage_reg <= {recb_stage_reg[0], s_recb_valid};
    end
    recb_ex_ctx_reg <= s_recb_ctx;
    recb_wb_ctx_reg <= recb_ex_ctx_reg;
  end

  // Ring state of every context, updated in the order the operations are taken
  reg [BASE_W-1:0] model_base_reg[0:CW_NUM_CTX-1];
  reg [LOG_W-1:0] model_size_reg[0:CW_NUM_CTX-1];
  reg [CW_NUM_CTX-1:0] model_enable_reg;
  reg [IDX_W-1:0] model_write_reg[0:CW_NUM_CTX-1];
  reg [IDX_W-1:0] model_read_reg[0:CW_NUM_CTX-1];
  reg [COUNT_W-1:0] model_count_reg[0:CW_NUM_CTX-1];
  reg [CW_NUM_CTX-1:0] model_refused_reg;

  wire [BASE_W-1:0] cur_base = model_base_reg[pick_ctx];
  wire [LOG_W-1:0] cur_size = model_size_reg[pick_ctx];
  wire cur_enable = model_enable_reg[pick_ctx];
  wire [IDX_W-1:0] cur_write = model_write_reg[pick_ctx];
  wire [IDX_W-1:0] cur_read = model_read_reg[pick_ctx];
  wire [COUNT_W-1:0] cur_count = model_count_reg[pick_ctx];
  wire cur_refused = model_refused_reg[pick_ctx];

  // Decide the slot request
  wire [IDX_W-1:0] cur_slots = {{(IDX_W - 1) {1'b0}}, 1'b1} << cur_size;
  wire [IDX_W-1:0] cur_mask = cur_slots - 1'b1;
  wire cur_full = ((cur_write - cur_read) == cur_slots);
  wire cur_accept = cur_enable && !cur_full;
  wire cur_drained = (cur_count == {COUNT_W{1'b0}});
  wire cur_locked = cur_enable || !cur_drained;
  wire [CW_ERR_W-1:0] cur_code = !cur_enable ? CW_ERR_RECV_DISABLED :
                                 cur_full ? CW_ERR_RECV_FULL : CW_ERR_NONE;
  wire [IDX_W-1:0] cur_slot = cur_write & cur_mask;
  wire cur_phase = ((cur_write & cur_slots) == {IDX_W{1'b0}});
  wire [BASE_W-1:0] cur_addr = cur_base + {{(BASE_W - IDX_W) {1'b0}}, cur_slot};

  // Read view of the addressed register
  reg [CW_REG_DATA_W-1:0] cur_view;

  always @* begin
    cur_view = {CW_REG_DATA_W{1'b0}};
    case (s_rcvop_index)
      CW_RCVOP_BASE_LO: cur_view[CW_RECV_BASE_LSB+:BASE_LO_W] = cur_base[0+:BASE_LO_W];
      CW_RCVOP_BASE_HI: cur_view[0+:BASE_HI_W] = cur_base[BASE_LO_W+:BASE_HI_W];
      CW_RCVOP_SIZE: cur_view[0+:LOG_W] = cur_size;
      CW_RCVOP_CTRL: cur_view[0] = cur_enable;
      CW_RCVOP_WRITE: cur_view[0+:IDX_W] = cur_write;
      CW_RCVOP_READ: cur_view[0+:IDX_W] = cur_read;
      CW_RCVOP_STATUS: begin
        cur_view[0] = cur_refused;
        cur_view[1] = cur_drained;
        cur_view[STATUS_COUNT_LSB+:CW_RECV_COUNT_W] = cur_count[CW_RECV_COUNT_W-1:0];
      end
      default: cur_view = {CW_REG_DATA_W{1'b0}};
    endcase
  end

  // Apply the write strobes
  reg [CW_REG_DATA_W-1:0] cur_merged;
  integer lane;

  always @* begin
    cur_merged = cur_view;
    for (lane = 0; lane < CW_REG_STRB_W; lane = lane + 1) begin
      if (s_rcvop_wstrb[lane]) begin
        cur_merged[lane*8+:8] = s_rcvop_wdata[lane*8+:8];
      end
    end
  end

  wire reg_write = pick_reg && s_rcvop_write;
  wire base_lo_write = reg_write && (s_rcvop_index == CW_RCVOP_BASE_LO) && !cur_locked;
  wire base_hi_write = reg_write && (s_rcvop_index == CW_RCVOP_BASE_HI) && !cur_locked;
  wire size_write = reg_write && (s_rcvop_index == CW_RCVOP_SIZE) && !cur_locked;
  wire ctrl_write = reg_write && (s_rcvop_index == CW_RCVOP_CTRL);
  wire read_write = reg_write && (s_rcvop_index == CW_RCVOP_READ);
  wire refused_clear = reg_write && (s_rcvop_index == CW_RCVOP_STATUS) && s_rcvop_wstrb[0] &&
      s_rcvop_wdata[0];
  wire size_clamp = (cur_merged[CW_REG_DATA_W-1:LOG_W] != {(CW_REG_DATA_W - LOG_W) {1'b0}});

  wire alloc = pick_slot && cur_accept;
  wire refuse_full = pick_slot && cur_enable && cur_full;

  // Update the model
  // A record report counts for operations taken from the cycle after it arrives.
  integer ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (ctx = 0; ctx < CW_NUM_CTX; ctx = ctx + 1) begin
        model_base_reg[ctx]  <= {BASE_W{1'b0}};
        model_size_reg[ctx]  <= {LOG_W{1'b0}};
        model_write_reg[ctx] <= {IDX_W{1'b0}};
        model_read_reg[ctx]  <= {IDX_W{1'b0}};
        model_count_reg[ctx] <= {COUNT_W{1'b0}};
      end
      model_enable_reg  <= {CW_NUM_CTX{1'b0}};
      model_refused_reg <= {CW_NUM_CTX{1'b0}};
    end else begin
      for (ctx = 0; ctx < CW_NUM_CTX; ctx = ctx + 1) begin
        model_count_reg[ctx] <= model_count_reg[ctx] +
            {{(COUNT_W - 1) {1'b0}}, alloc && (pick_ctx == ctx[CW_CTX_W-1:0])} -
            {{(COUNT_W - 1) {1'b0}}, s_recb_valid && (s_recb_ctx == ctx[CW_CTX_W-1:0])};
      end
      if (pick) begin
      if (base_lo_write) begin
        model_base_reg[pick_ctx] <= {
          cur_base[BASE_LO_W+:BASE_HI_W], cur_merged[CW_RECV_BASE_LSB+:BASE_LO_W]
        };
      end
      if (base_hi_write) begin
        model_base_reg[pick_ctx] <= {cur_merged[0+:BASE_HI_W], cur_base[0+:BASE_LO_W]};
      end
      if (size_write) begin
        model_size_reg[pick_ctx] <=
            size_clamp ? CW_RECV_MAX_LOG[LOG_W-1:0] : cur_merged[0+:LOG_W];
      end
      if (ctrl_write) begin
        model_enable_reg[pick_ctx] <= cur_merged[0];
      end
      if (pick_td) begin
        model_enable_reg[pick_ctx] <= 1'b0;
      end
      if (read_write) begin
        model_read_reg[pick_ctx] <= cur_merged[0+:IDX_W];
      end
      if (alloc) begin
        model_write_reg[pick_ctx] <= cur_write + 1'b1;
      end
      if (refuse_full) begin
        model_refused_reg[pick_ctx] <= 1'b1;
      end
      if (refused_clear) begin
        model_refused_reg[pick_ctx] <= 1'b0;
      end
      end
    end
  end

  // Carry the expected answers down the pipeline
  localparam integer ANS_W = CW_CTX_W + 1 + CW_ERR_W + 2 * IDX_W + 1 + BASE_W;
  localparam integer READ_W = CW_RCVOP_INDEX_W + CW_REG_DATA_W;

  reg [2:0] slot_stage_reg;
  reg [1:0] reg_stage_reg;
  reg [1:0] read_stage_reg;
  reg [1:0] full_stage_reg;
  reg [ANS_W-1:0] ans_ex_reg;
  reg [ANS_W-1:0] ans_wb_reg;
  reg [ANS_W-1:0] ans_out_reg;
  reg [READ_W-1:0] read_ex_reg;
  reg [READ_W-1:0] read_out_reg;

  wire [ANS_W-1:0] cur_ans = {
    pick_ctx, cur_accept, cur_code, cur_slot, cur_mask, cur_phase, cur_addr
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_stage_reg <= 3'd0;
      reg_stage_reg  <= 2'd0;
      read_stage_reg <= 2'd0;
      full_stage_reg <= 2'd0;
    end else begin
      slot_stage_reg <= {slot_stage_reg[1:0], pick_slot};
      reg_stage_reg  <= {reg_stage_reg[0], pick_reg};
      read_stage_reg <= {read_stage_reg[0], pick_reg && !s_rcvop_write};
      full_stage_reg <= {full_stage_reg[0], refuse_full};
    end
  end

  always @(posedge clk) begin
    ans_ex_reg   <= cur_ans;
    ans_wb_reg   <= ans_ex_reg;
    ans_out_reg  <= ans_wb_reg;
    read_ex_reg  <= {s_rcvop_index, cur_view};
    read_out_reg <= read_ex_reg;
  end

  wire [BASE_W-1:0] exp_addr = ans_out_reg[0+:BASE_W];
  wire exp_phase = ans_out_reg[BASE_W];
  wire [IDX_W-1:0] exp_mask = ans_out_reg[BASE_W+1+:IDX_W];
  wire [IDX_W-1:0] exp_slot = ans_out_reg[BASE_W+1+IDX_W+:IDX_W];
  wire [CW_ERR_W-1:0] exp_code = ans_out_reg[BASE_W+1+2*IDX_W+:CW_ERR_W];
  wire exp_open = ans_out_reg[BASE_W+1+2*IDX_W+CW_ERR_W];
  wire [CW_CTX_W-1:0] exp_ctx = ans_out_reg[ANS_W-CW_CTX_W+:CW_CTX_W];
  wire [CW_RCVOP_INDEX_W-1:0] read_index = read_out_reg[CW_REG_DATA_W+:CW_RCVOP_INDEX_W];
  wire [CW_REG_DATA_W-1:0] read_view = read_out_reg[0+:CW_REG_DATA_W];

  // Keep the previous answer
  reg last_alloc_reg;
  reg [CW_CTX_W-1:0] last_ctx_reg;
  reg [IDX_W-1:0] last_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_alloc_reg <= 1'b0;
    end else begin
      last_alloc_reg <= m_ans_valid && (m_ans_code == CW_ERR_NONE);
    end
    last_ctx_reg  <= exp_ctx;
    last_slot_reg <= m_ans_slot[0+:IDX_W];
  end

  // Name the checked answers
  wire ans_valid = slot_stage_reg[2];
  wire ans_alloc = m_ans_valid && (m_ans_code == CW_ERR_NONE);
  wire ans_follows = ans_alloc && last_alloc_reg && (last_ctx_reg == exp_ctx);
  wire [IDX_W-1:0] ans_next_slot = (last_slot_reg + 1'b1) & exp_mask;
  wire [CW_ADDR_W-1:0] ans_addr = {exp_addr, {CW_RECV_BASE_LSB{1'b0}}};
  wire [CW_NE_SLOT_W-1:0] ans_slot = {{(CW_NE_SLOT_W - IDX_W) {1'b0}}, exp_slot};
  wire read_valid = read_stage_reg[1];
  wire read_base = read_valid &&
      ((read_index == CW_RCVOP_BASE_LO) || (read_index == CW_RCVOP_BASE_HI));
  wire read_size = read_valid && (read_index == CW_RCVOP_SIZE);
  wire read_status = read_valid && (read_index == CW_RCVOP_STATUS);
  wire [CW_RECV_COUNT_W:0] read_count = {
    m_rcvop_rdata[STATUS_COUNT_LSB+:CW_RECV_COUNT_W], m_rcvop_rdata[1]
  };
  wire [CW_RECV_COUNT_W:0] view_count = {
    read_view[STATUS_COUNT_LSB+:CW_RECV_COUNT_W], read_view[1]
  };
  wire count_last = (cur_count[CW_RECV_COUNT_W-1:0] == {CW_RECV_COUNT_W{1'b1}});
  wire recb_drained = (model_count_reg[s_recb_ctx] == {COUNT_W{1'b0}});

`ifdef FORMAL
  // Take operations in the stated order
  rcv_take_order :
  assert property (@(posedge clk) s_slot_ready == (rst_n && !td_start && !s_rcvop_valid));
  rcv_reg_ready :
  assert property (@(posedge clk) s_rcvop_ready == (rst_n && !td_start));

  // Answer every request once, in order
  rcv_ans_timing :
  assert property (@(posedge clk) !rst_n || (m_ans_valid == ans_valid));
  rcv_reg_timing :
  assert property (@(posedge clk) !rst_n || (m_rcvop_valid == reg_stage_reg[1]));
  rcv_ans_code :
  assert property (@(posedge clk) !rst_n || !m_ans_valid || (m_ans_code == exp_code));

  // Allocate only in an enabled ring with room
  rcv_alloc_open :
  assert property (@(posedge clk) !rst_n || !ans_alloc || exp_open);
  rcv_refuse_full :
  assert property (@(posedge clk) !rst_n || (recv_full == full_stage_reg[1]));

  // Give consecutive slots, also through the forwarding path
  rcv_alloc_next :
  assert property (@(posedge clk) !rst_n || !ans_follows ||
                   (m_ans_slot[0+:IDX_W] == ans_next_slot));
  rcv_alloc_slot :
  assert property (@(posedge clk) !rst_n || !ans_alloc ||
                   ((m_ans_slot == ans_slot) && (m_ans_phase == exp_phase)));
  rcv_alloc_addr :
  assert property (@(posedge clk) !rst_n || !ans_alloc || (m_ans_addr == ans_addr));

  // Count slots owed a record
  rcv_count_match :
  assert property (@(posedge clk) !rst_n || !read_status || (read_count == view_count));
  rcv_count_wrap :
  assert property (@(posedge clk) !rst_n || !alloc || !count_last);
  rcv_recb_owed :
  assert property (@(posedge clk) !rst_n || !s_recb_valid || !recb_drained);
  rcv_recb_room :
  assert property (@(posedge clk) !rst_n || ((recb_counted == recb_stage_reg[1]) &&
                   (!recb_counted || (recb_counted_ctx == recb_wb_ctx_reg))));

  // Hold base and size while the ring is enabled or owed
  rcv_base_locked :
  assert property (@(posedge clk) !rst_n || !read_base || (m_rcvop_rdata == read_view));
  rcv_size_locked :
  assert property (@(posedge clk) !rst_n || !read_size || (m_rcvop_rdata == read_view));
  rcv_reg_read :
  assert property (@(posedge clk) !rst_n || !read_valid || (m_rcvop_rdata == read_view));
`else
  // Take operations in the stated order
  rcv_take_order :
  assert property (@(posedge clk) s_slot_ready == (rst_n && !td_start && !s_rcvop_valid));
  rcv_reg_ready :
  assert property (@(posedge clk) s_rcvop_ready == (rst_n && !td_start));

  // Answer every request once, in order
  rcv_ans_timing :
  assert property (@(posedge clk) disable iff (!rst_n) m_ans_valid == ans_valid);
  rcv_reg_timing :
  assert property (@(posedge clk) disable iff (!rst_n) m_rcvop_valid == reg_stage_reg[1]);
  rcv_ans_code :
  assert property (@(posedge clk) disable iff (!rst_n) m_ans_valid |-> m_ans_code == exp_code);

  // Allocate only in an enabled ring with room
  rcv_alloc_open :
  assert property (@(posedge clk) disable iff (!rst_n) ans_alloc |-> exp_open);
  rcv_refuse_full :
  assert property (@(posedge clk) disable iff (!rst_n) recv_full == full_stage_reg[1]);

  // Give consecutive slots, also through the forwarding path
  rcv_alloc_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      ans_follows |-> m_ans_slot[0+:IDX_W] == ans_next_slot);
  rcv_alloc_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ans_alloc |-> m_ans_slot == ans_slot && m_ans_phase == exp_phase);
  rcv_alloc_addr :
  assert property (@(posedge clk) disable iff (!rst_n) ans_alloc |-> m_ans_addr == ans_addr);

  // Count slots owed a record
  rcv_count_match :
  assert property (@(posedge clk) disable iff (!rst_n) read_status |-> read_count == view_count);
  rcv_count_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !count_last);
  rcv_recb_owed :
  assert property (@(posedge clk) disable iff (!rst_n) s_recb_valid |-> !recb_drained);
  rcv_recb_room :
  assert property (@(posedge clk) disable iff (!rst_n) recb_counted == recb_stage_reg[1] &&
                   (recb_counted -> recb_counted_ctx == recb_wb_ctx_reg));

  // Hold base and size while the ring is enabled or owed
  rcv_base_locked :
  assert property (@(posedge clk) disable iff (!rst_n) read_base |-> m_rcvop_rdata == read_view);
  rcv_size_locked :
  assert property (@(posedge clk) disable iff (!rst_n) read_size |-> m_rcvop_rdata == read_view);
  rcv_reg_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> m_rcvop_rdata == read_view);
`endif

endmodule

bind cw_rcv cw_rcv_prop_chk u_cw_rcv_prop_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_slot_valid (s_slot_valid),
    .s_slot_ready (s_slot_ready),
    .s_slot_ctx   (s_slot_ctx),
    .m_ans_valid  (m_ans_valid),
    .m_ans_code   (m_ans_code),
    .m_ans_addr   (m_ans_addr),
    .m_ans_slot   (m_ans_slot),
    .m_ans_phase  (m_ans_phase),
    .s_recb_valid (s_recb_valid),
    .s_recb_ctx   (s_recb_ctx),
    .s_rcvop_valid(s_rcvop_valid),
    .s_rcvop_ready(s_rcvop_ready),
    .s_rcvop_write(s_rcvop_write),
    .s_rcvop_ctx  (s_rcvop_ctx),
    .s_rcvop_index(s_rcvop_index),
    .s_rcvop_wdata(s_rcvop_wdata),
    .s_rcvop_wstrb(s_rcvop_wstrb),
    .m_rcvop_valid(m_rcvop_valid),
    .m_rcvop_rdata(m_rcvop_rdata),
    .td_start     (td_start),
    .td_ctx          (td_ctx),
    .recv_full       (recv_full),
    .recb_counted    (ret_wb_valid),
    .recb_counted_ctx(ret_wb_ctx)
);
