module cpf_executor_alu
  import cpf_pkg::*;
(
    input logic clk,
    input logic context_alu_enable_s1,
    input cpf_op_e context_alu_op_s1,
    input logic context_alu_word_s1,
    input logic [XLEN-1:0] context_alu_first_s1,
    input logic [XLEN-1:0] context_alu_second_s1,
    output logic [XLEN-1:0] alu_context_result_s2
);

  localparam int unsigned HALF_W = XLEN / 2;

  typedef enum logic [1:0] {
    RESULT_ADD   = 2'd0,
    RESULT_LOGIC = 2'd1,
    RESULT_SHIFT = 2'd2
  } result_kind_e;

  typedef enum logic [1:0] {
    LOGIC_AND = 2'd0,
    LOGIC_OR  = 2'd1,
    LOGIC_XOR = 2'd2
  } logic_kind_e;

  typedef enum logic [1:0] {
    SHIFT_LEFT = 2'd0,
    SHIFT_RIGHT_LOGICAL = 2'd1,
    SHIFT_RIGHT_ARITH = 2'd2
  } shift_kind_e;

  typedef struct packed {
    result_kind_e kind;
    logic_kind_e logic_op;
    logic word;
    logic [XLEN-1:0] first;
    logic [XLEN-1:0] second;
    logic carry;
    shift_kind_e shift;
    logic [SHAMT_W-1:0] amount;
  } stage_t;

  logic   subtract_s1;
  stage_t stage_d;
  stage_t stage_q;

  // stage 1: operand registers and decode
  // the whole add waits for stage 2, because the stage 1 operands can come from the source
  // predictor entry selected by a start that arrives in the same cycle
  assign subtract_s1 = (context_alu_op_s1 == OP_SUB);

  always_comb begin
    stage_d = '0;
    stage_d.word = context_alu_word_s1;
    stage_d.first = context_alu_first_s1;
    stage_d.second = subtract_s1 ? ~context_alu_second_s1 : context_alu_second_s1;
    stage_d.carry = subtract_s1;
    stage_d.amount = context_alu_word_s1 ? {1'b0, context_alu_second_s1[SHAMT_W-2:0]} :
        context_alu_second_s1[SHAMT_W-1:0];
    case (context_alu_op_s1)
      OP_AND: begin
        stage_d.kind = RESULT_LOGIC;
        stage_d.logic_op = LOGIC_AND;
      end
      OP_OR: begin
        stage_d.kind = RESULT_LOGIC;
        stage_d.logic_op = LOGIC_OR;
      end
      OP_XOR: begin
        stage_d.kind = RESULT_LOGIC;
        stage_d.logic_op = LOGIC_XOR;
      end
      OP_SLL: begin
        stage_d.kind  = RESULT_SHIFT;
        stage_d.shift = SHIFT_LEFT;
      end
      OP_SRL: begin
        stage_d.kind  = RESULT_SHIFT;
        stage_d.shift = SHIFT_RIGHT_LOGICAL;
      end
      OP_SRA: begin
        stage_d.kind  = RESULT_SHIFT;
        stage_d.shift = SHIFT_RIGHT_ARITH;
      end
      default: stage_d.kind = RESULT_ADD;
    endcase
  end

  always_ff @(posedge clk) begin
    if (context_alu_enable_s1) begin
      stage_q <= stage_d;
    end
  end

  // stage 2: add, logic ops, shifts, word sign extension
  logic [XLEN-1:0] sum_s2;
  logic [XLEN-1:0] logic_result_s2;
  logic [XLEN-1:0] shift_source_s2;
  logic [XLEN-1:0] shift_result_s2;
  logic [XLEN-1:0] raw_result_s2;

  assign sum_s2 = stage_q.first + stage_q.second + XLEN'(stage_q.carry);

  always_comb begin
    case (stage_q.logic_op)
      LOGIC_AND: logic_result_s2 = stage_q.first & stage_q.second;
      LOGIC_OR:  logic_result_s2 = stage_q.first | stage_q.second;
      default:   logic_result_s2 = stage_q.first ^ stage_q.second;
    endcase
  end

  always_comb begin
    shift_source_s2 = stage_q.first;
    if (stage_q.word) begin
      case (stage_q.shift)
        SHIFT_RIGHT_ARITH: shift_source_s2[XLEN-1:HALF_W] = {HALF_W{stage_q.first[HALF_W-1]}};
        default: shift_source_s2[XLEN-1:HALF_W] = '0;
      endcase
    end
    case (stage_q.shift)
      SHIFT_LEFT: shift_result_s2 = shift_source_s2 << stage_q.amount;
      SHIFT_RIGHT_LOGICAL: shift_result_s2 = shift_source_s2 >> stage_q.amount;
      default: shift_result_s2 = $signed(shift_source_s2) >>> stage_q.amount;
    endcase
  end

  always_comb begin
    case (stage_q.kind)
      RESULT_LOGIC: raw_result_s2 = logic_result_s2;
      RESULT_SHIFT: raw_result_s2 = shift_result_s2;
      default: raw_result_s2 = sum_s2;
    endcase
    alu_context_result_s2 = raw_result_s2;
    if (stage_q.word) begin
      alu_context_result_s2 = {{HALF_W{raw_result_s2[HALF_W-1]}}, raw_result_s2[HALF_W-1:0]};
    end
  end

endmodule
