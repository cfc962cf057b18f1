// Network credit return proof harness

module cw_net_credit_ret_fv (
    clk,
    rst_n,
    req_read_free,
    req_drop_free,
    rsp_read_free,
    rsp_drop_free
);

  `include "cw_rma_defs.vh"

  localparam integer REQ_FLITS = 4;
  localparam integer RSP_FLITS = 2;
  localparam integer OWED_W = 4;

  input wire clk;
  input wire rst_n;
  input wire req_read_free;
  input wire req_drop_free;
  input wire rsp_read_free;
  input wire rsp_drop_free;

  wire m_credit_valid;
  wire m_credit_vc;

  cw_net_credit_ret #(
      .REQ_FLITS(REQ_FLITS),
      .RSP_FLITS(RSP_FLITS)
  ) u_credit_ret (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_read_free (req_read_free),
      .req_drop_free (req_drop_free),
      .rsp_read_free (rsp_read_free),
      .rsp_drop_free (rsp_drop_free),
      .m_credit_valid(m_credit_valid),
      .m_credit_vc   (m_credit_vc)
  );

  // Start in reset
  reg start_reg = 1'b1;

  always @(posedge clk) begin
    start_reg <= 1'b0;
  end

  always @* begin
    if (start_reg) begin
      assume (!rst_n);
    end
  end

  // Count the flits freed and not yet paid back
  reg  [OWED_W-1:0] req_owed_reg;
  reg  [OWED_W-1:0] rsp_owed_reg;

  wire [OWED_W-1:0] req_owed_next = req_owed_reg + {3'd0, req_read_free} + {3'd0, req_drop_free};
  wire [OWED_W-1:0] rsp_owed_next = rsp_owed_reg + {3'd0, rsp_read_free} + {3'd0, rsp_drop_free};

  always @(posedge clk) begin
    if (!rst_n) begin
      req_owed_reg <= {OWED_W{1'b0}};
      rsp_owed_reg <= {OWED_W{1'b0}};
    end else begin
      req_owed_reg <= req_owed_next - {3'd0, m_credit_valid && !m_credit_vc};
      rsp_owed_reg <= rsp_owed_next - {3'd0, m_credit_valid && m_credit_vc};
    end
  end

  // Free no more flits than the partner can have sent
  always @* begin
    if (rst_n) begin
      assume (req_owed_next <= REQ_FLITS[OWED_W-1:0]);
      assume (rsp_owed_next <= RSP_FLITS[OWED_W-1:0]);
    end
  end

endmodule
