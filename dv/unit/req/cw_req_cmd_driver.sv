// Command queue driver

module cw_req_cmd_driver
  import cw_req_tb_pkg::*;
(
    input wire clk,
    input wire rst_n,
    input wire dut_rst_n,

    output logic         cmd_valid,
    input  wire          cmd_ready,
    output logic [166:0] cmd_data
);

  int             gap_percent = 0;

  logic   [166:0] pending[$];
  longint         cycle = 0;
  longint         accepted = 0;
  longint         first_accept_cycle = -1;
  longint         last_accept_cycle = -1;
  bit             reset_ready_seen = 0;
  int             reset_edges = 0;

  task automatic push(input logic [166:0] entry);
    pending.push_back(entry);
  endtask

  function automatic void flush();
    pending.delete();
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && !cmd_valid;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // Check ready in reset, after the first edge has cleared the flops
    reset_edges = dut_rst_n ? 0 : reset_edges + 1;
    if (reset_edges > 1 && cmd_ready !== 1'b0 && !reset_ready_seen) begin
      report_error("s_cmd_ready not low during reset");
      reset_ready_seen = 1;
    end

    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd_data  <= 167'({6{$urandom}});
    end else begin
      bit next_valid;
      next_valid = cmd_valid;

      // Retire the accepted entry
      if (cmd_valid && cmd_ready && dut_rst_n) begin
        if (pending.size() > 0) void'(pending.pop_front());
        if (first_accept_cycle < 0) first_accept_cycle = cycle;
        last_accept_cycle = cycle;
        accepted++;
        next_valid = 0;
      end

      // Offer the next entry after a random gap
      if (!next_valid && pending.size() > 0 && !chance(gap_percent)) next_valid = 1;
      cmd_valid <= next_valid;
      if (next_valid) cmd_data <= pending[0];
      else if (!cmd_valid || cmd_ready) cmd_data <= 167'({6{$urandom}});
    end
  end

endmodule
