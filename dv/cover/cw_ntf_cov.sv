// Notification pipeline cover points

module cw_ntf_cov (
    clk,
    rst_n,
    ex_valid,
    ex_ntf_reg,
    ex_irq_reg,
    full,
    count_hit,
    msi_push
);

  input logic clk;
  input logic rst_n;
  input logic ex_valid;
  input logic ex_ntf_reg;
  input logic ex_irq_reg;
  input logic full;
  input logic count_hit;
  input logic msi_push;

  default clocking cb @(posedge clk);
  endclocking

  // Ring full
  ring_full_drop: cover property (disable iff (!rst_n) ex_valid && ex_ntf_reg && full);

  // Moderation, every MSI outside the count path comes from the holdoff check
  msi_by_count: cover property (disable iff (!rst_n)
      msi_push && ex_ntf_reg && ex_irq_reg && !full && count_hit);
  msi_by_holdoff: cover property (disable iff (!rst_n)
      msi_push && !(ex_ntf_reg && ex_irq_reg && !full && count_hit));

endmodule

bind cw_ntf_pipe cw_ntf_cov u_cov_ntf (
    .clk         (clk),
    .rst_n       (rst_n),
    .ex_valid    (ex_valid),
    .ex_ntf_reg  (ex_ntf_reg),
    .ex_irq_reg  (ex_irq_reg),
    .full        (full),
    .count_hit   (count_hit),
    .msi_push    (msi_push)
);
