// Teardown sequence cover points

module cw_td_cov (
    clk,
    rst_n,
    start,
    finish,
    busy_reg,
    mark_reg,
    td_mark_ready,
    marker_seen,
    td_tags_clear,
    inbound_closed,
    td_ntf_idle
);

  input logic clk;
  input logic rst_n;
  input logic start;
  input logic finish;
  input logic busy_reg;
  input logic mark_reg;
  input logic td_mark_ready;
  input logic marker_seen;
  input logic td_tags_clear;
  input logic inbound_closed;
  input logic td_ntf_idle;

  default clocking cb @(posedge clk);
  endclocking

  // Each phase, and each condition the finish waits on
  teardown_start: cover property (disable iff (!rst_n) start);
  teardown_marker_sent: cover property (disable iff (!rst_n) mark_reg && td_mark_ready);
  teardown_wait_marker: cover property (disable iff (!rst_n) busy_reg && !mark_reg && !marker_seen);
  teardown_wait_tags: cover property (disable iff (!rst_n) busy_reg && marker_seen && !td_tags_clear);
  teardown_wait_inbound: cover property (disable iff (!rst_n)
      busy_reg && marker_seen && td_tags_clear && !inbound_closed);
  teardown_wait_notifications: cover property (disable iff (!rst_n)
      busy_reg && marker_seen && td_tags_clear && inbound_closed && !td_ntf_idle);
  teardown_finish: cover property (disable iff (!rst_n) finish);

endmodule

bind cw_reg_td cw_td_cov u_cov_td (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .finish        (finish),
    .busy_reg      (busy_reg),
    .mark_reg      (mark_reg),
    .td_mark_ready (td_mark_ready),
    .marker_seen   (marker_seen),
    .td_tags_clear (td_tags_clear),
    .inbound_closed(inbound_closed),
    .td_ntf_idle   (td_ntf_idle)
);
