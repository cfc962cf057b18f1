// Receive unit cover points

module cw_rcv_cov (
    clk,
    rst_n,
    s_slot_valid,
    s_slot_ready,
    s_slot_ctx,
    m_ans_valid,
    m_ans_code,
    m_ans_slot,
    m_ans_phase,
    s_recb_valid,
    s_recb_ctx,
    s_rcvop_valid,
    s_rcvop_ready,
    s_rcvop_write,
    s_rcvop_ctx,
    s_rcvop_index,
    s_rcvop_wdata,
    s_rcvop_wstrb,
    m_rcvop_valid,
    m_rcvop_rdata,
    td_start,
    td_ctx
);

  `include "cw_rma_defs.vh"

  localparam int StatusDrainedBit = 1;

  input logic clk;
  input logic rst_n;
  input logic s_slot_valid;
  input logic s_slot_ready;
  input logic [CW_CTX_W-1:0] s_slot_ctx;
  input logic m_ans_valid;
  input logic [CW_ERR_W-1:0] m_ans_code;
  input logic [CW_NE_SLOT_W-1:0] m_ans_slot;
  input logic m_ans_phase;
  input logic s_recb_valid;
  input logic [CW_CTX_W-1:0] s_recb_ctx;
  input logic s_rcvop_valid;
  input logic s_rcvop_ready;
  input logic s_rcvop_write;
  input logic [CW_CTX_W-1:0] s_rcvop_ctx;
  input logic [CW_RCVOP_INDEX_W-1:0] s_rcvop_index;
  input logic [CW_REG_DATA_W-1:0] s_rcvop_wdata;
  input logic [CW_REG_STRB_W-1:0] s_rcvop_wstrb;
  input logic m_rcvop_valid;
  input logic [CW_REG_DATA_W-1:0] m_rcvop_rdata;
  input logic td_start;
  input logic [CW_CTX_W-1:0] td_ctx;

  typedef struct packed {
    logic [CW_CTX_W-1:0] ctx;
    logic [7:0] clears;
  } slot_request_t;

  typedef struct packed {
    logic [CW_CTX_W-1:0] ctx;
    logic drain_check;
    logic [7:0] enables;
  } reg_request_t;

  // Requests in flight, each port answered in request order
  slot_request_t slot_queue[$];
  reg_request_t reg_queue[$];

  // Ring state as seen at the ports
  // The owed count is a lower bound of the unit's own, because a slot counts from its answer
  // and a record's B from its report. A point that rests on it never counts a ring that has
  // drained.
  logic enable_seen[CW_NUM_CTX];
  logic [CW_RECV_COUNT_W-1:0] owed[CW_NUM_CTX];
  logic owed_while_off[CW_NUM_CTX];
  logic drained_read[CW_NUM_CTX];
  logic refused_seen[CW_NUM_CTX];
  logic [7:0] clears[CW_NUM_CTX];
  logic [7:0] enables[CW_NUM_CTX];
  logic phase_known[CW_NUM_CTX];
  logic last_phase[CW_NUM_CTX];
  logic [1:0] report_age[CW_NUM_CTX];

  // Points seen at the last clock edge
  logic refused_flag_clear_seen;
  logic wrap_phase_clear_seen;
  logic wrap_phase_set_seen;
  logic report_then_op_seen;
  logic move_ignored_seen;
  logic move_after_drain_seen;

  // Follow the rings
  // The points are decided from the state before this edge's events and counted one cycle
  // later, so that no point depends on the order in which the simulator runs this block. The
  // ring state is read only here, so it is updated with blocking assignments in event order.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_queue.delete();
      reg_queue.delete();
      for (int ctx = 0; ctx < CW_NUM_CTX; ctx++) begin
        enable_seen[ctx] = 1'b0;
        owed[ctx] = '0;
        owed_while_off[ctx] = 1'b0;
        drained_read[ctx] = 1'b0;
        refused_seen[ctx] = 1'b0;
        clears[ctx] = '0;
        enables[ctx] = '0;
        phase_known[ctx] = 1'b0;
        last_phase[ctx] = 1'b0;
        report_age[ctx] = '0;
      end
      refused_flag_clear_seen <= 1'b0;
      wrap_phase_clear_seen <= 1'b0;
      wrap_phase_set_seen <= 1'b0;
      report_then_op_seen <= 1'b0;
      move_ignored_seen <= 1'b0;
      move_after_drain_seen <= 1'b0;
    end else begin
      logic slot_take;
      logic rcvop_take;
      logic status_clear;
      logic enable_write;
      logic move;
      logic accepted;
      logic answered;
      slot_request_t answer;

      // Decode this cycle's port events
      slot_take = s_slot_valid && s_slot_ready;
      rcvop_take = s_rcvop_valid && s_rcvop_ready;
      status_clear = rcvop_take && s_rcvop_write && s_rcvop_index == CW_RCVOP_STATUS &&
          s_rcvop_wstrb[0] && s_rcvop_wdata[0];
      enable_write = rcvop_take && s_rcvop_write && s_rcvop_index == CW_RCVOP_CTRL &&
          s_rcvop_wstrb[0];
      move = rcvop_take && s_rcvop_write && (s_rcvop_index == CW_RCVOP_BASE_LO ||
          s_rcvop_index == CW_RCVOP_BASE_HI || s_rcvop_index == CW_RCVOP_SIZE);
      answered = m_ans_valid && slot_queue.size() != 0;
      answer = answered ? slot_queue[0] : '0;
      accepted = answered && m_ans_code == CW_ERR_NONE;

      // Decide the points
      refused_flag_clear_seen <= status_clear && refused_seen[s_rcvop_ctx];
      wrap_phase_clear_seen <= accepted && m_ans_slot == '0 && !m_ans_phase &&
          phase_known[answer.ctx] && last_phase[answer.ctx];
      wrap_phase_set_seen <= accepted && m_ans_slot == '0 && m_ans_phase &&
          phase_known[answer.ctx] && !last_phase[answer.ctx];
      report_then_op_seen <= (slot_take && report_age[s_slot_ctx] != '0) ||
          (rcvop_take && report_age[s_rcvop_ctx] != '0);
      move_ignored_seen <= move && !enable_seen[s_rcvop_ctx] && owed[s_rcvop_ctx] != '0;
      move_after_drain_seen <= move && !enable_seen[s_rcvop_ctx] && drained_read[s_rcvop_ctx];

      // Take an answer
      if (answered) begin
        void'(slot_queue.pop_front());
        if (accepted) begin
          owed[answer.ctx] = owed[answer.ctx] + 1'b1;
          owed_while_off[answer.ctx] = owed_while_off[answer.ctx] || !enable_seen[answer.ctx];
          phase_known[answer.ctx] = 1'b1;
          last_phase[answer.ctx] = m_ans_phase;
        end
        if (m_ans_code == CW_ERR_RECV_FULL && clears[answer.ctx] == answer.clears) begin
          refused_seen[answer.ctx] = 1'b1;
        end
      end

      // Queue a slot request
      // A refused flag counts only if no clear was written while its request was in flight.
      if (slot_take) begin
        slot_queue.push_back('{
            ctx: s_slot_ctx,
            clears: clears[s_slot_ctx]
        });
      end

      // Count a record's B, and age the reports that an operation would take forwarded
      for (int ctx = 0; ctx < CW_NUM_CTX; ctx++) begin
        report_age[ctx] = {report_age[ctx][0], 1'b0};
      end
      if (s_recb_valid && owed[s_recb_ctx] != '0) begin
        owed[s_recb_ctx] = owed[s_recb_ctx] - 1'b1;
      end
      if (s_recb_valid) begin
        report_age[s_recb_ctx][0] = 1'b1;
      end

      // Take a register answer
      if (m_rcvop_valid && reg_queue.size() != 0) begin
        reg_request_t request;
        request = reg_queue.pop_front();
        if (request.drain_check && enables[request.ctx] == request.enables &&
            m_rcvop_rdata[StatusDrainedBit]) begin
          drained_read[request.ctx] = 1'b1;
        end
      end

      // Queue a register operation
      // A status read counts for a drain only on a disabled ring that was seen owing records.
      if (rcvop_take) begin
        reg_queue.push_back('{
            ctx: s_rcvop_ctx,
            drain_check: !s_rcvop_write && s_rcvop_index == CW_RCVOP_STATUS &&
                !enable_seen[s_rcvop_ctx] && owed_while_off[s_rcvop_ctx],
            enables: enables[s_rcvop_ctx]
        });
      end

      // Apply register writes
      if (status_clear) begin
        clears[s_rcvop_ctx] = clears[s_rcvop_ctx] + 1'b1;
        refused_seen[s_rcvop_ctx] = 1'b0;
      end
      if (enable_write) begin
        enable_seen[s_rcvop_ctx] = s_rcvop_wdata[0];
        if (s_rcvop_wdata[0]) begin
          enables[s_rcvop_ctx] = enables[s_rcvop_ctx] + 1'b1;
          owed_while_off[s_rcvop_ctx] = 1'b0;
          drained_read[s_rcvop_ctx] = 1'b0;
        end else begin
          owed_while_off[s_rcvop_ctx] = owed_while_off[s_rcvop_ctx] || owed[s_rcvop_ctx] != '0;
        end
      end
      if (move) begin
        phase_known[s_rcvop_ctx] = 1'b0;
      end

      // Stop the ring at teardown
      if (td_start) begin
        enable_seen[td_ctx] = 1'b0;
        owed_while_off[td_ctx] = owed_while_off[td_ctx] || owed[td_ctx] != '0;
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  default clocking cb @(posedge clk);
  endclocking

  // Refusals and the refused flag
  recv_disabled: cover property (disable iff (!rst_n)
      m_ans_valid && m_ans_code == CW_ERR_RECV_DISABLED);
  recv_full: cover property (disable iff (!rst_n) m_ans_valid && m_ans_code == CW_ERR_RECV_FULL);
  refused_flag_clear: cover property (disable iff (!rst_n) refused_flag_clear_seen);

  // Wraps, each flip of the phase at slot 0
  ring_wrap_phase_clear: cover property (disable iff (!rst_n) wrap_phase_clear_seen);
  ring_wrap_phase_set: cover property (disable iff (!rst_n) wrap_phase_set_seen);

  // An operation one or two cycles after a record report of its context, so that the report's
  // returned count is forwarded into it
  report_then_op: cover property (disable iff (!rst_n) report_then_op_seen);

  // Base and size writes on a disabled ring, before and after it drains
  move_ignored_not_drained: cover property (disable iff (!rst_n) move_ignored_seen);
  move_after_drain: cover property (disable iff (!rst_n) move_after_drain_seen);

  // Only the enable and refused-flag bits of a write matter here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, s_rcvop_wdata[CW_REG_DATA_W-1:1], s_rcvop_wstrb[CW_REG_STRB_W-1:1]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind cw_rcv cw_rcv_cov u_cov_rcv (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_slot_valid (s_slot_valid),
    .s_slot_ready (s_slot_ready),
    .s_slot_ctx   (s_slot_ctx),
    .m_ans_valid  (m_ans_valid),
    .m_ans_code   (m_ans_code),
    .m_ans_slot   (m_ans_slot),
    .m_ans_phase  (m_ans_phase),
    .s_recb_valid (s_recb_valid),
    .s_recb_ctx   (s_recb_ctx),
    .s_rcvop_valid(s_rcvop_valid),
    .s_rcvop_ready(s_rcvop_ready),
    .s_rcvop_write(s_rcvop_write),
    .s_rcvop_ctx  (s_rcvop_ctx),
    .s_rcvop_index(s_rcvop_index),
    .s_rcvop_wdata(s_rcvop_wdata),
    .s_rcvop_wstrb(s_rcvop_wstrb),
    .m_rcvop_valid(m_rcvop_valid),
    .m_rcvop_rdata(m_rcvop_rdata),
    .td_start     (td_start),
    .td_ctx       (td_ctx)
);
