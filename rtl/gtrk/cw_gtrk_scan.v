// Get tracker timeout scanner

module cw_gtrk_scan (
    clk,
    rst_n,
    timeout,
    alloc_fire,
    alloc_tag,
    sent_valid,
    sent_tag,
    counting,
    tmo_valid,
    tmo_tag
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [CW_TMO_W-1:0] timeout;

  // Age restart events
  input wire alloc_fire;
  input wire [CW_TAG_INDEX_W-1:0] alloc_tag;
  input wire sent_valid;
  input wire [CW_TAG_INDEX_W-1:0] sent_tag;

  // Tags whose age runs
  input wire [CW_NUM_TAGS-1:0] counting;

  // Expired tag (one cycle after its visit)
  output wire tmo_valid;
  output wire [CW_TAG_INDEX_W-1:0] tmo_tag;

  reg [CW_TAG_INDEX_W-1:0] scan_ptr_reg;
  reg [CW_TMO_W-1:0] age_reg[0:CW_NUM_TAGS-1];
  reg visit_valid_reg;
  reg visit_over_reg;
  reg [CW_TAG_INDEX_W-1:0] visit_tag_reg;
  reg [CW_TMO_W-1:0] visit_age_reg;

  // Visit one tag per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      scan_ptr_reg <= {CW_TAG_INDEX_W{1'b0}};
    end else begin
      scan_ptr_reg <= scan_ptr_reg + 1'b1;
    end
  end

  // Compare the visited age
  wire [CW_TMO_W-1:0] scan_age = age_reg[scan_ptr_reg];
  wire scan_live = counting[scan_ptr_reg];
  wire scan_over = (timeout != {CW_TMO_W{1'b0}}) && (scan_age >= timeout);
  wire [CW_TMO_W-1:0] scan_age_next = (&scan_age) ? scan_age : scan_age + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      visit_valid_reg <= 1'b0;
      visit_over_reg  <= 1'b0;
      visit_tag_reg   <= {CW_TAG_INDEX_W{1'b0}};
      visit_age_reg   <= {CW_TMO_W{1'b0}};
    end else begin
      visit_valid_reg <= scan_live;
      visit_over_reg  <= scan_over;
      visit_tag_reg   <= scan_ptr_reg;
      visit_age_reg   <= scan_age_next;
    end
  end

  // Age the visited tag
  // A tag counts only once allocated and sent, which keeps a restart from falling between a
  // visit and its write. A restart in the write cycle wins.
  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < CW_NUM_TAGS; index = index + 1) begin
        age_reg[index] <= {CW_TMO_W{1'b0}};
      end
    end else begin
      if (visit_valid_reg && !visit_over_reg) begin
        age_reg[visit_tag_reg] <= visit_age_reg;
      end
      if (sent_valid) begin
        age_reg[sent_tag] <= {CW_TMO_W{1'b0}};
      end
      if (alloc_fire) begin
        age_reg[alloc_tag] <= {CW_TMO_W{1'b0}};
      end
    end
  end

  assign tmo_valid = visit_valid_reg && visit_over_reg;
  assign tmo_tag   = visit_tag_reg;

endmodule
