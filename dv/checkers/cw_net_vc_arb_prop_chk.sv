// Network egress credit properties

module cw_net_vc_arb_prop_chk #(
    parameter integer PARTNER_REQ_FLITS = 64,
    parameter integer PARTNER_RSP_FLITS = 16,
    parameter integer CREDIT_W = 7
) (
    clk,
    rst_n,
    s_credit_valid,
    s_credit_vc,
    m_net_valid,
    m_net_vc
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire s_credit_valid;
  input wire s_credit_vc;
  input wire m_net_valid;
  input wire m_net_vc;

  // Count the flits held by the partner on each VC
  reg second_beat_reg;
  reg [CREDIT_W-1:0] req_held_reg;
  reg [CREDIT_W-1:0] rsp_held_reg;

  wire flit_start = m_net_valid && !second_beat_reg;
  wire req_start = flit_start && (m_net_vc == CW_VC_REQ);
  wire rsp_start = flit_start && (m_net_vc == CW_VC_RSP);
  wire req_back = s_credit_valid && (s_credit_vc == CW_VC_REQ);
  wire rsp_back = s_credit_valid && (s_credit_vc == CW_VC_RSP);

  always @(posedge clk) begin
    if (!rst_n) begin
      second_beat_reg <= 1'b0;
      req_held_reg    <= {CREDIT_W{1'b0}};
      rsp_held_reg    <= {CREDIT_W{1'b0}};
    end else begin
      if (m_net_valid) begin
        second_beat_reg <= !second_beat_reg;
      end
      req_held_reg <= req_held_reg + {{(CREDIT_W - 1) {1'b0}}, req_start} -
          {{(CREDIT_W - 1) {1'b0}}, req_back};
      rsp_held_reg <= rsp_held_reg + {{(CREDIT_W - 1) {1'b0}}, rsp_start} -
          {{(CREDIT_W - 1) {1'b0}}, rsp_back};
    end
  end

`ifdef FORMAL
  // Check the partner's buffer against the flits sent
  net_credit_bound :
  assert property (@(posedge clk) !rst_n ||
                   ((req_held_reg <= PARTNER_REQ_FLITS[CREDIT_W-1:0]) &&
                    (rsp_held_reg <= PARTNER_RSP_FLITS[CREDIT_W-1:0])));
  net_flit_credit :
  assert property (@(posedge clk) !rst_n ||
                   !((req_start && (req_held_reg == PARTNER_REQ_FLITS[CREDIT_W-1:0])) ||
                     (rsp_start && (rsp_held_reg == PARTNER_RSP_FLITS[CREDIT_W-1:0]))));
`else
  // Check the partner's buffer against the flits sent
  net_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_held_reg <= PARTNER_REQ_FLITS[CREDIT_W-1:0] &&
      rsp_held_reg <= PARTNER_RSP_FLITS[CREDIT_W-1:0]);
  net_flit_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_start |-> (m_net_vc == CW_VC_REQ) ? req_held_reg < PARTNER_REQ_FLITS[CREDIT_W-1:0] :
                                               rsp_held_reg < PARTNER_RSP_FLITS[CREDIT_W-1:0]);
`endif

endmodule

bind cw_net_vc_arb cw_net_vc_arb_prop_chk #(
    .PARTNER_REQ_FLITS(PARTNER_REQ_FLITS),
    .PARTNER_RSP_FLITS(PARTNER_RSP_FLITS),
    .CREDIT_W         (CREDIT_W)
) u_cw_net_vc_arb_prop_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_credit_valid(s_credit_valid),
    .s_credit_vc   (s_credit_vc),
    .m_net_valid   (m_net_valid),
    .m_net_vc      (m_net_vc)
);
