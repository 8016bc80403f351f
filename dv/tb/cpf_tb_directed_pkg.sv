package cpf_tb_directed_pkg;

  import cpf_pkg::*;

  // register map
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_THETA = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_EPOCH = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_EXTRACT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_CONF = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_TRACKER = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_ARBITER = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_BASELINE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_CLEAR = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_BASE_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_BASE_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_LIMIT_LO = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_LIMIT_HI = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_STRIDE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_EVENT = 12'h100;

  localparam logic [31:0] WIN_ENABLE = 32'h8000_0000;

  // CTRL values used by the tests
  localparam logic [31:0] CTRL_CORR_ONLY = 32'h0000_0003;
  localparam logic [31:0] CTRL_CORR_STRIDE = 32'h0000_0007;
  localparam logic [31:0] CTRL_ALL = 32'h0000_001F;

  function automatic logic [APB_ADDR_W-1:0] reg_event(input int unsigned code);
    return REG_EVENT + APB_ADDR_W'(4 * code);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] reg_window(input int unsigned window,
                                                       input logic [APB_ADDR_W-1:0] first);
    return first + APB_ADDR_W'(16 * window);
  endfunction

  // integer registers
  localparam logic [REG_W-1:0] X0 = 5'd0;
  localparam logic [REG_W-1:0] T0 = 5'd5;
  localparam logic [REG_W-1:0] T1 = 5'd6;
  localparam logic [REG_W-1:0] A0 = 5'd10;
  localparam logic [REG_W-1:0] A1 = 5'd11;
  localparam logic [REG_W-1:0] A2 = 5'd12;
  localparam logic [REG_W-1:0] A3 = 5'd13;
  localparam logic [REG_W-1:0] A4 = 5'd14;
  localparam logic [REG_W-1:0] A5 = 5'd15;
  localparam logic [REG_W-1:0] A6 = 5'd16;
  localparam logic [REG_W-1:0] A7 = 5'd17;

  // rv64 encodings
  localparam logic [6:0] OPCODE_LOAD = 7'b0000011;
  localparam logic [6:0] OPCODE_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPCODE_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPCODE_OP = 7'b0110011;
  localparam logic [6:0] OPCODE_LUI = 7'b0110111;
  localparam logic [6:0] OPCODE_BRANCH = 7'b1100011;

  function automatic logic [31:0] encode_i(input logic [6:0] opcode, input logic [2:0] funct3,
                                           input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1,
                                           input int imm);
    logic [11:0] field;
    field = 12'(imm);
    return {field, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] encode_r(input logic [6:0] funct7, input logic [2:0] funct3,
                                           input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1,
                                           input logic [REG_W-1:0] rs2);
    return {funct7, rs2, rs1, funct3, rd, OPCODE_OP};
  endfunction

  function automatic logic [31:0] insn_ld(input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1,
                                          input int imm);
    return encode_i(OPCODE_LOAD, 3'd3, rd, rs1, imm);
  endfunction

  function automatic logic [31:0] insn_lw(input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1,
                                          input int imm);
    return encode_i(OPCODE_LOAD, 3'd2, rd, rs1, imm);
  endfunction

  function automatic logic [31:0] insn_addi(input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1,
                                            input int imm);
    return encode_i(OPCODE_OP_IMM, 3'd0, rd, rs1, imm);
  endfunction

  function automatic logic [31:0] insn_slli(input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1,
                                            input int unsigned shamt);
    return encode_i(OPCODE_OP_IMM, 3'd1, rd, rs1, int'(shamt & 63));
  endfunction

  function automatic logic [31:0] insn_add(input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1,
                                           input logic [REG_W-1:0] rs2);
    return encode_r(7'b0000000, 3'd0, rd, rs1, rs2);
  endfunction

  // mul is an integer writer the detector does not support
  function automatic logic [31:0] insn_mul(input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1,
                                           input logic [REG_W-1:0] rs2);
    return encode_r(7'b0000001, 3'd0, rd, rs1, rs2);
  endfunction

  function automatic logic [31:0] insn_lui(input logic [REG_W-1:0] rd, input logic [19:0] upper);
    return {upper, rd, OPCODE_LUI};
  endfunction

  function automatic logic [31:0] insn_bne(input logic [REG_W-1:0] rs1, input logic [REG_W-1:0] rs2,
                                           input int offset);
    logic [12:0] imm;
    imm = 13'(offset);
    return {imm[12], imm[10:5], rs2, rs1, 3'd1, imm[4:1], imm[11], OPCODE_BRANCH};
  endfunction

  function automatic logic [31:0] insn_nop();
    return insn_addi(X0, X0, 0);
  endfunction

  // compressed PC and PC tag, from the hash definitions
  function automatic logic [CPC_W-1:0] hash_cpc(input logic [63:0] pc);
    return pc[10:1] ^ pc[20:11] ^ pc[30:21] ^ pc[40:31] ^ {3'b000, pc[47:41]};
  endfunction

  function automatic logic [PCTAG_W-1:0] hash_pctag(input logic [63:0] pc);
    return pc[6:1] ^ pc[12:7] ^ pc[18:13] ^ pc[24:19] ^ pc[30:25] ^ pc[36:31] ^ pc[42:37] ^
        {1'b0, pc[47:43]};
  endfunction

  function automatic logic canonical(input logic [63:0] address);
    return (address[63:47] == '0) || (address[63:47] == '1);
  endfunction

  // translation used by the dtlb model unless a test maps a page itself
  localparam logic [PPN_W-1:0] PPN_OFFSET = 44'h0_0000_8000;

  function automatic logic [PPN_W-1:0] default_ppn(input logic [VPN_W-1:0] vpn);
    return PPN_W'(vpn) + PPN_OFFSET;
  endfunction

  // address layout of the synthetic programs
  localparam logic [63:0] CODE_BASE = 64'h0000_0000_0001_0000;
  localparam logic [63:0] INDEX_BASE = 64'h0000_0000_2000_0000;
  localparam logic [63:0] TARGET_BASE = 64'h0000_0000_4000_0000;
  localparam logic [63:0] NODE_BASE = 64'h0000_0000_6000_0000;
  localparam logic [63:0] TABLE_BASE = 64'h0000_0000_7000_0000;

  localparam logic [ASID_W-1:0] ASID_A = 16'h0011;
  localparam logic [ASID_W-1:0] ASID_B = 16'h0022;

  typedef struct packed {
    logic [PLINE_W-1:0] pline;
    cpf_level_e level;
    cpf_requester_e requester;
    logic [REQUEST_ID_W-1:0] load_id;
    logic [ASID_W-1:0] asid;
    logic cancel;
    longint unsigned present_edge;
    longint unsigned accept_edge;
  } transfer_t;

  typedef struct packed {
    logic [VPN_W-1:0]  vpn;
    logic [ASID_W-1:0] asid;
    logic [PRIV_W-1:0] priv;
    cpf_tlb_status_e   status;
    longint unsigned   edge_index;
  } probe_log_t;

endpackage
