package cpf_ct_pkg;
  import cpf_pkg::*;

  localparam int unsigned FORM_W = 4;
  localparam logic [SLOT_CNT_W-1:0] SLOT_CNT_MAX = '1;

  // stored slot, with the load shape and the operand layout sharing one form field
  // a predicted operand keeps its source predictor index in the immediate, and the target flag
  // is not stored
  typedef struct packed {
    logic [CPC_W-1:0] cpc;
    logic [PCTAG_W-1:0] pctag;
    cpf_op_e op;
    logic [FORM_W-1:0] form;
    logic [IMM_W-1:0] imm;
  } cpf_ct_succ_t;

  typedef struct packed {
    logic valid;
    cpf_ct_succ_t succ;
    logic [SLOT_CNT_W-1:0] count;
  } cpf_ct_slot_t;

  // decode flags of a stored slot, taken before a read mux so the decode after it is one level
  typedef struct packed {
    logic load;
    logic predicted;
  } cpf_ct_shape_t;

  function automatic logic succ_is_load(input cpf_op_e op);
    return (op == OP_LOAD) || (op == OP_FP_LOAD);
  endfunction

  function automatic cpf_ct_shape_t [SLOTS-1:0] slots_shape(input cpf_ct_slot_t [SLOTS-1:0] slot);
    cpf_ct_shape_t [SLOTS-1:0] result;
    for (int k = 0; k < SLOTS; k++) begin
      result[k].load = succ_is_load(slot[k].succ.op);
      result[k].predicted = !result[k].load &&
          (cpf_operand_e'(slot[k].succ.form[2:1]) == OPERAND_PREDICTED);
    end
    return result;
  endfunction

  // a slot keeps no target flag
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cpf_ct_succ_t succ_pack(input cpf_succ_t succ);
    cpf_ct_succ_t result;
    result.cpc = succ.cpc;
    result.pctag = succ.pctag;
    result.op = succ.op;
    result.imm = succ.imm;
    if (succ_is_load(succ.op)) begin
      result.form = {1'b0, succ.sign, succ.width};
    end else begin
      result.form = {succ.word_form, succ.operand, succ.chain_second};
      if (succ.operand == OPERAND_PREDICTED) begin
        result.imm = IMM_W'(succ.sp_idx);
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // target reads as 0, and the fields the other shape would carry read as 0
  function automatic cpf_succ_t succ_unpack(input cpf_ct_succ_t succ, input cpf_ct_shape_t shape);
    cpf_succ_t result;
    result = '0;
    result.cpc = succ.cpc;
    result.pctag = succ.pctag;
    result.op = succ.op;
    if (shape.load) begin
      result.width = cpf_width_e'(succ.form[1:0]);
      result.sign = succ.form[2];
      result.operand = OPERAND_IMM;
    end else begin
      result.word_form = succ.form[3];
      result.operand = cpf_operand_e'(succ.form[2:1]);
      result.chain_second = succ.form[0];
    end
    if (shape.predicted) begin
      result.sp_idx = succ.imm[SP_IDX_W-1:0];
    end else begin
      result.imm = succ.imm;
    end
    return result;
  endfunction

  function automatic cpf_slot_t [SLOTS-1:0] slots_unpack(input cpf_ct_slot_t [SLOTS-1:0] slot,
                                                         input cpf_ct_shape_t [SLOTS-1:0] shape);
    cpf_slot_t [SLOTS-1:0] result;
    for (int k = 0; k < SLOTS; k++) begin
      result[k].valid = slot[k].valid;
      result[k].count = slot[k].count;
      result[k].succ  = succ_unpack(slot[k].succ, shape[k]);
    end
    return result;
  endfunction

  // the slot with the higher count continues, and slot 0 wins a tie
  function automatic logic slots_second(input cpf_ct_slot_t [SLOTS-1:0] slot);
    return slot[1].valid && (!slot[0].valid || (slot[1].count > slot[0].count));
  endfunction

  // slots already holding the successor, by cPC, PC tag and operation
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOTS-1:0] slots_same(input cpf_ct_slot_t [SLOTS-1:0] slot,
                                                  input cpf_ct_succ_t succ);
    logic [SLOTS-1:0] same;
    for (int k = 0; k < SLOTS; k++) begin
      same[k] = slot[k].valid && slot[k].succ.cpc == succ.cpc &&
          slot[k].succ.pctag == succ.pctag && slot[k].succ.op == succ.op;
    end
    return same;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // successor slot update
  function automatic cpf_ct_slot_t [SLOTS-1:0] slots_update(
      input cpf_ct_slot_t [SLOTS-1:0] slot, input cpf_ct_succ_t succ, input logic [SLOTS-1:0] same);
    cpf_ct_slot_t [SLOTS-1:0] result;
    logic [SLOTS-1:0][SLOT_CNT_W-1:0] decayed;
    logic placed;
    result = slot;
    placed = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      decayed[k] = (slot[k].count == '0) ? slot[k].count : slot[k].count - SLOT_CNT_W'(1);
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (!placed && same[k]) begin
        result[k].succ = succ;
        result[k].count = (slot[k].count == SLOT_CNT_MAX) ? slot[k].count :
            slot[k].count + SLOT_CNT_W'(1);
        placed = 1'b1;
      end
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (!placed && !slot[k].valid) begin
        result[k].valid = 1'b1;
        result[k].succ = succ;
        result[k].count = SLOT_CNT_W'(1);
        placed = 1'b1;
      end
    end
    if (!placed) begin
      for (int k = 0; k < SLOTS; k++) begin
        result[k].count = decayed[k];
      end
      for (int k = 0; k < SLOTS; k++) begin
        if (!placed && decayed[k] == '0) begin
          result[k].succ = succ;
          result[k].count = SLOT_CNT_W'(1);
          placed = 1'b1;
        end
      end
    end
    return result;
  endfunction

endpackage
