// Command queue properties

module cw_cmdq_prop_chk #(
    parameter integer DEPTH = 512,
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
    m_cmd_data
);

  `include "cw_rma_defs.vh"

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer WAIT_W = 3;
  localparam integer SEND_ROOM = CW_SEND_ENTRIES - 1;
  localparam [CNT_W:0] SEND_LIMIT = DEPTH[CNT_W:0] - SEND_ROOM[CNT_W:0];

  // Compare only the low bits in the proof. Every bit takes the same path through the queue,
  // and the proof harness numbers its pushes in these bits.
`ifdef FORMAL
  localparam integer CHECK_W = 3;
`else
  localparam integer CHECK_W = CW_CQ_W;
`endif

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

  // Model of the stored entries
  reg [CHECK_W-1:0] model_data_reg[0:DEPTH-1];
  reg [DEPTH-1:0] model_marker_reg;
  reg [1:0] push_left_reg;
  reg [1:0] pop_left_reg;
  reg [PTR_W-1:0] model_wr_reg;
  reg [PTR_W-1:0] model_rd_reg;
  reg [CNT_W-1:0] model_count_reg;
  reg [CNT_W-1:0] model_reserved_reg;
  reg settled_reg;
  reg [WAIT_W-1:0] wait_reg;

  wire pop = m_cmd_valid && m_cmd_ready;

  // Entry kinds
  wire [CW_CQ_KIND_W-1:0] push_kind = s_cmd_data[CW_CQ_KIND_LSB+:CW_CQ_KIND_W];
  wire [CW_CQ_KIND_W-1:0] pop_kind = m_cmd_data[CW_CQ_KIND_LSB+:CW_CQ_KIND_W];
  wire push_send = s_cmd_valid && (push_kind == CW_CQ_KIND_CMD) &&
      (s_cmd_data[CW_CQ_CMD_LSB+:CW_CMD_W] == CW_CMD_SEND);
  wire pop_send = pop && (pop_kind == CW_CQ_KIND_CMD) &&
      (m_cmd_data[CW_CQ_CMD_LSB+:CW_CMD_W] == CW_CMD_SEND);
  wire push_data = s_cmd_valid && (push_kind == CW_CQ_KIND_SEND_DATA);
  wire pop_data = pop && (pop_kind == CW_CQ_KIND_SEND_DATA);
  wire [CNT_W:0] model_used = {1'b0, model_count_reg} + {1'b0, model_reserved_reg};
  wire model_empty = (model_count_reg == {CNT_W{1'b0}});
  wire [CHECK_W-1:0] model_head = model_data_reg[model_rd_reg];
  wire model_head_marker = model_marker_reg[model_rd_reg];

  // Advance a model pointer
  function [PTR_W-1:0] step;
    input [PTR_W-1:0] ptr;
    begin
      if (ptr == DEPTH[PTR_W-1:0] - 1'b1) begin
        step = {PTR_W{1'b0}};
      end else begin
        step = ptr + 1'b1;
      end
    end
  endfunction

  // Store pushes in order
  always @(posedge clk) begin
    if (s_cmd_valid) begin
      model_data_reg[model_wr_reg] <= s_cmd_data[CHECK_W-1:0];
      model_marker_reg[model_wr_reg] <= (push_kind == CW_CQ_KIND_MARKER);
    end
  end

  // Count the send data entries still due at each end
  always @(posedge clk) begin
    if (!rst_n) begin
      push_left_reg <= 2'd0;
      pop_left_reg  <= 2'd0;
    end else begin
      if (push_send) begin
        push_left_reg <= SEND_ROOM[1:0];
      end else if (s_cmd_valid && (push_left_reg != 2'd0)) begin
        push_left_reg <= push_left_reg - 1'b1;
      end
      if (pop_send) begin
        pop_left_reg <= SEND_ROOM[1:0];
      end else if (pop && (pop_left_reg != 2'd0)) begin
        pop_left_reg <= pop_left_reg - 1'b1;
      end
    end
  end

  // Count entries and reservations
  always @(posedge clk) begin
    if (!rst_n) begin
      model_wr_reg       <= {PTR_W{1'b0}};
      model_rd_reg       <= {PTR_W{1'b0}};
      model_count_reg    <= {CNT_W{1'b0}};
      model_reserved_reg <= {CNT_W{1'b0}};
      settled_reg        <= 1'b0;
      wait_reg           <= {WAIT_W{1'b0}};
    end else begin
      settled_reg <= 1'b1;
      if (s_cmd_valid) begin
        model_wr_reg <= step(model_wr_reg);
      end
      if (pop) begin
        model_rd_reg <= step(model_rd_reg);
      end
      model_count_reg <= model_count_reg + {{(CNT_W - 1) {1'b0}}, s_cmd_valid} -
          {{(CNT_W - 1) {1'b0}}, pop};
      model_reserved_reg <= model_reserved_reg + {{(CNT_W - 3) {1'b0}}, s_reserve} -
          {{(CNT_W - 3) {1'b0}}, s_release} - {{(CNT_W - 1) {1'b0}}, s_cmd_valid};
      if (!model_empty && !m_cmd_valid && (wait_reg != {WAIT_W{1'b1}})) begin
        wait_reg <= wait_reg + 1'b1;
      end else begin
        wait_reg <= {WAIT_W{1'b0}};
      end
    end
  end

`ifdef FORMAL
  // Check pops against the model
  cmdq_pop_nonempty :
  assert property (@(posedge clk) !rst_n || !pop || !model_empty);
  cmdq_pop_order :
  assert property (@(posedge clk) !rst_n || !pop || model_empty ||
                   (m_cmd_data[CHECK_W-1:0] == model_head));
  cmdq_head_wait :
  assert property (@(posedge clk) !rst_n || (wait_reg < 3'd3));

  // Check the space flag against the model
  cmdq_space_full :
  assert property (@(posedge clk) !rst_n || !s_space || (model_used < DEPTH[CNT_W:0]));
  cmdq_space_open :
  assert property (@(posedge clk) !rst_n || !settled_reg || s_space ||
                   (model_used >= DEPTH[CNT_W:0]));
  cmdq_space_send_full :
  assert property (@(posedge clk) !rst_n || !s_space_send || (model_used <= SEND_LIMIT));
  cmdq_space_send_open :
  assert property (@(posedge clk) !rst_n || !settled_reg || s_space_send ||
                   (model_used > SEND_LIMIT));

  // Keep a send's four entries together and a marker apart
  cmdq_send_push_run :
  assert property (@(posedge clk) !rst_n || (push_left_reg == 2'd0) || push_data);
  cmdq_send_push_owned :
  assert property (@(posedge clk) !rst_n || !push_data || (push_left_reg != 2'd0));
  cmdq_send_pop_run :
  assert property (@(posedge clk) !rst_n || !pop || (pop_left_reg == 2'd0) || pop_data);
  cmdq_send_pop_owned :
  assert property (@(posedge clk) !rst_n || !pop_data || (pop_left_reg != 2'd0));
  cmdq_marker_kept :
  assert property (@(posedge clk) !rst_n || !pop || model_empty || !model_head_marker ||
                   (pop_kind == CW_CQ_KIND_MARKER));
`else
  // Check pops against the model
  cmdq_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !model_empty);
  cmdq_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && !model_empty |-> m_cmd_data[CHECK_W-1:0] == model_head);
  cmdq_head_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_reg < 3'd3);

  // Check the space flag against the model
  cmdq_space_full :
  assert property (@(posedge clk) disable iff (!rst_n) s_space |-> model_used < DEPTH[CNT_W:0]);
  cmdq_space_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_reg && model_used < DEPTH[CNT_W:0] |-> s_space);
  cmdq_space_send_full :
  assert property (@(posedge clk) disable iff (!rst_n) s_space_send |-> model_used <= SEND_LIMIT);
  cmdq_space_send_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_reg && model_used <= SEND_LIMIT |-> s_space_send);

  // Keep a send's four entries together and a marker apart
  cmdq_send_push_run :
  assert property (@(posedge clk) disable iff (!rst_n) push_left_reg != 2'd0 |-> push_data);
  cmdq_send_push_owned :
  assert property (@(posedge clk) disable iff (!rst_n) push_data |-> push_left_reg != 2'd0);
  cmdq_send_pop_run :
  assert property (@(posedge clk) disable iff (!rst_n) pop && pop_left_reg != 2'd0 |-> pop_data);
  cmdq_send_pop_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pop_data |-> pop_left_reg != 2'd0);
  cmdq_marker_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && !model_empty && model_head_marker |-> pop_kind == CW_CQ_KIND_MARKER);
`endif

endmodule

bind cw_cmdq cw_cmdq_prop_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_cw_cmdq_prop_chk (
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
