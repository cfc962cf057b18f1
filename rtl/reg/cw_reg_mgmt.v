// Management register ports

module cw_reg_mgmt (
    clk,
    rst_n,
    s_mw_valid,
    s_mw_ready,
    s_mw_addr,
    s_mw_data,
    s_mw_strb,
    m_mw_done,
    m_mw_err,
    s_mr_valid,
    s_mr_ready,
    s_mr_addr,
    m_mr_valid,
    m_mr_data,
    m_mr_err,
    wr_req,
    wr_addr,
    wr_data,
    wr_strb,
    wr_issue,
    wr_answer,
    wr_error,
    rd_req,
    rd_addr,
    rd_issue,
    rd_answer,
    rd_data,
    rd_error
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // Remote writes from the completer
  input wire s_mw_valid;
  output wire s_mw_ready;
  input wire [CW_REG_ADDR_W-1:0] s_mw_addr;
  input wire [CW_REG_DATA_W-1:0] s_mw_data;
  input wire [CW_REG_STRB_W-1:0] s_mw_strb;
  output wire m_mw_done;
  output wire m_mw_err;

  // Remote reads from the responder
  input wire s_mr_valid;
  output wire s_mr_ready;
  input wire [CW_REG_ADDR_W-1:0] s_mr_addr;
  output wire m_mr_valid;
  output wire [CW_REG_DATA_W-1:0] m_mr_data;
  output wire m_mr_err;

  // Write access
  output wire wr_req;
  output wire [CW_REG_ADDR_W-1:0] wr_addr;
  output wire [CW_REG_DATA_W-1:0] wr_data;
  output wire [CW_REG_STRB_W-1:0] wr_strb;
  input wire wr_issue;
  input wire wr_answer;
  input wire wr_error;

  // Read access
  output wire rd_req;
  output wire [CW_REG_ADDR_W-1:0] rd_addr;
  input wire rd_issue;
  input wire rd_answer;
  input wire [CW_REG_DATA_W-1:0] rd_data;
  input wire rd_error;

  // Holding registers, one per kind
  reg                      mw_full_reg;
  reg                      mw_full_next;
  reg                      mw_ready_reg;
  reg                      mw_wait_reg;
  reg  [CW_REG_ADDR_W-1:0] mw_addr_reg;
  reg  [CW_REG_DATA_W-1:0] mw_data_reg;
  reg  [CW_REG_STRB_W-1:0] mw_strb_reg;
  reg                      mw_done_reg;
  reg                      mw_err_reg;

  reg                      mr_full_reg;
  reg                      mr_full_next;
  reg                      mr_ready_reg;
  reg                      mr_wait_reg;
  reg  [CW_REG_ADDR_W-1:0] mr_addr_reg;
  reg                      mr_valid_reg;
  reg  [CW_REG_DATA_W-1:0] mr_data_reg;
  reg                      mr_err_reg;

  wire                     mw_hs = s_mw_valid && mw_ready_reg;
  wire                     mr_hs = s_mr_valid && mr_ready_reg;

  assign s_mw_ready = mw_ready_reg;
  assign m_mw_done = mw_done_reg;
  assign m_mw_err = mw_err_reg;
  assign s_mr_ready = mr_ready_reg;
  assign m_mr_valid = mr_valid_reg;
  assign m_mr_data = mr_data_reg;
  assign m_mr_err = mr_err_reg;

  assign wr_req = mw_full_reg && !mw_wait_reg;
  assign wr_addr = mw_addr_reg;
  assign wr_data = mw_data_reg;
  assign wr_strb = mw_strb_reg;
  assign rd_req = mr_full_reg && !mr_wait_reg;
  assign rd_addr = mr_addr_reg;

  // Next holding state
  always @* begin
    mw_full_next = mw_full_reg;
    if (mw_hs) begin
      mw_full_next = 1'b1;
    end else if (wr_answer) begin
      mw_full_next = 1'b0;
    end
    mr_full_next = mr_full_reg;
    if (mr_hs) begin
      mr_full_next = 1'b1;
    end else if (rd_answer) begin
      mr_full_next = 1'b0;
    end
  end

  // Handshake state and answer pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      mw_full_reg  <= 1'b0;
      mw_ready_reg <= 1'b0;
      mw_wait_reg  <= 1'b0;
      mw_done_reg  <= 1'b0;
      mw_err_reg   <= 1'b0;
      mr_full_reg  <= 1'b0;
      mr_ready_reg <= 1'b0;
      mr_wait_reg  <= 1'b0;
      mr_valid_reg <= 1'b0;
      mr_err_reg   <= 1'b0;
    end else begin
      mw_full_reg  <= mw_full_next;
      mw_ready_reg <= !mw_full_next;
      mw_wait_reg  <= (mw_wait_reg || wr_issue) && !wr_answer;
      mw_done_reg  <= wr_answer;
      mw_err_reg   <= wr_answer && wr_error;
      mr_full_reg  <= mr_full_next;
      mr_ready_reg <= !mr_full_next;
      mr_wait_reg  <= (mr_wait_reg || rd_issue) && !rd_answer;
      mr_valid_reg <= rd_answer;
      mr_err_reg   <= rd_answer && rd_error;
    end
  end

  // Capture the accesses
  always @(posedge clk) begin
    if (mw_hs) begin
      mw_addr_reg <= s_mw_addr;
      mw_data_reg <= s_mw_data;
      mw_strb_reg <= s_mw_strb;
    end
    if (mr_hs) begin
      mr_addr_reg <= s_mr_addr;
    end
  end

  // Hold the last read data
  always @(posedge clk) begin
    if (!rst_n) begin
      mr_data_reg <= {CW_REG_DATA_W{1'b0}};
    end else if (rd_answer) begin
      mr_data_reg <= rd_error ? {CW_REG_DATA_W{1'b0}} : rd_data;
    end
  end

endmodule
