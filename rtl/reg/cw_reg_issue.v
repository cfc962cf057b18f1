// Register access issue and ring operations

module cw_reg_issue (
    clk,
    rst_n,
    axi_wr_req,
    axi_wr_ring,
    axi_rd_req,
    axi_rd_ring,
    mw_req,
    mw_ring,
    mr_req,
    mr_ring,
    axi_wr_rcv,
    axi_rd_rcv,
    mw_rcv,
    mr_rcv,
    axi_wr_issue,
    axi_rd_issue,
    mw_issue,
    mr_issue,
    wr_local,
    axi_wr_answer,
    axi_rd_answer,
    mw_answer,
    mr_answer,
    axi_wr_rop,
    axi_rd_rop,
    mw_rop,
    mr_rop,
    rop_rcv,
    wr_addr,
    wr_data,
    wr_strb,
    rd_addr,
    m_rop_valid,
    m_rop_ready,
    m_rop_write,
    m_rop_ctx,
    m_rop_index,
    m_rop_wdata,
    m_rop_wstrb,
    s_rop_valid,
    m_rcvop_valid,
    m_rcvop_ready,
    m_rcvop_write,
    m_rcvop_ctx,
    m_rcvop_index,
    m_rcvop_wdata,
    m_rcvop_wstrb,
    s_rcvop_valid
);

  `include "cw_rma_defs.vh"

  localparam integer SOURCES = 3;
  localparam integer SRC_AXI = 0;
  localparam integer SRC_MGMT_WRITE = 1;
  localparam integer SRC_MGMT_READ = 2;
  localparam integer OWNER_W = 2;
  localparam [OWNER_W-1:0] OWN_AXI_WR = 2'd0;
  localparam [OWNER_W-1:0] OWN_AXI_RD = 2'd1;
  localparam [OWNER_W-1:0] OWN_MGMT_WRITE = 2'd2;
  localparam [OWNER_W-1:0] OWN_MGMT_READ = 2'd3;
  localparam integer CTX_LSB = 6;
  localparam integer WORD_LSB = $clog2(CW_REG_STRB_W);
  localparam integer WORD_W = CTX_LSB - WORD_LSB;
  localparam [WORD_W-1:0] RCV_FIRST_WORD = 4'd9;

  input wire clk;
  input wire rst_n;

  // Pending accesses and ring flags
  input wire axi_wr_req;
  input wire axi_wr_ring;
  input wire axi_rd_req;
  input wire axi_rd_ring;
  input wire mw_req;
  input wire mw_ring;
  input wire mr_req;
  input wire mr_ring;

  // Ring accesses that go to the receive unit
  input wire axi_wr_rcv;
  input wire axi_rd_rcv;
  input wire mw_rcv;
  input wire mr_rcv;

  // Issue and answer strobes
  output wire axi_wr_issue;
  output wire axi_rd_issue;
  output wire mw_issue;
  output wire mr_issue;
  output wire wr_local;
  output wire axi_wr_answer;
  output wire axi_rd_answer;
  output wire mw_answer;
  output wire mr_answer;

  // Answers that come from the engine
  output wire axi_wr_rop;
  output wire axi_rd_rop;
  output wire mw_rop;
  output wire mr_rop;
  output wire rop_rcv;

  // Selected write and read accesses
  input wire [CW_REG_ADDR_W-1:0] wr_addr;
  input wire [CW_REG_DATA_W-1:0] wr_data;
  input wire [CW_REG_STRB_W-1:0] wr_strb;
  input wire [CW_REG_ADDR_W-1:0] rd_addr;

  // Ring register operations
  output wire m_rop_valid;
  input wire m_rop_ready;
  output wire m_rop_write;
  output wire [CW_CTX_W-1:0] m_rop_ctx;
  output wire [CW_ROP_INDEX_W-1:0] m_rop_index;
  output wire [CW_REG_DATA_W-1:0] m_rop_wdata;
  output wire [CW_REG_STRB_W-1:0] m_rop_wstrb;
  input wire s_rop_valid;

  // Receive-ring register operations
  output wire m_rcvop_valid;
  input wire m_rcvop_ready;
  output wire m_rcvop_write;
  output wire [CW_CTX_W-1:0] m_rcvop_ctx;
  output wire [CW_RCVOP_INDEX_W-1:0] m_rcvop_index;
  output wire [CW_REG_DATA_W-1:0] m_rcvop_wdata;
  output wire [CW_REG_STRB_W-1:0] m_rcvop_wstrb;
  input wire s_rcvop_valid;

  reg                         busy_reg;
  reg  [         OWNER_W-1:0] owner_reg;
  reg                         rop_valid_reg;
  reg                         rop_rcv_reg;
  reg                         rop_write_reg;
  reg  [        CW_CTX_W-1:0] rop_ctx_reg;
  reg  [  CW_ROP_INDEX_W-1:0] rop_index_reg;
  reg  [CW_RCVOP_INDEX_W-1:0] rcvop_index_reg;
  reg  [   CW_REG_DATA_W-1:0] rop_wdata_reg;
  reg  [   CW_REG_STRB_W-1:0] rop_wstrb_reg;

  // Issue local accesses to global registers at once
  // A management access waits for a cycle in which the slave issues nothing, so the two sides
  // never share the register bus. The slave issues on each channel at most once in three cycles,
  // so the wait is at most two cycles.
  wire                        axi_wr_local = axi_wr_req && !axi_wr_ring;
  wire                        axi_rd_local = axi_rd_req && !axi_rd_ring;
  wire                        axi_local = axi_wr_local || axi_rd_local;

  // Arbitrate ring accesses and management accesses
  wire [         SOURCES-1:0] request;
  wire [         SOURCES-1:0] grant;

  assign request[SRC_AXI] = !busy_reg && ((axi_wr_req && axi_wr_ring) ||
                                          (axi_rd_req && axi_rd_ring));
  assign request[SRC_MGMT_WRITE] = !axi_local && mw_req && (!busy_reg || !mw_ring);
  assign request[SRC_MGMT_READ] = !axi_local && mr_req && (!busy_reg || !mr_ring);

  cw_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (request),
      .advance(1'b1),
      .grant  (grant)
  );

  // The slave's ring write goes first when both of its accesses need the engine.
  wire both_ring = axi_wr_req && axi_wr_ring && axi_rd_ring;

  assign axi_wr_issue = axi_wr_local || (grant[SRC_AXI] && axi_wr_req);
  assign axi_rd_issue = axi_rd_local || (grant[SRC_AXI] && axi_rd_req && !both_ring);
  assign mw_issue = grant[SRC_MGMT_WRITE];
  assign mr_issue = grant[SRC_MGMT_READ];

  wire wr_ring = (axi_wr_issue && axi_wr_ring) || (mw_issue && mw_ring);
  wire rd_ring = (axi_rd_issue && axi_rd_ring) || (mr_issue && mr_ring);
  wire rop_start = wr_ring || rd_ring;
  wire wr_rcv = (axi_wr_issue && axi_wr_rcv) || (mw_issue && mw_rcv);
  wire rd_rcv = (axi_rd_issue && axi_rd_rcv) || (mr_issue && mr_rcv);
  wire start_rcv = wr_ring ? wr_rcv : rd_rcv;

  assign wr_local = (axi_wr_issue || mw_issue) && !wr_ring;

  // Route the engine's answer
  // It can meet a direct answer on another port.
  wire engine_answer = rop_rcv_reg ? s_rcvop_valid : s_rop_valid;
  wire engine_ready = rop_rcv_reg ? m_rcvop_ready : m_rop_ready;
  wire ring_answer = busy_reg && !rop_valid_reg && engine_answer;

  assign axi_wr_rop = ring_answer && (owner_reg == OWN_AXI_WR);
  assign axi_rd_rop = ring_answer && (owner_reg == OWN_AXI_RD);
  assign mw_rop = ring_answer && (owner_reg == OWN_MGMT_WRITE);
  assign mr_rop = ring_answer && (owner_reg == OWN_MGMT_READ);
  assign axi_wr_answer = axi_wr_local || axi_wr_rop;
  assign axi_rd_answer = axi_rd_local || axi_rd_rop;
  assign mw_answer = (mw_issue && !mw_ring) || mw_rop;
  assign mr_answer = (mr_issue && !mr_ring) || mr_rop;

  // Pick the new owner
  reg [OWNER_W-1:0] owner_next;
  always @* begin
    if (axi_wr_issue && axi_wr_ring) begin
      owner_next = OWN_AXI_WR;
    end else if (axi_rd_issue && axi_rd_ring) begin
      owner_next = OWN_AXI_RD;
    end else if (mw_issue) begin
      owner_next = OWN_MGMT_WRITE;
    end else begin
      owner_next = OWN_MGMT_READ;
    end
  end

  // The index is the word offset less that of the engine's first register, which cannot go
  // below zero for an engine register.
  wire [CW_REG_ADDR_W-1:0] rop_addr = wr_ring ? wr_addr : rd_addr;
  wire [WORD_W-1:0] rop_word = rop_addr[WORD_LSB+:WORD_W] - 1'b1;
  wire [WORD_W-1:0] rcvop_word = rop_addr[WORD_LSB+:WORD_W] - RCV_FIRST_WORD;

  // Operation state
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= 1'b0;
      owner_reg     <= OWN_AXI_WR;
      rop_valid_reg <= 1'b0;
      rop_rcv_reg   <= 1'b0;
    end else begin
      if (rop_start) begin
        busy_reg    <= 1'b1;
        owner_reg   <= owner_next;
        rop_rcv_reg <= start_rcv;
      end else if (ring_answer) begin
        busy_reg <= 1'b0;
      end
      if (rop_start) begin
        rop_valid_reg <= 1'b1;
      end else if (engine_ready) begin
        rop_valid_reg <= 1'b0;
      end
    end
  end

  // Operation payload
  always @(posedge clk) begin
    if (rop_start) begin
      rop_write_reg <= wr_ring;
      rop_ctx_reg <= rop_addr[CTX_LSB+:CW_CTX_W];
      rop_index_reg <= rop_word[CW_ROP_INDEX_W-1:0];
      rcvop_index_reg <= rcvop_word[CW_RCVOP_INDEX_W-1:0];
      rop_wdata_reg <= wr_ring ? wr_data : {CW_REG_DATA_W{1'b0}};
      rop_wstrb_reg <= wr_ring ? wr_strb : {CW_REG_STRB_W{1'b0}};
    end
  end

  assign m_rop_valid = rop_valid_reg && !rop_rcv_reg;
  assign m_rop_write = rop_write_reg;
  assign m_rop_ctx = rop_ctx_reg;
  assign m_rop_index = rop_index_reg;
  assign m_rop_wdata = rop_wdata_reg;
  assign m_rop_wstrb = rop_wstrb_reg;

  assign m_rcvop_valid = rop_valid_reg && rop_rcv_reg;
  assign m_rcvop_write = rop_write_reg;
  assign m_rcvop_ctx = rop_ctx_reg;
  assign m_rcvop_index = rcvop_index_reg;
  assign m_rcvop_wdata = rop_wdata_reg;
  assign m_rcvop_wstrb = rop_wstrb_reg;

  assign rop_rcv = rop_rcv_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, rop_word[WORD_W-1], rcvop_word[WORD_W-1],
                     rop_addr[CW_REG_ADDR_W-1:CTX_LSB+CW_CTX_W],
                     rop_addr[WORD_LSB-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
