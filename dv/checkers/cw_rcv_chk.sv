// Receive unit checker

module cw_rcv_chk (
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
    ret_wb_valid,
    ret_wb_ctx,
    ret_wb_count,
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
    recv_full,
    op_valid,
    op_td,
    op_reg,
    op_slot,
    op_ctx,
    ex_valid,
    ex_slot,
    ex_accept,
    ex_enable,
    ex_full,
    ex_base,
    ex_size,
    ex_count,
    ex_new_base,
    ex_new_size,
    wb_valid,
    wb_ctx,
    wb_state,
    wb_slot,
    wb_code
);

  `include "cw_rma_defs.vh"

  localparam int BaseW = CW_ADDR_W - CW_RECV_BASE_LSB;
  localparam int BaseLoW = CW_REG_DATA_W - CW_RECV_BASE_LSB;
  localparam int BaseHiW = BaseW - BaseLoW;
  localparam int StW = BaseW + CW_RECV_LOG_W + 1 + 2 * CW_RECV_IDX_W + CW_RECV_COUNT_W + 1;

  input logic clk;
  input logic rst_n;
  input logic s_slot_valid;
  input logic s_slot_ready;
  input logic [CW_CTX_W-1:0] s_slot_ctx;
  input logic m_ans_valid;
  input logic [CW_ERR_W-1:0] m_ans_code;
  input logic [CW_ADDR_W-1:0] m_ans_addr;
  input logic [CW_NE_SLOT_W-1:0] m_ans_slot;
  input logic m_ans_phase;
  input logic s_recb_valid;
  input logic [CW_CTX_W-1:0] s_recb_ctx;
  input logic ret_wb_valid;
  input logic [CW_CTX_W-1:0] ret_wb_ctx;
  input logic [CW_RECV_COUNT_W-1:0] ret_wb_count;
  input logic s_rcvop_valid;
  input logic s_rcvop_ready;
  input logic s_rcvop_write;
  input logic [CW_CTX_W-1:0] s_rcvop_ctx;
  input logic [CW_RCVOP_INDEX_W-1:0] s_rcvop_index;
  input logic [CW_REG_DATA_W-1:0] s_rcvop_wdata;
  input logic [CW_REG_STRB_W-1:0] s_rcvop_wstrb;
  input logic m_rcvop_valid;
  input logic [CW_REG_DATA_W-1:0] m_rcvop_rdata;
  input logic td_start;
  input logic recv_full;
  input logic op_valid;
  input logic op_td;
  input logic op_reg;
  input logic op_slot;
  input logic [CW_CTX_W-1:0] op_ctx;
  input logic ex_valid;
  input logic ex_slot;
  input logic ex_accept;
  input logic ex_enable;
  input logic ex_full;
  input logic [BaseW-1:0] ex_base;
  input logic [CW_RECV_LOG_W-1:0] ex_size;
  input logic [CW_RECV_COUNT_W-1:0] ex_count;
  input logic [BaseW-1:0] ex_new_base;
  input logic [CW_RECV_LOG_W-1:0] ex_new_size;
  input logic wb_valid;
  input logic [CW_CTX_W-1:0] wb_ctx;
  input logic [StW-1:0] wb_state;
  input logic wb_slot;
  input logic [CW_ERR_W-1:0] wb_code;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Split the written state word
  wire [BaseW-1:0] wb_base = wb_state[0+:BaseW];
  wire [CW_RECV_LOG_W-1:0] wb_size = wb_state[BaseW+:CW_RECV_LOG_W];
  wire wb_enable = wb_state[BaseW+CW_RECV_LOG_W];
  wire [CW_RECV_IDX_W-1:0] wb_write = wb_state[BaseW+CW_RECV_LOG_W+1+:CW_RECV_IDX_W];
  wire [CW_RECV_IDX_W-1:0] wb_read =
      wb_state[BaseW+CW_RECV_LOG_W+1+CW_RECV_IDX_W+:CW_RECV_IDX_W];
  wire [CW_RECV_COUNT_W-1:0] wb_given =
      wb_state[BaseW+CW_RECV_LOG_W+1+2*CW_RECV_IDX_W+:CW_RECV_COUNT_W];
  wire wb_refused = wb_state[StW-1];
  wire wb_alloc = wb_valid && wb_slot && (wb_code == CW_ERR_NONE);

  // Hold requests until taken
  a_slot_hold :
  assert property (s_slot_valid && !s_slot_ready |=> s_slot_valid && $stable(s_slot_ctx));
  a_rcvop_hold :
  assert property (s_rcvop_valid && !s_rcvop_ready |=> s_rcvop_valid && $stable(
      {s_rcvop_write, s_rcvop_ctx, s_rcvop_index, s_rcvop_wdata, s_rcvop_wstrb}
  ));

  // Count every record report two cycles after it arrives
  a_recb_room :
  assert property (s_recb_valid |-> ##2 ret_wb_valid && ret_wb_ctx == $past(s_recb_ctx, 2));
  a_recb_counted :
  assert property (ret_wb_valid |-> $past(s_recb_valid, 2));

  // Take one operation a cycle
  a_one_op :
  assert property ($onehot0({op_td, op_reg, op_slot}));
  a_op_valid :
  assert property (op_valid == (op_td || op_reg || op_slot));
  a_td_taken :
  assert property (td_start |-> op_td);
  a_rcvop_taken :
  assert property (s_rcvop_valid && !td_start |-> s_rcvop_ready);
  a_slot_taken :
  assert property (s_slot_valid && !td_start && !s_rcvop_valid |-> s_slot_ready);

  // Answer every slot request three cycles after it is taken
  wire slot_taken = s_slot_valid && s_slot_ready;
  a_ans_given :
  assert property (slot_taken |-> ##3 m_ans_valid);
  a_ans_owed :
  assert property (m_ans_valid |-> $past(slot_taken, 3));

  // Answer every register operation two cycles after it is taken
  wire rcvop_taken = s_rcvop_valid && s_rcvop_ready;
  a_rcvop_given :
  assert property (rcvop_taken |-> ##2 m_rcvop_valid);
  a_rcvop_owed :
  assert property (m_rcvop_valid |-> $past(rcvop_taken, 2));

  // Codes and refusal pulses
  a_ans_code :
  assert property (m_ans_valid |-> m_ans_code == CW_ERR_NONE ||
                   m_ans_code == CW_ERR_RECV_FULL || m_ans_code == CW_ERR_RECV_DISABLED);
  a_full_pulse :
  assert property (recv_full |=> m_ans_valid && m_ans_code == CW_ERR_RECV_FULL);
  a_full_counted :
  assert property (m_ans_valid && m_ans_code == CW_ERR_RECV_FULL |-> $past(recv_full));
  a_addr_aligned :
  assert property (m_ans_valid |-> m_ans_addr[CW_RECV_SLOT_LOG2-1:0] == '0);

  // Allocate only from an enabled ring with room
  a_alloc_open :
  assert property (ex_valid && ex_slot && ex_accept |-> ex_enable && !ex_full);

  // Keep base and size while the ring is enabled or owed records
  a_base_locked :
  assert property (ex_valid && (ex_enable || ex_count != '0) |-> ex_new_base == ex_base);
  a_size_locked :
  assert property (ex_valid && (ex_enable || ex_count != '0) |-> ex_new_size == ex_size);

  // Keep the count in range
  a_count_no_overflow :
  assert property (ex_valid && ex_slot && ex_accept |-> ex_count != '1);

  // Give back-to-back allocations of a context consecutive write indexes
  a_consecutive :
  assert property (wb_alloc && $past(wb_alloc) && wb_ctx == $past(wb_ctx) |->
                   wb_write == $past(wb_write) + 1'b1);

  // Shadow ring table, updated as each operation enters the pipeline
  logic [BaseW-1:0] sh_base[CW_NUM_CTX];
  logic [CW_RECV_LOG_W-1:0] sh_size[CW_NUM_CTX];
  logic sh_enable[CW_NUM_CTX];
  logic [CW_RECV_IDX_W-1:0] sh_write[CW_NUM_CTX];
  logic [CW_RECV_IDX_W-1:0] sh_read[CW_NUM_CTX];
  logic [CW_RECV_COUNT_W-1:0] sh_given[CW_NUM_CTX];
  logic [CW_RECV_COUNT_W-1:0] sh_returned[CW_NUM_CTX];
  logic sh_refused[CW_NUM_CTX];

  // Expected results, one entry per pipeline stage
  typedef struct packed {
    logic valid;
    logic slot;
    logic reg_op;
    logic [CW_CTX_W-1:0] ctx;
    logic [BaseW-1:0] base;
    logic [CW_RECV_LOG_W-1:0] size;
    logic enable;
    logic [CW_RECV_IDX_W-1:0] write;
    logic [CW_RECV_IDX_W-1:0] read;
    logic [CW_RECV_COUNT_W-1:0] given;
    logic refused;
    logic [CW_ERR_W-1:0] code;
    logic [CW_ADDR_W-1:0] addr;
    logic [CW_RECV_IDX_W-1:0] slot_index;
    logic phase;
    logic open;
    logic [CW_REG_DATA_W-1:0] rdata;
  } expect_t;

  expect_t expect_ex;
  expect_t expect_wb;
  expect_t expect_ans;

  // Expected returned counts of the report table
  typedef struct packed {
    logic valid;
    logic [CW_CTX_W-1:0] ctx;
    logic [CW_RECV_COUNT_W-1:0] count;
  } return_t;

  return_t return_ex;
  return_t return_wb;

  // The model updates in program order within an edge, so blocking
  // assignments are intended here.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    expect_t next;
    logic [CW_RECV_IDX_W-1:0] slots;
    logic [CW_REG_DATA_W-1:0] view;
    logic [CW_REG_DATA_W-1:0] lanes;
    logic [CW_REG_DATA_W-1:0] merged;
    logic locked;
    logic full;
    logic [CW_RECV_COUNT_W-1:0] owed;
    return_t counted;
    int c;

    if (!rst_n) begin
      for (c = 0; c < CW_NUM_CTX; c++) begin
        sh_base[c]    = '0;
        sh_size[c]    = '0;
        sh_enable[c]  = 1'b0;
        sh_write[c]   = '0;
        sh_read[c]    = '0;
        sh_given[c]   = '0;
        sh_returned[c] = '0;
        sh_refused[c] = 1'b0;
      end
      expect_ex  <= '0;
      expect_wb  <= '0;
      expect_ans <= '0;
      return_ex  <= '0;
      return_wb  <= '0;
    end else begin
      next = '0;
      if (op_valid) begin
        c = int'(op_ctx);
        slots = CW_RECV_IDX_W'(1) << sh_size[c];
        full = (sh_write[c] - sh_read[c]) == slots;
        owed = sh_given[c] - sh_returned[c];
        locked = sh_enable[c] || (owed != '0);
        next.valid = 1'b1;
        next.slot = op_slot;
        next.reg_op = op_reg;
        next.ctx = op_ctx;

        // Slot request
        if (op_slot) begin
          next.open = sh_enable[c] && !full;
          if (!sh_enable[c]) begin
            next.code = CW_ERR_RECV_DISABLED;
          end else if (full) begin
            next.code = CW_ERR_RECV_FULL;
            sh_refused[c] = 1'b1;
          end else begin
            next.code = CW_ERR_NONE;
            next.slot_index = sh_write[c] & (slots - 1'b1);
            next.addr = {sh_base[c] + BaseW'(next.slot_index), CW_RECV_SLOT_LOG2'(0)};
            next.phase = (sh_write[c] & slots) == '0;
            sh_write[c] = sh_write[c] + 1'b1;
            sh_given[c] = sh_given[c] + 1'b1;
          end
        end

        // Teardown start
        if (op_td) begin
          sh_enable[c] = 1'b0;
        end

        // Register operation
        if (op_reg) begin
          view = '0;
          case (s_rcvop_index)
            CW_RCVOP_BASE_LO: view = {sh_base[c][0+:BaseLoW], CW_RECV_BASE_LSB'(0)};
            CW_RCVOP_BASE_HI: view = CW_REG_DATA_W'(sh_base[c][BaseLoW+:BaseHiW]);
            CW_RCVOP_SIZE: view = CW_REG_DATA_W'(sh_size[c]);
            CW_RCVOP_CTRL: view = CW_REG_DATA_W'(sh_enable[c]);
            CW_RCVOP_WRITE: view = CW_REG_DATA_W'(sh_write[c]);
            CW_RCVOP_READ: view = CW_REG_DATA_W'(sh_read[c]);
            CW_RCVOP_STATUS: view = {owed, 14'd0, owed == '0, sh_refused[c]};
            default: view = '0;
          endcase
          lanes = {{8{s_rcvop_wstrb[3]}}, {8{s_rcvop_wstrb[2]}}, {8{s_rcvop_wstrb[1]}},
                   {8{s_rcvop_wstrb[0]}}};
          merged = (view & ~lanes) | (s_rcvop_wdata & lanes);
          next.rdata = s_rcvop_write ? '0 : view;
          if (s_rcvop_write) begin
            case (s_rcvop_index)
              CW_RCVOP_BASE_LO:
              if (!locked) sh_base[c][0+:BaseLoW] = merged[CW_REG_DATA_W-1:CW_RECV_BASE_LSB];
              CW_RCVOP_BASE_HI: if (!locked) sh_base[c][BaseLoW+:BaseHiW] = merged[0+:BaseHiW];
              CW_RCVOP_SIZE:
              if (!locked) begin
                sh_size[c] = (merged > CW_RECV_MAX_LOG) ? CW_RECV_LOG_W'(CW_RECV_MAX_LOG) :
                    merged[0+:CW_RECV_LOG_W];
              end
              CW_RCVOP_CTRL: sh_enable[c] = merged[0];
              CW_RCVOP_READ: sh_read[c] = merged[0+:CW_RECV_IDX_W];
              CW_RCVOP_STATUS: if (s_rcvop_wstrb[0] && s_rcvop_wdata[0]) sh_refused[c] = 1'b0;
              default: ;
            endcase
          end
        end

        next.base    = sh_base[c];
        next.size    = sh_size[c];
        next.enable  = sh_enable[c];
        next.write   = sh_write[c];
        next.read    = sh_read[c];
        next.given   = sh_given[c];
        next.refused = sh_refused[c];
      end
      expect_ex  <= next;
      expect_wb  <= expect_ex;
      expect_ans <= expect_wb;

      // Record report, seen by operations from the next cycle
      counted = '0;
      if (s_recb_valid) begin
        c = int'(s_recb_ctx);
        sh_returned[c] = sh_returned[c] + 1'b1;
        counted.valid = 1'b1;
        counted.ctx = s_recb_ctx;
        counted.count = sh_returned[c];
      end
      return_ex <= counted;
      return_wb <= return_ex;
    end
  end
  /* verilator lint_on BLKSEQ */

  // Report only a slot that is owed a record
  wire [CW_RECV_COUNT_W-1:0] recb_owed = sh_given[s_recb_ctx] - sh_returned[s_recb_ctx];
  a_count_no_underflow :
  assert property (s_recb_valid |-> recb_owed != '0);

  // Follow the model through the pipeline
  a_model_ex :
  assert property (ex_valid == expect_ex.valid);
  a_model_wb :
  assert property (wb_valid == expect_wb.valid && (wb_valid -> wb_ctx == expect_wb.ctx));

  // Write back the modelled state
  a_wb_given :
  assert property (wb_valid |-> wb_given == expect_wb.given);
  a_ret_count :
  assert property (ret_wb_valid |-> return_wb.valid && ret_wb_ctx == return_wb.ctx &&
                   ret_wb_count == return_wb.count);
  a_wb_write :
  assert property (wb_valid |-> wb_write == expect_wb.write);
  a_wb_read :
  assert property (wb_valid |-> wb_read == expect_wb.read);
  a_wb_enable :
  assert property (wb_valid |-> wb_enable == expect_wb.enable);
  a_wb_base :
  assert property (wb_valid |-> wb_base == expect_wb.base && wb_size == expect_wb.size);
  a_wb_refused :
  assert property (wb_valid |-> wb_refused == expect_wb.refused);

  // Answer as modelled
  a_rcvop_rdata :
  assert property (m_rcvop_valid |-> expect_wb.reg_op && m_rcvop_rdata == expect_wb.rdata);
  a_ans_model :
  assert property (m_ans_valid |-> expect_ans.slot && m_ans_code == expect_ans.code);
  a_ans_never_closed :
  assert property (m_ans_valid && m_ans_code == CW_ERR_NONE |-> expect_ans.open);
  a_ans_addr :
  assert property (m_ans_valid && m_ans_code == CW_ERR_NONE |->
                   m_ans_addr == expect_ans.addr && m_ans_slot == expect_ans.slot_index &&
                   m_ans_phase == expect_ans.phase);

  // Give back-to-back answers of a context consecutive slots
  a_ans_consecutive :
  assert property (m_ans_valid && m_ans_code == CW_ERR_NONE &&
                   $past(m_ans_valid && m_ans_code == CW_ERR_NONE) &&
                   expect_ans.ctx == $past(expect_ans.ctx) &&
                   expect_ans.size == $past(expect_ans.size) |->
                   m_ans_slot == ($past(m_ans_slot) + 1'b1 &
                                  ((CW_NE_SLOT_W'(1) << expect_ans.size) - 1'b1)));

  // Nothing taken or answered in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_slot_ready && !s_rcvop_ready &&
                   !m_ans_valid && !m_rcvop_valid && !recv_full);

  // The answer stage looks at only part of the expected state.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, expect_ans};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind cw_rcv cw_rcv_chk u_cw_rcv_chk (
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
    .ret_wb_valid (ret_wb_valid),
    .ret_wb_ctx   (ret_wb_ctx),
    .ret_wb_count (ret_wb_count),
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
    .recv_full    (recv_full),
    .op_valid     (op_valid),
    .op_td        (pick_td),
    .op_reg       (pick_reg),
    .op_slot      (pick_slot),
    .op_ctx       (op_ctx),
    .ex_valid     (ex_valid),
    .ex_slot      (ex_slot_reg),
    .ex_accept    (accept),
    .ex_enable    (cur_enable),
    .ex_full      (full),
    .ex_base      (cur_base),
    .ex_size      (cur_size),
    .ex_count     (cur_count),
    .ex_new_base  (new_base),
    .ex_new_size  (new_size),
    .wb_valid     (wb_valid),
    .wb_ctx       (wb_ctx),
    .wb_state     (wb_state),
    .wb_slot      (wb_slot_reg),
    .wb_code      (wb_code_reg)
);
