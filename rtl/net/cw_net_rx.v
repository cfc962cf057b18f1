// Ingress front end

module cw_net_rx (
    clk,
    rst_n,
    s_net_valid,
    s_net_data,
    s_net_vc,
    s_net_head,
    s_net_tail,
    s_net_abort,
    m_req_valid,
    m_rsp_valid,
    m_data,
    m_head,
    m_tail,
    m_abort,
    req_drop_free,
    rsp_drop_free,
    abort_rx
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire s_net_valid;
  input wire [CW_BEAT_W-1:0] s_net_data;
  input wire s_net_vc;
  input wire s_net_head;
  input wire s_net_tail;
  input wire s_net_abort;

  output wire m_req_valid;
  output wire m_rsp_valid;
  output wire [CW_BEAT_W-1:0] m_data;
  output wire m_head;
  output wire m_tail;
  output wire m_abort;

  output wire req_drop_free;
  output wire rsp_drop_free;
  output wire abort_rx;

  localparam integer NUM_VCS = 2;

  reg                     second_beat_reg;
  reg     [  NUM_VCS-1:0] synced_reg;
  reg     [  NUM_VCS-1:0] open_reg;
  reg     [  NUM_VCS-1:0] synced_next;
  reg     [  NUM_VCS-1:0] open_next;

  reg                     req_valid_reg;
  reg                     rsp_valid_reg;
  reg     [CW_BEAT_W-1:0] data_reg;
  reg                     head_reg;
  reg                     tail_reg;
  reg                     abort_reg;
  reg                     req_drop_reg;
  reg                     rsp_drop_reg;
  reg                     abort_rx_reg;

  wire                    first_beat;
  wire                    synced;
  wire                    keep;
  wire                    drop_flit;
  wire                    packet_open;
  wire                    cut;
  integer                 v;

  // Realign the phase at heads
  assign first_beat = s_net_head || !second_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      second_beat_reg <= 1'b0;
    end else if (s_net_valid) begin
      second_beat_reg <= first_beat;
    end
  end

  // Drop beats until the first head
  assign synced = synced_reg[s_net_vc] || s_net_head;
  assign keep = s_net_valid && synced;
  assign drop_flit = s_net_valid && !synced && !first_beat;

  // Find aborted and cut packets
  assign packet_open = open_reg[s_net_vc];
  assign cut = keep && packet_open && (s_net_head || s_net_abort);

  always @(*) begin
    synced_next = synced_reg;
    open_next   = open_reg;
    for (v = 0; v < NUM_VCS; v = v + 1) begin
      if (s_net_valid && (s_net_vc == v[0]) && s_net_head) begin
        synced_next[v] = 1'b1;
      end
      if (keep && (s_net_vc == v[0])) begin
        if (s_net_tail || s_net_abort) begin
          open_next[v] = 1'b0;
        end else if (s_net_head) begin
          open_next[v] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      synced_reg <= {NUM_VCS{1'b0}};
      open_reg   <= {NUM_VCS{1'b0}};
    end else begin
      synced_reg <= synced_next;
      open_reg   <= open_next;
    end
  end

  // Register the kept beat
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      rsp_valid_reg <= 1'b0;
      head_reg      <= 1'b0;
      tail_reg      <= 1'b0;
      abort_reg     <= 1'b0;
      req_drop_reg  <= 1'b0;
      rsp_drop_reg  <= 1'b0;
      abort_rx_reg  <= 1'b0;
    end else begin
      req_valid_reg <= keep && (s_net_vc == CW_VC_REQ);
      rsp_valid_reg <= keep && (s_net_vc == CW_VC_RSP);
      head_reg      <= keep && s_net_head;
      tail_reg      <= keep && s_net_tail;
      abort_reg     <= keep && s_net_abort;
      req_drop_reg  <= drop_flit && (s_net_vc == CW_VC_REQ);
      rsp_drop_reg  <= drop_flit && (s_net_vc == CW_VC_RSP);
      abort_rx_reg  <= cut;
    end
  end

  always @(posedge clk) begin
    if (keep) begin
      data_reg <= s_net_data;
    end
  end

  assign m_req_valid   = req_valid_reg;
  assign m_rsp_valid   = rsp_valid_reg;
  assign m_data        = data_reg;
  assign m_head        = head_reg;
  assign m_tail        = tail_reg;
  assign m_abort       = abort_reg;
  assign req_drop_free = req_drop_reg;
  assign rsp_drop_free = rsp_drop_reg;
  assign abort_rx      = abort_rx_reg;

endmodule
