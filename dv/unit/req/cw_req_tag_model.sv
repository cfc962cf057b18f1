// Get tracker tag source model

module cw_req_tag_model
  import cw_req_tb_pkg::*;
(
    input wire clk,
    input wire rst_n,

    output logic        tag_avail,
    output logic [ 7:0] tag_id,
    output logic [ 7:0] tag_gen,
    input  wire         tag_take,
    input  wire  [ 7:0] tag_ctx,
    input  wire  [ 2:0] tag_cmd,
    input  wire  [11:0] tag_node,
    input  wire  [ 7:0] tag_peer_ctx,
    input  wire  [47:0] tag_addr,
    input  wire  [12:0] tag_len,
    input  wire  [63:0] tag_msg,
    input  wire         tag_irq,
    input  wire  [ 2:0] tag_ntf_en,
    input  wire         tag_sent_valid,
    input  wire  [ 7:0] tag_sent_tag
);

  typedef struct {
    logic [7:0] tag;
    longint     due;
  } release_t;

  // Knobs, set by the test
  int         avail_percent = 100;
  int         pool = 256;
  int         release_min = 1;
  int         release_max = 20;

  take_t      takes[$];
  release_t   releases[$];
  logic [7:0] free_tags[$];
  logic [7:0] generations[256];
  bit         busy[256];
  bit         sent[256];
  longint     cycle = 0;
  longint     taken = 0;
  longint     sent_count = 0;
  longint     wait_cycles = 0;


  function automatic void restart();
    takes.delete();
    releases.delete();
    free_tags.delete();
    for (int i = 0; i < 256; i++) begin
      busy[i] = 0;
      sent[i] = 0;
      generations[i] = 8'($urandom);
    end
    for (int i = 0; i < 256; i++) free_tags.push_back(8'(i));
    free_tags.shuffle();
  endfunction

  // Return the position of a free tag below the pool limit, or -1
  function automatic int pick_free();
    for (int i = 0; i < free_tags.size(); i++) if (int'(free_tags[i]) < pool) return i;
    return -1;
  endfunction

  initial restart();

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      tag_avail <= 1'b0;
      tag_id    <= 8'($urandom);
      tag_gen   <= 8'($urandom);
      restart();
    end else begin
      bit offered;
      offered = tag_avail;

      // Record a take with its descriptor
      if (tag_take) begin
        take_t t;
        if (!tag_avail) report_error("tag taken while none was offered");
        t.tag        = tag_id;
        t.generation = tag_gen;
        t.ctx        = tag_ctx;
        t.cmd        = tag_cmd;
        t.node       = tag_node;
        t.peer_ctx   = tag_peer_ctx;
        t.address    = tag_addr;
        t.length     = tag_len;
        t.message    = tag_msg;
        t.irq        = tag_irq;
        t.ntf_en     = tag_ntf_en;
        takes.push_back(t);
        busy[tag_id] = 1;
        sent[tag_id] = 0;
        taken++;
        offered = 0;
      end

      // Release a sent tag after a delay standing in for its reply
      if (tag_sent_valid) begin
        if (!busy[tag_sent_tag]) report_error($sformatf("tag %0d sent while free", tag_sent_tag));
        else if (sent[tag_sent_tag]) report_error($sformatf("tag %0d sent twice", tag_sent_tag));
        else begin
          release_t r;
          sent[tag_sent_tag] = 1;
          r.tag = tag_sent_tag;
          r.due = cycle + longint'(random_range(release_min, release_max));
          releases.push_back(r);
          sent_count++;
        end
      end
      for (int i = 0; i < releases.size(); i++)
        if (releases[i].due <= cycle) begin
          busy[releases[i].tag] = 0;
          sent[releases[i].tag] = 0;
          if (chance(30)) generations[releases[i].tag]++;
          free_tags.push_back(releases[i].tag);
          releases.delete(i);
          break;
        end

      // Keep an offer until it is taken, or make a new one
      if (!offered) begin
        int index;
        index = chance(avail_percent) ? pick_free() : -1;
        if (index >= 0) begin
          logic [7:0] next_tag;
          next_tag = free_tags[index];
          free_tags.delete(index);
          tag_avail <= 1'b1;
          tag_id    <= next_tag;
          tag_gen   <= generations[next_tag];
        end else begin
          tag_avail <= 1'b0;
          tag_id    <= 8'($urandom);
          tag_gen   <= 8'($urandom);
          wait_cycles++;
        end
      end
    end
  end

endmodule
