// State table checker

module cw_state_table_chk #(
    parameter integer DEPTH   = 256,
    parameter integer WIDTH   = 32,
    parameter integer INDEX_W = 8
) (
    clk,
    rst_n,
    rd_valid,
    rd_index,
    ex_valid,
    ex_index,
    ex_state,
    ex_new_state,
    ex_known,
    ex_fwd_wb,
    ex_fwd_last,
    wb_valid,
    wb_index,
    wb_state
);

  input logic clk;
  input logic rst_n;
  input logic rd_valid;
  input logic [INDEX_W-1:0] rd_index;
  input logic ex_valid;
  input logic [INDEX_W-1:0] ex_index;
  input logic [WIDTH-1:0] ex_state;
  input logic [WIDTH-1:0] ex_new_state;
  input logic ex_known;
  input logic ex_fwd_wb;
  input logic ex_fwd_last;
  input logic wb_valid;
  input logic [INDEX_W-1:0] wb_index;
  input logic [WIDTH-1:0] wb_state;

  // Shadow of the written words
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [DEPTH-1:0] shadow_known;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_known <= '0;
    end else if (wb_valid) begin
      shadow[wb_index] <= wb_state;
      shadow_known[wb_index] <= 1'b1;
    end
  end

  // Give execute the last word written for its entry, or zero before the first write
  wire [WIDTH-1:0] shadow_now = (wb_valid && wb_index == ex_index) ? wb_state :
                                shadow_known[ex_index] ? shadow[ex_index] : '0;

`ifdef FORMAL
  // Stage values of the previous cycle
  logic past_rst_n = 1'b1;
  logic past_rd_valid;
  logic [INDEX_W-1:0] past_rd_index;
  logic past_ex_valid;
  logic [INDEX_W-1:0] past_ex_index;
  logic [WIDTH-1:0] past_new_state;
  logic past_wb_valid;
  logic [INDEX_W-1:0] past_wb_index;

  always @(posedge clk) begin
    past_rst_n     <= rst_n;
    past_rd_valid  <= rd_valid;
    past_rd_index  <= rd_index;
    past_ex_valid  <= ex_valid;
    past_ex_index  <= ex_index;
    past_new_state <= ex_new_state;
    past_wb_valid  <= wb_valid;
    past_wb_index  <= wb_index;
  end

  // Move every read through execute and write-back, one a cycle
  wire running = rst_n && past_rst_n;

  a_read_to_ex :
  assert property (@(posedge clk) !running || !past_rd_valid ||
                   (ex_valid && ex_index == past_rd_index));
  a_ex_from_read :
  assert property (@(posedge clk) !running || !ex_valid || past_rd_valid);
  a_ex_to_wb :
  assert property (@(posedge clk) !running || !past_ex_valid ||
                   (wb_valid && wb_index == past_ex_index && wb_state == past_new_state));
  a_wb_from_ex :
  assert property (@(posedge clk) !running || !wb_valid || past_ex_valid);

  // Nothing in the pipeline in reset
  a_reset_quiet :
  assert property (@(posedge clk) past_rst_n || (!ex_valid && !wb_valid));

  // Compare the registered forwarding selects with the stages they name
  a_fwd_wb :
  assert property (@(posedge clk) !rst_n || !ex_valid ||
                   (ex_fwd_wb == (wb_valid && wb_index == ex_index)));
  a_fwd_last :
  assert property (@(posedge clk) !rst_n || !ex_valid ||
                   (ex_fwd_last == (past_wb_valid && past_wb_index == ex_index)));

  // Check the execute word
  a_forward :
  assert property (@(posedge clk) !rst_n || !ex_valid || ex_state == shadow_now);
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Move every read through execute and write-back, one a cycle
  a_read_to_ex :
  assert property (rd_valid |=> ex_valid && ex_index == $past(rd_index));
  a_ex_from_read :
  assert property (ex_valid |-> $past(rd_valid));
  a_ex_to_wb :
  assert property (ex_valid |=> wb_valid && wb_index == $past(ex_index) &&
                   wb_state == $past(ex_new_state));
  a_wb_from_ex :
  assert property (wb_valid |-> $past(ex_valid));

  // Nothing in the pipeline in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !ex_valid && !wb_valid);

  // Compare the registered forwarding selects with the stages they name
  a_fwd_wb :
  assert property (ex_valid |-> ex_fwd_wb == (wb_valid && wb_index == ex_index));
  a_fwd_last :
  assert property (ex_valid |-> ex_fwd_last == ($past(wb_valid) && $past(wb_index) == ex_index));

  // Check the execute word
  a_forward :
  assert property (ex_valid |-> ex_state == shadow_now);

  // Reach every source of the execute word
  c_fwd_wb :
  cover property (ex_valid && ex_fwd_wb);
  c_fwd_last :
  cover property (ex_valid && !ex_fwd_wb && ex_fwd_last);
  c_ram_known :
  cover property (ex_valid && !ex_fwd_wb && !ex_fwd_last && ex_known);
`endif

endmodule

bind cw_state_table cw_state_table_chk #(
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH),
    .INDEX_W(INDEX_W)
) u_cw_state_table_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_valid    (rd_valid),
    .rd_index    (rd_index),
    .ex_valid    (ex_valid),
    .ex_index    (ex_index),
    .ex_state    (ex_state),
    .ex_new_state(ex_new_state),
    .ex_known    (ex_known_reg),
    .ex_fwd_wb   (ex_fwd_wb_reg),
    .ex_fwd_last (ex_fwd_last_reg),
    .wb_valid    (wb_valid),
    .wb_index    (wb_index),
    .wb_state    (wb_state)
);
