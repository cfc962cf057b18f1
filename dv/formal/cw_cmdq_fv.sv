// Command queue proof harness

module cw_cmdq_fv (
    clk,
    rst_n,
    s_reserve,
    s_release,
    s_cmd_valid,
    s_cmd_kind,
    s_cmd_code,
    m_cmd_ready
);

  `include "cw_rma_defs.vh"

  localparam integer DEPTH = 4;
  localparam integer SEQ_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [2:0] s_reserve;
  input wire [2:0] s_release;
  input wire s_cmd_valid;
  input wire [CW_CQ_KIND_W-1:0] s_cmd_kind;
  input wire [CW_CMD_W-1:0] s_cmd_code;
  input wire m_cmd_ready;

  wire [CW_CQ_W-1:0] s_cmd_data;
  wire s_space;
  wire s_space_send;
  wire m_cmd_valid;
  wire [CW_CQ_W-1:0] m_cmd_data;

  cw_cmdq #(
      .DEPTH(DEPTH)
  ) u_cmdq (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_reserve   (s_reserve),
      .s_release   (s_release),
      .s_space     (s_space),
      .s_space_send(s_space_send),
      .s_cmd_valid (s_cmd_valid),
      .s_cmd_data  (s_cmd_data),
      .m_cmd_valid (m_cmd_valid),
      .m_cmd_ready (m_cmd_ready),
      .m_cmd_data  (m_cmd_data)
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

  // Follow the decoder's reservations
  reg [3:0] reserved_reg;
  reg [SEQ_W-1:0] seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= 4'd0;
      seq_reg      <= {SEQ_W{1'b0}};
    end else begin
      reserved_reg <= reserved_reg + {1'b0, s_reserve} - {1'b0, s_release} - {3'd0, s_cmd_valid};
      if (s_cmd_valid) begin
        seq_reg <= seq_reg + 1'b1;
      end
    end
  end

  // Write a send as a command entry and three send data entries in consecutive cycles, with all
  // four reserved, and release nothing in between
  reg [1:0] send_left_reg;

  wire send_push = s_cmd_valid && (s_cmd_kind == CW_CQ_KIND_CMD) && (s_cmd_code == CW_CMD_SEND);

  always @(posedge clk) begin
    if (!rst_n) begin
      send_left_reg <= 2'd0;
    end else if (send_push) begin
      send_left_reg <= 2'd3;
    end else if (s_cmd_valid && (send_left_reg != 2'd0)) begin
      send_left_reg <= send_left_reg - 1'b1;
    end
  end

  always @* begin
    if (rst_n) begin
      assume (s_cmd_kind != 2'd3);
      assume ((send_left_reg == 2'd0) || (s_cmd_valid && (s_cmd_kind == CW_CQ_KIND_SEND_DATA)));
      assume ((send_left_reg != 2'd0) || !s_cmd_valid || (s_cmd_kind != CW_CQ_KIND_SEND_DATA));
      assume (!send_push || (reserved_reg >= 4'd4));
      assume ((send_left_reg == 2'd0) || (s_release == 3'd0));
    end
  end

  // Reserve one entry with space or three with send space, push and release only what was
  // reserved
  always @* begin
    if (rst_n) begin
      assume ((s_reserve == 3'd0) || (s_reserve == 3'd1) || (s_reserve == 3'd3));
      assume ((s_reserve != 3'd1) || s_space);
      assume ((s_reserve != 3'd3) || s_space_send);
      assume (!s_cmd_valid || (reserved_reg != 4'd0));
      assume ({1'b0, s_release} + {3'd0, s_cmd_valid} <= reserved_reg);
    end
  end

  // Number the pushes, which keeps the data narrow and makes any loss, copy or swap visible
  assign s_cmd_data = {
    s_cmd_kind,
    {(CW_CQ_KIND_LSB - CW_CQ_CMD_LSB - CW_CMD_W) {1'b0}},
    s_cmd_code,
    {(CW_CQ_CMD_LSB - SEQ_W) {1'b0}},
    seq_reg
  };

endmodule
