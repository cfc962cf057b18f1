// Completer ACK and NACK builder

module cw_cmp_reply (
    clk,
    rst_n,
    node_id,
    ret_valid,
    ret_ready,
    ret_err,
    ret_ctx,
    ret_src_node,
    ret_src_ctx,
    ret_inc,
    ret_cmd,
    ret_tag,
    ret_gen,
    ret_len,
    ret_addr,
    ret_epoch,
    ret_irq,
    ret_ntf_en,
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_data,
    m_pkt_head,
    m_pkt_tail,
    m_pkt_abort,
    nack_tx,
    sent_valid,
    sent_epoch
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire [CW_NODE_W-1:0] node_id;

  // Retired operation
  input wire ret_valid;
  output wire ret_ready;
  input wire [CW_ERR_W-1:0] ret_err;
  input wire [CW_CTX_W-1:0] ret_ctx;
  input wire [CW_NODE_W-1:0] ret_src_node;
  input wire [CW_CTX_W-1:0] ret_src_ctx;
  input wire [CW_INC_W-1:0] ret_inc;
  input wire [CW_CMD_W-1:0] ret_cmd;
  input wire [CW_TAG_W-1:0] ret_tag;
  input wire [CW_GEN_W-1:0] ret_gen;
  input wire [CW_LEN_W-1:0] ret_len;
  input wire [CW_ADDR_W-1:0] ret_addr;
  input wire ret_epoch;
  input wire ret_irq;
  input wire [CW_NTF_EN_W-1:0] ret_ntf_en;

  // Response VC packets
  output wire m_pkt_valid;
  input wire m_pkt_ready;
  output wire [CW_BEAT_W-1:0] m_pkt_data;
  output wire m_pkt_head;
  output wire m_pkt_tail;
  output wire m_pkt_abort;

  output wire nack_tx;

  // Inbound count release
  output wire sent_valid;
  output wire sent_epoch;

  reg                  flit_valid_reg;
  reg                  second_reg;
  reg                  nack_reg;
  reg                  epoch_reg;
  reg  [CW_BEAT_W-1:0] header_reg;
  reg                  nack_tx_reg;

  // Take the next reply during the second beat
  wire                 head_sent = flit_valid_reg && !second_reg && m_pkt_ready;
  wire                 tail_sent = flit_valid_reg && second_reg && m_pkt_ready;
  wire                 load = ret_valid && (!flit_valid_reg || tail_sent);

  assign ret_ready = !flit_valid_reg || tail_sent;

  // Build the header beat
  wire                 failed = (ret_err != CW_ERR_NONE);
  reg  [CW_BEAT_W-1:0] header;

  always @(*) begin
    header = {CW_BEAT_W{1'b0}};
    header[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] = failed ? CW_PKT_NACK : CW_PKT_ACK;
    header[CW_HDR_DST_NODE_LSB+:CW_NODE_W] = ret_src_node;
    header[CW_HDR_SRC_NODE_LSB+:CW_NODE_W] = node_id;
    header[CW_HDR_DST_CTX_LSB+:CW_CTX_W] = ret_src_ctx;
    header[CW_HDR_SRC_CTX_LSB+:CW_CTX_W] = ret_ctx;
    header[CW_HDR_INC_LSB+:CW_INC_W] = ret_inc;
    header[CW_HDR_CMD_LSB+:CW_CMD_W] = ret_cmd;
    header[CW_HDR_IRQ_BIT] = ret_irq;
    header[CW_HDR_NTF_EN_LSB+:CW_NTF_EN_W] = ret_ntf_en;
    header[CW_HDR_LEN_LSB+:CW_LEN_W] = ret_len;
    header[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W] = ret_addr;
    header[CW_HDR_TAG_LSB+:CW_TAG_W] = ret_tag;
    header[CW_HDR_GEN_LSB+:CW_GEN_W] = ret_gen;
    header[CW_HDR_ERR_LSB+:CW_ERR_W] = ret_err;
  end

  // Send both flit beats
  always @(posedge clk) begin
    if (!rst_n) begin
      flit_valid_reg <= 1'b0;
      second_reg <= 1'b0;
      nack_tx_reg <= 1'b0;
    end else begin
      if (load) begin
        flit_valid_reg <= 1'b1;
        second_reg <= 1'b0;
      end else if (tail_sent) begin
        flit_valid_reg <= 1'b0;
        second_reg <= 1'b0;
      end else if (head_sent) begin
        second_reg <= 1'b1;
      end
      nack_tx_reg <= head_sent && nack_reg;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      header_reg <= header;
      nack_reg   <= failed;
      epoch_reg  <= ret_epoch;
    end
  end

  assign m_pkt_valid = flit_valid_reg;
  assign m_pkt_data = second_reg ? {CW_BEAT_W{1'b0}} : header_reg;
  assign m_pkt_head = !second_reg;
  assign m_pkt_tail = second_reg;
  assign m_pkt_abort = 1'b0;
  assign nack_tx = nack_tx_reg;
  assign sent_valid = tail_sent;
  assign sent_epoch = epoch_reg;

endmodule
