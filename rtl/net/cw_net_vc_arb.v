// Egress VC arbiter and credits

module cw_net_vc_arb #(
    parameter integer PARTNER_REQ_FLITS = 64,
    parameter integer PARTNER_RSP_FLITS = 16,
    parameter integer CREDIT_W = 7
) (
    clk,
    rst_n,
    req_valid,
    req_pop,
    req_beat,
    rsp_valid,
    rsp_pop,
    rsp_beat,
    s_credit_valid,
    s_credit_vc,
    m_net_valid,
    m_net_data,
    m_net_vc,
    m_net_head,
    m_net_tail,
    m_net_abort,
    req_credit,
    rsp_credit
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire req_valid;
  output wire req_pop;
  input wire [CW_NET_BEAT_W-1:0] req_beat;

  input wire rsp_valid;
  output wire rsp_pop;
  input wire [CW_NET_BEAT_W-1:0] rsp_beat;

  input wire s_credit_valid;
  input wire s_credit_vc;

  output wire m_net_valid;
  output wire [CW_BEAT_W-1:0] m_net_data;
  output wire m_net_vc;
  output wire m_net_head;
  output wire m_net_tail;
  output wire m_net_abort;

  output wire [CREDIT_W-1:0] req_credit;
  output wire [CREDIT_W-1:0] rsp_credit;

  localparam integer HEAD_BIT = CW_BEAT_W;
  localparam integer TAIL_BIT = CW_BEAT_W + 1;
  localparam integer ABORT_BIT = CW_BEAT_W + 2;

  reg                      credit_in_valid_reg;
  reg                      credit_in_vc_reg;
  reg  [     CREDIT_W-1:0] req_credit_reg;
  reg  [     CREDIT_W-1:0] rsp_credit_reg;
  reg  [     CREDIT_W-1:0] req_credit_next;
  reg  [     CREDIT_W-1:0] rsp_credit_next;
  reg                      second_beat_reg;
  reg                      flit_vc_reg;

  reg                      out_valid_reg;
  reg  [    CW_BEAT_W-1:0] out_data_reg;
  reg                      out_vc_reg;
  reg                      out_head_reg;
  reg                      out_tail_reg;
  reg                      out_abort_reg;

  wire                     req_eligible;
  wire                     rsp_eligible;
  wire                     start;
  wire                     start_rsp;
  wire                     finish;
  wire                     send;
  wire                     send_vc;
  wire [CW_NET_BEAT_W-1:0] send_beat;
  wire                     req_return;
  wire                     rsp_return;

  // Register returned credits
  always @(posedge clk) begin
    if (!rst_n) begin
      credit_in_valid_reg <= 1'b0;
      credit_in_vc_reg    <= CW_VC_REQ;
    end else begin
      credit_in_valid_reg <= s_credit_valid;
      credit_in_vc_reg    <= s_credit_vc;
    end
  end

  // Choose a VC per flit
  assign req_eligible = req_valid && (req_credit_reg != {CREDIT_W{1'b0}});
  assign rsp_eligible = rsp_valid && (rsp_credit_reg != {CREDIT_W{1'b0}});
  assign start_rsp = rsp_eligible && (!req_eligible || (flit_vc_reg == CW_VC_REQ));
  assign start = !second_beat_reg && (req_eligible || rsp_eligible);

  // Send the second beat
  assign finish = second_beat_reg && ((flit_vc_reg == CW_VC_RSP) ? rsp_valid : req_valid);

  assign send = start || finish;
  assign send_vc = second_beat_reg ? flit_vc_reg : start_rsp;
  assign send_beat = (send_vc == CW_VC_RSP) ? rsp_beat : req_beat;
  assign req_pop = send && (send_vc == CW_VC_REQ);
  assign rsp_pop = send && (send_vc == CW_VC_RSP);

  always @(posedge clk) begin
    if (!rst_n) begin
      second_beat_reg <= 1'b0;
      flit_vc_reg     <= CW_VC_RSP;
    end else if (start) begin
      second_beat_reg <= 1'b1;
      flit_vc_reg     <= start_rsp;
    end else if (finish) begin
      second_beat_reg <= 1'b0;
    end
  end

  // Count credits per VC
  assign req_return = credit_in_valid_reg && (credit_in_vc_reg == CW_VC_REQ);
  assign rsp_return = credit_in_valid_reg && (credit_in_vc_reg == CW_VC_RSP);

  always @(*) begin
    req_credit_next = req_credit_reg;
    rsp_credit_next = rsp_credit_reg;
    if (start && !start_rsp && !req_return) begin
      req_credit_next = req_credit_reg - 1'b1;
    end else if (!(start && !start_rsp) && req_return) begin
      req_credit_next = req_credit_reg + 1'b1;
    end
    if (start && start_rsp && !rsp_return) begin
      rsp_credit_next = rsp_credit_reg - 1'b1;
    end else if (!(start && start_rsp) && rsp_return) begin
      rsp_credit_next = rsp_credit_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_credit_reg <= PARTNER_REQ_FLITS[CREDIT_W-1:0];
      rsp_credit_reg <= PARTNER_RSP_FLITS[CREDIT_W-1:0];
    end else begin
      req_credit_reg <= req_credit_next;
      rsp_credit_reg <= rsp_credit_next;
    end
  end

  // Drive the link from registers
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_vc_reg    <= CW_VC_REQ;
      out_head_reg  <= 1'b0;
      out_tail_reg  <= 1'b0;
      out_abort_reg <= 1'b0;
    end else begin
      out_valid_reg <= send;
      out_head_reg  <= send && send_beat[HEAD_BIT];
      out_tail_reg  <= send && send_beat[TAIL_BIT];
      out_abort_reg <= send && send_beat[ABORT_BIT];
      if (send) begin
        out_vc_reg <= send_vc;
      end
    end
  end

  always @(posedge clk) begin
    if (send) begin
      out_data_reg <= send_beat[CW_BEAT_W-1:0];
    end
  end

  assign m_net_valid = out_valid_reg;
  assign m_net_data  = out_data_reg;
  assign m_net_vc    = out_vc_reg;
  assign m_net_head  = out_head_reg;
  assign m_net_tail  = out_tail_reg;
  assign m_net_abort = out_abort_reg;
  assign req_credit  = req_credit_reg;
  assign rsp_credit  = rsp_credit_reg;

endmodule
