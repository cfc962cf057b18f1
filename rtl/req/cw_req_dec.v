// Requester command decode

module cw_req_dec (
    input wire clk,
    input wire rst_n,

    input wire [ 255:0] ctx_priv,
    input wire [2047:0] ctx_incarnation,

    input  wire         s_cmd_valid,
    output wire         s_cmd_ready,
    input  wire [164:0] s_cmd_data,

    // Packet builder
    output wire         m_build_valid,
    input  wire         m_build_ready,
    output wire [  2:0] m_build_kind,
    output wire [ 11:0] m_build_dst_node,
    output wire [  7:0] m_build_dst_ctx,
    output wire [  7:0] m_build_src_ctx,
    output wire [  7:0] m_build_inc,
    output wire [  3:0] m_build_flags,
    output wire [  2:0] m_build_ntf_en,
    output wire [  2:0] m_build_cmd,
    output wire [127:0] m_build_data,
    output wire         m_build_lead,
    output wire [  4:0] m_build_rot,
    output wire [  6:0] m_build_src_beats,
    output wire [  6:0] m_build_dst_beats,
    output wire [  3:0] m_build_bursts,
    output wire [  3:0] m_build_err_code,
    output wire [ 47:0] m_build_err_addr,

    // Read engine
    output wire        m_fetch_valid,
    input  wire        m_fetch_ready,
    output wire [42:0] m_fetch_src_beat,
    output wire [ 6:0] m_fetch_end_beat
);

  `include "cw_rma_defs.vh"

  // Command kinds towards the packet builder
  localparam [2:0] KIND_ERR = 3'd0;
  localparam [2:0] KIND_IMM = 3'd1;
  localparam [2:0] KIND_PUT = 3'd2;
  localparam [2:0] KIND_GET = 3'd3;
  localparam [2:0] KIND_AMO = 3'd4;

  reg pace_reg;

  wire take = s_cmd_valid && s_cmd_ready;

  // Split the queue entry
  wire [127:0] data = s_cmd_data[CW_CQ_DATA_LSB+:128];
  wire [CW_CMD_W-1:0] cmd = s_cmd_data[CW_CQ_CMD_LSB+:CW_CMD_W];
  wire [CW_CTX_W-1:0] src_ctx = s_cmd_data[CW_CQ_SRC_CTX_LSB+:CW_CTX_W];

  wire [CW_ADDR_W-1:0] put_src = data[CW_CD_SRC_ADDR_LSB+:CW_ADDR_W];
  wire [CW_ADDR_W-1:0] put_dst = data[CW_CD_DST_ADDR_LSB+:CW_ADDR_W];
  wire [CW_LEN_W-1:0] put_len = data[CW_CD_LEN_LSB+:CW_LEN_W];
  wire [CW_ADDR_W-1:0] imm_dst = data[CW_CD_IMM_ADDR_LSB+:CW_ADDR_W];
  wire [CW_CD_IMM_LEN_W-1:0] imm_len = data[CW_CD_IMM_LEN_LSB+:CW_CD_IMM_LEN_W];
  wire [CW_ADDR_W-1:0] amo_target = data[CW_CD_AMO_ADDR_LSB+:CW_ADDR_W];

  wire is_put = (cmd == CW_CMD_PUT);
  wire is_get = (cmd == CW_CMD_GET);
  wire is_imm = (cmd == CW_CMD_IMM_PUT);
  wire is_word = (cmd == CW_CMD_FADD) || (cmd == CW_CMD_SWAP);
  wire is_cas = (cmd == CW_CMD_CAS);

  // Check put length and pages
  wire [13:0] src_reach = {2'b00, put_src[11:0]} + {1'b0, put_len};
  wire [13:0] dst_reach = {2'b00, put_dst[11:0]} + {1'b0, put_len};
  wire put_len_bad = (put_len == 13'd0) || (put_len > CW_MAX_LEN[12:0]);
  wire src_cross = (src_reach > CW_MAX_LEN[13:0]);
  wire dst_cross = (dst_reach > CW_MAX_LEN[13:0]);

  // Check immediate length and word
  wire [4:0] imm_reach = {2'b00, imm_dst[2:0]} + {1'b0, imm_len};
  wire imm_bad = (imm_len == 4'd0) || (imm_reach > 5'd8);

  // Check atomic target alignment
  wire amo_bad = (is_word && (amo_target[2:0] != 3'd0)) || (is_cas && (amo_target[1:0] != 2'd0));

  reg [CW_ERR_W-1:0] err_code;
  reg [CW_ADDR_W-1:0] err_addr;
  reg [2:0] build_kind;

  always @(*) begin
    err_code = CW_ERR_NONE;
    err_addr = {CW_ADDR_W{1'b0}};
    if (is_put || is_get) begin
      if (put_len_bad) begin
        err_code = CW_ERR_BAD_LENGTH;
        err_addr = put_dst;
      end else if (src_cross) begin
        err_code = CW_ERR_PAGE_CROSS;
        err_addr = put_src;
      end else if (dst_cross) begin
        err_code = CW_ERR_PAGE_CROSS;
        err_addr = put_dst;
      end
    end else if (is_imm) begin
      if (imm_bad) begin
        err_code = CW_ERR_BAD_LENGTH;
        err_addr = imm_dst;
      end
    end else if (is_word || is_cas) begin
      if (amo_bad) begin
        err_code = CW_ERR_BAD_ALIGN;
        err_addr = amo_target;
      end
    end else begin
      // Notification put and reserved codes have no destination address here
      err_code = CW_ERR_UNSUPPORTED;
    end
  end

  wire       failed = (err_code != CW_ERR_NONE);

  // Work out the payload geometry
  wire [6:0] src_end_beat;
  wire [6:0] dst_end_beat;
  wire [4:0] src_end_byte_unused;
  wire [4:0] dst_end_byte_unused;

  assign {src_end_beat, src_end_byte_unused} = src_reach[11:0] - 12'd1;
  assign {dst_end_beat, dst_end_byte_unused} = dst_reach[11:0] - 12'd1;

  assign m_build_lead                        = (put_src[4:0] > put_dst[4:0]);
  assign m_build_rot                         = put_src[4:0] - put_dst[4:0] - 5'd1;
  assign m_build_src_beats                   = src_end_beat - put_src[11:5];
  assign m_build_dst_beats                   = dst_end_beat - put_dst[11:5];
  assign m_build_bursts                      = src_end_beat[6:3] - put_src[11:8];

  // Pace the queue at one command per two cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      pace_reg <= 1'b0;
    end else begin
      pace_reg <= !take;
    end
  end

  // Gate with reset so a command is never taken in the first reset cycle
  assign s_cmd_ready   = rst_n && pace_reg && m_build_ready && m_fetch_ready;

  // Hand the command on
  assign m_build_valid = take;
  always @(*) begin
    if (failed) begin
      build_kind = KIND_ERR;
    end else if (is_put) begin
      build_kind = KIND_PUT;
    end else if (is_get) begin
      build_kind = KIND_GET;
    end else if (is_imm) begin
      build_kind = KIND_IMM;
    end else begin
      build_kind = KIND_AMO;
    end
  end

  assign m_build_kind = build_kind;
  assign m_build_dst_node = s_cmd_data[CW_CQ_DST_NODE_LSB+:CW_NODE_W];
  assign m_build_dst_ctx = s_cmd_data[CW_CQ_DST_CTX_LSB+:CW_CTX_W];
  assign m_build_src_ctx = src_ctx;
  assign m_build_inc = ctx_incarnation[src_ctx*CW_INC_W+:CW_INC_W];
  assign m_build_flags = {
    s_cmd_data[CW_CQ_MGMT_BIT],
    ctx_priv[src_ctx],
    s_cmd_data[CW_CQ_IRQ_BIT],
    s_cmd_data[CW_CQ_BYPASS_BIT]
  };
  assign m_build_ntf_en = s_cmd_data[CW_CQ_NTF_EN_LSB+:CW_NTF_EN_W];
  assign m_build_cmd = cmd;
  assign m_build_data = data;
  assign m_build_err_code = err_code;
  assign m_build_err_addr = err_addr;

  assign m_fetch_valid = take && is_put && !failed;
  assign m_fetch_src_beat = put_src[47:5];
  assign m_fetch_end_beat = src_end_beat;

endmodule
