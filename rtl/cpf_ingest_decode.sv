module cpf_ingest_decode
  import cpf_pkg::*;
(
    input logic [INSN_W-1:0] ingest_decode_insn_s1,
    input logic [REG_W-1:0] ingest_decode_rd_s1,
    input logic [REG_W-1:0] ingest_decode_rs1_s1,
    input logic [REG_W-1:0] ingest_decode_rs2_s1,
    output cpf_op_e decode_ingest_op_s1,
    output logic decode_ingest_imm_form_s1,
    output logic decode_ingest_word_form_s1,
    output cpf_width_e decode_ingest_width_s1,
    output logic decode_ingest_sign_s1,
    output logic decode_ingest_rd_write_s1,
    output logic decode_ingest_rs1_used_s1,
    output logic decode_ingest_rs2_used_s1,
    output logic [IMM_W-1:0] decode_ingest_imm_s1
);

  // major opcodes, insn[6:0]
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_CUSTOM_0 = 7'b0001011;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_CUSTOM_1 = 7'b0101011;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP_32 = 7'b0111011;
  localparam logic [6:0] OPC_OP_FP = 7'b1010011;
  localparam logic [6:0] OPC_OP_V = 7'b1010111;
  localparam logic [6:0] OPC_CUSTOM_2 = 7'b1011011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;
  localparam logic [6:0] OPC_CUSTOM_3 = 7'b1111011;

  // funct7 and funct6 values
  localparam logic [6:0] FUNCT7_BASE = 7'b0000000;
  localparam logic [6:0] FUNCT7_ALT = 7'b0100000;
  localparam logic [5:0] FUNCT6_BASE = 6'b000000;
  localparam logic [5:0] FUNCT6_ALT = 6'b010000;
  localparam logic [5:0] FUNCT6_VWXUNARY0 = 6'b010000;

  // op-fp funct5 groups with an integer destination
  localparam logic [4:0] FUNCT5_FP_COMPARE = 5'b10100;
  localparam logic [4:0] FUNCT5_FP_TO_INT = 5'b11000;
  localparam logic [4:0] FUNCT5_FP_MOVE_TO_INT = 5'b11100;
  localparam logic [4:0] FUNCT5_INT_TO_FP = 5'b11010;
  localparam logic [4:0] FUNCT5_MOVE_TO_FP = 5'b11110;

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [5:0] funct6;
  logic [4:0] funct5;
  logic [IMM_W-1:0] imm_i;
  logic [IMM_W-1:0] shamt_rv64;
  logic [IMM_W-1:0] shamt_word;

  cpf_op_e op;
  logic imm_form;
  logic word_form;
  cpf_width_e width;
  logic sign;
  logic writes_rd;
  logic reads_rs1;
  logic reads_rs2;
  logic [IMM_W-1:0] imm;
  logic rd_write;
  logic is_load;
  logic unused_register_fields;

  assign opcode = ingest_decode_insn_s1[6:0];
  assign funct3 = ingest_decode_insn_s1[14:12];
  assign funct7 = ingest_decode_insn_s1[31:25];
  assign funct6 = ingest_decode_insn_s1[31:26];
  assign funct5 = ingest_decode_insn_s1[31:27];
  assign imm_i = ingest_decode_insn_s1[31:20];
  assign shamt_rv64 = {{(IMM_W - SHAMT_W) {1'b0}}, ingest_decode_insn_s1[25:20]};
  assign unused_register_fields = ^{ingest_decode_insn_s1[19:15], ingest_decode_insn_s1[11:7]};
  assign shamt_word = {{(IMM_W - SHAMT_W + 1) {1'b0}}, ingest_decode_insn_s1[24:20]};

  // class, operands and immediate by major opcode
  always_comb begin
    op = OP_NONE;
    imm_form = 1'b0;
    word_form = 1'b0;
    width = WIDTH_BYTE;
    sign = 1'b0;
    writes_rd = 1'b0;
    reads_rs1 = 1'b0;
    reads_rs2 = 1'b0;
    imm = '0;

    case (opcode)
      OPC_LOAD: begin
        reads_rs1 = 1'b1;
        if (funct3 != 3'b111) begin
          op = OP_LOAD;
          width = cpf_width_e'(funct3[1:0]);
          sign = ~funct3[2];
          writes_rd = 1'b1;
          imm = imm_i;
        end
      end

      OPC_LOAD_FP: begin
        reads_rs1 = 1'b1;
        case (funct3)
          3'b001: begin
            op = OP_FP_LOAD;
            width = WIDTH_HALF;
            imm = imm_i;
          end
          3'b010: begin
            op = OP_FP_LOAD;
            width = WIDTH_WORD;
            imm = imm_i;
          end
          3'b011: begin
            op = OP_FP_LOAD;
            width = WIDTH_DOUBLE;
            imm = imm_i;
          end
          default: ;
        endcase
      end

      OPC_OP_IMM: begin
        writes_rd = 1'b1;
        reads_rs1 = 1'b1;
        imm_form = 1'b1;
        imm = imm_i;
        case (funct3)
          3'b000:  op = OP_ADD;
          3'b100:  op = OP_XOR;
          3'b110:  op = OP_OR;
          3'b111:  op = OP_AND;
          3'b001: begin
            imm = shamt_rv64;
            op  = (funct6 == FUNCT6_BASE) ? OP_SLL : OP_OTHER;
          end
          3'b101: begin
            imm = shamt_rv64;
            if (funct6 == FUNCT6_BASE) begin
              op = OP_SRL;
            end else if (funct6 == FUNCT6_ALT) begin
              op = OP_SRA;
            end else begin
              op = OP_OTHER;
            end
          end
          default: op = OP_OTHER;
        endcase
      end

      OPC_OP_IMM_32: begin
        writes_rd = 1'b1;
        reads_rs1 = 1'b1;
        imm_form = 1'b1;
        word_form = 1'b1;
        imm = imm_i;
        case (funct3)
          3'b000:  op = OP_ADD;
          3'b001: begin
            imm = shamt_word;
            op  = (funct7 == FUNCT7_BASE) ? OP_SLL : OP_OTHER;
          end
          3'b101: begin
            imm = shamt_word;
            if (funct7 == FUNCT7_BASE) begin
              op = OP_SRL;
            end else if (funct7 == FUNCT7_ALT) begin
              op = OP_SRA;
            end else begin
              op = OP_OTHER;
            end
          end
          default: op = OP_OTHER;
        endcase
      end

      OPC_OP: begin
        writes_rd = 1'b1;
        reads_rs1 = 1'b1;
        reads_rs2 = 1'b1;
        op = OP_OTHER;
        if (funct7 == FUNCT7_BASE) begin
          case (funct3)
            3'b000:  op = OP_ADD;
            3'b001:  op = OP_SLL;
            3'b100:  op = OP_XOR;
            3'b101:  op = OP_SRL;
            3'b110:  op = OP_OR;
            3'b111:  op = OP_AND;
            default: op = OP_OTHER;
          endcase
        end else if (funct7 == FUNCT7_ALT) begin
          case (funct3)
            3'b000:  op = OP_SUB;
            3'b101:  op = OP_SRA;
            default: op = OP_OTHER;
          endcase
        end
      end

      OPC_OP_32: begin
        writes_rd = 1'b1;
        reads_rs1 = 1'b1;
        reads_rs2 = 1'b1;
        word_form = 1'b1;
        op = OP_OTHER;
        if (funct7 == FUNCT7_BASE) begin
          case (funct3)
            3'b000:  op = OP_ADD;
            3'b001:  op = OP_SLL;
            3'b101:  op = OP_SRL;
            default: op = OP_OTHER;
          endcase
        end else if (funct7 == FUNCT7_ALT) begin
          case (funct3)
            3'b000:  op = OP_SUB;
            3'b101:  op = OP_SRA;
            default: op = OP_OTHER;
          endcase
        end
      end

      OPC_LUI, OPC_AUIPC, OPC_JAL: begin
        op = OP_OTHER;
        writes_rd = 1'b1;
      end

      OPC_JALR: begin
        op = OP_OTHER;
        writes_rd = 1'b1;
        reads_rs1 = 1'b1;
      end

      // amo, lr, sc and the custom opcodes all write rd
      OPC_AMO, OPC_CUSTOM_0, OPC_CUSTOM_1, OPC_CUSTOM_2, OPC_CUSTOM_3: begin
        op = OP_OTHER;
        writes_rd = 1'b1;
        reads_rs1 = 1'b1;
        reads_rs2 = 1'b1;
      end

      // csr accesses and hypervisor loads write rd, the rest of system has no destination
      OPC_SYSTEM: begin
        if (funct3 != 3'b000) begin
          op = OP_OTHER;
          writes_rd = 1'b1;
          reads_rs1 = ~funct3[2] | (funct3 == 3'b100);
          reads_rs2 = (funct3 == 3'b100);
        end
      end

      OPC_OP_FP: begin
        case (funct5)
          FUNCT5_FP_COMPARE, FUNCT5_FP_TO_INT, FUNCT5_FP_MOVE_TO_INT: begin
            op = OP_OTHER;
            writes_rd = 1'b1;
          end
          FUNCT5_INT_TO_FP: reads_rs1 = 1'b1;
          FUNCT5_MOVE_TO_FP: reads_rs1 = (ingest_decode_insn_s1[24:20] == 5'd0);
          default: ;
        endcase
      end

      OPC_OP_V: begin
        if (funct3 == 3'b111) begin
          op = OP_OTHER;
          writes_rd = 1'b1;
          reads_rs1 = (ingest_decode_insn_s1[31:30] != 2'b11);
          reads_rs2 = (ingest_decode_insn_s1[31:30] == 2'b10);
        end else if (funct3 == 3'b010 && funct6 == FUNCT6_VWXUNARY0) begin
          op = OP_OTHER;
          writes_rd = 1'b1;
        end else begin
          reads_rs1 = (funct3 == 3'b100) || (funct3 == 3'b110);
        end
      end

      OPC_STORE, OPC_BRANCH: begin
        reads_rs1 = 1'b1;
        reads_rs2 = 1'b1;
      end

      OPC_STORE_FP: reads_rs1 = 1'b1;

      OPC_MISC_MEM: reads_rs1 = (funct3 == 3'b010);

      default: ;
    endcase

    // anything outside the 32-bit encoding space is treated as a no-op
    if (ingest_decode_insn_s1[1:0] != 2'b11) begin
      op = OP_NONE;
      imm_form = 1'b0;
      word_form = 1'b0;
      width = WIDTH_BYTE;
      sign = 1'b0;
      writes_rd = 1'b0;
      reads_rs1 = 1'b0;
      reads_rs2 = 1'b0;
      imm = '0;
    end
  end

  // x0 is neither a destination nor a source
  assign rd_write = writes_rd & (ingest_decode_rd_s1 != '0);
  assign is_load  = (op == OP_LOAD) || (op == OP_FP_LOAD);

  // without a real destination only a load keeps its class
  always_comb begin
    decode_ingest_op_s1 = op;
    decode_ingest_imm_form_s1 = imm_form;
    decode_ingest_word_form_s1 = word_form;
    if (!rd_write && !is_load) begin
      decode_ingest_op_s1 = OP_NONE;
      decode_ingest_imm_form_s1 = 1'b0;
      decode_ingest_word_form_s1 = 1'b0;
    end
  end

  assign decode_ingest_width_s1 = width;
  assign decode_ingest_sign_s1 = sign;
  assign decode_ingest_rd_write_s1 = rd_write;
  assign decode_ingest_rs1_used_s1 = reads_rs1 & (ingest_decode_rs1_s1 != '0);
  assign decode_ingest_rs2_used_s1 = reads_rs2 & (ingest_decode_rs2_s1 != '0);
  assign decode_ingest_imm_s1 = imm;

endmodule
