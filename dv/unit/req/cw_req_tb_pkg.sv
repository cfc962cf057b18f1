// Requester unit testbench shared state

package cw_req_tb_pkg;

  int unsigned error_count = 0;
  int unsigned error_print_limit = 30;
  longint unsigned memory_salt = 64'h5a17_c0de_0000_0001;

  // A tag taken by the requester, with its descriptor
  typedef struct {
    logic [7:0]  tag;
    logic [7:0]  generation;
    logic [7:0]  ctx;
    logic [2:0]  cmd;
    logic [11:0] node;
    logic [7:0]  peer_ctx;
    logic [47:0] address;
    logic [12:0] length;
    logic [63:0] message;
    logic        irq;
    logic [2:0]  ntf_en;
  } take_t;

  // A source lookup the requester should make
  typedef struct {
    logic [35:0] page;
    logic [7:0]  ctx;
  } lookup_t;

  // Source beats (address >> 5) that answer SLVERR
  bit bad_beat[longint unsigned];

  function automatic void report_error(string message);
    error_count++;
    if (error_count <= error_print_limit) $display("[%0t] ERROR: %s", $time, message);
    if (error_count == error_print_limit) $display("[%0t] further errors not printed", $time);
  endfunction

  // Return the source image byte at an address
  function automatic logic [7:0] memory_byte(input logic [47:0] address);
    longint unsigned x;
    x = {16'h0, address} ^ memory_salt;
    x = x * 64'h9e37_79b9_7f4a_7c15;
    x = x ^ (x >> 29);
    x = x * 64'hbf58_476d_1ce4_e5b9;
    return x[7:0] ^ x[39:32];
  endfunction

  // Return one aligned 32-byte beat of the source image
  function automatic logic [255:0] memory_beat(input logic [47:0] address);
    logic [255:0] beat;
    for (int i = 0; i < 32; i++) beat[8*i+:8] = memory_byte({address[47:5], 5'd0} + 48'(i));
    return beat;
  endfunction

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

endpackage
