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
  input wire s_reserve;
  input wire s_release;
  input wire s_space;
  input wire s_cmd_valid;
  input wire [CW_CQ_W-1:0] s_cmd_data;
  input wire m_cmd_valid;
  input wire m_cmd_ready;
  input wire [CW_CQ_W-1:0] m_cmd_data;
  input wire [CNT_W-1:0] used_reg;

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
      if (s_release) begin
        assert (reserved > (s_cmd_valid ? 1 : 0))
        else $error("cw_cmdq_chk: release without a reserved slot");
      end
      reserved = reserved + (s_reserve ? 1 : 0) - (s_release ? 1 : 0) - (s_cmd_valid ? 1 : 0);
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
  a_reserve_space :
  assert property (@(posedge clk) disable iff (!rst_n) s_reserve |-> s_space);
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
    .clk        (clk),
    .rst_n      (rst_n),
    .s_reserve  (s_reserve),
    .s_release  (s_release),
    .s_space    (s_space),
    .s_cmd_valid(s_cmd_valid),
    .s_cmd_data (s_cmd_data),
    .m_cmd_valid(m_cmd_valid),
    .m_cmd_ready(m_cmd_ready),
    .m_cmd_data (m_cmd_data),
    .used_reg   (used_reg)
);
