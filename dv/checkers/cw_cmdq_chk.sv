// Command queue checker

module cw_cmdq_chk #(
    parameter integer DEPTH = 512,
    parameter integer CQ_W  = 165,
    parameter integer CNT_W = 10
) (
    clk,
    rst_n,
    s_reserve,
    s_release,
    s_space,
    s_space_send,
    s_cmd_valid,
    s_cmd_data,
    m_cmd_valid,
    m_cmd_ready,
    m_cmd_data,
    used_reg
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [2:0] s_reserve;
  input wire [2:0] s_release;
  input wire s_space;
  input wire s_space_send;
  input wire s_cmd_valid;
  input wire [CW_CQ_W-1:0] s_cmd_data;
  input wire m_cmd_valid;
  input wire m_cmd_ready;
  input wire [CW_CQ_W-1:0] m_cmd_data;
  input wire [CNT_W-1:0] used_reg;

  localparam integer FIELD_W = CW_CQ_KIND_LSB - CW_CQ_NTF_EN_LSB;
  localparam integer SEND_ROOM = CW_SEND_ENTRIES - 1;

  // Entry kinds pushed
  wire [CW_CQ_KIND_W-1:0] push_kind = s_cmd_data[CW_CQ_KIND_LSB+:CW_CQ_KIND_W];
  wire [FIELD_W-1:0] push_fields = s_cmd_data[CW_CQ_KIND_LSB-1:CW_CQ_NTF_EN_LSB];
  wire push_send = s_cmd_valid && (push_kind == CW_CQ_KIND_CMD) &&
      (s_cmd_data[CW_CQ_CMD_LSB+:CW_CMD_W] == CW_CMD_SEND);
  wire push_send_data = s_cmd_valid && (push_kind == CW_CQ_KIND_SEND_DATA);

  // Count the data entries a send still owes
  logic [1:0] send_left_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      send_left_reg <= 2'd0;
    end else if (push_send) begin
      send_left_reg <= 2'(SEND_ROOM);
    end else if (send_left_reg != 2'd0) begin
      send_left_reg <= send_left_reg - 1'b1;
    end
  end

  // Model reserved slots and stored entries
  // The model updates in program order within an edge, so blocking
  // assignments are intended here.
  /* verilator lint_off BLKSEQ */
  int unsigned reserved;
  logic [CQ_W-1:0] stored[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved = 0;
      stored.delete();
    end else begin
      if ($past(rst_n)) begin
        assert (32'(used_reg) == reserved + stored.size())
        else $error("cw_cmdq_chk: occupancy %0d, model %0d", used_reg, reserved + stored.size());
      end

      if (s_cmd_valid) begin
        assert (reserved > 0)
        else $error("cw_cmdq_chk: push without a reserved slot");
        stored.push_back(s_cmd_data);
      end
      if (m_cmd_valid && m_cmd_ready) begin
        assert (stored.size() > 0)
        else $error("cw_cmdq_chk: pop from an empty queue");
        if (stored.size() > 0) begin
          assert (m_cmd_data == stored[0])
          else $error("cw_cmdq_chk: popped entry differs from the oldest push");
          void'(stored.pop_front());
        end
      end
      if (s_release != 3'd0) begin
        assert (reserved >= 32'(s_release) + (s_cmd_valid ? 1 : 0))
        else $error("cw_cmdq_chk: release of %0d without a reserved slot", s_release);
      end
      reserved = reserved + 32'(s_reserve) - 32'(s_release) - (s_cmd_valid ? 1 : 0);
    end
  end
  /* verilator lint_on BLKSEQ */

  // Bound the occupancy
  a_used_max :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_reg) <= DEPTH);
  a_space :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> s_space == (32'(used_reg) < DEPTH));
  a_space_send :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> s_space_send == (32'(used_reg) + SEND_ROOM <= DEPTH));
  a_reserve_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_reg) + 32'(s_reserve) <= DEPTH);

  // Keep the four entries of a send together
  a_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_cmd_valid |-> push_kind != 2'd3);
  a_send_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_send |=> (push_send_data && (push_fields == $past(
      push_fields
  ))) [* 3]);
  a_send_whole :
  assert property (@(posedge clk) disable iff (!rst_n) send_left_reg != 2'd0 |-> push_send_data);
  a_send_data_owed :
  assert property (@(posedge clk) disable iff (!rst_n) push_send_data |-> send_left_reg != 2'd0);
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cmd_valid && !m_cmd_ready |=> m_cmd_valid && $stable(
      m_cmd_data
  ));
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !s_space && !m_cmd_valid);

endmodule

bind cw_cmdq cw_cmdq_chk #(
    .DEPTH(DEPTH),
    .CQ_W (CW_CQ_W),
    .CNT_W(CNT_W)
) u_cw_cmdq_chk (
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
    .m_cmd_data  (m_cmd_data),
    .used_reg    (used_reg)
);
