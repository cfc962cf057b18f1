// Get tracker round-robin tag pick

module cw_gtrk_pick (
    request,
    start,
    found,
    index
);

  `include "cw_rma_defs.vh"

  input wire [CW_NUM_TAGS-1:0] request;
  input wire [CW_TAG_INDEX_W-1:0] start;
  output wire found;
  output wire [CW_TAG_INDEX_W-1:0] index;

  // Lowest set bit, balanced tree
  function [CW_TAG_INDEX_W:0] find_first;
    input [CW_NUM_TAGS-1:0] bits;
    reg [CW_NUM_TAGS-1:0] hit;
    reg [CW_TAG_INDEX_W-1:0] position[0:CW_NUM_TAGS-1];
    integer level;
    integer node;
    begin
      hit = bits;
      for (node = 0; node < CW_NUM_TAGS; node = node + 1) begin
        position[node] = node[CW_TAG_INDEX_W-1:0];
      end
      for (level = 0; level < CW_TAG_INDEX_W; level = level + 1) begin
        for (node = 0; node < (CW_NUM_TAGS >> (level + 1)); node = node + 1) begin
          position[node] = hit[2*node] ? position[2*node] : position[2*node+1];
          hit[node] = hit[2*node] || hit[2*node+1];
        end
      end
      find_first = {hit[0], position[0]};
    end
  endfunction

  // Search from the start, then wrap
  wire [ CW_NUM_TAGS-1:0] upper_mask = {CW_NUM_TAGS{1'b1}} << start;
  wire [CW_TAG_INDEX_W:0] first_upper = find_first(request & upper_mask);
  wire [CW_TAG_INDEX_W:0] first_any = find_first(request);

  assign found = first_any[CW_TAG_INDEX_W];
  assign index = first_upper[CW_TAG_INDEX_W] ? first_upper[CW_TAG_INDEX_W-1:0] :
      first_any[CW_TAG_INDEX_W-1:0];

endmodule
