// Testbench shared definitions

package cw_tb_pkg;

`include "cw_rma_defs.vh"

  localparam int NODES = 2;

  // Doorbell presentation orders
  typedef enum int {
    DB_AW_FIRST,
    DB_TOGETHER,
    DB_W_FIRST
  } db_mode_e;

  // Predicted command outcomes
  typedef enum int {
    OUT_NONE,
    OUT_ACK,
    OUT_NACK,
    OUT_ORIGIN,
    OUT_LOCAL
  } outcome_e;

  // Expected entries on the notification request bus
  typedef enum int {
    NTF_NONE,
    NTF_CMP,
    NTF_ERR
  } ntf_expect_e;

  // Import register map constants
  import "DPI-C" function longint cw_tb_reg_const(input string name);
  import "DPI-C" function longint cw_tb_ctx_reg(input int ctx, input string name);

  // Return a register offset, stopping on an unknown name
  function automatic int unsigned reg_offset(string name);
    longint value = cw_tb_reg_const(name);
    if (value < 0) $fatal(1, "register %s missing from the register header", name);
    return int'(value);
  endfunction

  function automatic int unsigned ctx_offset(int ctx, string name);
    longint value = cw_tb_ctx_reg(ctx, name);
    if (value < 0) $fatal(1, "context register %s missing from the register header", name);
    return int'(value);
  endfunction

  // Default memory contents, a hash of node and address
  function automatic byte unsigned init_byte(int node, longint unsigned addr);
    longint unsigned x;
    x = addr * 64'h9e37_79b9_7f4a_7c15 ^ (longint'(node + 1) << 52);
    x = x ^ (x >> 29);
    x = x * 64'hbf58_476d_1ce4_e5b9;
    x = x ^ (x >> 32);
    return x[7:0];
  endfunction

  // Build a doorbell address
  function automatic logic [47:0] db_addr(int dst_node, int dst_ctx, int src_ctx, int cmd,
                                          bit bypass = 1, bit mgmt = 0, bit irq = 0,
                                          int ntf = 0);
    logic [47:0] addr;
    addr = '0;
    addr[CW_DB_DST_NODE_LSB+:CW_NODE_W] = dst_node[CW_NODE_W-1:0];
    addr[CW_DB_DST_CTX_LSB+:CW_CTX_W] = dst_ctx[CW_CTX_W-1:0];
    addr[CW_DB_SRC_CTX_LSB+:CW_CTX_W] = src_ctx[CW_CTX_W-1:0];
    addr[CW_DB_MGMT_BIT] = mgmt;
    addr[CW_DB_IRQ_BIT] = irq;
    addr[CW_DB_BYPASS_BIT] = bypass;
    addr[CW_DB_CMD_LSB+:CW_CMD_W] = cmd[CW_CMD_W-1:0];
    addr[CW_DB_NTF_EN_LSB+:CW_NTF_EN_W] = ntf[CW_NTF_EN_W-1:0];
    return addr;
  endfunction

  // Build put command data
  function automatic logic [127:0] put_data(longint unsigned src, longint unsigned dst, int len);
    logic [127:0] data;
    data = '0;
    data[CW_CD_SRC_ADDR_LSB+:CW_ADDR_W] = src[CW_ADDR_W-1:0];
    data[CW_CD_DST_ADDR_LSB+:CW_ADDR_W] = dst[CW_ADDR_W-1:0];
    data[CW_CD_LEN_LSB+:CW_LEN_W] = len[CW_LEN_W-1:0];
    return data;
  endfunction

  // Build immediate put command data
  function automatic logic [127:0] imm_data(logic [63:0] value, longint unsigned dst, int len);
    logic [127:0] data;
    data = '0;
    data[CW_CD_IMM_VALUE_LSB+:64] = value;
    data[CW_CD_IMM_ADDR_LSB+:CW_ADDR_W] = dst[CW_ADDR_W-1:0];
    data[CW_CD_IMM_LEN_LSB+:CW_CD_IMM_LEN_W] = len[CW_CD_IMM_LEN_W-1:0];
    return data;
  endfunction

  // Build get command data, remote source and local destination
  function automatic logic [127:0] get_data(longint unsigned remote, longint unsigned local_addr,
                                            int len);
    return put_data(remote, local_addr, len);
  endfunction

  // Build atomic command data
  function automatic logic [127:0] amo_data(logic [63:0] operand, longint unsigned target);
    logic [127:0] data;
    data = '0;
    data[CW_CD_AMO_OPERAND_LSB+:64] = operand;
    data[CW_CD_AMO_ADDR_LSB+:CW_ADDR_W] = target[CW_ADDR_W-1:0];
    return data;
  endfunction

  function automatic logic [127:0] cas_data(logic [31:0] compare, logic [31:0] swap,
                                            longint unsigned target);
    return amo_data({swap, compare}, target);
  endfunction

  function automatic bit is_atomic(int cmd);
    return cmd == CW_CMD_FADD || cmd == CW_CMD_SWAP || cmd == CW_CMD_CAS;
  endfunction

  function automatic string err_name(int code);
    case (code)
      0: return "NONE";
      1: return "BAD_LENGTH";
      2: return "PAGE_CROSS";
      3: return "BAD_ALIGN";
      4: return "XLAT_FAULT";
      5: return "READ";
      6: return "WRITE";
      7: return "TIMEOUT";
      8: return "ABORTED";
      9: return "CTX_DISABLED";
      10: return "MGMT_DENIED";
      11: return "NODE_DISABLED";
      12: return "UNSUPPORTED";
      13: return "NTF_WRITE";
      14: return "RECV_FULL";
      15: return "RECV_DISABLED";
      default: return $sformatf("code%0d", code);
    endcase
  endfunction

endpackage
