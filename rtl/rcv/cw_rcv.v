// Receive unit

module cw_rcv (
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
    recv_full
);

  `include "cw_rma_defs.vh"
  `include "cw_byte_merge.vh"

  localparam integer BASE_W = CW_ADDR_W - CW_RECV_BASE_LSB;
  localparam integer BASE_LO_W = CW_REG_DATA_W - CW_RECV_BASE_LSB;
  localparam integer BASE_HI_W = BASE_W - BASE_LO_W;

  // Ring state word
  localparam integer ST_BASE_LSB = 0;
  localparam integer ST_SIZE_LSB = ST_BASE_LSB + BASE_W;
  localparam integer ST_ENABLE_BIT = ST_SIZE_LSB + CW_RECV_LOG_W;
  localparam integer ST_WRITE_INDEX_LSB = ST_ENABLE_BIT + 1;
  localparam integer ST_READ_INDEX_LSB = ST_WRITE_INDEX_LSB + CW_RECV_IDX_W;
  localparam integer ST_GIVEN_LSB = ST_READ_INDEX_LSB + CW_RECV_IDX_W;
  localparam integer ST_REFUSED_BIT = ST_GIVEN_LSB + CW_RECV_COUNT_W;
  localparam integer ST_W = ST_REFUSED_BIT + 1;

  // RECV_STATUS fields
  localparam integer STATUS_REFUSED_BIT = 0;
  localparam integer STATUS_DRAINED_BIT = 1;
  localparam integer STATUS_COUNT_LSB = 16;

  input wire clk;
  input wire rst_n;

  // Slot requests from the completer, answered in request order
  input wire s_slot_valid;
  output wire s_slot_ready;
  input wire [CW_CTX_W-1:0] s_slot_ctx;
  output wire m_ans_valid;
  output wire [CW_ERR_W-1:0] m_ans_code;
  output wire [CW_ADDR_W-1:0] m_ans_addr;
  output wire [CW_NE_SLOT_W-1:0] m_ans_slot;
  output wire m_ans_phase;

  // Record B reports from the notification engine
  input wire s_recb_valid;
  input wire [CW_CTX_W-1:0] s_recb_ctx;

  // Register operations
  input wire s_rcvop_valid;
  output wire s_rcvop_ready;
  input wire s_rcvop_write;
  input wire [CW_CTX_W-1:0] s_rcvop_ctx;
  input wire [CW_RCVOP_INDEX_W-1:0] s_rcvop_index;
  input wire [CW_REG_DATA_W-1:0] s_rcvop_wdata;
  input wire [CW_REG_STRB_W-1:0] s_rcvop_wstrb;
  output wire m_rcvop_valid;
  output wire [CW_REG_DATA_W-1:0] m_rcvop_rdata;

  // Teardown start and refusal count
  input wire td_start;
  input wire [CW_CTX_W-1:0] td_ctx;
  output wire recv_full;

  // Count returned records
  // Reports have no ready and can come in every cycle, so each one is counted on arrival in a
  // table of its own instead of waiting for a turn in the ring pipeline. The ring table keeps
  // the slots given, and the owed count is their difference.
  wire ret_ex_valid;
  wire [CW_CTX_W-1:0] ret_ex_ctx;
  wire [CW_RECV_COUNT_W-1:0] ret_ex_count;
  wire ret_wb_valid;
  wire [CW_CTX_W-1:0] ret_wb_ctx;
  wire [CW_RECV_COUNT_W-1:0] ret_wb_count;

  cw_state_table #(
      .DEPTH(CW_NUM_CTX),
      .WIDTH(CW_RECV_COUNT_W)
  ) u_returned (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_valid    (s_recb_valid),
      .rd_index    (s_recb_ctx),
      .ex_valid    (ret_ex_valid),
      .ex_index    (ret_ex_ctx),
      .ex_state    (ret_ex_count),
      .ex_new_state(ret_ex_count + 1'b1),
      .wb_valid    (ret_wb_valid),
      .wb_index    (ret_wb_ctx),
      .wb_state    (ret_wb_count)
  );

  // Pick one operation a cycle
  // A teardown start cannot wait at its source. Register operations go next, which keeps the
  // register answer time fixed, and slot requests take the cycles left.
  wire pick_td = rst_n && td_start;
  wire pick_reg = rst_n && !td_start && s_rcvop_valid;
  wire pick_slot = rst_n && !td_start && !s_rcvop_valid && s_slot_valid;

  assign s_rcvop_ready = rst_n && !td_start;
  assign s_slot_ready  = rst_n && !td_start && !s_rcvop_valid;

  wire op_valid = pick_td || pick_reg || pick_slot;
  wire [CW_CTX_W-1:0] op_ctx = pick_td ? td_ctx : pick_reg ? s_rcvop_ctx : s_slot_ctx;

  // Read the returned count for the ring pipeline
  // The copy is written with the report table and read by the operation, so a report counts
  // for operations taken from the cycle after it arrives. Reports still in the report
  // pipeline are forwarded as in the state table.
  wire [CW_RECV_COUNT_W-1:0] copy_count;
  reg [CW_NUM_CTX-1:0] copy_known_reg;
  reg [CW_RECV_COUNT_W-1:0] ret_last_reg;
  reg ex_ret_known_reg;
  reg ex_ret_fwd_wb_reg;
  reg ex_ret_fwd_last_reg;

  cw_ram_1r1w #(
      .DEPTH(CW_NUM_CTX),
      .WIDTH(CW_RECV_COUNT_W)
  ) u_returned_copy (
      .clk    (clk),
      .wr_en  (ret_wb_valid),
      .wr_addr(ret_wb_ctx),
      .wr_data(ret_wb_count),
      .rd_en  (op_valid),
      .rd_addr(op_ctx),
      .rd_data(copy_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_known_reg <= {CW_NUM_CTX{1'b0}};
    end else if (ret_wb_valid) begin
      copy_known_reg[ret_wb_ctx] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ret_wb_valid) begin
      ret_last_reg <= ret_wb_count;
    end
  end

  always @(posedge clk) begin
    if (op_valid) begin
      ex_ret_known_reg    <= copy_known_reg[op_ctx];
      ex_ret_fwd_wb_reg   <= ret_ex_valid && (ret_ex_ctx == op_ctx);
      ex_ret_fwd_last_reg <= ret_wb_valid && (ret_wb_ctx == op_ctx);
    end
  end

  // Execute stage registers
  reg ex_td_reg;
  reg ex_reg_reg;
  reg ex_slot_reg;
  reg ex_write_reg;
  reg [CW_RCVOP_INDEX_W-1:0] ex_index_reg;
  reg [CW_REG_DATA_W-1:0] ex_wdata_reg;
  reg [CW_REG_STRB_W-1:0] ex_wstrb_reg;

  // Write-back stage registers
  reg wb_reg_reg;
  reg [CW_REG_DATA_W-1:0] wb_rdata_reg;
  reg wb_slot_reg;
  reg [CW_ERR_W-1:0] wb_code_reg;
  reg [BASE_W-1:0] wb_base_reg;
  reg [CW_RECV_IDX_W-1:0] wb_slot_index_reg;
  reg wb_phase_reg;
  reg wb_full_reg;

  // Answer stage registers
  reg ans_valid_reg;
  reg [CW_ERR_W-1:0] ans_code_reg;
  reg [BASE_W-1:0] ans_addr_reg;
  reg [CW_RECV_IDX_W-1:0] ans_slot_reg;
  reg ans_phase_reg;

  // Ring state table
  wire ex_valid;
  wire [CW_CTX_W-1:0] ex_ctx;
  wire [ST_W-1:0] cur_state;
  wire [ST_W-1:0] new_state;
  wire wb_valid;
  wire [CW_CTX_W-1:0] wb_ctx;
  wire [ST_W-1:0] wb_state;

  cw_state_table #(
      .DEPTH(CW_NUM_CTX),
      .WIDTH(ST_W)
  ) u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_valid    (op_valid),
      .rd_index    (op_ctx),
      .ex_valid    (ex_valid),
      .ex_index    (ex_ctx),
      .ex_state    (cur_state),
      .ex_new_state(new_state),
      .wb_valid    (wb_valid),
      .wb_index    (wb_ctx),
      .wb_state    (wb_state)
  );

  // Read stage
  always @(posedge clk) begin
    if (op_valid) begin
      ex_td_reg    <= pick_td;
      ex_reg_reg   <= pick_reg;
      ex_slot_reg  <= pick_slot;
      ex_write_reg <= s_rcvop_write;
      ex_index_reg <= s_rcvop_index;
      ex_wdata_reg <= s_rcvop_wdata;
      ex_wstrb_reg <= s_rcvop_wstrb;
    end
  end

  // Split the current state
  wire [BASE_W-1:0] cur_base = cur_state[ST_BASE_LSB+:BASE_W];
  wire [CW_RECV_LOG_W-1:0] cur_size = cur_state[ST_SIZE_LSB+:CW_RECV_LOG_W];
  wire cur_enable = cur_state[ST_ENABLE_BIT];
  wire [CW_RECV_IDX_W-1:0] cur_write_index = cur_state[ST_WRITE_INDEX_LSB+:CW_RECV_IDX_W];
  wire [CW_RECV_IDX_W-1:0] cur_read_index = cur_state[ST_READ_INDEX_LSB+:CW_RECV_IDX_W];
  wire [CW_RECV_COUNT_W-1:0] cur_given = cur_state[ST_GIVEN_LSB+:CW_RECV_COUNT_W];
  wire cur_refused = cur_state[ST_REFUSED_BIT];

  // Slots owed a record
  // The drained test compares the two counts, which keeps the subtract off the lock path that
  // loops through forwarding.
  wire [CW_RECV_COUNT_W-1:0] copy_state = ex_ret_known_reg ? copy_count : {CW_RECV_COUNT_W{1'b0}};
  wire [CW_RECV_COUNT_W-1:0] cur_returned = ex_ret_fwd_wb_reg ? ret_wb_count :
                                            ex_ret_fwd_last_reg ? ret_last_reg : copy_state;
  wire [CW_RECV_COUNT_W-1:0] cur_count = cur_given - cur_returned;

  // Slot, phase and fullness
  // The full test and the slot index stay in this stage, and the address add waits for
  // write-back, to keep the forwarding path short.
  wire [CW_RECV_IDX_W-1:0] size_slots = {{(CW_RECV_IDX_W - 1) {1'b0}}, 1'b1} << cur_size;
  wire [CW_RECV_IDX_W-1:0] slot_mask = size_slots - 1'b1;
  wire [CW_RECV_IDX_W-1:0] slot_index = cur_write_index & slot_mask;
  wire [CW_RECV_IDX_W-1:0] used = cur_write_index - cur_read_index;
  wire full = (used == size_slots);
  wire phase = ((cur_write_index & size_slots) == {CW_RECV_IDX_W{1'b0}});
  wire drained = (cur_given == cur_returned);
  wire locked = cur_enable || !drained;

  wire refuse_disabled = !cur_enable;
  wire refuse_full = cur_enable && full;
  wire accept = !refuse_disabled && !refuse_full;

  // Addressed field view
  reg [CW_REG_DATA_W-1:0] reg_view;

  always @* begin
    reg_view = {CW_REG_DATA_W{1'b0}};
    case (ex_index_reg)
      CW_RCVOP_BASE_LO: reg_view = {cur_base[0+:BASE_LO_W], {CW_RECV_BASE_LSB{1'b0}}};
      CW_RCVOP_BASE_HI: reg_view[0+:BASE_HI_W] = cur_base[BASE_LO_W+:BASE_HI_W];
      CW_RCVOP_SIZE: reg_view[0+:CW_RECV_LOG_W] = cur_size;
      CW_RCVOP_CTRL: reg_view[0] = cur_enable;
      CW_RCVOP_WRITE: reg_view[0+:CW_RECV_IDX_W] = cur_write_index;
      CW_RCVOP_READ: reg_view[0+:CW_RECV_IDX_W] = cur_read_index;
      CW_RCVOP_STATUS: begin
        reg_view[STATUS_REFUSED_BIT] = cur_refused;
        reg_view[STATUS_DRAINED_BIT] = drained;
        reg_view[STATUS_COUNT_LSB+:CW_RECV_COUNT_W] = cur_count;
      end
      default: reg_view = {CW_REG_DATA_W{1'b0}};
    endcase
  end

  // Merge the written bytes
  wire [CW_REG_DATA_W-1:0] merged =
      byte_merge(reg_view, ex_wdata_reg, ex_wstrb_reg, {CW_REG_DATA_W{1'b1}});

  // Clamp the size at the largest ring
  wire size_high =
      (merged[CW_REG_DATA_W-1:CW_RECV_LOG_W] != {(CW_REG_DATA_W - CW_RECV_LOG_W) {1'b0}});
  wire [CW_RECV_LOG_W-1:0] size_written =
      size_high ? CW_RECV_MAX_LOG[CW_RECV_LOG_W-1:0] : merged[0+:CW_RECV_LOG_W];

  // Next state
  reg [BASE_W-1:0] new_base;
  reg [CW_RECV_LOG_W-1:0] new_size;
  reg new_enable;
  reg [CW_RECV_IDX_W-1:0] new_write_index;
  reg [CW_RECV_IDX_W-1:0] new_read_index;
  reg [CW_RECV_COUNT_W-1:0] new_given;
  reg new_refused;

  always @* begin
    new_base        = cur_base;
    new_size        = cur_size;
    new_enable      = cur_enable;
    new_write_index = cur_write_index;
    new_read_index  = cur_read_index;
    new_given       = cur_given;
    new_refused     = cur_refused;

    // Allocate a slot or refuse
    if (ex_slot_reg) begin
      if (accept) begin
        new_write_index = cur_write_index + 1'b1;
        new_given       = cur_given + 1'b1;
      end
      if (refuse_full) begin
        new_refused = 1'b1;
      end
    end

    // Stop the ring at teardown
    if (ex_td_reg) begin
      new_enable = 1'b0;
    end

    // Register write
    // Base and size stay put while the ring may still be written.
    if (ex_reg_reg && ex_write_reg) begin
      case (ex_index_reg)
        CW_RCVOP_BASE_LO: begin
          if (!locked) begin
            new_base[0+:BASE_LO_W] = merged[CW_REG_DATA_W-1:CW_RECV_BASE_LSB];
          end
        end
        CW_RCVOP_BASE_HI: begin
          if (!locked) begin
            new_base[BASE_LO_W+:BASE_HI_W] = merged[0+:BASE_HI_W];
          end
        end
        CW_RCVOP_SIZE: begin
          if (!locked) begin
            new_size = size_written;
          end
        end
        CW_RCVOP_CTRL: new_enable = merged[0];
        CW_RCVOP_READ: new_read_index = merged[0+:CW_RECV_IDX_W];
        CW_RCVOP_STATUS: begin
          if (ex_wstrb_reg[0] && ex_wdata_reg[STATUS_REFUSED_BIT]) begin
            new_refused = 1'b0;
          end
        end
        default: ;
      endcase
    end
  end

  assign new_state = {
    new_refused, new_given, new_read_index, new_write_index, new_enable, new_size, new_base
  };

  // Answer code
  reg [CW_ERR_W-1:0] code;

  always @* begin
    if (refuse_disabled) begin
      code = CW_ERR_RECV_DISABLED;
    end else if (refuse_full) begin
      code = CW_ERR_RECV_FULL;
    end else begin
      code = CW_ERR_NONE;
    end
  end

  // Write-back stage
  always @(posedge clk) begin
    if (!rst_n) begin
      wb_reg_reg  <= 1'b0;
      wb_slot_reg <= 1'b0;
      wb_full_reg <= 1'b0;
    end else begin
      wb_reg_reg  <= ex_valid && ex_reg_reg;
      wb_slot_reg <= ex_valid && ex_slot_reg;
      wb_full_reg <= ex_valid && ex_slot_reg && refuse_full;
    end
  end

  always @(posedge clk) begin
    if (ex_valid) begin
      wb_rdata_reg      <= ex_write_reg ? {CW_REG_DATA_W{1'b0}} : reg_view;
      wb_code_reg       <= code;
      wb_base_reg       <= accept ? cur_base : {BASE_W{1'b0}};
      wb_slot_index_reg <= accept ? slot_index : {CW_RECV_IDX_W{1'b0}};
      wb_phase_reg      <= accept && phase;
    end
  end

  // Answer stage, add the slot offset
  always @(posedge clk) begin
    if (!rst_n) begin
      ans_valid_reg <= 1'b0;
    end else begin
      ans_valid_reg <= wb_slot_reg;
    end
  end

  always @(posedge clk) begin
    if (wb_slot_reg) begin
      ans_code_reg  <= wb_code_reg;
      ans_addr_reg  <= wb_base_reg + {{(BASE_W - CW_RECV_IDX_W) {1'b0}}, wb_slot_index_reg};
      ans_slot_reg  <= wb_slot_index_reg;
      ans_phase_reg <= wb_phase_reg;
    end
  end

  assign m_ans_valid = ans_valid_reg && rst_n;
  assign m_ans_code = ans_code_reg;
  assign m_ans_addr = {ans_addr_reg, {CW_RECV_BASE_LSB{1'b0}}};
  assign m_ans_slot = ans_slot_reg;
  assign m_ans_phase = ans_phase_reg;

  assign m_rcvop_valid = wb_reg_reg && rst_n;
  assign m_rcvop_rdata = wb_rdata_reg;

  assign recv_full = wb_full_reg && rst_n;

  // Only the tables read back the words they write.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_table = &{1'b0, ex_ctx, wb_valid, wb_ctx, wb_state};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
