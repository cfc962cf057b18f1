// Get tracker held completion entries

module cw_gtrk_hold (
    clk,
    rst_n,
    capture,
    capture_tag,
    capture_gen,
    capture_ctx,
    capture_irq,
    capture_entry,
    look_tag,
    look_gen,
    hit,
    hit_ctx,
    hit_irq,
    hit_entry,
    take,
    release_valid,
    release_tag
);

  `include "cw_rma_defs.vh"

  localparam integer ENTRIES = 4;
  localparam integer INDEX_W = $clog2(ENTRIES);

  input wire clk;
  input wire rst_n;

  // Capture at a chunk claim
  input wire capture;
  input wire [CW_TAG_INDEX_W-1:0] capture_tag;
  input wire [CW_GEN_W-1:0] capture_gen;
  input wire [CW_CTX_W-1:0] capture_ctx;
  input wire capture_irq;
  input wire [CW_NE_W-1:0] capture_entry;

  // Lookup by the write completion
  input wire [CW_TAG_INDEX_W-1:0] look_tag;
  input wire [CW_GEN_W-1:0] look_gen;
  output wire hit;
  output wire [CW_CTX_W-1:0] hit_ctx;
  output wire hit_irq;
  output wire [CW_NE_W-1:0] hit_entry;

  // Take or release
  input wire take;
  input wire release_valid;
  input wire [CW_TAG_INDEX_W-1:0] release_tag;

  reg [ENTRIES-1:0] valid_reg;
  reg [CW_TAG_INDEX_W-1:0] tag_reg[0:ENTRIES-1];
  reg [CW_GEN_W-1:0] gen_reg[0:ENTRIES-1];
  reg [CW_CTX_W-1:0] ctx_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] irq_reg;
  reg [CW_NE_W-1:0] entry_reg[0:ENTRIES-1];

  // Match lookup, capture and release tags
  reg [ENTRIES-1:0] look_match;
  reg [ENTRIES-1:0] capture_match;
  reg [ENTRIES-1:0] release_match;
  reg [INDEX_W-1:0] hit_index;
  reg [INDEX_W-1:0] free_index;
  reg free_found;
  integer index;

  always @(*) begin
    look_match = {ENTRIES{1'b0}};
    capture_match = {ENTRIES{1'b0}};
    release_match = {ENTRIES{1'b0}};
    hit_index = {INDEX_W{1'b0}};
    free_index = {INDEX_W{1'b0}};
    free_found = 1'b0;
    for (index = ENTRIES - 1; index >= 0; index = index - 1) begin
      look_match[index] = valid_reg[index] && (tag_reg[index] == look_tag) &&
          (gen_reg[index] == look_gen);
      capture_match[index] = valid_reg[index] && (tag_reg[index] == capture_tag);
      release_match[index] = valid_reg[index] && (tag_reg[index] == release_tag);
      if (look_match[index]) begin
        hit_index = index[INDEX_W-1:0];
      end
      if (!valid_reg[index]) begin
        free_index = index[INDEX_W-1:0];
        free_found = 1'b1;
      end
    end
  end

  // Hold a tag at most once
  // The first chunk that finds room captures it.
  wire capture_room = free_found && (capture_match == {ENTRIES{1'b0}});
  assign hit = (look_match != {ENTRIES{1'b0}});
  assign hit_ctx = ctx_reg[hit_index];
  assign hit_irq = irq_reg[hit_index];
  assign hit_entry = entry_reg[hit_index];

  wire capture_fire = capture && capture_room;
  wire [ENTRIES-1:0] take_mask = {{(ENTRIES - 1) {1'b0}}, take} << hit_index;
  wire [ENTRIES-1:0] release_mask = release_match & {ENTRIES{release_valid}};
  wire [ENTRIES-1:0] capture_mask = {{(ENTRIES - 1) {1'b0}}, capture_fire} << free_index;

  // Track live entries
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~take_mask & ~release_mask) | capture_mask;
    end
  end

  // Capture an entry
  always @(posedge clk) begin
    if (capture_fire) begin
      tag_reg[free_index]   <= capture_tag;
      gen_reg[free_index]   <= capture_gen;
      ctx_reg[free_index]   <= capture_ctx;
      irq_reg[free_index]   <= capture_irq;
      entry_reg[free_index] <= capture_entry;
    end
  end

endmodule
