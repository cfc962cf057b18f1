// Egress flit output checker

module cw_flit_out_chk #(
    parameter integer SIDE_W = 3,
    parameter [SIDE_W-1:0] FIRST_SIDE = {SIDE_W{1'b0}}
) (
    clk,
    rst_n,
    op_valid,
    op_second,
    s_flit_valid,
    pair_push,
    queue_push,
    queue_ready,
    queue_pop,
    queue_count,
    credit,
    flit_credit,
    pipe_empty,
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_data,
    m_pkt_side
);

  `include "cw_rma_defs.vh"

  localparam integer FLIT_DEPTH = CW_OUT_FLITS;
  localparam integer FLIT_COUNT_W = $clog2(FLIT_DEPTH + 1);
  localparam integer PLACES_W = FLIT_COUNT_W + 2;

  input wire clk;
  input wire rst_n;
  input wire op_valid;
  input wire op_second;
  input wire s_flit_valid;
  input wire pair_push;
  input wire queue_push;
  input wire queue_ready;
  input wire queue_pop;
  input wire [FLIT_COUNT_W-1:0] queue_count;
  input wire [FLIT_COUNT_W-1:0] credit;
  input wire flit_credit;
  input wire pipe_empty;
  input wire m_pkt_valid;
  input wire m_pkt_ready;
  input wire [CW_BEAT_W-1:0] m_pkt_data;
  input wire [SIDE_W-1:0] m_pkt_side;

  // Track the open pair and the beat half on the port
  reg                     open_reg;
  reg  [FLIT_COUNT_W-1:0] reserved_reg;
  reg                     second_half_reg;

  wire                    first_issue = op_valid && !op_second;
  wire                    second_issue = op_valid && op_second;
  wire                    beat_taken = m_pkt_valid && m_pkt_ready;
  wire [    PLACES_W-1:0] places = {2'b00, credit} + {2'b00, queue_count} + {2'b00, reserved_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg        <= 1'b0;
      reserved_reg    <= '0;
      second_half_reg <= 1'b0;
    end else begin
      if (first_issue) begin
        open_reg <= 1'b1;
      end else if (second_issue) begin
        open_reg <= 1'b0;
      end
      reserved_reg <= reserved_reg + first_issue - pair_push;
      if (beat_taken) begin
        second_half_reg <= !second_half_reg;
      end
    end
  end

  // Check that beats come in pairs, a first beat and then a second
  pair_first_then_second :
  assert property (@(posedge clk) disable iff (!rst_n) first_issue |-> !open_reg);

  pair_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) second_issue |-> open_reg);

  // Check that a first beat and a whole flit are issued only with a credit
  first_beat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) first_issue |-> flit_credit);

  whole_flit_credit :
  assert property (@(posedge clk) disable iff (!rst_n) s_flit_valid |-> flit_credit);

  // Check that a whole flit enters only between packets, with the rotation stages empty
  whole_flit_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_flit_valid |-> pipe_empty && !open_reg && !op_valid);

  // Check that the queue never overflows
  queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_ready);

  // Check that every flit place is free, reserved by a first beat or filled in the queue
  credit_balance :
  assert property (@(posedge clk) disable iff (!rst_n) places == FLIT_DEPTH[PLACES_W-1:0]);

  credit_limit :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= FLIT_DEPTH[FLIT_COUNT_W-1:0]);

  // Check that a flit leaves with its second beat
  pop_on_second_half :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> second_half_reg && beat_taken);

  // Check that a beat is held until the port takes it
  wire beat_waits = m_pkt_valid && !m_pkt_ready;

  beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) beat_waits |=> m_pkt_valid);

  beat_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) beat_waits |=> $stable(m_pkt_data));

  beat_side_held :
  assert property (@(posedge clk) disable iff (!rst_n) beat_waits |=> $stable(m_pkt_side));

  // Check that first-beat side bits show only with the first beat and the others with the second
  first_side_on_first_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pkt_valid && second_half_reg |-> (m_pkt_side & FIRST_SIDE) == '0);

  second_side_on_second_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pkt_valid && !second_half_reg |-> (m_pkt_side & ~FIRST_SIDE) == '0);

endmodule

bind cw_flit_out cw_flit_out_chk #(
    .SIDE_W    (SIDE_W),
    .FIRST_SIDE(FIRST_SIDE)
) u_cw_flit_out_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .op_valid    (op_valid),
    .op_second   (op_second),
    .s_flit_valid(s_flit_valid),
    .pair_push   (pair_push),
    .queue_push  (queue_push),
    .queue_ready (queue_ready_unused),
    .queue_pop   (queue_pop),
    .queue_count (queue_count_unused),
    .credit      (credit_reg),
    .flit_credit (flit_credit),
    .pipe_empty  (pipe_empty),
    .m_pkt_valid (m_pkt_valid),
    .m_pkt_ready (m_pkt_ready),
    .m_pkt_data  (m_pkt_data),
    .m_pkt_side  (m_pkt_side)
);
