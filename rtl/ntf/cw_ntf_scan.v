// Notification holdoff scanner

module cw_ntf_scan (
    clk,
    rst_n,
    others_valid,
    scan_valid,
    scan_urgent,
    scan_ctx,
    scan_grant,
    wb_valid,
    wb_ctx,
    wb_armed,
    force_msi
);

  `include "cw_rma_defs.vh"

  localparam integer GROUP_BITS = 3;
  localparam integer GROUP = 1 << GROUP_BITS;
  localparam integer GROUP_W = CW_CTX_W - GROUP_BITS;
  localparam integer WAIT_W = 3;
  localparam [WAIT_W-1:0] WAIT_LIMIT = 3'd3;

  input wire clk;
  input wire rst_n;

  // Arbitration
  input wire others_valid;
  output wire scan_valid;
  output wire scan_urgent;
  output wire [CW_CTX_W-1:0] scan_ctx;
  input wire scan_grant;

  // Write-back armed flags
  input wire wb_valid;
  input wire [CW_CTX_W-1:0] wb_ctx;
  input wire wb_armed;

  // Contexts owed an MSI
  input wire [CW_NUM_CTX-1:0] force_msi;

  reg [CW_NUM_CTX-1:0] armed_reg;
  reg [GROUP_W-1:0] group_reg;
  reg [GROUP-1:0] visited_reg;
  reg [WAIT_W-1:0] wait_reg;

  // Visit eight contexts per cycle
  // Only armed contexts and those owed an MSI ask for a slot. The armed flags copy every
  // write-back and lag the ring state by at most the pipeline depth, and a context armed in
  // that window is caught on the next sweep.
  wire [CW_NUM_CTX-1:0] wanted = armed_reg | force_msi;
  wire [GROUP-1:0] candidates = wanted[{group_reg, {GROUP_BITS{1'b0}}}+:GROUP] & ~visited_reg;
  wire [GROUP-1:0] first = candidates & ~(candidates - 1'b1);
  wire [GROUP-1:0] rest = candidates & ~first;
  wire hit = (candidates != {GROUP{1'b0}});
  wire force_slot = (wait_reg == WAIT_LIMIT);
  wire group_done = !hit || (scan_grant && (rest == {GROUP{1'b0}}));

  // Encode the first candidate
  reg [GROUP_BITS-1:0] first_index;
  integer bit_index;

  always @* begin
    first_index = {GROUP_BITS{1'b0}};
    for (bit_index = 0; bit_index < GROUP; bit_index = bit_index + 1) begin
      if (first[bit_index]) begin
        first_index = first_index | bit_index[GROUP_BITS-1:0];
      end
    end
  end

  assign scan_valid = rst_n && hit && (force_slot || !others_valid);
  assign scan_urgent = force_slot;
  assign scan_ctx = {group_reg, first_index};

  // Track armed contexts
  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg <= {CW_NUM_CTX{1'b0}};
    end else if (wb_valid) begin
      armed_reg[wb_ctx] <= wb_armed;
    end
  end

  // Step the group, count the wait
  always @(posedge clk) begin
    if (!rst_n) begin
      group_reg   <= {GROUP_W{1'b0}};
      visited_reg <= {GROUP{1'b0}};
      wait_reg    <= {WAIT_W{1'b0}};
    end else begin
      if (group_done) begin
        group_reg   <= group_reg + 1'b1;
        visited_reg <= {GROUP{1'b0}};
      end else if (scan_grant) begin
        visited_reg <= visited_reg | first;
      end
      if (!hit || scan_grant) begin
        wait_reg <= {WAIT_W{1'b0}};
      end else if (!force_slot) begin
        wait_reg <= wait_reg + 1'b1;
      end
    end
  end

endmodule
