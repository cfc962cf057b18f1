// Get tracker checker

module cw_gtrk_chk (
    clk,
    rst_n,
    alloc_avail,
    alloc_tag,
    alloc_gen,
    alloc_take,
    alloc_ctx,
    alloc_cmd,
    alloc_ntf_en,
    alloc_bypass,
    alloc_msg,
    sent_valid,
    sent_tag,
    sent_before,
    clm_valid,
    clm_kind,
    clm_tag,
    clm_res_valid,
    clm_res_ok,
    clm_res_bypass,
    wdone_valid,
    wdone_tag,
    wdone_gen,
    ntf_valid,
    ntf_ready,
    ntf_ctx,
    ntf_irq,
    ntf_entry,
    err_valid,
    err_code,
    err_cmd,
    err_addr,
    tag_busy,
    claim_valid,
    claim_kind,
    claim_busy,
    claim_gen,
    claim_tag_gen,
    claim_resv,
    claim_failed,
    wdone_stage,
    wdone_resv,
    free_valid,
    free_tag,
    free_failed,
    free_resv,
    free_sent,
    fast_valid,
    fast_tag,
    fast_resv,
    fast_ctx,
    fast_presented,
    abort_set,
    claim_tag,
    claim_ok,
    claim_times_out,
    ctx_teardown,
    out_valid,
    out_notify,
    out_room,
    out_tag,
    out_ctx,
    out_entry,
    td_ctx,
    td_tags_clear
);

  `include "cw_rma_defs.vh"

  localparam integer RESV_W = 5;

  input logic clk;
  input logic rst_n;

  input logic alloc_avail;
  input logic [CW_TAG_W-1:0] alloc_tag;
  input logic [CW_GEN_W-1:0] alloc_gen;
  input logic alloc_take;
  input logic [CW_CTX_W-1:0] alloc_ctx;
  input logic [CW_CMD_W-1:0] alloc_cmd;
  input logic [CW_NTF_EN_W-1:0] alloc_ntf_en;
  input logic alloc_bypass;
  input logic [CW_WORD_W-1:0] alloc_msg;
  input logic sent_valid;
  input logic [CW_TAG_W-1:0] sent_tag;
  input logic sent_before;

  input logic clm_valid;
  input logic [CW_CLM_KIND_W-1:0] clm_kind;
  input logic [CW_TAG_W-1:0] clm_tag;
  input logic clm_res_valid;
  input logic clm_res_ok;
  input logic clm_res_bypass;

  input logic wdone_valid;
  input logic [CW_TAG_W-1:0] wdone_tag;
  input logic [CW_GEN_W-1:0] wdone_gen;

  input logic ntf_valid;
  input logic ntf_ready;
  input logic [CW_CTX_W-1:0] ntf_ctx;
  input logic ntf_irq;
  input logic [CW_NE_W-1:0] ntf_entry;

  input logic err_valid;
  input logic [CW_ERR_W-1:0] err_code;
  input logic [CW_CMD_W-1:0] err_cmd;
  input logic [CW_ADDR_W-1:0] err_addr;

  input logic [CW_NUM_TAGS-1:0] tag_busy;

  input logic claim_valid;
  input logic [CW_CLM_KIND_W-1:0] claim_kind;
  input logic claim_busy;
  input logic [CW_GEN_W-1:0] claim_gen;
  input logic [CW_GEN_W-1:0] claim_tag_gen;
  input logic [RESV_W-1:0] claim_resv;
  input logic claim_failed;
  input logic wdone_stage;
  input logic [RESV_W-1:0] wdone_resv;
  input logic free_valid;
  input logic [CW_TAG_W-1:0] free_tag;
  input logic free_failed;
  input logic [RESV_W-1:0] free_resv;
  input logic free_sent;
  input logic fast_valid;
  input logic [CW_TAG_W-1:0] fast_tag;
  input logic [RESV_W-1:0] fast_resv;
  input logic [CW_CTX_W-1:0] fast_ctx;
  input logic fast_presented;
  input logic [CW_NUM_TAGS-1:0] abort_set;
  input logic [CW_TAG_W-1:0] claim_tag;
  input logic claim_ok;
  input logic claim_times_out;
  input logic [CW_NUM_CTX-1:0] ctx_teardown;
  input logic out_valid;
  input logic out_notify;
  input logic out_room;
  input logic [CW_TAG_W-1:0] out_tag;
  input logic [CW_CTX_W-1:0] out_ctx;
  // The peer fields of the entry are checked at the top level only
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [CW_NE_W-1:0] out_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  input logic [CW_CTX_W-1:0] td_ctx;
  input logic td_tags_clear;

  localparam int Tags = CW_NUM_TAGS;
  localparam logic [CW_CLM_KIND_W-1:0] ClmChunk = CW_CLM_CHUNK;
  localparam logic [RESV_W-1:0] ResvMax = {RESV_W{1'b1}};

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Allocation handshake
  a_take_avail :
  assert property (alloc_take |-> alloc_avail);
  a_take_free :
  assert property (alloc_take |-> !tag_busy[alloc_tag]);
  a_offer_free :
  assert property (alloc_avail |-> !tag_busy[alloc_tag]);
  a_offer_hold :
  assert property (alloc_avail && !alloc_take |=> alloc_avail && $stable(
      alloc_tag
  ) && $stable(
      alloc_gen
  ));
  a_sent_busy :
  assert property (sent_valid |-> tag_busy[sent_tag]);
  a_sent_once :
  assert property (sent_valid |-> !sent_before);

  // Claims come at most every other cycle and are answered two cycles later
  a_claim_spacing :
  assert property (clm_valid |=> !clm_valid);
  a_claim_result :
  assert property (clm_valid |-> ##2 clm_res_valid);
  a_result_claimed :
  assert property (clm_res_valid |-> $past(clm_valid, 2));
  a_failed_drops :
  assert property (claim_valid && claim_failed |=> !clm_res_ok);

  // Reservations stay within the counter
  a_resv_overflow :
  assert property (claim_valid && claim_kind == ClmChunk && claim_busy &&
                   claim_gen == claim_tag_gen |->
                   claim_resv != ResvMax);
  a_resv_underflow :
  assert property (wdone_stage |-> wdone_resv != 5'd0);
  a_free_unreserved :
  assert property (free_valid |-> free_resv == 5'd0);
  a_fast_last_write :
  assert property (fast_valid |-> wdone_stage && fast_resv == 5'd1 && tag_busy[fast_tag]);
  a_free_once_per_cycle :
  assert property (free_valid && fast_valid |-> free_tag != fast_tag);

  // An end code refuses a claim in its own cycle and every later one
  a_abort_refuses :
  assert property (claim_valid && abort_set[claim_tag] |-> !claim_ok);
  a_timeout_refuses :
  assert property (claim_valid && claim_times_out |-> !claim_ok);

  // No tag is taken for a context in teardown
  a_td_no_alloc :
  assert property (alloc_take |-> !ctx_teardown[alloc_ctx]);

  // Notification requests
  wire out_push = out_valid && out_notify;

  a_ntf_hold :
  assert property (ntf_valid && !ntf_ready |=> ntf_valid && $stable(
      ntf_ctx
  ) && $stable(
      ntf_irq
  ) && $stable(
      ntf_entry
  ));
  a_ntf_phase :
  assert property (ntf_valid |-> !ntf_entry[CW_NE_PHASE_BIT] &&
                   ntf_entry[CW_NE_PHASE_BIT-1:CW_NE_BODY_W] == '0);
  a_ntf_kind :
  assert property (ntf_valid |-> ntf_entry[CW_NE_KIND_LSB+1]);
  a_ntf_busy :
  assert property (out_push |-> tag_busy[out_tag] && free_valid && free_tag == out_tag);
  a_out_room :
  assert property (out_push |-> out_room);
  a_free_busy :
  assert property (free_valid |-> tag_busy[free_tag] && free_sent);
  a_err_code :
  assert property (err_valid |-> err_code != CW_ERR_NONE);
  a_failed_notifies :
  assert property (free_valid && free_failed |-> out_push);

  // Each allocation ends exactly once, with at most one notification
  logic shadow_live[Tags];
  logic shadow_notified[Tags];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < Tags; i++) begin
        shadow_live[i] <= 1'b0;
        shadow_notified[i] <= 1'b0;
      end
    end else begin
      if (free_valid) begin
        a_end_once : assert (shadow_live[free_tag]);
        shadow_live[free_tag] <= 1'b0;
      end
      if (fast_valid) begin
        a_fast_end_once : assert (shadow_live[fast_tag]);
        shadow_live[fast_tag] <= 1'b0;
      end
      if (out_push) begin
        a_ntf_once : assert (!shadow_notified[out_tag]);
        shadow_notified[out_tag] <= 1'b1;
      end
      if (fast_valid) begin
        a_fast_ntf_once : assert (!shadow_notified[fast_tag]);
        shadow_notified[fast_tag] <= 1'b1;
      end
      if (alloc_take) begin
        shadow_live[alloc_tag] <= 1'b1;
        shadow_notified[alloc_tag] <= 1'b0;
      end
    end
  end

  // A get's completion entry is written only when the command asked for it
  logic shadow_get_ntf[Tags];

  always @(posedge clk) begin
    if (alloc_take) shadow_get_ntf[alloc_tag] <= (alloc_cmd == CW_CMD_GET) && alloc_ntf_en[CW_NTF_EN_CMP];
    if (rst_n && fast_valid) begin
      a_fast_get : assert (shadow_get_ntf[fast_tag]);
    end
  end

  // A send notifies only its failure, with its message word as data
  logic shadow_send[Tags];
  logic [CW_WORD_W-1:0] shadow_msg[Tags];

  always @(posedge clk) begin
    if (alloc_take) begin
      shadow_send[alloc_tag] <= (alloc_cmd == CW_CMD_SEND);
      shadow_msg[alloc_tag]  <= alloc_msg;
    end
    if (rst_n && out_push && shadow_send[out_tag]) begin
      a_send_entry :
      assert (out_entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] == CW_NE_KIND_ERR &&
              out_entry[CW_NE_DATA_LSB+:CW_WORD_W] == shadow_msg[out_tag] &&
              out_entry[CW_NE_CMD_LSB+:CW_CMD_W] == CW_CMD_SEND &&
              out_entry[CW_NE_LEN_LSB+:CW_LEN_W] == CW_LEN_W'(CW_SEND_BYTES) &&
              out_entry[CW_NE_AUX_LSB+:CW_AUX_W] != '0);
    end
  end

  a_send_err_addr :
  assert property (err_valid && err_cmd == CW_CMD_SEND |-> err_addr == '0);

  // Shadow tag state from the ports
  int allocs;
  int frees;
  logic [CW_GEN_W-1:0] shadow_gen[Tags];
  logic [CW_GEN_W-1:0] offer_gen[Tags];
  int shadow_resv[Tags];
  logic [CW_CLM_KIND_W-1:0] kind_pipe[2];
  logic [CW_TAG_W-1:0] tag_pipe[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      allocs <= 0;
      frees  <= 0;
      for (int i = 0; i < Tags; i++) begin
        shadow_gen[i]  <= 8'd0;
        offer_gen[i]   <= 8'd0;
        shadow_resv[i] <= 0;
      end
    end else begin
      kind_pipe[0] <= clm_kind;
      tag_pipe[0]  <= clm_tag;
      kind_pipe[1] <= kind_pipe[0];
      tag_pipe[1]  <= tag_pipe[0];

      // Offer a tag again with its generation stepped at every free
      if (alloc_take) begin
        a_offer_gen : assert (alloc_gen == offer_gen[alloc_tag]);
        allocs <= allocs + 1;
        shadow_gen[alloc_tag] <= alloc_gen;
      end
      frees <= frees + (free_valid ? 1 : 0) + (fast_valid ? 1 : 0);
      if (free_valid) begin
        offer_gen[free_tag] <= shadow_gen[free_tag] + 8'd1;
      end
      if (fast_valid) begin
        offer_gen[fast_tag] <= shadow_gen[fast_tag] + 8'd1;
      end

      // Count reservations from accepted chunk claims and their completions
      if (wdone_valid) begin
        a_wdone_busy : assert (tag_busy[wdone_tag]);
        a_wdone_gen : assert (shadow_gen[wdone_tag] == wdone_gen);
        a_wdone_reserved : assert (shadow_resv[wdone_tag] > 0);
      end
      for (int i = 0; i < Tags; i++) begin
        shadow_resv[i] <= shadow_resv[i] +
            ((clm_res_valid && clm_res_ok && kind_pipe[1] == ClmChunk &&
              tag_pipe[1] == CW_TAG_W'(i)) ? 1 : 0) -
            ((wdone_valid && wdone_tag == CW_TAG_W'(i)) ? 1 : 0);
      end
      if (free_valid) begin
        a_free_shadow_clear : assert (shadow_resv[free_tag] == 0);
      end
      if (fast_valid) begin
        a_fast_shadow_last : assert (shadow_resv[fast_tag] == 1 && wdone_tag == fast_tag);
      end
    end
  end

  // Bypass bit of each chunk claim comes from its allocation
  logic [CW_CTX_W-1:0] shadow_ctx[Tags];
  logic shadow_bypass[Tags];
  logic [CW_CTX_W-1:0] queued_ctx[$];
  logic [CW_CTX_W-1:0] fast_queued_ctx[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_ctx.delete();
      fast_queued_ctx.delete();
    end else begin
      if (alloc_take) begin
        shadow_ctx[alloc_tag] <= alloc_ctx;
        shadow_bypass[alloc_tag] <= alloc_bypass;
      end
      if (clm_res_valid && clm_res_ok && kind_pipe[1] == ClmChunk) begin
        a_res_bypass : assert (clm_res_bypass == shadow_bypass[tag_pipe[1]]);
      end
      if (fast_valid) fast_queued_ctx.push_back(fast_ctx);
      if (ntf_valid && ntf_ready && fast_presented) begin
        a_fast_order : assert (fast_queued_ctx.size() != 0 && fast_queued_ctx[0] == ntf_ctx);
        void'(fast_queued_ctx.pop_front());
      end else if (ntf_valid && ntf_ready) begin
        a_queue_order : assert (queued_ctx.size() != 0 && queued_ctx[0] == ntf_ctx);
        void'(queued_ctx.pop_front());
      end
      if (out_push) queued_ctx.push_back(out_ctx);
    end
  end

  // Teardown check against the shadow tags and queue
  logic td_model_hit;

  always_comb begin
    td_model_hit = 1'b0;
    for (int i = 0; i < Tags; i++) begin
      if (tag_busy[i] && shadow_ctx[i] == td_ctx) td_model_hit = 1'b1;
    end
    foreach (queued_ctx[i]) begin
      if (queued_ctx[i] == td_ctx) td_model_hit = 1'b1;
    end
    if (fast_queued_ctx.size() != 0 && fast_queued_ctx[0] == td_ctx) td_model_hit = 1'b1;
  end

  a_td_clear_sound :
  assert property (td_tags_clear |-> !td_model_hit);

  a_td_alloc_drops :
  assert property (alloc_take && alloc_ctx == td_ctx |-> !td_tags_clear);

  a_td_clear_live :
  assert property ($past(rst_n) && !td_model_hit && $past(!td_model_hit) && $stable(td_ctx) &&
                   !(alloc_take && alloc_ctx == td_ctx) |-> td_tags_clear);

  a_td_ctx_change :
  assert property (!$stable(td_ctx) |-> !td_tags_clear);

  c_td_clear :
  cover property (td_tags_clear && $past(!td_tags_clear));

  // Busy tags are allocations less frees
  a_busy_count :
  assert property ($countones(tag_busy) == allocs - frees);

endmodule

bind cw_gtrk cw_gtrk_chk u_cw_gtrk_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_avail  (alloc_avail),
    .alloc_tag    (alloc_tag),
    .alloc_gen    (alloc_gen),
    .alloc_take   (alloc_take),
    .alloc_ctx    (alloc_ctx),
    .alloc_cmd    (alloc_cmd),
    .alloc_ntf_en (alloc_ntf_en),
    .alloc_bypass (alloc_bypass),
    .alloc_msg    (alloc_msg),
    .sent_valid   (sent_valid),
    .sent_tag     (sent_tag),
    .sent_before  (sent_reg[sent_tag]),
    .clm_valid    (clm_valid),
    .clm_kind     (clm_kind),
    .clm_tag      (clm_tag),
    .clm_res_valid(clm_res_valid),
    .clm_res_ok   (clm_res_ok),
    .clm_res_bypass(clm_res_bypass),
    .wdone_valid  (wdone_valid),
    .wdone_tag    (wdone_tag),
    .wdone_gen    (wdone_gen),
    .ntf_valid    (ntf_valid),
    .ntf_ready    (ntf_ready),
    .ntf_ctx      (ntf_ctx),
    .ntf_irq      (ntf_irq),
    .ntf_entry    (ntf_entry),
    .err_valid    (err_valid),
    .err_code     (err_code),
    .err_cmd      (err_cmd),
    .err_addr     (err_addr),
    .tag_busy     (tag_busy),
    .claim_valid  (claim_valid_reg),
    .claim_kind   (claim_kind_reg),
    .claim_busy   (busy_reg[claim_tag_reg]),
    .claim_gen    (claim_gen_reg),
    .claim_tag_gen(gen_reg[claim_tag_reg]),
    .claim_resv   (claim_resv),
    .claim_failed (failed_reg[claim_tag_reg]),
    .wdone_stage  (wdone_valid),
    .wdone_resv   (wdone_resv),
    .free_valid   (free_valid),
    .free_tag     (free_tag),
    .free_failed  (u_ntf.end_failed),
    .free_resv    (resv_reg[free_tag]),
    .free_sent    (sent_reg[free_tag]),
    .fast_valid   (fast_end),
    .fast_tag     (wdone_tag),
    .fast_resv    (wdone_resv),
    .fast_ctx     (hold_ctx),
    .fast_presented(u_ntf.fast_hold_reg || u_ntf.fast_valid),
    .abort_set    (abort_set),
    .claim_tag    (claim_tag_reg),
    .claim_ok     (claim_ok),
    .claim_times_out(claim_times_out),
    .ctx_teardown (ctx_teardown),
    .out_valid    (u_ntf.end_valid),
    .out_notify   (u_ntf.notify),
    .out_room     (u_ntf.out_ready),
    .out_tag      (u_ntf.free_tag),
    .out_ctx      (u_ntf.desc_ctx),
    .out_entry    (u_ntf.entry),
    .td_ctx       (td_ctx),
    .td_tags_clear(td_tags_clear)
);
