// Translation entry array

module cw_tlb_array (
    clk,
    rst_n,
    rd_en,
    rd_set,
    rd_row,
    sample_set,
    sample_valid,
    fill_read,
    fill_page,
    fill_tte,
    cancel,
    page_read,
    page_clear,
    sweep_read,
    sweep_set,
    sweep_ctx,
    sweep_cleared,
    sweep_cleared_set,
    clear_all,
    hit,
    hit_set,
    hit_way,
    fill_write,
    fill_write_set,
    fwd_fill,
    fwd_fill_page,
    fwd_fill_entry,
    fwd_last,
    fwd_last_set,
    fwd_last_entry
);

  `include "cw_rma_defs.vh"

  localparam integer WAY_SEL_W = $clog2(CW_TLB_WAYS);
  localparam integer TAG_W = CW_PAGE_NUM_W - CW_TLB_SET_W;
  localparam integer WAY_TAG_LSB = 0;
  localparam integer WAY_OWNER_LSB = TAG_W;
  localparam integer WAY_READ_BIT = WAY_OWNER_LSB + CW_CTX_W;
  localparam integer WAY_WRITE_BIT = WAY_READ_BIT + 1;
  localparam integer WAY_FRAME_LSB = WAY_WRITE_BIT + 1;
  localparam integer WAY_W = WAY_FRAME_LSB + CW_FRAME_W;
  localparam integer ROW_W = CW_TLB_WAYS * WAY_W;
  localparam integer PLRU_W = CW_TLB_WAYS - 1;

  input wire clk;
  input wire rst_n;

  // Read port, one user per cycle
  input wire rd_en;
  input wire [CW_TLB_SET_W-1:0] rd_set;
  output wire [ROW_W-1:0] rd_row;

  // Lookup valid bits
  input wire [CW_TLB_SET_W-1:0] sample_set;
  output wire [CW_TLB_WAYS-1:0] sample_valid;

  // Fill read and merge
  input wire fill_read;
  input wire [CW_PAGE_NUM_W-1:0] fill_page;
  input wire [CW_TTE_W-1:0] fill_tte;
  input wire cancel;

  // Invalidation reads
  input wire page_read;
  input wire [CW_PAGE_NUM_W-1:0] page_clear;
  input wire sweep_read;
  input wire [CW_TLB_SET_W-1:0] sweep_set;
  input wire [CW_CTX_W-1:0] sweep_ctx;
  output wire sweep_cleared;
  output wire [CW_TLB_SET_W-1:0] sweep_cleared_set;
  input wire clear_all;

  // Replacement state updates from hits
  input wire hit;
  input wire [CW_TLB_SET_W-1:0] hit_set;
  input wire [WAY_SEL_W-1:0] hit_way;

  output wire fill_write;
  output wire [CW_TLB_SET_W-1:0] fill_write_set;

  // Fills a lookup has not yet seen
  output wire fwd_fill;
  output wire [CW_PAGE_NUM_W-1:0] fwd_fill_page;
  output wire [WAY_W-1:0] fwd_fill_entry;
  output wire fwd_last;
  output wire [CW_TLB_SET_W-1:0] fwd_last_set;
  output wire [WAY_W-1:0] fwd_last_entry;

  reg [CW_TLB_WAYS-1:0] valid_reg[0:CW_TLB_SETS-1];
  reg [PLRU_W-1:0] plru_reg[0:CW_TLB_SETS-1];
  integer set;
  integer plru_set;
  integer way;
  integer mask_way;

  // Point away from the used way
  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] tree;
    input [WAY_SEL_W-1:0] used;
    begin
      plru_touch = tree;
      plru_touch[0] = !used[1];
      if (used[1]) begin
        plru_touch[2] = !used[0];
      end else begin
        plru_touch[1] = !used[0];
      end
    end
  endfunction

  // Find the least recently used way
  function [WAY_SEL_W-1:0] plru_victim;
    input [PLRU_W-1:0] tree;
    begin
      plru_victim = {tree[0], tree[0] ? tree[2] : tree[1]};
    end
  endfunction

  // Entry RAM
  wire wr_en;
  wire [ROW_W-1:0] wr_row;
  wire [CW_TLB_SET_W-1:0] wr_set;

  cw_ram_1r1w #(
      .DEPTH(CW_TLB_SETS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_set),
      .wr_data(wr_row),
      .rd_en  (rd_en),
      .rd_addr(rd_set),
      .rd_data(rd_row)
  );

  // Stage registers behind the read
  reg fill_stage_reg;
  reg [CW_PAGE_NUM_W-1:0] fill_page_reg;
  reg [WAY_W-1:0] fill_entry_reg;
  reg page_stage_reg;
  reg [CW_PAGE_NUM_W-1:0] page_clear_reg;
  reg sweep_stage_reg;
  reg [CW_TLB_SET_W-1:0] sweep_set_reg;
  reg last_write_reg;
  reg [CW_TLB_SET_W-1:0] last_set_reg;
  reg [WAY_SEL_W-1:0] last_way_reg;
  reg [WAY_W-1:0] last_entry_reg;

  wire [WAY_W-1:0] fill_entry = {
    fill_tte[CW_TTE_FRAME_LSB+:CW_FRAME_W],
    fill_tte[CW_TTE_WRITE_BIT],
    fill_tte[CW_TTE_READ_BIT],
    fill_tte[CW_TTE_OWNER_LSB+:CW_CTX_W],
    fill_page[CW_TLB_SET_W+:TAG_W]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_stage_reg  <= 1'b0;
      page_stage_reg  <= 1'b0;
      sweep_stage_reg <= 1'b0;
      last_write_reg  <= 1'b0;
    end else begin
      fill_stage_reg  <= fill_read;
      page_stage_reg  <= page_read;
      sweep_stage_reg <= sweep_read;
      last_write_reg  <= wr_en;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_page_reg  <= {CW_PAGE_NUM_W{1'b0}};
      fill_entry_reg <= {WAY_W{1'b0}};
      page_clear_reg <= {CW_PAGE_NUM_W{1'b0}};
      sweep_set_reg  <= {CW_TLB_SET_W{1'b0}};
    end else begin
      if (fill_read) begin
        fill_page_reg  <= fill_page;
        fill_entry_reg <= fill_entry;
      end
      if (page_read) begin
        page_clear_reg <= page_clear;
      end
      if (sweep_read) begin
        sweep_set_reg <= sweep_set;
      end
    end
  end

  // Merge the fill
  wire [CW_TLB_SET_W-1:0] fill_set = fill_page_reg[0+:CW_TLB_SET_W];
  wire [TAG_W-1:0] fill_tag = fill_page_reg[CW_TLB_SET_W+:TAG_W];
  wire [CW_TLB_WAYS-1:0] fill_valid = valid_reg[fill_set];
  wire bypass = last_write_reg && (last_set_reg == fill_set);
  reg [ROW_W-1:0] fill_row;
  reg [CW_TLB_WAYS-1:0] fill_match;
  reg [WAY_SEL_W-1:0] match_way;
  reg [WAY_SEL_W-1:0] free_way;
  reg [WAY_SEL_W-1:0] victim_way;
  reg [ROW_W-1:0] merged_row;

  // Evaluate the tree outside the choice so that its argument is never held.
  wire [WAY_SEL_W-1:0] plru_way = plru_victim(plru_reg[fill_set]);

  always @* begin
    fill_row = rd_row;
    if (bypass) begin
      fill_row[last_way_reg*WAY_W+:WAY_W] = last_entry_reg;
    end
    match_way = {WAY_SEL_W{1'b0}};
    free_way  = {WAY_SEL_W{1'b0}};
    for (way = CW_TLB_WAYS - 1; way >= 0; way = way - 1) begin
      fill_match[way] = fill_valid[way] && (fill_row[way*WAY_W+WAY_TAG_LSB+:TAG_W] == fill_tag);
      if (fill_match[way]) begin
        match_way = way[WAY_SEL_W-1:0];
      end
      if (!fill_valid[way]) begin
        free_way = way[WAY_SEL_W-1:0];
      end
    end
    if (|fill_match) begin
      victim_way = match_way;
    end else if (!(&fill_valid)) begin
      victim_way = free_way;
    end else begin
      victim_way = plru_way;
    end
    merged_row = fill_row;
    merged_row[victim_way*WAY_W+:WAY_W] = fill_entry_reg;
  end

  // Drop a fill whose write falls in an invalidation command cycle.
  assign wr_en = fill_stage_reg && !cancel;
  assign wr_row = merged_row;
  assign fill_write = wr_en;
  assign fill_write_set = fill_set;

  assign wr_set = fill_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_set_reg   <= {CW_TLB_SET_W{1'b0}};
      last_way_reg   <= {WAY_SEL_W{1'b0}};
      last_entry_reg <= {WAY_W{1'b0}};
    end else if (wr_en) begin
      last_set_reg   <= fill_set;
      last_way_reg   <= victim_way;
      last_entry_reg <= fill_entry_reg;
    end
  end

  assign fwd_fill       = fill_stage_reg;
  assign fwd_fill_page  = fill_page_reg;
  assign fwd_fill_entry = fill_entry_reg;
  assign fwd_last       = last_write_reg;
  assign fwd_last_set   = last_set_reg;
  assign fwd_last_entry = last_entry_reg;

  // Match invalidated ways
  wire [CW_TLB_SET_W-1:0] page_set = page_clear_reg[0+:CW_TLB_SET_W];
  wire [TAG_W-1:0] page_tag = page_clear_reg[CW_TLB_SET_W+:TAG_W];
  reg [CW_TLB_WAYS-1:0] page_mask;
  reg [CW_TLB_WAYS-1:0] sweep_mask;

  always @* begin
    for (mask_way = 0; mask_way < CW_TLB_WAYS; mask_way = mask_way + 1) begin
      page_mask[mask_way] = page_stage_reg && (rd_row[mask_way*WAY_W+WAY_TAG_LSB+:TAG_W] == page_tag);
      sweep_mask[mask_way] = sweep_stage_reg && (rd_row[mask_way*WAY_W+WAY_OWNER_LSB+:CW_CTX_W] == sweep_ctx);
    end
  end

  assign sweep_cleared     = sweep_stage_reg;
  assign sweep_cleared_set = sweep_set_reg;

  // Forward the page clear
  wire page_forward = page_stage_reg && (sample_set == page_set);
  assign sample_valid = valid_reg[sample_set] & ~(page_forward ? page_mask : {CW_TLB_WAYS{1'b0}});

  // Valid bits after clears, then fill
  function [CW_TLB_WAYS-1:0] valid_after;
    input [CW_TLB_WAYS-1:0] current;
    input page_here;
    input sweep_here;
    input fill_here;
    begin
      valid_after = current & ~(clear_all ? {CW_TLB_WAYS{1'b1}} : {CW_TLB_WAYS{1'b0}});
      if (page_here) begin
        valid_after = valid_after & ~page_mask;
      end
      if (sweep_here) begin
        valid_after = valid_after & ~sweep_mask;
      end
      if (fill_here) begin
        valid_after = valid_after | ({{(CW_TLB_WAYS - 1) {1'b0}}, 1'b1} << victim_way);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (set = 0; set < CW_TLB_SETS; set = set + 1) begin
        valid_reg[set] <= {CW_TLB_WAYS{1'b0}};
      end
    end else begin
      for (set = 0; set < CW_TLB_SETS; set = set + 1) begin
        valid_reg[set] <= valid_after(
            valid_reg[set],
            page_set == set[CW_TLB_SET_W-1:0],
            sweep_set_reg == set[CW_TLB_SET_W-1:0],
            wr_en && (fill_set == set[CW_TLB_SET_W-1:0])
        );
      end
    end
  end

  // Replacement trees
  // A hit is applied after a fill of the same set.
  function [PLRU_W-1:0] plru_after;
    input [PLRU_W-1:0] current;
    input fill_here;
    input hit_here;
    begin
      plru_after = current;
      if (fill_here) begin
        plru_after = plru_touch(plru_after, victim_way);
      end
      if (hit_here) begin
        plru_after = plru_touch(plru_after, hit_way);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (plru_set = 0; plru_set < CW_TLB_SETS; plru_set = plru_set + 1) begin
        plru_reg[plru_set] <= {PLRU_W{1'b0}};
      end
    end else begin
      for (plru_set = 0; plru_set < CW_TLB_SETS; plru_set = plru_set + 1) begin
        plru_reg[plru_set] <= plru_after(
            plru_reg[plru_set],
            wr_en && (fill_set == plru_set[CW_TLB_SET_W-1:0]),
            hit && (hit_set == plru_set[CW_TLB_SET_W-1:0])
        );
      end
    end
  end

endmodule
