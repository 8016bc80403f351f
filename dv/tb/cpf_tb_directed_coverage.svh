// instruction classes, table and map replacement, late window check

localparam logic [63:0] PC_COVER = CODE_BASE + 64'h2000;
localparam logic [63:0] PC_CLASS_TARGET = PC_COVER + 64'h480;
localparam logic [63:0] PC_CLASS_STEP = PC_COVER + 64'h600;
localparam logic [63:0] PC_CLASS_BRANCH = PC_COVER + 64'h604;
localparam int CLASS_TARGET_IMM = 16;

localparam logic [6:0] OPCODE_OP_IMM_32 = 7'b0011011;
localparam logic [6:0] OPCODE_OP_32 = 7'b0111011;
localparam logic [6:0] OPCODE_AMO = 7'b0101111;
localparam logic [6:0] OPCODE_SYSTEM = 7'b1110011;
localparam logic [6:0] OPCODE_OP_FP = 7'b1010011;

localparam logic [REG_W-1:0] S2 = 5'd18;
localparam logic [REG_W-1:0] FA0 = 5'd10;
localparam logic [REG_W-1:0] FA5 = 5'd15;

// roots sit below pc bit 11 and operations above it, so the two groups fall in
// different sets even with two sets
function automatic logic [63:0] class_root_pc(input int unsigned slot);
  return PC_COVER + 64'h400 + 64'(16 * slot);
endfunction

function automatic logic [63:0] class_op_pc(input int unsigned slot);
  return PC_COVER + 64'hC00 + 64'(16 * slot);
endfunction

function automatic logic [63:0] class_copy_pc(input int unsigned slot);
  return PC_COVER + 64'hC80 + 64'(16 * slot);
endfunction

function automatic logic [REG_W-1:0] class_constant_reg(input int unsigned slot);
  case (slot)
    0: return A4;
    1: return A6;
    default: return A7;
  endcase
endfunction

// encoders for the classes the common helpers lack
function automatic logic [31:0] encode_r_any(
    input logic [6:0] opcode, input logic [6:0] funct7, input logic [2:0] funct3,
    input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1, input logic [REG_W-1:0] rs2);
  return {funct7, rs2, rs1, funct3, rd, opcode};
endfunction

function automatic logic [31:0] encode_shift_imm(
    input logic [6:0] opcode, input logic [6:0] funct7, input logic [2:0] funct3,
    input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1, input int unsigned shamt);
  logic [5:0] amount;
  amount = 6'(shamt);
  if (opcode == OPCODE_OP_IMM_32) amount[5] = 1'b0;
  return {funct7[6:1], funct7[0] | amount[5], amount[4:0], rs1, funct3, rd, opcode};
endfunction

function automatic logic [31:0] encode_amo(input logic [4:0] funct5, input logic [2:0] funct3,
                                           input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1,
                                           input logic [REG_W-1:0] rs2);
  return {funct5, 2'b00, rs2, rs1, funct3, rd, OPCODE_AMO};
endfunction

// rv64 integer semantics, written from the ISA manual
function automatic logic [63:0] rv64_word_result(input logic [31:0] low);
  return {{32{low[31]}}, low};
endfunction

// supported operation class of the commit port, other encodings of the same spaces excluded
function automatic logic rv64_supported(input logic [31:0] word);
  logic [2:0] funct3;
  logic [6:0] funct7;
  funct3 = word[14:12];
  funct7 = word[31:25];
  if (word[11:7] == X0) return 1'b0;
  case (word[6:0])
    OPCODE_OP_IMM: begin
      case (funct3)
        3'd1: return funct7[6:1] == 6'b000000;
        3'd5: return (funct7[6:1] == 6'b000000) || (funct7[6:1] == 6'b010000);
        3'd2, 3'd3: return 1'b0;
        default: return 1'b1;
      endcase
    end
    OPCODE_OP_IMM_32: begin
      case (funct3)
        3'd0: return 1'b1;
        3'd1: return funct7 == 7'b0000000;
        3'd5: return (funct7 == 7'b0000000) || (funct7 == 7'b0100000);
        default: return 1'b0;
      endcase
    end
    OPCODE_OP: begin
      if (funct7 == 7'b0000000) return (funct3 != 3'd2) && (funct3 != 3'd3);
      if (funct7 == 7'b0100000) return (funct3 == 3'd0) || (funct3 == 3'd5);
      return 1'b0;
    end
    OPCODE_OP_32: begin
      if (funct7 == 7'b0000000) return (funct3 == 3'd0) || (funct3 == 3'd1) || (funct3 == 3'd5);
      if (funct7 == 7'b0100000) return (funct3 == 3'd0) || (funct3 == 3'd5);
      return 1'b0;
    end
    default: return 1'b0;
  endcase
endfunction

function automatic logic [63:0] rv64_execute(input logic [31:0] word, input logic [63:0] rs1_value,
                                             input logic [63:0] rs2_value);
  logic [ 2:0] funct3;
  logic        alternate;
  logic [63:0] imm;
  logic [ 5:0] shamt;
  logic [31:0] low;
  funct3 = word[14:12];
  alternate = word[30];
  imm = {{52{word[31]}}, word[31:20]};
  if ((word[6:0] != OPCODE_LOAD) && (word[6:0] != OPCODE_LOAD_FP) && !rv64_supported(word)) begin
    return 'x;
  end
  case (word[6:0])
    OPCODE_LOAD, OPCODE_LOAD_FP: return rs1_value + imm;
    OPCODE_OP_IMM: begin
      shamt = word[25:20];
      case (funct3)
        3'd0: return rs1_value + imm;
        3'd1: return rs1_value << shamt;
        3'd4: return rs1_value ^ imm;
        3'd5: return alternate ? 64'($signed(rs1_value) >>> shamt) : rs1_value >> shamt;
        3'd6: return rs1_value | imm;
        3'd7: return rs1_value & imm;
        default: return 'x;
      endcase
    end
    OPCODE_OP_IMM_32: begin
      shamt = {1'b0, word[24:20]};
      case (funct3)
        3'd0: low = rs1_value[31:0] + imm[31:0];
        3'd1: low = rs1_value[31:0] << shamt;
        3'd5: low = alternate ? 32'($signed(rs1_value[31:0]) >>> shamt) : rs1_value[31:0] >> shamt;
        default: return 'x;
      endcase
      return rv64_word_result(low);
    end
    OPCODE_OP: begin
      shamt = rs2_value[5:0];
      case (funct3)
        3'd0: return alternate ? rs1_value - rs2_value : rs1_value + rs2_value;
        3'd1: return rs1_value << shamt;
        3'd4: return rs1_value ^ rs2_value;
        3'd5: return alternate ? 64'($signed(rs1_value) >>> shamt) : rs1_value >> shamt;
        3'd6: return rs1_value | rs2_value;
        3'd7: return rs1_value & rs2_value;
        default: return 'x;
      endcase
    end
    OPCODE_OP_32: begin
      shamt = {1'b0, rs2_value[4:0]};
      case (funct3)
        3'd0:
        low = alternate ? rs1_value[31:0] - rs2_value[31:0] : rs1_value[31:0] + rs2_value[31:0];
        3'd1: low = rs1_value[31:0] << shamt;
        3'd5: low = alternate ? 32'($signed(rs1_value[31:0]) >>> shamt) : rs1_value[31:0] >> shamt;
        default: return 'x;
      endcase
      return rv64_word_result(low);
    end
    default: return 'x;
  endcase
endfunction

// Each supported class writes a2 from the chain value in a0 and, for a register form,
// the constant register of its slot. Every case gives the constant and two loaded values,
// and a wrong amount width, immediate extension or W-form rule moves at least one of them to
// another line or to an invalid address.
task automatic class_case(input string name, input logic [REG_W-1:0] constant_reg,
                          output logic [31:0] word, output logic [63:0] constant,
                          output logic [63:0] first, output logic [63:0] second);
  /*verilator no_inline_task*/
  constant = '0;
  case (name)
    "xori": begin
      word   = encode_i(OPCODE_OP_IMM, 3'd4, A2, A0, 12'h7F8);
      first  = 64'h0000_0000_4321_0040;
      second = 64'h0000_0000_5555_5800;
    end
    "ori": begin
      word   = encode_i(OPCODE_OP_IMM, 3'd6, A2, A0, 12'h038);
      first  = 64'h0000_0000_4321_0000;
      second = 64'h0000_0000_4321_0FC7;
    end
    "andi": begin
      word   = encode_i(OPCODE_OP_IMM, 3'd7, A2, A0, -64);
      first  = 64'h0000_0000_4321_0A84;
      second = 64'h0000_7FFF_FFFF_FFFF;
    end
    "srai": begin
      word   = encode_shift_imm(OPCODE_OP_IMM, 7'b0100000, 3'd5, A2, A0, 3);
      first  = 64'hFFFF_8000_0123_4000;
      second = 64'h0000_0002_0000_0000;
    end
    "slliw": begin
      word   = encode_shift_imm(OPCODE_OP_IMM_32, 7'b0000000, 3'd1, A2, A0, 3);
      first  = 64'h0000_0001_0800_1000;
      second = 64'h0000_0000_1000_0010;
    end
    "srliw": begin
      word   = encode_shift_imm(OPCODE_OP_IMM_32, 7'b0000000, 3'd5, A2, A0, 3);
      first  = 64'hFFFF_FFFF_8000_8000;
      second = 64'h1234_5678_2000_0000;
    end
    "sraiw": begin
      word   = encode_shift_imm(OPCODE_OP_IMM_32, 7'b0100000, 3'd5, A2, A0, 3);
      first  = 64'h0000_0000_8000_8000;
      second = 64'h7FFF_0000_4000_0000;
    end
    "sllw": begin
      word     = encode_r_any(OPCODE_OP_32, 7'b0000000, 3'd1, A2, constant_reg, A0);
      constant = 64'h7F0;
      first    = 64'h0000_0000_0000_002C;
      second   = 64'h0000_0000_0000_00E7;
    end
    "srlw": begin
      word     = encode_r_any(OPCODE_OP_32, 7'b0000000, 3'd5, A2, A0, constant_reg);
      constant = 64'd35;
      first    = 64'h0000_0000_8000_8000;
      second   = 64'hABCD_0000_4400_0040;
    end
    "sraw": begin
      word     = encode_r_any(OPCODE_OP_32, 7'b0100000, 3'd5, A2, A0, constant_reg);
      constant = 64'h24;
      first    = 64'h0000_0000_8000_0000;
      second   = 64'h5555_0000_1234_5670;
    end
    "sll": begin
      word     = encode_r_any(OPCODE_OP, 7'b0000000, 3'd1, A2, A0, constant_reg);
      constant = 64'h43;
      first    = 64'h0000_0000_0800_0200;
      second   = 64'h0000_0FFF_FFFF_F000;
    end
    "srl": begin
      word     = encode_r_any(OPCODE_OP, 7'b0000000, 3'd5, A2, constant_reg, A0);
      constant = 64'h4000_0000;
      first    = 64'h0000_0000_0000_0042;
      second   = 64'h0000_0000_0000_0007;
    end
    "sra": begin
      word     = encode_r_any(OPCODE_OP, 7'b0100000, 3'd5, A2, A0, constant_reg);
      constant = 64'h44;
      first    = 64'hFFF8_0000_1234_0000;
      second   = 64'h0000_0004_0000_0000;
    end
    "or": begin
      word     = encode_r_any(OPCODE_OP, 7'b0000000, 3'd6, A2, A0, constant_reg);
      constant = 64'h7C0;
      first    = 64'h0000_0000_4321_0000;
      second   = 64'h0000_0001_0000_0000;
    end
    "sub": begin
      word     = encode_r_any(OPCODE_OP, 7'b0100000, 3'd0, A2, constant_reg, A0);
      constant = 64'h6000_0000;
      first    = 64'h0000_0000_1000_0000;
      second   = 64'h0000_0000_0000_4000;
    end
    "add": begin
      word     = encode_r_any(OPCODE_OP, 7'b0000000, 3'd0, A2, A0, constant_reg);
      constant = 64'h7F0;
      first    = 64'h0000_0000_4321_0850;
      second   = 64'h0000_0001_7FFF_FC10;
    end
    "addi": begin
      word   = encode_i(OPCODE_OP_IMM, 3'd0, A2, A0, -1984);
      first  = 64'h0000_0000_4321_1000;
      second = 64'h0000_8000_0000_0000;
    end
    "slli": begin
      word   = encode_shift_imm(OPCODE_OP_IMM, 7'b0000000, 3'd1, A2, A0, 36);
      first  = 64'h0000_0000_0000_07F3;
      second = 64'h0000_0000_0FFF_F823;
    end
    "srli": begin
      word   = encode_shift_imm(OPCODE_OP_IMM, 7'b0000000, 3'd5, A2, A0, 40);
      first  = 64'h8001_2300_0000_0000;
      second = 64'h1234_5678_0000_0000;
    end
    "and": begin
      word     = encode_r_any(OPCODE_OP, 7'b0000000, 3'd7, A2, constant_reg, A0);
      constant = 64'h7FFF_F000;
      first    = 64'hFFFF_FFFF_4321_0ABC;
      second   = 64'h0000_0000_8765_4321;
    end
    "xor": begin
      word     = encode_r_any(OPCODE_OP, 7'b0000000, 3'd4, A2, A0, constant_reg);
      constant = 64'h7000_0000;
      first    = 64'h0000_0000_3321_0040;
      second   = 64'h0000_0000_7000_1FC0;
    end
    "addw": begin
      word     = encode_r_any(OPCODE_OP_32, 7'b0000000, 3'd0, A2, constant_reg, A0);
      constant = 64'h100;
      first    = 64'h5555_0000_7FFF_FF00;
      second   = 64'h0000_0001_0000_2000;
    end
    "subw": begin
      word     = encode_r_any(OPCODE_OP_32, 7'b0100000, 3'd0, A2, A0, constant_reg);
      constant = 64'h7000_0000;
      first    = 64'h0123_0000_F000_1000;
      second   = 64'h4444_0000_7000_3000;
    end
    "addiw": begin
      word   = encode_i(OPCODE_OP_IMM_32, 3'd0, A2, A0, -64);
      first  = 64'h1234_0000_8000_2040;
      second = 64'hFFFF_0000_0005_6040;
    end
    "flw": begin
      word   = encode_i(OPCODE_LOAD_FP, 3'd2, FA5, A0, 8);
      first  = 64'h0000_0000_4321_0040;
      second = 64'hFFFF_FFFF_8000_1000;
    end
    "flh": begin
      word   = encode_i(OPCODE_LOAD_FP, 3'd1, FA5, A0, 24);
      first  = 64'h0000_0000_5432_1000;
      second = 64'h0000_7000_0000_0000;
    end
    default: begin
      word = 'x;
      fail($sformatf("test setup: no case for class %s", name));
    end
  endcase
endtask

// integer writers the detector must not follow, each reading a0 through its rs1 field
function automatic logic [31:0] unsupported_word(input string name);
  case (name)
    "amoadd.d": return encode_amo(5'b00000, 3'd3, A2, A0, A4);
    "amoswap.w": return encode_amo(5'b00001, 3'd2, A2, A0, A4);
    "lr.d": return encode_amo(5'b00010, 3'd3, A2, A0, X0);
    "sc.d": return encode_amo(5'b00011, 3'd3, A2, A0, A4);
    "csrrs": return {12'h001, A0, 3'd2, A2, OPCODE_SYSTEM};
    "feq.d": return encode_r_any(OPCODE_OP_FP, 7'b1010001, 3'd2, A2, FA0, FA0);
    "flt.d": return encode_r_any(OPCODE_OP_FP, 7'b1010001, 3'd1, A2, FA0, FA0);
    "fmv.x.d": return encode_r_any(OPCODE_OP_FP, 7'b1110001, 3'd0, A2, FA0, 5'd0);
    "fcvt.l.d": return encode_r_any(OPCODE_OP_FP, 7'b1100001, 3'd1, A2, FA0, 5'd2);
    "mulw": return encode_r_any(OPCODE_OP_32, 7'b0000001, 3'd0, A2, A0, A4);
    "divuw": return encode_r_any(OPCODE_OP_32, 7'b0000001, 3'd5, A2, A0, A4);
    "remw": return encode_r_any(OPCODE_OP_32, 7'b0000001, 3'd6, A2, A0, A4);
    "add.uw": return encode_r_any(OPCODE_OP_32, 7'b0000100, 3'd0, A2, A0, A4);
    "rorw": return encode_r_any(OPCODE_OP_32, 7'b0110000, 3'd5, A2, A0, A4);
    "mul": return encode_r_any(OPCODE_OP, 7'b0000001, 3'd0, A2, A0, A4);
    "divu": return encode_r_any(OPCODE_OP, 7'b0000001, 3'd5, A2, A0, A4);
    "andn": return encode_r_any(OPCODE_OP, 7'b0100000, 3'd7, A2, A0, A4);
    "rori": return encode_shift_imm(OPCODE_OP_IMM, 7'b0110000, 3'd5, A2, A0, 3);
    default: return 'x;
  endcase
endfunction

// commits an instruction that leaves value in the register
task automatic load_constant(input logic [63:0] pc, input logic [REG_W-1:0] register,
                             input logic [63:0] value);
  /*verilator no_inline_task*/
  if (($signed(value) >= -2048) && ($signed(value) < 2048)) begin
    commit(pc, insn_addi(register, X0, int'(value)), value, '0);
  end else if ((value[11:0] == 0) && (value < 64'h8000_0000)) begin
    commit(pc, insn_lui(register, value[31:12]), value, '0);
  end else begin
    fail($sformatf("test setup: constant 0x%016h needs more than one instruction", value));
  end
endtask

// Producers sharing a set beyond its ways would evict each other, so a table too small
// for the program fails here instead of failing later for a reason that is not the design's.
task automatic check_set_room(input logic [63:0] producers[$]);
  /*verilator no_inline_task*/
  int unsigned sets;
  int unsigned load[int unsigned];
  int unsigned set_index;
  sets = CT_ENTRIES / CT_WAYS;
  foreach (producers[i]) begin
    set_index = int'(hash_cpc(producers[i])) % sets;
    load[set_index] = load.exists(set_index) ? load[set_index] + 1 : 1;
    if (load[set_index] > CT_WAYS) begin
      fail($sformatf(
           "test setup: more than %0d producers in set %0d of a %0d-entry table",
           CT_WAYS,
           set_index,
           CT_ENTRIES
           ));
    end
  end
endtask

// demand beat of a root whose word at offset 0 is value, and the one request it must give
task automatic class_trigger(input string what, input logic [63:0] root_pc,
                             input logic [63:0] value, input logic [63:0] address,
                             input logic expect_issue);
  /*verilator no_inline_task*/
  logic [63:0] pointer;
  logic [PLINE_W-1:0] pline;
  logic [PLINE_W-1:0] expected;
  longint unsigned start_edge;
  int issued;
  trigger_serial++;
  pointer = INDEX_BASE + 64'h0200_0000 + 64'(trigger_serial) * 64;
  pline   = u_dtlb.physical_line(pointer);
  u_l1.write_word({pline, 6'd0}, value);
  if (expect_issue && (!canonical(address) || (address[63:12] == 0))) begin
    fail($sformatf("test setup: %s address 0x%016h cannot issue", what, address));
  end
  expected   = u_dtlb.physical_line(address);
  start_edge = edge_count;
  u_l1.push_fill(u_l1.demand_beat(pline, '0, hash_cpc(root_pc), run_asid, run_priv), 0);
  cycles(QUIET_CYCLES);
  issued = issued_after(start_edge);
  if (expect_issue) begin
    check(find_transfer(expected, start_edge) >= 0, $sformatf(
          "%s: value 0x%016h gave no request for 0x%016h (line 0x%013h)",
          what,
          value,
          address,
          expected
          ));
    check(issued == 1, $sformatf(
          "%s: value 0x%016h gave %0d requests, expected 1", what, value, issued));
  end else begin
    check(issued == 0, $sformatf(
          "%s: value 0x%016h gave %0d requests, expected none", what, value, issued));
  end
endtask

localparam int unsigned CLASS_SUPPORTED = 0;
localparam int unsigned CLASS_FP_LOAD = 1;
localparam int unsigned CLASS_UNSUPPORTED = 2;
localparam int unsigned TRAINING_CHUNK = 32;
localparam int unsigned TRAINING_CHUNKS = 16;
localparam int unsigned TRAINING_TREES = 2;
localparam int unsigned TRAINING_USE_COUNT = 15;

// A target candidate is also a producer candidate, and the shared target commits more often
// than any root, so it would open most trees. Its use count is spent first on trees of its own.
task automatic spend_target_uses(input logic [63:0] pc, input logic [31:0] word);
  /*verilator no_inline_task*/
  int unsigned trees_before;
  int unsigned trees_after;
  read_event(EV_TREE_RECORDED, trees_before);
  trees_after = trees_before;
  for (
      int chunk = 0; (chunk < 48) && (trees_after - trees_before < TRAINING_USE_COUNT); chunk++
  ) begin
    for (int i = 0; i < 64; i++) begin
      commit(pc, word, 64'($urandom), TARGET_BASE + 64'(i) * 64);
    end
    u_core.drain();
    cycles(40);
    read_event(EV_TREE_RECORDED, trees_after);
  end
  check(trees_after - trees_before == TRAINING_USE_COUNT, $sformatf(
        "test setup: the target recorded %0d trees, expected its use count %0d",
        trees_after - trees_before,
        TRAINING_USE_COUNT
        ));
endtask

// one slot's loop, repeated until its root has recorded two trees, then once more so that
// a new source-predictor entry sees consumer commits after its allocation
task automatic class_train_slot(input int unsigned kind, input string name, input int unsigned slot,
                                input logic [31:0] word, input logic [63:0] constant,
                                input logic [63:0] first, input logic [63:0] second);
  /*verilator no_inline_task*/
  logic [63:0] registers[NUM_REGS];
  logic [63:0] pointer;
  logic [63:0] value;
  logic [63:0] result;
  int unsigned trees_before;
  int unsigned trees_after;
  logic trained;
  int unsigned index;
  read_event(EV_TREE_RECORDED, trees_before);
  trained = 1'b0;
  index   = 0;
  for (int chunk = 0; chunk < TRAINING_CHUNKS; chunk++) begin
    for (int unsigned i = 0; i < TRAINING_CHUNK; i++) begin
      pointer = INDEX_BASE + 64'(index) * 64;
      index++;
      case (kind)
        CLASS_SUPPORTED: begin
          registers = '{default: '0};
          registers[class_constant_reg(slot)] = constant;
          registers[A0] = i[0] ? second : first;
          result = rv64_execute(word, registers[word[19:15]], registers[word[24:20]]);
          commit(class_root_pc(slot), insn_ld(A0, A1, 0), registers[A0], pointer);
          commit(class_op_pc(slot), word, result, '0);
          commit(PC_CLASS_TARGET, insn_ld(A5, A2, CLASS_TARGET_IMM), 64'($urandom),
                 result + 64'(CLASS_TARGET_IMM));
          commit(PC_CLASS_STEP, insn_addi(A1, A1, 64), pointer + 64, '0);
          commit(PC_CLASS_BRANCH, insn_bne(A1, X0, -16), '0, '0);
        end
        CLASS_FP_LOAD: begin
          value = i[0] ? second : first;
          commit(class_root_pc(slot), insn_ld(A0, A1, 0), value, pointer);
          commit(class_op_pc(slot), word, 64'($urandom), rv64_execute(word, value, '0));
          commit(PC_CLASS_STEP, insn_addi(A1, A1, 64), pointer + 64, '0);
          commit(PC_CLASS_BRANCH, insn_bne(A1, X0, -12), '0, '0);
        end
        default: begin
          value  = TARGET_BASE + 64'($urandom_range(4095)) * 64;
          result = TARGET_BASE + 64'($urandom_range(4095)) * 64;
          commit(class_root_pc(slot), insn_ld(A0, A1, 0), value, pointer);
          commit(class_copy_pc(slot), insn_addi(A2, A0, 0), value, '0);
          commit(class_op_pc(slot), word, result, value);
          commit(PC_CLASS_TARGET, insn_ld(A5, A2, CLASS_TARGET_IMM), 64'($urandom),
                 result + 64'(CLASS_TARGET_IMM));
          commit(PC_CLASS_STEP, insn_addi(A1, A1, 64), pointer + 64, '0);
          commit(PC_CLASS_BRANCH, insn_bne(A1, X0, -20), '0, '0);
        end
      endcase
    end
    u_core.drain();
    cycles(40);
    if (trained) break;
    read_event(EV_TREE_RECORDED, trees_after);
    trained = (trees_after - trees_before) >= TRAINING_TREES;
  end
  check(trained, $sformatf(
        "%s: root recorded %0d trees in %0d iterations", name, trees_after - trees_before, index));
endtask

// Supported classes write a2 from the chain value in a0 and feed the shared target load, a
// floating-point load is the target itself, and an unsupported class overwrites a copy of
// the chain value, so the class alone decides whether the target links.
task automatic class_group(input int unsigned kind, input string names[$]);
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  cpf_outcome_e outcomes[$];
  logic [63:0] producers[$];
  logic [31:0] words[$];
  logic [63:0] constants[$];
  logic [63:0] firsts[$];
  logic [63:0] seconds[$];
  logic [63:0] addresses[$];
  logic [63:0] registers[NUM_REGS];
  logic [31:0] word;
  logic [63:0] constant;
  logic [63:0] first;
  logic [63:0] second;
  logic [63:0] value;
  int unsigned edges;
  int unsigned trees;
  setup(CTRL_CORR_ONLY);

  foreach (names[slot]) begin
    if (kind == CLASS_UNSUPPORTED) begin
      word = unsupported_word(names[slot]);
      constant = 64'h40;
      first = '0;
      second = '0;
    end else begin
      class_case(names[slot], class_constant_reg(slot), word, constant, first, second);
    end
    if ($isunknown(word) || ((kind == CLASS_SUPPORTED) != rv64_supported(word))) begin
      fail($sformatf("test setup: the class of %s is not that of its group", names[slot]));
    end
    words.push_back(word);
    constants.push_back(constant);
    firsts.push_back(first);
    seconds.push_back(second);
    cpcs.push_back(hash_cpc(class_root_pc(slot)));
    outcomes.push_back(DEMAND_MISS);
    producers.push_back(class_root_pc(slot));
    if (kind == CLASS_SUPPORTED) producers.push_back(class_op_pc(slot));
    if (kind == CLASS_FP_LOAD) begin
      cpcs.push_back(hash_cpc(class_op_pc(slot)));
      outcomes.push_back(DEMAND_MISS);
    end
  end
  if (kind != CLASS_FP_LOAD) begin
    cpcs.push_back(hash_cpc(PC_CLASS_TARGET));
    outcomes.push_back(DEMAND_MISS);
  end
  check_set_room(producers);

  // expected addresses, from rv64 semantics
  foreach (names[slot]) begin
    registers = '{default: '0};
    registers[class_constant_reg(slot)] = constants[slot];
    for (int k = 0; k < 2; k++) begin
      registers[A0] = (k == 0) ? firsts[slot] : seconds[slot];
      value =
          rv64_execute(words[slot], registers[words[slot][19:15]], registers[words[slot][24:20]]);
      addresses.push_back((kind == CLASS_FP_LOAD) ? value : value + 64'(CLASS_TARGET_IMM));
    end
  end
  if (kind != CLASS_UNSUPPORTED) begin
    foreach (addresses[i]) begin
      for (int j = 0; j < i; j++) begin
        if (u_dtlb.physical_line(addresses[i]) == u_dtlb.physical_line(addresses[j])) begin
          fail($sformatf("test setup: two cases of the %s group share a line", names[0]));
        end
      end
    end
  end
  stop_if_failed();

  // training, one slot after the other
  train_sample(cpcs, outcomes, TRAINING_USE_COUNT);
  foreach (names[slot]) begin
    if ((kind != CLASS_FP_LOAD) && (constants[slot] != 0)) begin
      load_constant(PC_COVER + 64'(4 * slot), class_constant_reg(slot), constants[slot]);
    end
  end
  commit(PC_COVER + 64'h10, insn_lui(A1, INDEX_BASE[31:12]), INDEX_BASE, '0);
  if (kind != CLASS_FP_LOAD) begin
    spend_target_uses(PC_CLASS_TARGET, insn_ld(A5, A2, CLASS_TARGET_IMM));
  end
  foreach (names[slot]) begin
    class_train_slot(kind, names[slot], slot, words[slot], constants[slot], firsts[slot],
                     seconds[slot]);
  end
  cycles(QUIET_CYCLES);
  stop_if_failed();

  if (kind == CLASS_UNSUPPORTED) begin
    print_events();
    read_event(EV_EDGE_WRITTEN, edges);
    check(edges == 0, $sformatf(
          "%s group: %0d edges written through unsupported writers", names[0], edges));
    foreach (names[slot]) begin
      value = TARGET_BASE + 64'($urandom_range(4095)) * 64;
      class_trigger(names[slot], class_root_pc(slot), value, value + 64'(CLASS_TARGET_IMM), 1'b0);
    end
  end else begin
    check_training();
    foreach (names[slot]) begin
      class_trigger(names[slot], class_root_pc(slot), firsts[slot], addresses[2*slot], 1'b1);
      class_trigger(names[slot], class_root_pc(slot), seconds[slot], addresses[2*slot+1], 1'b1);
    end
  end
endtask

task automatic test_decode_classes();
  /*verilator no_inline_task*/
  string groups[$][$];
  groups = '{
      '{"xori", "ori", "andi"},
      '{"srai", "slliw", "srliw"},
      '{"sraiw", "sllw", "srlw"},
      '{"sraw", "sll", "srl"},
      '{"sra", "or", "sub"},
      '{"add", "addi", "slli"},
      '{"srli", "and", "xor"},
      '{"addw", "subw", "addiw"}
  };
  foreach (groups[i]) class_group(CLASS_SUPPORTED, groups[i]);
  class_group(CLASS_FP_LOAD, '{"flw", "flh"});
  class_group(CLASS_UNSUPPORTED, '{"amoadd.d", "lr.d", "sc.d"});
  class_group(CLASS_UNSUPPORTED, '{"csrrs", "feq.d", "fmv.x.d"});
  class_group(CLASS_UNSUPPORTED, '{"fcvt.l.d", "flt.d", "amoswap.w"});
  class_group(CLASS_UNSUPPORTED, '{"mulw", "divuw", "remw"});
  class_group(CLASS_UNSUPPORTED, '{"add.uw", "rorw", "mul"});
  class_group(CLASS_UNSUPPORTED, '{"divu", "andn", "rori"});
endtask

// list producers with one correlation set to themselves

function automatic logic [63:0] set_producer_pc(input int unsigned index);
  return PC_COVER + 64'h800 + 64'(64 * index);
endfunction

task automatic set_producer_train(input int unsigned index, input int unsigned iterations,
                                  input logic [63:0] region);
  /*verilator no_inline_task*/
  logic [63:0] pc;
  pc = set_producer_pc(index);
  build_list(iterations, region);
  commit(pc - 4, insn_lui(A0, list_nodes[0][31:12]), list_nodes[0], '0);
  for (int unsigned i = 0; i < iterations; i++) begin
    commit(pc, insn_ld(A0, A0, 8), list_nodes[i+1], list_nodes[i] + 8);
    commit(pc + 4, insn_bne(A0, X0, -4), '0, '0);
  end
  u_core.drain();
  cycles(2 * QUIET_CYCLES);
endtask


task automatic set_producer_trigger(input int unsigned index, input logic expect_issue,
                                    input string what, input logic fault = 1'b0);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] pline;
  logic [PLINE_W-1:0] expected;
  longint unsigned start_edge;
  trigger_serial++;
  build_list(4, list_region(100 + trigger_serial));
  if (fault) u_dtlb.set_status(list_nodes[1], TLB_FAULT);
  pline = u_dtlb.physical_line(list_nodes[0]);
  expected = u_dtlb.physical_line(list_nodes[1]);
  start_edge = edge_count;
  u_l1.push_fill(u_l1.demand_beat(pline, 6'd8, hash_cpc(set_producer_pc(index)), run_asid, run_priv
                 ), 0);
  cycles(QUIET_CYCLES);
  if (expect_issue) begin
    check(find_transfer(expected, start_edge) >= 0, $sformatf(
          "%s: producer %0d gave no request", what, index));
  end else begin
    check(issued_after(start_edge) == 0, $sformatf(
          "%s: producer %0d gave %0d requests, expected none", what, index, issued_after(start_edge)
          ));
  end
endtask

task automatic test_table_full_set();
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  int unsigned sets;
  int unsigned edges;
  int unsigned faults;
  setup(CTRL_CORR_ONLY);
  u_l1.auto_fill = 1'b0;
  sets = CT_ENTRIES / CT_WAYS;
  for (int unsigned k = 2; k <= 5; k++) begin
    check((int'(hash_cpc(set_producer_pc(k))) % sets) == (int'(hash_cpc(set_producer_pc(1)
          )) % sets), $sformatf("test setup: producer %0d is not in the set of producer 1", k));
  end
  stop_if_failed();

  // producers 1 to 4 are L1 targets, producer 5 an L2 target from memory fills
  for (int unsigned k = 1; k <= 5; k++) cpcs.push_back(hash_cpc(set_producer_pc(k)));
  reg_write(REG_EPOCH, (32'd15 << 16) | 32'd32);
  for (int i = 0; i < 8; i++) begin
    u_l1.push_fill(
        u_l1.demand_beat(
        u_dtlb.physical_line(TARGET_BASE + 64'(i) * 64'h1000), '0, cpcs[4], run_asid, run_priv), 0);
  end
  u_l1.wait_fills_sent();
  for (int round = 0; round < 8; round++) begin
    for (int k = 0; k < 4; k++) begin
      u_core.demand(cpcs[k], 64'h1000_0000 + 64'($urandom_range(1 << 20)) * 64, DEMAND_MISS);
    end
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
  reg_write(REG_EPOCH, (32'd15 << 16) | 32'h0000_FFFF);

  // fill the set in the order 1 to 4
  for (int unsigned k = 1; k <= 4; k++) begin
    set_producer_train(k, 100, NODE_BASE + 64'(k) * 64'h0100_0000);
  end
  read_event(EV_EDGE_WRITTEN, edges);
  check(edges != 0, "no edge written for the four producers");
  for (int unsigned k = 1; k <= 4; k++) set_producer_trigger(k, 1'b1, "set filled");
  stop_if_failed();

  // every issue raised its entry to 3, a fault takes producer 3 back to 2
  snapshot_events();
  set_producer_trigger(3, 1'b0, "faulting target", 1'b1);
  event_delta(EV_TLB_FAULT, faults);
  check(faults == 1, $sformatf("EV_TLB_FAULT %0d for the faulting target, expected 1", faults));

  // the fifth producer replaces the lowest confidence, not the oldest
  set_producer_train(5, 100, NODE_BASE + 64'h0600_0000);
  set_producer_trigger(1, 1'b1, "fifth producer over the lowest confidence");
  set_producer_trigger(2, 1'b1, "fifth producer over the lowest confidence");
  set_producer_trigger(3, 1'b0, "fifth producer over the lowest confidence");
  set_producer_trigger(4, 1'b1, "fifth producer over the lowest confidence");
  set_producer_trigger(5, 1'b1, "fifth producer over the lowest confidence");
  stop_if_failed();

  // all at 3 now, so producer 3 returns over the oldest allocation
  set_producer_train(3, 100, NODE_BASE + 64'h0700_0000);
  set_producer_trigger(1, 1'b0, "returning producer over the oldest");
  set_producer_trigger(2, 1'b1, "returning producer over the oldest");
  set_producer_trigger(3, 1'b1, "returning producer over the oldest");
  set_producer_trigger(4, 1'b1, "returning producer over the oldest");
  set_producer_trigger(5, 1'b1, "returning producer over the oldest");
endtask

// three roots, each through three predicted adds to one target

localparam logic [63:0] PC_SP_TARGET = PC_COVER + 64'h1480;
localparam int unsigned SP_ROOTS = 3;
localparam int unsigned SP_CONSUMERS_PER_ROOT = 3;

// A table too small for the three chains keeps the first root's chain in a set of its own and
// puts the other two chains in one other set, so the third chain replaces the second.
localparam bit SP_SHARED_SET = CT_ENTRIES < SP_ROOTS * (SP_CONSUMERS_PER_ROOT + 1);

// Each step of 2 MiB and 4 KiB moves the cPC to another set, and the 4 KiB keeps a moved cPC
// apart from those of the chains that stay.
function automatic logic [63:0] sp_place(input logic [63:0] pc, input int unsigned root);
  int unsigned sets;
  int unsigned home;
  int unsigned wanted;
  logic [63:0] placed;
  if (!SP_SHARED_SET) return pc;
  sets   = CT_ENTRIES / CT_WAYS;
  home   = int'(hash_cpc(PC_COVER + 64'h1000)) % sets;
  wanted = (root == 0) ? home : (home + 1) % sets;
  placed = pc;
  for (int unsigned step = 0; step < 4 * sets; step++) begin
    if ((int'(hash_cpc(placed)) % sets) == wanted) return placed;
    placed = placed + 64'h0020_1000;
  end
  return pc;
endfunction

function automatic logic [63:0] sp_root_pc(input int unsigned root);
  return sp_place(PC_COVER + 64'h1000 + 64'(64 * root), root);
endfunction

function automatic logic [63:0] sp_consumer_pc(input int unsigned consumer);
  int unsigned root;
  root = consumer / SP_CONSUMERS_PER_ROOT;
  return sp_place(
      PC_COVER + 64'h1800 + 64'(64 * root) + 64'(4 * (consumer % SP_CONSUMERS_PER_ROOT)), root
  );
endfunction

// the producers that must share the table at once, and the cPCs that must differ
task automatic sp_check_layout();
  /*verilator no_inline_task*/
  logic [63:0] producers[$];
  logic [63:0] third[$];
  logic [63:0] pcs[$];
  int unsigned sets;
  int unsigned shared;
  sets = CT_ENTRIES / CT_WAYS;
  for (int unsigned root = 0; root < SP_ROOTS; root++) begin
    pcs.push_back(sp_root_pc(root));
    if (!SP_SHARED_SET || (root < 2)) producers.push_back(sp_root_pc(root));
  end
  for (int unsigned consumer = 0; consumer < SP_ROOTS * SP_CONSUMERS_PER_ROOT; consumer++) begin
    pcs.push_back(sp_consumer_pc(consumer));
    if (!SP_SHARED_SET || (consumer < 2 * SP_CONSUMERS_PER_ROOT)) begin
      producers.push_back(sp_consumer_pc(consumer));
    end
  end
  pcs.push_back(PC_SP_TARGET);
  check_set_room(producers);
  if (SP_SHARED_SET) begin
    shared = int'(hash_cpc(sp_root_pc(1))) % sets;
    third.push_back(sp_root_pc(2));
    for (int unsigned j = 0; j < SP_CONSUMERS_PER_ROOT; j++) begin
      third.push_back(sp_consumer_pc(2 * SP_CONSUMERS_PER_ROOT + j));
    end
    foreach (third[i]) begin
      check((int'(hash_cpc(third[i])) % sets) == shared, $sformatf(
            "test setup: PC 0x%016h of the third chain is not in the set of the second", third[i]));
    end
  end
  foreach (pcs[i]) begin
    for (int j = 0; j < i; j++) begin
      check(hash_cpc(pcs[i]) != hash_cpc(pcs[j]), $sformatf(
            "test setup: PCs 0x%016h and 0x%016h share a cPC", pcs[j], pcs[i]));
    end
  end
endtask

function automatic logic [REG_W-1:0] sp_register(input int unsigned consumer);
  return S2 + REG_W'(consumer);
endfunction

function automatic logic [63:0] sp_constant(input int unsigned consumer);
  return 64'(consumer + 1) << 12;
endfunction

function automatic logic [63:0] sp_address(input int unsigned root, input logic [63:0] value);
  logic [63:0] sum;
  sum = value;
  for (int unsigned j = 0; j < SP_CONSUMERS_PER_ROOT; j++) begin
    sum = sum + sp_constant(SP_CONSUMERS_PER_ROOT * root + j);
  end
  return sum + 64'(CLASS_TARGET_IMM);
endfunction

task automatic sp_train(input int unsigned root);
  /*verilator no_inline_task*/
  logic [63:0] pointer;
  logic [63:0] value;
  logic [63:0] sum;
  int unsigned consumer;
  int unsigned trees_before;
  int unsigned trees_after;
  int unsigned index;
  logic trained;
  read_event(EV_TREE_RECORDED, trees_before);
  trained = 1'b0;
  index   = 0;
  for (int chunk = 0; chunk < TRAINING_CHUNKS; chunk++) begin
    for (int unsigned i = 0; i < TRAINING_CHUNK; i++) begin
      pointer = INDEX_BASE + 64'(index) * 64;
      index++;
      value = TARGET_BASE + 64'($urandom_range(4095)) * 64;
      commit(sp_root_pc(root), insn_ld(A0, A1, 0), value, pointer);
      sum = value;
      for (int unsigned j = 0; j < SP_CONSUMERS_PER_ROOT; j++) begin
        consumer = SP_CONSUMERS_PER_ROOT * root + j;
        sum = sum + sp_constant(consumer);
        commit(sp_consumer_pc(consumer), insn_add(A2, (j == 0) ? A0 : A2, sp_register(consumer)),
               sum, '0);
      end
      commit(PC_SP_TARGET, insn_ld(A5, A2, CLASS_TARGET_IMM), 64'($urandom),
             sum + 64'(CLASS_TARGET_IMM));
      commit(PC_CLASS_STEP, insn_addi(A1, A1, 64), pointer + 64, '0);
      commit(PC_CLASS_BRANCH, insn_bne(A1, X0, -24), '0, '0);
    end
    u_core.drain();
    cycles(40);
    if (trained) break;
    read_event(EV_TREE_RECORDED, trees_after);
    trained = (trees_after - trees_before) >= TRAINING_TREES;
  end
  check(trained, $sformatf(
        "root %0d recorded %0d trees in %0d iterations", root, trees_after - trees_before, index));
  cycles(QUIET_CYCLES);
endtask

task automatic test_sp_replacement();
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  cpf_outcome_e outcomes[$];
  logic [63:0] value;
  logic [63:0] stale;
  int unsigned unconfident;
  setup(CTRL_CORR_ONLY);
  for (int unsigned root = 0; root < SP_ROOTS; root++) begin
    cpcs.push_back(hash_cpc(sp_root_pc(root)));
    outcomes.push_back(DEMAND_MISS);
  end
  cpcs.push_back(hash_cpc(PC_SP_TARGET));
  outcomes.push_back(DEMAND_MISS);
  sp_check_layout();
  stop_if_failed();

  train_sample(cpcs, outcomes, TRAINING_USE_COUNT);
  for (int unsigned consumer = 0; consumer < SP_ROOTS * SP_CONSUMERS_PER_ROOT; consumer++) begin
    load_constant(PC_COVER + 64'(4 * consumer), sp_register(consumer), sp_constant(consumer));
  end
  commit(PC_COVER + 64'h40, insn_lui(A1, INDEX_BASE[31:12]), INDEX_BASE, '0);
  spend_target_uses(PC_SP_TARGET, insn_ld(A5, A2, CLASS_TARGET_IMM));

  // six consumers fit, so the first root still issues
  sp_train(0);
  sp_train(1);
  check_training();
  value = TARGET_BASE + 64'h0010_0000;
  class_trigger("six consumers", sp_root_pc(0), value, sp_address(0, value), 1'b1);
  stop_if_failed();

  // consumers 7 to 9 need three more entries, and the ninth takes the first consumer's
  sp_train(2);
  snapshot_events();
  value = TARGET_BASE + 64'h0020_0000;
  class_trigger("second root", sp_root_pc(1), value, sp_address(1, value), !SP_SHARED_SET);
  value = TARGET_BASE + 64'h0030_0000;
  class_trigger("third root", sp_root_pc(2), value, sp_address(2, value), 1'b1);
  value = TARGET_BASE + 64'h0040_0000;
  stale = sp_address(0, value) - sp_constant(0) + sp_constant(8);
  class_trigger("replaced consumer", sp_root_pc(0), value, sp_address(0, value), 1'b0);
  check(find_transfer(u_dtlb.physical_line(stale), 0) < 0,
        "the first consumer used the ninth consumer's prediction");
  event_delta(EV_SOURCE_UNCONFIDENT, unconfident);
  check(unconfident == 1, $sformatf(
        "EV_SOURCE_UNCONFIDENT %0d for the replaced consumer, expected 1", unconfident));
endtask

// asid map

task automatic switch_context(input logic [ASID_W-1:0] asid);
  /*verilator no_inline_task*/
  start_context(asid, PRIV_U);
  u_core.drain();
  cycles(10);
endtask

function automatic logic [ASID_W-1:0] other_asid(input int unsigned index);
  return ASID_W'(16'h0100 + index);
endfunction

task automatic list_trigger_check(input logic expect_issue, input string what);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  longint unsigned start_edge;
  int unsigned starts_before;
  int unsigned starts_after;
  read_event(EV_CHAIN_START, starts_before);
  start_edge = edge_count;
  trigger_serial++;
  trigger_list(4, list_region(40 + trigger_serial));
  expected = u_dtlb.physical_line(list_nodes[1]);
  cycles(QUIET_CYCLES);
  read_event(EV_CHAIN_START, starts_after);
  if (expect_issue) begin
    check(find_transfer(expected, start_edge) >= 0, $sformatf("%s: no request", what));
  end else begin
    check(issued_after(start_edge) == 0, $sformatf(
          "%s: %0d requests", what, issued_after(start_edge)));
    check(starts_after == starts_before, $sformatf(
          "%s: %0d chains started", what, starts_after - starts_before));
  end
endtask

task automatic test_asid_map_full();
  /*verilator no_inline_task*/
  setup(CTRL_CORR_ONLY);
  u_l1.auto_fill = 1'b0;

  // A takes tag 1 and learns the list
  train_list(200, 1'b0);
  check_training();
  list_trigger_check(1'b1, "A before the switches");
  stop_if_failed();

  // six more fill the map, A is used again, then two new ASIDs take tag 0 and the tag of
  // the first of the six, because A is no longer the least recently used
  for (int unsigned i = 1; i <= 6; i++) switch_context(other_asid(i));
  switch_context(ASID_A);
  switch_context(other_asid(7));
  switch_context(other_asid(8));
  switch_context(ASID_A);
  list_trigger_check(1'b1, "A after two evictions while recently used");

  // the others are used after A, so the next new ASID evicts A and its entries
  for (int unsigned i = 2; i <= 8; i++) switch_context(other_asid(i));
  switch_context(other_asid(9));
  switch_context(ASID_A);
  list_trigger_check(1'b0, "A after its tag was reallocated");
endtask

// window checked at the DTLB response

task automatic window_trigger(input logic [PPN_W-1:0] ppn, input logic expect_issue,
                              input string what);
  /*verilator no_inline_task*/
  logic [63:0] value;
  logic [63:0] address;
  logic [PLINE_W-1:0] expected;
  longint unsigned start_edge;
  int unsigned hits;
  value   = fresh_index();
  address = gather_base + (value << 3);
  u_dtlb.map_page(address, ppn);
  hits = u_dtlb.count_status(TLB_HIT);
  start_edge = edge_count;
  trigger_gather(value, expected);
  cycles(QUIET_CYCLES);
  check(u_dtlb.count_status(TLB_HIT) == hits + 1, $sformatf(
        "%s: %0d DTLB hits for one candidate", what, u_dtlb.count_status(TLB_HIT) - hits));
  if (expect_issue) begin
    check(find_transfer(expected, start_edge) >= 0, $sformatf(
          "%s: page 0x%011h gave no request", what, ppn));
  end else begin
    check(issued_after(start_edge) == 0, $sformatf(
          "%s: page 0x%011h outside every enabled window was requested", what, ppn));
  end
endtask

task automatic test_window_at_response();
  /*verilator no_inline_task*/
  logic [PPN_W-1:0] limit;
  int unsigned window_drops;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();

  // window 0 ends at the page below 2^32
  limit = PPN_W'(64'hFFFF_FFFF);
  reg_write(reg_window(0, REG_WIN_LIMIT_LO), 32'hFFFF_FFFF);
  reg_write(reg_window(0, REG_WIN_LIMIT_HI), WIN_ENABLE);
  snapshot_events();

  // each drop takes one from the confidence and each issue gives it back
  window_trigger(limit + 1, 1'b0, "above window 0");
  window_trigger(limit, 1'b1, "limit of window 0");
  window_trigger(limit + 1, 1'b0, "above window 0 again");

  // window 1 holds exactly the page above
  reg_write(reg_window(1, REG_WIN_BASE_LO), 32'h0000_0000);
  reg_write(reg_window(1, REG_WIN_BASE_HI), 32'h0000_0001);
  reg_write(reg_window(1, REG_WIN_LIMIT_LO), 32'h0000_0000);
  reg_write(reg_window(1, REG_WIN_LIMIT_HI), WIN_ENABLE | 32'h0000_0001);
  window_trigger(limit + 1, 1'b1, "base and limit of window 1");
  window_trigger(limit + 2, 1'b0, "above window 1");
  event_delta(EV_WINDOW, window_drops);
  check(window_drops == 3, $sformatf("EV_WINDOW %0d for three drops", window_drops));
endtask
