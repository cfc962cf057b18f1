// FIFO pointer step

// The including module must declare DEPTH and PTR_W before this file.
function [PTR_W-1:0] next_ptr;
  input [PTR_W-1:0] ptr;
  begin
    if (ptr == DEPTH[PTR_W-1:0] - 1'b1) begin
      next_ptr = {PTR_W{1'b0}};
    end else begin
      next_ptr = ptr + 1'b1;
    end
  end
endfunction
