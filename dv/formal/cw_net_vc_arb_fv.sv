// Network egress proof harness

module cw_net_vc_arb_fv (
    clk,
    rst_n,
    req_valid,
    req_beat,
    rsp_valid,
    rsp_beat,
    s_credit_valid,
    s_credit_vc
);

  `include "cw_rma_defs.vh"

  localparam integer PARTNER_REQ_FLITS = 4;
  localparam integer PARTNER_RSP_FLITS = 2;
  localparam integer CREDIT_W = 3;

  input wire clk;
  input wire rst_n;
  input wire req_valid;
  input wire [CW_NET_BEAT_W-1:0] req_beat;
  input wire rsp_valid;
  input wire [CW_NET_BEAT_W-1:0] rsp_beat;
  input wire s_credit_valid;
  input wire s_credit_vc;

  wire req_pop;
  wire rsp_pop;
  wire m_net_valid;
  wire [CW_BEAT_W-1:0] m_net_data;
  wire m_net_vc;
  wire m_net_head;
  wire m_net_tail;
  wire m_net_abort;
  wire [CREDIT_W-1:0] req_credit;
  wire [CREDIT_W-1:0] rsp_credit;

  cw_net_vc_arb #(
      .PARTNER_REQ_FLITS(PARTNER_REQ_FLITS),
      .PARTNER_RSP_FLITS(PARTNER_RSP_FLITS),
      .CREDIT_W         (CREDIT_W)
  ) u_vc_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (req_valid),
      .req_pop       (req_pop),
      .req_beat      (req_beat),
      .rsp_valid     (rsp_valid),
      .rsp_pop       (rsp_pop),
      .rsp_beat      (rsp_beat),
      .s_credit_valid(s_credit_valid),
      .s_credit_vc   (s_credit_vc),
      .m_net_valid   (m_net_valid),
      .m_net_data    (m_net_data),
      .m_net_vc      (m_net_vc),
      .m_net_head    (m_net_head),
      .m_net_tail    (m_net_tail),
      .m_net_abort   (m_net_abort),
      .req_credit    (req_credit),
      .rsp_credit    (rsp_credit)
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

  // Count the flits the partner holds
  reg second_beat_reg;
  reg [CREDIT_W-1:0] req_held_reg;
  reg [CREDIT_W-1:0] rsp_held_reg;

  wire flit_start = m_net_valid && !second_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      second_beat_reg <= 1'b0;
      req_held_reg    <= {CREDIT_W{1'b0}};
      rsp_held_reg    <= {CREDIT_W{1'b0}};
    end else begin
      if (m_net_valid) begin
        second_beat_reg <= !second_beat_reg;
      end
      req_held_reg <= req_held_reg + {{(CREDIT_W - 1) {1'b0}}, flit_start && !m_net_vc} -
          {{(CREDIT_W - 1) {1'b0}}, s_credit_valid && !s_credit_vc};
      rsp_held_reg <= rsp_held_reg + {{(CREDIT_W - 1) {1'b0}}, flit_start && m_net_vc} -
          {{(CREDIT_W - 1) {1'b0}}, s_credit_valid && s_credit_vc};
    end
  end

  // Return a credit only for a flit the partner holds
  always @* begin
    if (rst_n && s_credit_valid) begin
      assume (s_credit_vc ? (rsp_held_reg != 3'd0) : (req_held_reg != 3'd0));
    end
  end

endmodule
