// Requester command decode

module cw_req_dec (
    clk,
    rst_n,
    ctx_priv,
    ctx_incarnation,
    ctx_teardown,
    s_cmd_valid,
    s_cmd_ready,
    s_cmd_data,
    m_build_valid,
    m_build_ready,
    m_build_kind,
    m_build_dst_node,
    m_build_dst_ctx,
    m_build_src_ctx,
    m_build_inc,
    m_build_flags,
    m_build_ntf_en,
    m_build_cmd,
    m_build_data,
    m_build_lead,
    m_build_rot,
    m_build_src_beats,
    m_build_dst_beats,
    m_build_bursts,
    m_build_err_code,
    m_build_err_addr,
    m_build_xlat,
    m_fetch_valid,
    m_fetch_ready,
    m_fetch_src_beat,
    m_fetch_end_beat,
    m_fetch_xlat,
    m_lk_valid,
    m_lk_ready,
    m_lk_page,
    m_lk_ctx,
    m_lk_read,
    m_lk_write
);

  `include "cw_rma_defs.vh"

  localparam integer KIND_W = 4;
  localparam integer FLAGS_W = 4;
  localparam integer BEAT_BYTES_W = $clog2(CW_STRB_W);
  localparam integer PAGE_BEAT_W = CW_PAGE_W - BEAT_BYTES_W;
  localparam integer CHUNK_BEAT_W = $clog2(CW_CHUNK_BEATS);
  localparam integer PAGE_CHUNK_W = PAGE_BEAT_W - CHUNK_BEAT_W;
  localparam integer SRC_BEAT_W = CW_ADDR_W - BEAT_BYTES_W;

  input wire clk;
  input wire rst_n;

  input wire [CW_NUM_CTX-1:0] ctx_priv;
  input wire [CW_NUM_CTX*CW_INC_W-1:0] ctx_incarnation;
  input wire [CW_NUM_CTX-1:0] ctx_teardown;

  input wire s_cmd_valid;
  output wire s_cmd_ready;
  input wire [CW_CQ_W-1:0] s_cmd_data;

  // Packet builder
  output wire m_build_valid;
  input wire m_build_ready;
  output wire [KIND_W-1:0] m_build_kind;
  output wire [CW_NODE_W-1:0] m_build_dst_node;
  output wire [CW_CTX_W-1:0] m_build_dst_ctx;
  output wire [CW_CTX_W-1:0] m_build_src_ctx;
  output wire [CW_INC_W-1:0] m_build_inc;
  output wire [FLAGS_W-1:0] m_build_flags;
  output wire [CW_NTF_EN_W-1:0] m_build_ntf_en;
  output wire [CW_CMD_W-1:0] m_build_cmd;
  output wire [CW_CD_W-1:0] m_build_data;
  output wire m_build_lead;
  output wire [BEAT_BYTES_W-1:0] m_build_rot;
  output wire [PAGE_BEAT_W-1:0] m_build_src_beats;
  output wire [PAGE_BEAT_W-1:0] m_build_dst_beats;
  output wire [PAGE_CHUNK_W-1:0] m_build_bursts;
  output wire [CW_ERR_W-1:0] m_build_err_code;
  output wire [CW_ADDR_W-1:0] m_build_err_addr;
  output wire m_build_xlat;

  // Read engine
  output wire m_fetch_valid;
  input wire m_fetch_ready;
  output wire [SRC_BEAT_W-1:0] m_fetch_src_beat;
  output wire [PAGE_BEAT_W-1:0] m_fetch_end_beat;
  output wire m_fetch_xlat;

  // Source translation lookups
  output wire m_lk_valid;
  input wire m_lk_ready;
  output wire [CW_PAGE_NUM_W-1:0] m_lk_page;
  output wire [CW_CTX_W-1:0] m_lk_ctx;
  output wire m_lk_read;
  output wire m_lk_write;

  // Builder command kinds
  localparam [KIND_W-1:0] KIND_ERR = 4'd0;
  localparam [KIND_W-1:0] KIND_IMM = 4'd1;
  localparam [KIND_W-1:0] KIND_PUT = 4'd2;
  localparam [KIND_W-1:0] KIND_GET = 4'd3;
  localparam [KIND_W-1:0] KIND_AMO = 4'd4;
  localparam [KIND_W-1:0] KIND_NTF = 4'd5;
  localparam [KIND_W-1:0] KIND_MARK = 4'd6;
  localparam [KIND_W-1:0] KIND_SEND = 4'd7;
  localparam [KIND_W-1:0] KIND_SEND_DATA = 4'd8;

  // Reach and offset widths
  localparam integer REACH_W = CW_LEN_W + 1;
  localparam integer WORD_BYTES_W = $clog2(CW_WORD_W / 8);
  localparam integer IMM_REACH_W = CW_CD_IMM_LEN_W + 1;
  localparam integer CHUNK_BYTES_W = $clog2(CW_CHUNK_BYTES);
  localparam integer REG_BYTES_W = $clog2(CW_REG_STRB_W);
  localparam integer CAS_BYTES_W = WORD_BYTES_W - 1;
  localparam integer WORD_BYTES = CW_WORD_W / 8;

  localparam integer LOOKUP_DEPTH = 2;
  localparam integer LOOKUP_W = CW_PAGE_NUM_W + CW_CTX_W;

  reg pace_reg;
  reg send_open_reg;
  wire lookup_fifo_ready;

  wire take = s_cmd_valid && s_cmd_ready;

  // Split the queue entry
  wire [CW_CD_W-1:0] data = s_cmd_data[CW_CQ_DATA_LSB+:CW_CD_W];
  wire [CW_CMD_W-1:0] cmd = s_cmd_data[CW_CQ_CMD_LSB+:CW_CMD_W];
  wire [CW_CTX_W-1:0] src_ctx = s_cmd_data[CW_CQ_SRC_CTX_LSB+:CW_CTX_W];
  wire [CW_CQ_KIND_W-1:0] entry_kind = s_cmd_data[CW_CQ_KIND_LSB+:CW_CQ_KIND_W];

  wire [CW_ADDR_W-1:0] put_src = data[CW_CD_SRC_ADDR_LSB+:CW_ADDR_W];
  wire [CW_ADDR_W-1:0] put_dst = data[CW_CD_DST_ADDR_LSB+:CW_ADDR_W];
  wire [CW_LEN_W-1:0] put_len = data[CW_CD_LEN_LSB+:CW_LEN_W];
  wire [CW_ADDR_W-1:0] imm_dst = data[CW_CD_IMM_ADDR_LSB+:CW_ADDR_W];
  wire [CW_CD_IMM_LEN_W-1:0] imm_len = data[CW_CD_IMM_LEN_LSB+:CW_CD_IMM_LEN_W];
  wire [CW_ADDR_W-1:0] amo_target = data[CW_CD_AMO_ADDR_LSB+:CW_ADDR_W];

  // Decode the command only in a command entry
  wire is_cmd = (entry_kind == CW_CQ_KIND_CMD);
  wire is_put = is_cmd && (cmd == CW_CMD_PUT);
  wire is_get = is_cmd && (cmd == CW_CMD_GET);
  wire is_imm = is_cmd && (cmd == CW_CMD_IMM_PUT);
  wire is_word = is_cmd && ((cmd == CW_CMD_FADD) || (cmd == CW_CMD_SWAP));
  wire is_cas = is_cmd && (cmd == CW_CMD_CAS);
  wire is_ntf = is_cmd && (cmd == CW_CMD_NTF_PUT);
  wire is_send = is_cmd && (cmd == CW_CMD_SEND);
  wire is_mark = (entry_kind == CW_CQ_KIND_MARKER);
  wire is_send_data = (entry_kind == CW_CQ_KIND_SEND_DATA);
  wire mgmt = s_cmd_data[CW_CQ_MGMT_BIT];
  wire aborted = ctx_teardown[src_ctx];

  // Check put length and pages
  wire [REACH_W-1:0] src_reach =
      {{(REACH_W - CW_PAGE_W) {1'b0}}, put_src[CW_PAGE_W-1:0]} + {1'b0, put_len};
  wire [REACH_W-1:0] dst_reach =
      {{(REACH_W - CW_PAGE_W) {1'b0}}, put_dst[CW_PAGE_W-1:0]} + {1'b0, put_len};
  wire put_len_bad = (put_len == {CW_LEN_W{1'b0}}) || (put_len > CW_MAX_LEN[CW_LEN_W-1:0]);
  wire src_cross = (src_reach > CW_MAX_LEN[REACH_W-1:0]);
  wire dst_cross = (dst_reach > CW_MAX_LEN[REACH_W-1:0]);

  // Check immediate length and word
  wire [IMM_REACH_W-1:0] imm_reach =
      {{(IMM_REACH_W - WORD_BYTES_W) {1'b0}}, imm_dst[WORD_BYTES_W-1:0]} + {1'b0, imm_len};
  wire imm_bad = (imm_len == {CW_CD_IMM_LEN_W{1'b0}}) || (imm_reach > WORD_BYTES[IMM_REACH_W-1:0]);

  // Check one-word management accesses
  wire mgmt_other = mgmt && !is_imm && !is_get;
  wire mgmt_imm_bad =
      mgmt && ((imm_len != CW_MGMT_LEN[CW_CD_IMM_LEN_W-1:0]) ||
               (imm_dst[REG_BYTES_W-1:0] != {REG_BYTES_W{1'b0}}));
  wire mgmt_get_bad =
      mgmt && ((put_len != CW_MGMT_LEN[CW_LEN_W-1:0]) ||
               (put_src[REG_BYTES_W-1:0] != {REG_BYTES_W{1'b0}}));

  // Check atomic target alignment
  wire amo_bad = (is_word && (amo_target[WORD_BYTES_W-1:0] != {WORD_BYTES_W{1'b0}})) ||
      (is_cas && (amo_target[CAS_BYTES_W-1:0] != {CAS_BYTES_W{1'b0}}));

  reg [CW_ERR_W-1:0] err_code;
  reg [CW_ADDR_W-1:0] err_addr;
  reg [KIND_W-1:0] build_kind;

  // Select the command destination
  wire [CW_ADDR_W-1:0] cmd_dst =
      (is_put || is_get) ? put_dst : ((is_ntf || is_send) ? {CW_ADDR_W{1'b0}} : imm_dst);

  always @(*) begin
    err_code = CW_ERR_NONE;
    err_addr = {CW_ADDR_W{1'b0}};
    // Pass a marker even when its context is in teardown, and the data of a send whose
    // command entry passed
    if (is_mark || is_send_data) begin
      err_code = CW_ERR_NONE;
    end else if (aborted) begin
      err_code = CW_ERR_ABORTED;
      err_addr = cmd_dst;
    end else if (mgmt_other) begin
      err_code = CW_ERR_UNSUPPORTED;
      err_addr = cmd_dst;
    end else if (is_put || is_get) begin
      if (put_len_bad || (is_get && mgmt_get_bad)) begin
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
      if (imm_bad || mgmt_imm_bad) begin
        err_code = CW_ERR_BAD_LENGTH;
        err_addr = imm_dst;
      end
    end else if (is_word || is_cas) begin
      if (amo_bad) begin
        err_code = CW_ERR_BAD_ALIGN;
        err_addr = amo_target;
      end
    end
  end

  wire                    failed = (err_code != CW_ERR_NONE);

  // Work out the payload geometry
  wire [ PAGE_BEAT_W-1:0] src_end_beat;
  wire [ PAGE_BEAT_W-1:0] dst_end_beat;
  wire [BEAT_BYTES_W-1:0] src_end_byte_unused;
  wire [BEAT_BYTES_W-1:0] dst_end_byte_unused;

  assign {src_end_beat, src_end_byte_unused} =
      src_reach[CW_PAGE_W-1:0] - {{(CW_PAGE_W - 1) {1'b0}}, 1'b1};
  assign {dst_end_beat, dst_end_byte_unused} =
      dst_reach[CW_PAGE_W-1:0] - {{(CW_PAGE_W - 1) {1'b0}}, 1'b1};

  assign m_build_lead = (put_src[BEAT_BYTES_W-1:0] > put_dst[BEAT_BYTES_W-1:0]);
  assign m_build_rot = put_src[BEAT_BYTES_W-1:0] - put_dst[BEAT_BYTES_W-1:0] -
      {{(BEAT_BYTES_W - 1) {1'b0}}, 1'b1};
  assign m_build_src_beats = src_end_beat - put_src[CW_PAGE_W-1:BEAT_BYTES_W];
  assign m_build_dst_beats = dst_end_beat - put_dst[CW_PAGE_W-1:BEAT_BYTES_W];
  assign m_build_bursts =
      src_end_beat[PAGE_BEAT_W-1:CHUNK_BEAT_W] - put_src[CW_PAGE_W-1:CHUNK_BYTES_W];

  // Pace the queue at one command per two cycles
  // The four entries of a send are taken on consecutive cycles, and the entry after a send
  // right after its last one, so that sends keep up with the port.
  always @(posedge clk) begin
    if (!rst_n) begin
      pace_reg <= 1'b0;
    end else begin
      pace_reg <= !take || is_send || is_send_data;
    end
  end

  // Drop the data entries of a send whose command entry failed
  always @(posedge clk) begin
    if (!rst_n) begin
      send_open_reg <= 1'b0;
    end else if (take && !is_send_data) begin
      send_open_reg <= is_send && !failed;
    end
  end

  // Gate ready with reset to avoid taking a command in the first reset cycle
  assign s_cmd_ready   = rst_n && pace_reg && m_build_ready && m_fetch_ready && lookup_fifo_ready;

  // Hand the command on
  assign m_build_valid = take && (!is_send_data || send_open_reg);
  always @(*) begin
    if (failed) begin
      build_kind = KIND_ERR;
    end else if (is_send_data) begin
      build_kind = KIND_SEND_DATA;
    end else if (is_send) begin
      build_kind = KIND_SEND;
    end else if (is_put) begin
      build_kind = KIND_PUT;
    end else if (is_get) begin
      build_kind = KIND_GET;
    end else if (is_imm) begin
      build_kind = KIND_IMM;
    end else if (is_ntf) begin
      build_kind = KIND_NTF;
    end else if (is_mark) begin
      build_kind = KIND_MARK;
    end else begin
      build_kind = KIND_AMO;
    end
  end

  assign m_build_kind = build_kind;
  assign m_build_dst_node = s_cmd_data[CW_CQ_DST_NODE_LSB+:CW_NODE_W];
  assign m_build_dst_ctx = s_cmd_data[CW_CQ_DST_CTX_LSB+:CW_CTX_W];
  assign m_build_src_ctx = src_ctx;
  assign m_build_inc = ctx_incarnation[src_ctx*CW_INC_W+:CW_INC_W];
  // Clear the management, privilege and bypass flags of a send
  assign m_build_flags = {
    s_cmd_data[CW_CQ_MGMT_BIT] && !is_send,
    ctx_priv[src_ctx] && !is_send,
    s_cmd_data[CW_CQ_IRQ_BIT],
    s_cmd_data[CW_CQ_BYPASS_BIT] && !is_send
  };
  assign m_build_ntf_en = s_cmd_data[CW_CQ_NTF_EN_LSB+:CW_NTF_EN_W];
  assign m_build_cmd = cmd;
  assign m_build_data = data;
  assign m_build_err_code = err_code;
  assign m_build_err_addr = err_addr;

  assign m_fetch_valid = take && is_put && !failed;
  assign m_fetch_src_beat = put_src[CW_ADDR_W-1:BEAT_BYTES_W];
  assign m_fetch_end_beat = src_end_beat;

  // Translate checked put sources
  wire xlat = is_put && !failed && !s_cmd_data[CW_CQ_BYPASS_BIT];
  wire [LOOKUP_W-1:0] lookup_head;
  wire [$clog2(LOOKUP_DEPTH+1)-1:0] lookup_count_unused;

  assign m_build_xlat = xlat;
  assign m_fetch_xlat = xlat;

  cw_fifo #(
      .WIDTH(LOOKUP_W),
      .DEPTH(LOOKUP_DEPTH)
  ) u_lookup_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(take && xlat),
      .s_ready(lookup_fifo_ready),
      .s_data ({put_src[CW_ADDR_W-1:CW_PAGE_W], src_ctx}),
      .m_valid(m_lk_valid),
      .m_ready(m_lk_ready),
      .m_data (lookup_head),
      .count  (lookup_count_unused)
  );

  assign m_lk_page  = lookup_head[LOOKUP_W-1:CW_CTX_W];
  assign m_lk_ctx   = lookup_head[CW_CTX_W-1:0];
  assign m_lk_read  = 1'b1;
  assign m_lk_write = 1'b0;

endmodule
