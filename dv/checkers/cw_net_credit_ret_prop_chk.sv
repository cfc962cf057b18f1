// Network ingress credit return properties

module cw_net_credit_ret_prop_chk #(
    parameter integer REQ_FLITS = 64,
    parameter integer RSP_FLITS = 16
) (
    clk,
    rst_n,
    req_read_free,
    req_drop_free,
    rsp_read_free,
    rsp_drop_free,
    m_credit_valid,
    m_credit_vc
);

  `include "cw_rma_defs.vh"

  localparam integer OWED_W = $clog2(REQ_FLITS + RSP_FLITS + 1) + 1;
  localparam integer WAIT_W = 2;

  input wire clk;
  input wire rst_n;
  input wire req_read_free;
  input wire req_drop_free;
  input wire rsp_read_free;
  input wire rsp_drop_free;
  input wire m_credit_valid;
  input wire m_credit_vc;

  // Count the credits owed for freed flits on each VC
  reg [OWED_W-1:0] req_owed_reg;
  reg [OWED_W-1:0] rsp_owed_reg;
  reg [WAIT_W-1:0] req_wait_reg;
  reg [WAIT_W-1:0] rsp_wait_reg;

  wire req_back = m_credit_valid && (m_credit_vc == CW_VC_REQ);
  wire rsp_back = m_credit_valid && (m_credit_vc == CW_VC_RSP);
  wire req_owing = (req_owed_reg != {OWED_W{1'b0}});
  wire rsp_owing = (rsp_owed_reg != {OWED_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      req_owed_reg <= {OWED_W{1'b0}};
      rsp_owed_reg <= {OWED_W{1'b0}};
      req_wait_reg <= {WAIT_W{1'b0}};
      rsp_wait_reg <= {WAIT_W{1'b0}};
    end else begin
      req_owed_reg <= req_owed_reg + {{(OWED_W - 1) {1'b0}}, req_read_free} +
          {{(OWED_W - 1) {1'b0}}, req_drop_free} - {{(OWED_W - 1) {1'b0}}, req_back};
      rsp_owed_reg <= rsp_owed_reg + {{(OWED_W - 1) {1'b0}}, rsp_read_free} +
          {{(OWED_W - 1) {1'b0}}, rsp_drop_free} - {{(OWED_W - 1) {1'b0}}, rsp_back};
      if (req_owing && !req_back && (req_wait_reg != {WAIT_W{1'b1}})) begin
        req_wait_reg <= req_wait_reg + 1'b1;
      end else if (!req_owing || req_back) begin
        req_wait_reg <= {WAIT_W{1'b0}};
      end
      if (rsp_owing && !rsp_back && (rsp_wait_reg != {WAIT_W{1'b1}})) begin
        rsp_wait_reg <= rsp_wait_reg + 1'b1;
      end else if (!rsp_owing || rsp_back) begin
        rsp_wait_reg <= {WAIT_W{1'b0}};
      end
    end
  end

`ifdef FORMAL
  // Check that every credit pays for a freed flit
  net_credit_extra :
  assert property (@(posedge clk) !rst_n || !((req_back && !req_owing) || (rsp_back && !rsp_owing)));

  // Check that owed credits leave one per cycle and neither VC waits behind the other
  net_credit_return :
  assert property (@(posedge clk) !rst_n || !(req_owing || rsp_owing) || m_credit_valid);
  net_credit_turn :
  assert property (@(posedge clk) !rst_n || ((req_wait_reg < 2'd2) && (rsp_wait_reg < 2'd2)));
`else
  // Check that every credit pays for a freed flit
  net_credit_extra :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_credit_valid |-> (m_credit_vc == CW_VC_REQ) ? req_owing : rsp_owing);

  // Check that owed credits leave one per cycle and neither VC waits behind the other
  net_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n) req_owing || rsp_owing |-> m_credit_valid);
  net_credit_turn :
  assert property (@(posedge clk) disable iff (!rst_n) req_wait_reg < 2'd2 && rsp_wait_reg < 2'd2);
`endif

endmodule

bind cw_net_credit_ret cw_net_credit_ret_prop_chk #(
    .REQ_FLITS(REQ_FLITS),
    .RSP_FLITS(RSP_FLITS)
) u_cw_net_credit_ret_prop_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_read_free (req_read_free),
    .req_drop_free (req_drop_free),
    .rsp_read_free (rsp_read_free),
    .rsp_drop_free (rsp_drop_free),
    .m_credit_valid(m_credit_valid),
    .m_credit_vc   (m_credit_vc)
);
