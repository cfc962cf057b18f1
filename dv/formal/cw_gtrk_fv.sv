// Get tracker proof harness

module cw_gtrk_fv (
    clk,
    rst_n,
    timeout,
    alloc_take,
    alloc_ctx,
    alloc_cmd,
    alloc_node,
    alloc_peer_ctx,
    alloc_addr,
    alloc_len,
    alloc_irq,
    alloc_ntf_en,
    alloc_bypass,
    sent_valid,
    sent_tag,
    clm_valid,
    clm_kind,
    clm_tag,
    clm_gen,
    clm_err,
    clm_value,
    clm_ofs,
    wdone_valid,
    wdone_tag,
    wdone_gen,
    wdone_bytes,
    wdone_err,
    ntf_ready,
    ctx_teardown,
    td_ctx
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [CW_TMO_W-1:0] timeout;
  input wire alloc_take;
  input wire [CW_CTX_W-1:0] alloc_ctx;
  input wire [CW_CMD_W-1:0] alloc_cmd;
  input wire [CW_NODE_W-1:0] alloc_node;
  input wire [CW_CTX_W-1:0] alloc_peer_ctx;
  input wire [CW_ADDR_W-1:0] alloc_addr;
  input wire [CW_LEN_W-1:0] alloc_len;
  input wire alloc_irq;
  input wire [CW_NTF_EN_W-1:0] alloc_ntf_en;
  input wire alloc_bypass;
  input wire sent_valid;
  input wire [CW_TAG_W-1:0] sent_tag;
  input wire clm_valid;
  input wire [CW_CLM_KIND_W-1:0] clm_kind;
  input wire [CW_TAG_W-1:0] clm_tag;
  input wire [CW_GEN_W-1:0] clm_gen;
  input wire [CW_ERR_W-1:0] clm_err;
  input wire [CW_WORD_W-1:0] clm_value;
  input wire [CW_OFS_W-1:0] clm_ofs;
  input wire wdone_valid;
  input wire [CW_TAG_W-1:0] wdone_tag;
  input wire [CW_GEN_W-1:0] wdone_gen;
  input wire [CW_LEN_W-1:0] wdone_bytes;
  input wire [CW_ERR_W-1:0] wdone_err;
  input wire ntf_ready;
  input wire [CW_NUM_CTX-1:0] ctx_teardown;
  input wire [CW_CTX_W-1:0] td_ctx;

  wire alloc_avail;
  wire [CW_TAG_W-1:0] alloc_tag;
  wire [CW_GEN_W-1:0] alloc_gen;
  wire clm_res_valid;
  wire clm_res_ok;
  wire [CW_ADDR_W-1:0] clm_res_addr;
  wire [CW_CTX_W-1:0] clm_res_ctx;
  wire clm_res_bypass;
  wire ntf_valid;
  wire [CW_CTX_W-1:0] ntf_ctx;
  wire ntf_irq;
  wire [CW_NE_W-1:0] ntf_entry;
  wire err_valid;
  wire [CW_ERR_W-1:0] err_code;
  wire [CW_CTX_W-1:0] err_ctx;
  wire [CW_NODE_W-1:0] err_node;
  wire [CW_CMD_W-1:0] err_cmd;
  wire [CW_ADDR_W-1:0] err_addr;
  wire [CW_NUM_TAGS-1:0] tag_busy;
  wire td_tags_clear;

  cw_gtrk u_gtrk (
      .clk(clk),
      .rst_n(rst_n),
      .timeout(timeout),
      .alloc_avail(alloc_avail),
      .alloc_tag(alloc_tag),
      .alloc_gen(alloc_gen),
      .alloc_take(alloc_take),
      .alloc_ctx(alloc_ctx),
      .alloc_cmd(alloc_cmd),
      .alloc_node(alloc_node),
      .alloc_peer_ctx(alloc_peer_ctx),
      .alloc_addr(alloc_addr),
      .alloc_len(alloc_len),
      .alloc_irq(alloc_irq),
      .alloc_ntf_en(alloc_ntf_en),
      .alloc_bypass(alloc_bypass),
      .sent_valid(sent_valid),
      .sent_tag(sent_tag),
      .clm_valid(clm_valid),
      .clm_kind(clm_kind),
      .clm_tag(clm_tag),
      .clm_gen(clm_gen),
      .clm_err(clm_err),
      .clm_value(clm_value),
      .clm_ofs(clm_ofs),
      .clm_res_valid(clm_res_valid),
      .clm_res_ok(clm_res_ok),
      .clm_res_addr(clm_res_addr),
      .clm_res_ctx(clm_res_ctx),
      .clm_res_bypass(clm_res_bypass),
      .wdone_valid(wdone_valid),
      .wdone_tag(wdone_tag),
      .wdone_gen(wdone_gen),
      .wdone_bytes(wdone_bytes),
      .wdone_err(wdone_err),
      .ntf_valid(ntf_valid),
      .ntf_ready(ntf_ready),
      .ntf_ctx(ntf_ctx),
      .ntf_irq(ntf_irq),
      .ntf_entry(ntf_entry),
      .err_valid(err_valid),
      .err_code(err_code),
      .err_ctx(err_ctx),
      .err_node(err_node),
      .err_cmd(err_cmd),
      .err_addr(err_addr),
      .tag_busy(tag_busy),
      .ctx_teardown(ctx_teardown),
      .td_ctx(td_ctx),
      .td_tags_clear(td_tags_clear)
  );

  // Start in reset
  reg start_reg = 1'b1;

  always @(posedge clk) begin
    start_reg <= 1'b0;
  end

  always @* begin
    if (start_reg) begin
      assume (!rst_n);
    end
  end

  // Complete a chunk write only after its claim has returned. Claims, stale or not, are left
  // free because the unit checks them itself.
  localparam integer RESV_W = 6;

  reg [RESV_W-1:0] resv_reg[0:CW_NUM_TAGS-1];
  reg [1:0] claim_valid_reg;
  reg [CW_CLM_KIND_W-1:0] claim_kind_reg[0:1];
  reg [CW_TAG_W-1:0] claim_tag_reg[0:1];
  integer tag;

  wire res_chunk = clm_res_valid && clm_res_ok && claim_valid_reg[1] &&
      (claim_kind_reg[1] == CW_CLM_CHUNK);

  always @(posedge clk) begin
    if (!rst_n) begin
      claim_valid_reg <= 2'b00;
      for (tag = 0; tag < CW_NUM_TAGS; tag = tag + 1) begin
        resv_reg[tag] <= {RESV_W{1'b0}};
      end
    end else begin
      claim_valid_reg <= {claim_valid_reg[0], clm_valid};
      for (tag = 0; tag < CW_NUM_TAGS; tag = tag + 1) begin
        resv_reg[tag] <= resv_reg[tag] +
            {{(RESV_W - 1) {1'b0}}, res_chunk && (claim_tag_reg[1] == tag[CW_TAG_W-1:0])} -
            {{(RESV_W - 1) {1'b0}}, wdone_valid && (wdone_tag == tag[CW_TAG_W-1:0])};
      end
    end
  end

  always @(posedge clk) begin
    claim_kind_reg[0] <= clm_kind;
    claim_tag_reg[0]  <= clm_tag;
    claim_kind_reg[1] <= claim_kind_reg[0];
    claim_tag_reg[1]  <= claim_tag_reg[0];
  end

  // Take a tag only while one is offered
  always @* begin
    if (rst_n) begin
      assume (!alloc_take || alloc_avail);
      assume (!wdone_valid || (resv_reg[wdone_tag] != {RESV_W{1'b0}}));
      assume (resv_reg[wdone_tag] != {RESV_W{1'b1}});
    end
  end

endmodule
