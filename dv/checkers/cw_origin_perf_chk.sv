// Origin reply latency monitor

module cw_origin_perf_chk (
    clk,
    rst_n,
    s_net_valid,
    s_net_data,
    s_net_vc,
    s_net_head,
    s_net_tail,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid
);

  `include "cw_rma_defs.vh"

  localparam int Idle = 1000;

  input logic clk;
  input logic rst_n;
  input logic s_net_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [CW_BEAT_W-1:0] s_net_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic s_net_vc;
  input logic s_net_head;
  input logic s_net_tail;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [CW_AXI_ID_W-1:0] m_axi_awid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Follow the type of the response packet at the port
  logic [CW_PKT_TYPE_W-1:0] rsp_type;
  logic aw_open;
  wire aw_new = m_axi_awvalid && !aw_open;
  wire [CW_AXI_ID_W-CW_WR_SUB_ID_W-1:0] aw_client = m_axi_awid[CW_AXI_ID_W-1:CW_WR_SUB_ID_W];
  wire aw_lane = aw_new && aw_client == (CW_AXI_ID_W - CW_WR_SUB_ID_W)'(CW_WR_CLIENT_CMP_RSP);
  wire aw_entry = aw_new && aw_client == (CW_AXI_ID_W - CW_WR_SUB_ID_W)'(CW_WR_CLIENT_NTF);
  wire [CW_PKT_TYPE_W-1:0] tail_type =
      s_net_head ? s_net_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] : rsp_type;
  wire rsp_tail = s_net_valid && s_net_vc == CW_VC_RSP && s_net_tail;

  // Time a reply only when it is alone in the node, from its last beat to its first write.
  // A node reset clears the figures.
  longint cycle;
  longint get_start;
  longint amo_start;
  int get_min;
  int get_max;
  int get_samples;
  int amo_min;
  int amo_max;
  int amo_samples;

  int get_latency;
  int amo_latency;

  assign get_latency = int'(cycle - get_start);
  assign amo_latency = int'(cycle - amo_start);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      aw_open <= 1'b0;
      get_start <= -1;
      amo_start <= -1;
      get_min <= -1;
      get_max <= -1;
      get_samples <= 0;
      amo_min <= -1;
      amo_max <= -1;
      amo_samples <= 0;
    end else begin
      cycle <= cycle + 1;
      aw_open <= m_axi_awvalid && !m_axi_awready;
      if (s_net_valid && s_net_vc == CW_VC_RSP && s_net_head)
        rsp_type <= s_net_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W];

      // Stop at the first write of the client that serves the reply
      if (aw_lane && get_start >= 0) begin
        if (get_latency < Idle) begin
          if (get_min < 0 || get_latency < get_min) get_min <= get_latency;
          if (get_latency > get_max) get_max <= get_latency;
          get_samples <= get_samples + 1;
        end
        get_start <= -1;
      end
      if (aw_entry && amo_start >= 0) begin
        if (amo_latency < Idle) begin
          if (amo_min < 0 || amo_latency < amo_min) amo_min <= amo_latency;
          if (amo_latency > amo_max) amo_max <= amo_latency;
          amo_samples <= amo_samples + 1;
        end
        amo_start <= -1;
      end

      // Start on a reply tail, and give up when a second one comes first
      if (rsp_tail && tail_type == CW_PKT_GET_RSP)
        get_start <= (get_start < 0 && !aw_new) ? cycle : -1;
      if (rsp_tail && tail_type == CW_PKT_AMO_RSP)
        amo_start <= (amo_start < 0 && !aw_new) ? cycle : -1;
    end
  end

  final begin
    if (get_samples > 0)
      $display("PERF %m get_rsp_tail_to_data_awvalid min %0d max %0d cycles over %0d lone responses (monitor only, not asserted)",
               get_min, get_max, get_samples);
    if (amo_samples > 0)
      $display("PERF %m amo_rsp_tail_to_entry_awvalid min %0d max %0d cycles over %0d lone responses (monitor only, not asserted)",
               amo_min, amo_max, amo_samples);
  end

endmodule

bind cw_rma cw_origin_perf_chk u_cw_origin_perf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_net_valid  (s_net_valid),
    .s_net_data   (s_net_data),
    .s_net_vc     (s_net_vc),
    .s_net_head   (s_net_head),
    .s_net_tail   (s_net_tail),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid)
);
