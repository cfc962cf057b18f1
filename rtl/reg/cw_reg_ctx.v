// Context control flags

module cw_reg_ctx (
    clk,
    rst_n,
    wr_en,
    wr_ctx,
    wr_data,
    wr_strb,
    rd_ctx,
    rd_ctrl,
    td_start,
    td_start_ctx,
    td_finish,
    td_finish_ctx,
    ctx_enable,
    ctx_priv,
    ctx_teardown,
    ctx_incarnation
);

  `include "cw_rma_defs.vh"

  localparam integer ENABLE_BIT = 0;
  localparam integer PRIV_BIT = 1;
  localparam integer INC_LSB = 8;
  localparam integer TEARDOWN_BIT = 16;
  localparam integer CTRL_STRB_W = 2;

  input wire clk;
  input wire rst_n;

  // CTX_CTRL write and read
  input wire wr_en;
  input wire [CW_CTX_W-1:0] wr_ctx;
  input wire [CW_REG_DATA_W-1:0] wr_data;
  input wire [CTRL_STRB_W-1:0] wr_strb;
  input wire [CW_CTX_W-1:0] rd_ctx;
  output reg [CW_REG_DATA_W-1:0] rd_ctrl;

  // Teardown of one context
  input wire td_start;
  input wire [CW_CTX_W-1:0] td_start_ctx;
  input wire td_finish;
  input wire [CW_CTX_W-1:0] td_finish_ctx;

  // Flags to the units
  output wire [CW_NUM_CTX-1:0] ctx_enable;
  output wire [CW_NUM_CTX-1:0] ctx_priv;
  output wire [CW_NUM_CTX-1:0] ctx_teardown;
  output wire [CW_NUM_CTX*CW_INC_W-1:0] ctx_incarnation;

  reg [CW_NUM_CTX-1:0] enable_reg;
  reg [CW_NUM_CTX-1:0] priv_reg;
  reg [CW_NUM_CTX-1:0] teardown_reg;
  reg [CW_NUM_CTX*CW_INC_W-1:0] incarnation_reg;

  assign ctx_enable = enable_reg;
  assign ctx_priv = priv_reg;
  assign ctx_teardown = teardown_reg;
  assign ctx_incarnation = incarnation_reg;

  // Read one context
  always @* begin
    rd_ctrl = {CW_REG_DATA_W{1'b0}};
    rd_ctrl[ENABLE_BIT] = enable_reg[rd_ctx];
    rd_ctrl[PRIV_BIT] = priv_reg[rd_ctx];
    rd_ctrl[INC_LSB+:CW_INC_W] = incarnation_reg[rd_ctx*CW_INC_W+:CW_INC_W];
    rd_ctrl[TEARDOWN_BIT] = teardown_reg[rd_ctx];
  end

  // Write the addressed context (byte lanes 0 and 1)
  integer c;
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg      <= {CW_NUM_CTX{1'b0}};
      priv_reg        <= {CW_NUM_CTX{1'b0}};
      incarnation_reg <= {(CW_NUM_CTX * CW_INC_W) {1'b0}};
    end else if (wr_en) begin
      for (c = 0; c < CW_NUM_CTX; c = c + 1) begin
        if (wr_ctx == c[CW_CTX_W-1:0]) begin
          if (wr_strb[0]) begin
            enable_reg[c] <= wr_data[ENABLE_BIT];
            priv_reg[c]   <= wr_data[PRIV_BIT];
          end
          if (wr_strb[1]) begin
            incarnation_reg[c*CW_INC_W+:CW_INC_W] <= wr_data[INC_LSB+:CW_INC_W];
          end
        end
      end
    end

    // Disable the context when its teardown ends, ahead of a write in the same cycle
    if (rst_n && td_finish) begin
      enable_reg[td_finish_ctx] <= 1'b0;
    end
  end

  // Teardown flags
  always @(posedge clk) begin
    if (!rst_n) begin
      teardown_reg <= {CW_NUM_CTX{1'b0}};
    end else if (td_start) begin
      teardown_reg[td_start_ctx] <= 1'b1;
    end else if (td_finish) begin
      teardown_reg[td_finish_ctx] <= 1'b0;
    end
  end

endmodule
