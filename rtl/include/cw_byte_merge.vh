// Register byte merge

// The including module must include cw_rma_defs.vh before this file.
function [CW_REG_DATA_W-1:0] byte_merge;
  input [CW_REG_DATA_W-1:0] old;
  input [CW_REG_DATA_W-1:0] data;
  input [CW_REG_STRB_W-1:0] strb;
  input [CW_REG_DATA_W-1:0] mask;
  reg [CW_REG_DATA_W-1:0] lanes;
  integer lane;
  begin
    for (lane = 0; lane < CW_REG_STRB_W; lane = lane + 1) begin
      lanes[lane*8+:8] = {8{strb[lane]}};
    end
    lanes = lanes & mask;
    byte_merge = (old & ~lanes) | (data & lanes);
  end
endfunction
