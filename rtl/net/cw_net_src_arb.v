// Egress packet arbiter for one VC

module cw_net_src_arb #(
    parameter integer N = 2
) (
    clk,
    rst_n,
    s_valid,
    s_pop,
    s_beat,
    m_valid,
    m_pop,
    m_beat
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire [N-1:0] s_valid;
  output wire [N-1:0] s_pop;
  input wire [N*CW_NET_BEAT_W-1:0] s_beat;

  output wire m_valid;
  input wire m_pop;
  output wire [CW_NET_BEAT_W-1:0] m_beat;

  localparam integer TAIL_BIT = CW_BEAT_W + 1;
  localparam integer ABORT_BIT = CW_BEAT_W + 2;

  reg                         locked_reg;
  reg     [            N-1:0] owner_reg;
  wire    [            N-1:0] grant;
  wire    [            N-1:0] select;
  wire                        start;
  wire                        last_beat;
  reg     [CW_NET_BEAT_W-1:0] beat_mux;
  integer                     i;

  // Pick sources between packets
  cw_rr_arb #(
      .N(N)
  ) u_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (s_valid),
      .advance(start),
      .grant  (grant)
  );

  assign select = locked_reg ? owner_reg : grant;
  assign start  = m_pop && !locked_reg;

  // Steer the selected source
  always @(*) begin
    beat_mux = {CW_NET_BEAT_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      beat_mux = beat_mux | ({CW_NET_BEAT_W{select[i]}} & s_beat[i*CW_NET_BEAT_W+:CW_NET_BEAT_W]);
    end
  end

  assign m_valid = |(select & s_valid);
  assign m_beat = beat_mux;
  assign s_pop = select & {N{m_pop}};

  // Hold the grant to the tail
  assign last_beat = beat_mux[TAIL_BIT] || beat_mux[ABORT_BIT];

  always @(posedge clk) begin
    if (!rst_n) begin
      locked_reg <= 1'b0;
      owner_reg  <= {N{1'b0}};
    end else begin
      if (m_pop) begin
        locked_reg <= !last_beat;
      end
      if (start) begin
        owner_reg <= grant;
      end
    end
  end

endmodule
