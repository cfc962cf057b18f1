// Register file cover points

module cw_reg_cov (
    clk,
    rst_n,
    late_drop,
    stale_drop,
    s_mw_valid,
    s_mw_ready,
    s_mr_valid,
    s_mr_ready
);

  input logic clk;
  input logic rst_n;
  input logic late_drop;
  input logic stale_drop;
  input logic s_mw_valid;
  input logic s_mw_ready;
  input logic s_mr_valid;
  input logic s_mr_ready;

  default clocking cb @(posedge clk);
  endclocking

  // Dropped replies
  late_reply: cover property (disable iff (!rst_n) late_drop);
  stale_reply: cover property (disable iff (!rst_n) stale_drop);

  // Management accesses
  management_put: cover property (disable iff (!rst_n) s_mw_valid && s_mw_ready);
  management_get: cover property (disable iff (!rst_n) s_mr_valid && s_mr_ready);

endmodule

bind cw_reg cw_reg_cov u_cov_reg (
    .clk       (clk),
    .rst_n     (rst_n),
    .late_drop (late_drop),
    .stale_drop(stale_drop),
    .s_mw_valid(s_mw_valid),
    .s_mw_ready(s_mw_ready),
    .s_mr_valid(s_mr_valid),
    .s_mr_ready(s_mr_ready)
);
