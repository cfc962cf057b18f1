// Get tracker tag properties

module cw_gtrk_prop_chk (
    clk,
    rst_n,
    alloc_avail,
    alloc_take,
    alloc_tag,
    alloc_gen,
    clm_valid,
    clm_kind,
    clm_tag,
    clm_gen,
    clm_res_valid,
    clm_res_ok,
    wdone_valid,
    wdone_tag,
    wdone_gen,
    free_valid,
    free_tag,
    fast_end
);

  `include "cw_rma_defs.vh"

  localparam integer TAGS = CW_NUM_TAGS;
  localparam integer RESV_W = 6;

  input wire clk;
  input wire rst_n;
  input wire alloc_avail;
  input wire alloc_take;
  input wire [CW_TAG_W-1:0] alloc_tag;
  input wire [CW_GEN_W-1:0] alloc_gen;
  input wire clm_valid;
  input wire [CW_CLM_KIND_W-1:0] clm_kind;
  input wire [CW_TAG_W-1:0] clm_tag;
  input wire [CW_GEN_W-1:0] clm_gen;
  input wire clm_res_valid;
  input wire clm_res_ok;
  input wire wdone_valid;
  input wire [CW_TAG_W-1:0] wdone_tag;
  input wire [CW_GEN_W-1:0] wdone_gen;
  input wire free_valid;
  input wire [CW_TAG_W-1:0] free_tag;
  input wire fast_end;

  // Follow each tag from its hand-out to its free, with the generation handed out
  reg [TAGS-1:0] held_reg;
  reg [CW_GEN_W-1:0] gen_reg[0:TAGS-1];
  reg [RESV_W-1:0] resv_reg[0:TAGS-1];

  // Carry each claim to its result
  reg [1:0] claim_valid_reg;
  reg [CW_CLM_KIND_W-1:0] claim_kind_reg[0:1];
  reg [CW_TAG_W-1:0] claim_tag_reg[0:1];
  reg [CW_GEN_W-1:0] claim_gen_reg;
  reg claim_live_reg;

  wire alloc_fire = alloc_avail && alloc_take;
  wire res_ok = clm_res_valid && clm_res_ok && claim_valid_reg[1];
  wire [CW_TAG_W-1:0] res_tag = claim_tag_reg[1];
  wire res_chunk = res_ok && (claim_kind_reg[1] == CW_CLM_CHUNK);
  wire wdone_take = wdone_valid && held_reg[wdone_tag] && (gen_reg[wdone_tag] == wdone_gen) &&
      (resv_reg[wdone_tag] != {RESV_W{1'b0}});

  // Count reservations as the unit sees them once a chunk claim has passed
  reg [RESV_W-1:0] resv_seen[0:TAGS-1];
  integer tag;

  always @* begin
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      resv_seen[tag] = resv_reg[tag] +
          {{(RESV_W - 1) {1'b0}}, res_chunk && (res_tag == tag[CW_TAG_W-1:0])} -
          {{(RESV_W - 1) {1'b0}}, wdone_take && (wdone_tag == tag[CW_TAG_W-1:0])};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg        <= {TAGS{1'b0}};
      claim_valid_reg <= 2'b00;
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        gen_reg[tag]  <= {CW_GEN_W{1'b0}};
        resv_reg[tag] <= {RESV_W{1'b0}};
      end
    end else begin
      claim_valid_reg <= {claim_valid_reg[0], clm_valid};
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        resv_reg[tag] <= resv_seen[tag];
      end
      if (free_valid) begin
        held_reg[free_tag] <= 1'b0;
      end
      if (fast_end) begin
        held_reg[wdone_tag] <= 1'b0;
      end
      if (alloc_fire) begin
        held_reg[alloc_tag] <= 1'b1;
        gen_reg[alloc_tag]  <= alloc_gen;
        resv_reg[alloc_tag] <= {RESV_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    claim_kind_reg[0] <= clm_kind;
    claim_tag_reg[0]  <= clm_tag;
    claim_gen_reg     <= clm_gen;
    claim_kind_reg[1] <= claim_kind_reg[0];
    claim_tag_reg[1]  <= claim_tag_reg[0];
    claim_live_reg    <= held_reg[claim_tag_reg[0]] &&
        (gen_reg[claim_tag_reg[0]] == claim_gen_reg);
  end

  wire twice = alloc_fire && held_reg[alloc_tag];

  // A claim is judged against the tag in its check cycle, because an ACK or atomic claim frees the
  // tag in that same cycle.
  wire stale_claim = res_ok && !claim_live_reg;
  wire free_reserved = (free_valid && (resv_seen[free_tag] != {RESV_W{1'b0}})) ||
      (fast_end && (resv_seen[wdone_tag] != {RESV_W{1'b0}}));

`ifdef FORMAL
  // Check that a tag is handed out again only after its free
  gtrk_tag_unique :
  assert property (@(posedge clk) !rst_n || !twice);

  // Check that only a claim of the tag's own generation succeeds
  gtrk_stale_claim :
  assert property (@(posedge clk) !rst_n || !stale_claim);

  // Check that a tag frees only with no chunk write reserved
  gtrk_free_unreserved :
  assert property (@(posedge clk) !rst_n || !free_reserved);
`else
  // Check that a tag is handed out again only after its free
  gtrk_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !twice);

  // Check that only a claim of the tag's own generation succeeds
  gtrk_stale_claim :
  assert property (@(posedge clk) disable iff (!rst_n) !stale_claim);

  // Check that a tag frees only with no chunk write reserved
  gtrk_free_unreserved :
  assert property (@(posedge clk) disable iff (!rst_n) !free_reserved);
`endif

endmodule

bind cw_gtrk cw_gtrk_prop_chk u_cw_gtrk_prop_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_avail  (alloc_avail),
    .alloc_take   (alloc_take),
    .alloc_tag    (alloc_tag),
    .alloc_gen    (alloc_gen),
    .clm_valid    (clm_valid),
    .clm_kind     (clm_kind),
    .clm_tag      (clm_tag),
    .clm_gen      (clm_gen),
    .clm_res_valid(clm_res_valid),
    .clm_res_ok   (clm_res_ok),
    .wdone_valid  (wdone_valid),
    .wdone_tag    (wdone_tag),
    .wdone_gen    (wdone_gen),
    .free_valid   (free_valid),
    .free_tag     (free_tag),
    .fast_end     (fast_end)
);
