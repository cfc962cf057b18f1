// Context control flags

module cw_reg_ctx (
    input wire clk,
    input wire rst_n,

    // CTX_CTRL write and read
    input  wire        wr_en,
    input  wire [ 7:0] wr_ctx,
    input  wire [31:0] wr_data,
    input  wire [ 1:0] wr_strb,
    input  wire [ 7:0] rd_ctx,
    output wire [31:0] rd_ctrl,

    // Flags to the units
    output wire [ 255:0] ctx_enable,
    output wire [ 255:0] ctx_priv,
    output wire [2047:0] ctx_incarnation
);

  `include "cw_rma_defs.vh"

  localparam integer ENABLE_BIT = 0;
  localparam integer PRIV_BIT = 1;
  localparam integer INC_LSB = 8;

  reg [CW_NUM_CTX-1:0] enable_reg;
  reg [CW_NUM_CTX-1:0] priv_reg;
  reg [CW_NUM_CTX*CW_INC_W-1:0] incarnation_reg;

  assign ctx_enable = enable_reg;
  assign ctx_priv = priv_reg;
  assign ctx_incarnation = incarnation_reg;

  // Read one context, teardown bit reads zero
  assign rd_ctrl = {
    16'h0, incarnation_reg[rd_ctx*CW_INC_W+:CW_INC_W], 6'h0, priv_reg[rd_ctx], enable_reg[rd_ctx]
  };

  // Write the addressed context, byte lanes 0 and 1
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
  end

endmodule
