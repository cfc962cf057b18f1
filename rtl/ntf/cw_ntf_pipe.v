// Notification ring-state pipeline

module cw_ntf_pipe (
    clk,
    rst_n,
    op_valid,
    op_ntf,
    op_rop,
    op_scan,
    op_ctx,
    op_irq,
    op_entry,
    op_rec,
    op_rec_addr,
    op_write,
    op_index,
    op_wdata,
    op_wstrb,
    ex_valid,
    ex_ctx,
    wb_valid,
    wb_ctx,
    wb_armed,
    entry_push,
    entry_ctx,
    entry_addr,
    entry_data,
    entry_rec,
    msi_push,
    msi_ctx,
    msi_data,
    overflow,
    fail_valid,
    fail_msi,
    fail_force,
    fail_ctx,
    force_msi,
    m_rop_valid,
    m_rop_rdata
);

  `include "cw_rma_defs.vh"
  `include "cw_byte_merge.vh"

  localparam integer BASE_W = CW_ADDR_W - CW_RING_BASE_LSB;
  localparam integer SIZE_W = $clog2(CW_RING_MAX_LOG + 1);
  localparam integer DEAD_W = CW_IRQ_HOLDOFF_W + 1;
  localparam integer BASE_LO_W = CW_REG_DATA_W - CW_RING_BASE_LSB;
  localparam integer BASE_HI_W = BASE_W - BASE_LO_W;

  // Ring state word
  localparam integer ST_BASE_LSB = 0;
  localparam integer ST_SIZE_LSB = ST_BASE_LSB + BASE_W;
  localparam integer ST_WRITE_INDEX_LSB = ST_SIZE_LSB + SIZE_W;
  localparam integer ST_READ_INDEX_LSB = ST_WRITE_INDEX_LSB + CW_RING_IDX_W;
  localparam integer ST_OVERFLOW_BIT = ST_READ_INDEX_LSB + CW_RING_IDX_W;
  localparam integer ST_COUNT_LSB = ST_OVERFLOW_BIT + 1;
  localparam integer ST_DEAD_LSB = ST_COUNT_LSB + CW_IRQ_COUNT_W;
  localparam integer ST_ARMED_BIT = ST_DEAD_LSB + DEAD_W;
  localparam integer ST_MODERATION_LSB = ST_ARMED_BIT + 1;
  localparam integer ST_MSI_LSB = ST_MODERATION_LSB + CW_REG_DATA_W;
  localparam integer ST_W = ST_MSI_LSB + CW_MSI_DATA_W;

  input wire clk;
  input wire rst_n;

  // Granted operation, read stage
  input wire op_valid;
  input wire op_ntf;
  input wire op_rop;
  input wire op_scan;
  input wire [CW_CTX_W-1:0] op_ctx;
  input wire op_irq;
  input wire [CW_NE_W-1:0] op_entry;
  input wire op_rec;
  input wire [CW_ADDR_W-1:0] op_rec_addr;
  input wire op_write;
  input wire [CW_ROP_INDEX_W-1:0] op_index;
  input wire [CW_REG_DATA_W-1:0] op_wdata;
  input wire [CW_REG_STRB_W-1:0] op_wstrb;

  // Stage occupancy
  output wire ex_valid;
  output wire [CW_CTX_W-1:0] ex_ctx;
  output wire wb_valid;
  output wire [CW_CTX_W-1:0] wb_ctx;
  output wire wb_armed;

  // Entry and MSI requests
  output wire entry_push;
  output wire [CW_CTX_W-1:0] entry_ctx;
  output wire [BASE_W-1:0] entry_addr;
  output wire [CW_NE_W-1:0] entry_data;
  output wire entry_rec;
  output wire msi_push;
  output wire [CW_CTX_W-1:0] msi_ctx;
  output wire [CW_MSI_DATA_W-1:0] msi_data;

  // Events and register answers
  output wire overflow;
  output wire m_rop_valid;
  output wire [CW_REG_DATA_W-1:0] m_rop_rdata;

  // Failed entry and MSI writes
  input wire fail_valid;
  input wire fail_msi;
  input wire fail_force;
  input wire [CW_CTX_W-1:0] fail_ctx;
  output wire [CW_NUM_CTX-1:0] force_msi;

  // Holdoff time base (256 cycles)
  reg [CW_IRQ_UNIT_LOG2-1:0] tick_reg;
  reg [DEAD_W-1:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_reg <= {CW_IRQ_UNIT_LOG2{1'b0}};
      now_reg  <= {DEAD_W{1'b0}};
    end else begin
      tick_reg <= tick_reg + 1'b1;
      if (tick_reg == {CW_IRQ_UNIT_LOG2{1'b1}}) begin
        now_reg <= now_reg + 1'b1;
      end
    end
  end

  // Execute stage registers
  reg ex_ntf_reg;
  reg ex_rop_reg;
  reg ex_scan_reg;
  reg ex_irq_reg;
  reg [CW_NE_PHASE_BIT-1:0] ex_entry_reg;
  reg ex_phase_reg;
  reg ex_rec_reg;
  reg [BASE_W-1:0] ex_rec_addr_reg;
  reg ex_write_reg;
  reg [CW_ROP_INDEX_W-1:0] ex_index_reg;
  reg [CW_REG_DATA_W-1:0] ex_wdata_reg;
  reg [CW_REG_STRB_W-1:0] ex_wstrb_reg;

  // Write-back stage registers
  reg wb_rop_reg;
  reg [CW_REG_DATA_W-1:0] wb_rdata_reg;
  reg wb_drop_reg;

  // Ring state table
  wire [ST_W-1:0] cur_state;
  wire [ST_W-1:0] new_state;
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
      ex_ntf_reg      <= op_ntf;
      ex_rop_reg      <= op_rop;
      ex_scan_reg     <= op_scan;
      ex_irq_reg      <= op_irq;
      ex_entry_reg    <= op_entry[CW_NE_PHASE_BIT-1:0];
      ex_phase_reg    <= op_entry[CW_NE_PHASE_BIT];
      ex_rec_reg      <= op_rec;
      ex_rec_addr_reg <= op_rec_addr[CW_ADDR_W-1:CW_RING_BASE_LSB];
      ex_write_reg    <= op_write;
      ex_index_reg    <= op_index;
      ex_wdata_reg    <= op_wdata;
      ex_wstrb_reg    <= op_wstrb;
    end
  end

  // Write-error flags
  // These flags are kept in registers read by the execute stage rather than in the state
  // word, because a failure arrives outside the pipeline.
  reg [CW_NUM_CTX-1:0] write_err_reg;
  reg [CW_NUM_CTX-1:0] msi_owed_reg;
  reg [CW_NUM_CTX-1:0] force_reg;

  wire cur_write_err = write_err_reg[ex_ctx];
  wire cur_owed = msi_owed_reg[ex_ctx];
  wire cur_force = force_reg[ex_ctx];

  // Split the current state
  wire [BASE_W-1:0] cur_base = cur_state[ST_BASE_LSB+:BASE_W];
  wire [SIZE_W-1:0] cur_size = cur_state[ST_SIZE_LSB+:SIZE_W];
  wire [CW_RING_IDX_W-1:0] cur_write_index = cur_state[ST_WRITE_INDEX_LSB+:CW_RING_IDX_W];
  wire [CW_RING_IDX_W-1:0] cur_read_index = cur_state[ST_READ_INDEX_LSB+:CW_RING_IDX_W];
  wire cur_overflow = cur_state[ST_OVERFLOW_BIT];
  wire [CW_IRQ_COUNT_W-1:0] cur_count = cur_state[ST_COUNT_LSB+:CW_IRQ_COUNT_W];
  wire [DEAD_W-1:0] cur_dead = cur_state[ST_DEAD_LSB+:DEAD_W];
  wire cur_armed = cur_state[ST_ARMED_BIT];
  wire [CW_REG_DATA_W-1:0] cur_moderation = cur_state[ST_MODERATION_LSB+:CW_REG_DATA_W];
  wire [CW_MSI_DATA_W-1:0] cur_msi = cur_state[ST_MSI_LSB+:CW_MSI_DATA_W];

  wire [CW_IRQ_COUNT_W-1:0] threshold = cur_moderation[0+:CW_IRQ_COUNT_W];
  wire [CW_IRQ_HOLDOFF_W-1:0] holdoff = cur_moderation[CW_IRQ_COUNT_W+:CW_IRQ_HOLDOFF_W];

  // Slot address, phase and fullness
  wire [CW_RING_IDX_W-1:0] size_entries = {{(CW_RING_IDX_W - 1) {1'b0}}, 1'b1} << cur_size;
  wire [CW_RING_IDX_W-1:0] slot = cur_write_index & (size_entries - 1'b1);
  wire [CW_RING_IDX_W-1:0] used = cur_write_index - cur_read_index;
  wire full = (used == size_entries);
  wire phase = ((cur_write_index & size_entries) == {CW_RING_IDX_W{1'b0}});
  wire [BASE_W-1:0] slot_addr = cur_base + {{(BASE_W - CW_RING_IDX_W) {1'b0}}, slot};

  // Interrupt count and holdoff
  wire count_max = (cur_count == {CW_IRQ_COUNT_W{1'b1}});
  wire [CW_IRQ_COUNT_W-1:0] count_inc = count_max ? cur_count : cur_count + 1'b1;
  wire count_zero = (cur_count == {CW_IRQ_COUNT_W{1'b0}});
  wire threshold_on = (threshold != {CW_IRQ_COUNT_W{1'b0}});
  wire holdoff_on = (holdoff != {CW_IRQ_HOLDOFF_W{1'b0}});
  wire count_hit = threshold_on && (count_inc >= threshold);
  wire [DEAD_W-1:0] since_dead = now_reg - cur_dead;
  wire expired = !since_dead[DEAD_W-1];
  // The deadline counts whole units from the current one, so a holdoff MSI is due between
  // (holdoff - 1) x 256 + 1 and holdoff x 256 cycles after the first pending entry. The
  // extra bit keeps the expiry test a sign test.
  wire [DEAD_W-1:0] new_dead = now_reg + {1'b0, holdoff};

  // Addressed field view
  reg [CW_REG_DATA_W-1:0] reg_view;

  always @* begin
    case (ex_index_reg)
      CW_ROP_RING_BASE_LO: reg_view = {cur_base[0+:BASE_LO_W], {CW_RING_BASE_LSB{1'b0}}};
      CW_ROP_RING_BASE_HI:
      reg_view = {{(CW_REG_DATA_W - BASE_HI_W) {1'b0}}, cur_base[BASE_LO_W+:BASE_HI_W]};
      CW_ROP_RING_SIZE: reg_view = {{(CW_REG_DATA_W - SIZE_W) {1'b0}}, cur_size};
      CW_ROP_RING_WRITE: reg_view = {{(CW_REG_DATA_W - CW_RING_IDX_W) {1'b0}}, cur_write_index};
      CW_ROP_RING_READ: reg_view = {{(CW_REG_DATA_W - CW_RING_IDX_W) {1'b0}}, cur_read_index};
      CW_ROP_RING_STATUS: reg_view = {{(CW_REG_DATA_W - 2) {1'b0}}, cur_write_err, cur_overflow};
      CW_ROP_IRQ_MOD: reg_view = cur_moderation;
      default: reg_view = cur_msi;
    endcase
  end

  // Merge the written bytes
  wire [CW_REG_DATA_W-1:0] merged =
      byte_merge(reg_view, ex_wdata_reg, ex_wstrb_reg, {CW_REG_DATA_W{1'b1}});
  wire size_high = (merged[CW_RING_LOG_W-1:SIZE_W] != {(CW_RING_LOG_W - SIZE_W) {1'b0}});
  wire [SIZE_W-1:0] size_written = size_high ? CW_RING_MAX_LOG[SIZE_W-1:0] : merged[SIZE_W-1:0];

  // Next state
  reg [BASE_W-1:0] new_base;
  reg [SIZE_W-1:0] new_size;
  reg [CW_RING_IDX_W-1:0] new_write_index;
  reg [CW_RING_IDX_W-1:0] new_read_index;
  reg new_overflow;
  reg [CW_IRQ_COUNT_W-1:0] new_count;
  reg [DEAD_W-1:0] new_dead_state;
  reg new_armed;
  reg [CW_REG_DATA_W-1:0] new_moderation;
  reg [CW_MSI_DATA_W-1:0] new_msi;
  reg do_entry;
  reg do_drop;
  reg do_msi;
  reg clear_write_err;

  always @* begin
    new_base        = cur_base;
    new_size        = cur_size;
    new_write_index = cur_write_index;
    new_read_index  = cur_read_index;
    new_overflow    = cur_overflow;
    new_count       = cur_count;
    new_dead_state  = cur_dead;
    new_armed       = cur_armed;
    new_moderation  = cur_moderation;
    new_msi         = cur_msi;
    do_entry        = 1'b0;
    do_drop         = 1'b0;
    do_msi          = 1'b0;
    clear_write_err = 1'b0;

    // Write or drop the entry, then count it
    // A receive record goes to its slot in the receive ring, so the notification ring's
    // fullness and write index do not apply to it.
    if (ex_ntf_reg) begin
      if (full && !ex_rec_reg) begin
        do_drop = 1'b1;
        new_overflow = 1'b1;
      end else begin
        do_entry = 1'b1;
        if (!ex_rec_reg) begin
          new_write_index = cur_write_index + 1'b1;
        end
        if (ex_irq_reg) begin
          if (count_hit) begin
            do_msi    = 1'b1;
            new_count = {CW_IRQ_COUNT_W{1'b0}};
            new_armed = 1'b0;
          end else begin
            new_count = count_inc;
            if (count_zero && holdoff_on) begin
              new_armed      = 1'b1;
              new_dead_state = new_dead;
            end
          end
        end
      end
    end

    // Check the holdoff
    // A notification to an armed context does the scanner's job as it passes, which keeps busy
    // contexts from waiting for a scanner slot. A holdoff cleared while armed disarms the
    // context at the next scanner visit.
    if ((ex_ntf_reg || ex_scan_reg) && cur_armed && !do_msi) begin
      if (holdoff_on && !count_zero && expired) begin
        do_msi    = 1'b1;
        new_count = {CW_IRQ_COUNT_W{1'b0}};
        new_armed = 1'b0;
      end else if (ex_scan_reg && (!holdoff_on || count_zero)) begin
        new_armed = 1'b0;
      end
    end

    // Send an owed MSI
    // A failed entry owes one at the next visit or notification of its context. A failed MSI
    // owes one at the next entry written.
    if (((ex_ntf_reg || ex_scan_reg) && cur_force) || (do_entry && cur_owed)) begin
      do_msi    = 1'b1;
      new_count = {CW_IRQ_COUNT_W{1'b0}};
      new_armed = 1'b0;
    end

    // Register write
    if (ex_rop_reg && ex_write_reg) begin
      case (ex_index_reg)
        CW_ROP_RING_BASE_LO: new_base[0+:BASE_LO_W] = merged[CW_REG_DATA_W-1:CW_RING_BASE_LSB];
        CW_ROP_RING_BASE_HI: new_base[BASE_LO_W+:BASE_HI_W] = merged[0+:BASE_HI_W];
        CW_ROP_RING_SIZE: new_size = size_written;
        CW_ROP_RING_READ: new_read_index = merged[0+:CW_RING_IDX_W];
        CW_ROP_RING_STATUS: begin
          if (ex_wstrb_reg[0] && ex_wdata_reg[0]) begin
            new_overflow = 1'b0;
          end
          if (ex_wstrb_reg[0] && ex_wdata_reg[1]) begin
            clear_write_err = 1'b1;
          end
        end
        CW_ROP_IRQ_MOD: new_moderation = merged;
        CW_ROP_MSI_DATA: new_msi = merged;
        default: new_overflow = cur_overflow;
      endcase
    end
  end

  assign new_state = {
    new_msi,
    new_moderation,
    new_armed,
    new_dead_state,
    new_count,
    new_overflow,
    new_read_index,
    new_write_index,
    new_size,
    new_base
  };

  assign entry_push = ex_valid && do_entry;
  assign entry_ctx  = ex_ctx;
  assign entry_addr = ex_rec_reg ? ex_rec_addr_reg : slot_addr;
  assign entry_data = {ex_rec_reg ? ex_phase_reg : phase, ex_entry_reg};
  assign entry_rec  = ex_rec_reg;
  assign msi_push   = ex_valid && do_msi;
  assign msi_ctx    = ex_ctx;
  assign msi_data   = cur_msi;

  // The 16-byte offset of a record address is zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rec_addr = &{1'b0, op_rec_addr[0+:CW_RING_BASE_LSB]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Write-back stage
  always @(posedge clk) begin
    if (!rst_n) begin
      wb_rop_reg  <= 1'b0;
      wb_drop_reg <= 1'b0;
    end else begin
      wb_rop_reg  <= ex_valid && ex_rop_reg;
      wb_drop_reg <= ex_valid && do_drop;
    end
  end

  always @(posedge clk) begin
    if (ex_valid) begin
      wb_rdata_reg <= (ex_rop_reg && !ex_write_reg) ? reg_view : {CW_REG_DATA_W{1'b0}};
    end
  end

  // Update the write-error flags
  // A failure reported in the cycle of a clear or of an MSI decision wins, so a report is
  // never lost to an operation that read the flags before it.
  wire msi_now = ex_valid && do_msi;
  wire err_clear_now = ex_valid && ex_rop_reg && ex_write_reg && clear_write_err;
  integer ctx_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_err_reg <= {CW_NUM_CTX{1'b0}};
      msi_owed_reg  <= {CW_NUM_CTX{1'b0}};
      force_reg     <= {CW_NUM_CTX{1'b0}};
    end else begin
      for (ctx_index = 0; ctx_index < CW_NUM_CTX; ctx_index = ctx_index + 1) begin
        if (fail_valid && (fail_ctx == ctx_index[CW_CTX_W-1:0])) begin
          write_err_reg[ctx_index] <= 1'b1;
        end else if (err_clear_now && (ex_ctx == ctx_index[CW_CTX_W-1:0])) begin
          write_err_reg[ctx_index] <= 1'b0;
        end

        if (fail_valid && fail_msi && (fail_ctx == ctx_index[CW_CTX_W-1:0])) begin
          msi_owed_reg[ctx_index] <= 1'b1;
        end else if (msi_now && (ex_ctx == ctx_index[CW_CTX_W-1:0])) begin
          msi_owed_reg[ctx_index] <= 1'b0;
        end

        if (fail_valid && fail_force && (fail_ctx == ctx_index[CW_CTX_W-1:0])) begin
          force_reg[ctx_index] <= 1'b1;
        end else if (msi_now && (ex_ctx == ctx_index[CW_CTX_W-1:0])) begin
          force_reg[ctx_index] <= 1'b0;
        end
      end
    end
  end

  assign force_msi   = force_reg;
  assign wb_armed    = wb_state[ST_ARMED_BIT];

  assign overflow    = wb_drop_reg && rst_n;
  assign m_rop_valid = wb_rop_reg && rst_n;
  assign m_rop_rdata = wb_rdata_reg;

endmodule
