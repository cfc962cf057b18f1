// Get tracker free-tag pool

module cw_gtrk_pool (
    clk,
    rst_n,
    busy,
    next_tag,
    next_gen,
    take,
    avail,
    tag,
    gen
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // Tag state and next generation
  input wire [CW_NUM_TAGS-1:0] busy;
  output wire [CW_TAG_INDEX_W-1:0] next_tag;
  input wire [CW_GEN_W-1:0] next_gen;

  // Offered tag
  input wire take;
  output wire avail;
  output wire [CW_TAG_INDEX_W-1:0] tag;
  output wire [CW_GEN_W-1:0] gen;

  reg avail_reg;
  reg [CW_TAG_INDEX_W-1:0] tag_reg;
  reg [CW_GEN_W-1:0] gen_reg;
  reg [CW_TAG_INDEX_W-1:0] start_reg;

  // Pick a free tag other than the one on offer
  // Round robin reuses a tag as late as possible.
  wire [CW_NUM_TAGS-1:0] offered = {{(CW_NUM_TAGS - 1) {1'b0}}, avail_reg} << tag_reg;
  wire next_found;

  cw_gtrk_pick u_pick (
      .request(~busy & ~offered),
      .start  (start_reg),
      .found  (next_found),
      .index  (next_tag)
  );

  wire load = next_found && (!avail_reg || take);

  // Hold the offer until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      avail_reg <= 1'b0;
    end else begin
      avail_reg <= load || (avail_reg && !take);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_reg   <= {CW_TAG_INDEX_W{1'b0}};
      gen_reg   <= {CW_GEN_W{1'b0}};
      start_reg <= {CW_TAG_INDEX_W{1'b0}};
    end else if (load) begin
      tag_reg   <= next_tag;
      gen_reg   <= next_gen;
      start_reg <= next_tag + 1'b1;
    end
  end

  assign avail = avail_reg;
  assign tag   = tag_reg;
  assign gen   = gen_reg;

endmodule
