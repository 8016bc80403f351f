package executor_model_pkg;
  import cpf_pkg::*;

  localparam int unsigned MODEL_ENTRIES = 64;

  cpf_ct_entry_t model_table[MODEL_ENTRIES];
  logic [XLEN-1:0] model_sp_value[SP_ENTRIES];
  bit model_sp_confident[SP_ENTRIES];
  cpf_sp_consumer_t model_sp_owner[SP_ENTRIES];

  cpf_candidate_t model_expected[$];
  int model_operations;
  int model_max_trigger_operations;

  // work of forks the start queue refused, taken out of the expectation
  cpf_candidate_t model_lost[$];
  int model_lost_operations;

  // seeded xorshift generator
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic void rng_seed(input longint unsigned seed);
    rng_state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (rng_state == 0) rng_state = 1;
    repeat (4) void'(rng_next());
  endfunction

  function automatic longint unsigned rng_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned rng_below(input int unsigned limit);
    return int'(rng_next() % longint'(limit));
  endfunction

  // RV64 integer semantics, one case per instruction
  function automatic logic [63:0] sext32(input logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  function automatic logic [63:0] ref_alu(input cpf_op_e op, input logic word, input logic [63:0] a,
                                          input logic [63:0] b);
    logic [31:0] low;
    if (!word) begin
      case (op)
        OP_ADD:  return a + b;
        OP_SUB:  return a - b;
        OP_SLL:  return a << b[5:0];
        OP_SRL:  return a >> b[5:0];
        OP_SRA:  return 64'($signed(a) >>> b[5:0]);
        OP_AND:  return a & b;
        OP_OR:   return a | b;
        OP_XOR:  return a ^ b;
        default: return 'x;
      endcase
    end
    case (op)
      OP_ADD:  low = a[31:0] + b[31:0];
      OP_SUB:  low = a[31:0] - b[31:0];
      OP_SLL:  low = a[31:0] << b[4:0];
      OP_SRL:  low = a[31:0] >> b[4:0];
      OP_SRA:  low = 32'($signed(a[31:0]) >>> b[4:0]);
      default: return 'x;
    endcase
    return sext32(low);
  endfunction

  function automatic int find_key(input cpf_ct_key_t key);
    for (int index = 0; index < MODEL_ENTRIES; index++) begin
      if (model_table[index].valid && model_table[index].key == key) return index;
    end
    return -1;
  endfunction

  function automatic bit index_hit(input int index, input cpf_ct_key_t key);
    return index < MODEL_ENTRIES && model_table[index].valid && model_table[index].key == key;
  endfunction

  // chain state that travels unchanged down a trigger
  typedef struct {
    logic [CTX_W-1:0] ctx;
    logic [PRIV_W-1:0] priv;
    cpf_level_e level;
    logic probation;
    logic [CT_IDX_W-1:0] root_index;
    logic [CPC_W-1:0] root_cpc;
    cpf_trigger_e trigger;
  } path_info_t;

  function automatic cpf_sp_consumer_t consumer_of(input cpf_succ_t succ,
                                                   input logic [CTX_W-1:0] ctx);
    cpf_sp_consumer_t consumer;
    consumer.cpc   = succ.cpc;
    consumer.pctag = succ.pctag;
    consumer.ctx   = ctx;
    return consumer;
  endfunction

  // a source-predictor entry answers confident only to the consumer that owns it
  function automatic bit sp_usable(input int index, input cpf_sp_consumer_t consumer);
    return model_sp_confident[index] && model_sp_owner[index] == consumer;
  endfunction

  function automatic cpf_ct_key_t key_of(input cpf_succ_t succ, input path_info_t info);
    cpf_ct_key_t key;
    key.cpc   = succ.cpc;
    key.pctag = succ.pctag;
    key.ctx   = info.ctx;
    key.priv  = info.priv;
    return key;
  endfunction

  // the entry at index with budget units; forced names the slot a fork must take
  function automatic void model_entry(input logic [63:0] value, input int index, input int budget,
                                      input bit forced, input bit forced_slot,
                                      input path_info_t info);
    cpf_slot_t slot[2];
    int keep;
    int split;
    int chosen;
    slot[0] = model_table[index].slot[0];
    slot[1] = model_table[index].slot[1];
    keep = budget;
    if (forced) begin
      if (!slot[forced_slot].valid) return;
      chosen = forced_slot;
    end else begin
      if (!slot[0].valid && !slot[1].valid) return;
      chosen = (slot[1].valid && (!slot[0].valid || slot[1].count > slot[0].count)) ? 1 : 0;
      if (slot[0].valid && slot[1].valid && budget > 0) begin
        split = budget / 2;
        if (split > 0) begin
          keep = budget - split;
          model_entry(value, index, split, 1, 1 - chosen, info);
        end
      end
    end
    model_path(value, slot[chosen].succ, keep, info);
  endfunction

  function automatic void model_path(input logic [63:0] value, input cpf_succ_t succ,
                                     input int budget, input path_info_t info);
    logic [63:0] imm;
    logic [63:0] other;
    logic [63:0] result;
    cpf_candidate_t candidate;
    int next;
    if (budget <= 0) return;
    imm = {{52{succ.imm[11]}}, succ.imm};
    if (succ.op == OP_LOAD || succ.op == OP_FP_LOAD) begin
      model_operations++;
      candidate = '0;
      candidate.addr = value + imm;
      candidate.engine = ENGINE_CORR;
      candidate.level = info.level;
      candidate.trigger_cpc = info.root_cpc;
      candidate.ctx = info.ctx;
      candidate.priv = info.priv;
      candidate.probation = info.probation;
      candidate.root_valid = 1'b1;
      candidate.root_index = info.root_index;
      candidate.trigger = info.trigger;
      if (succ.op == OP_LOAD && budget > 1 && info.level == LEVEL_L1) begin
        next = find_key(key_of(succ, info));
        if (next >= 0 && model_table[next].producer.is_load) begin
          candidate.hop_valid = 1'b1;
          candidate.hop.index = CT_IDX_W'(next);
          candidate.hop.cpc = succ.cpc;
          candidate.hop.pctag = succ.pctag;
          candidate.hop.offset = candidate.addr[5:0];
          candidate.hop.width = succ.width;
          candidate.hop.sign = succ.sign;
          candidate.hop.budget = BUDGET_W'(budget - 1);
        end
      end
      model_expected.push_back(candidate);
      return;
    end
    if (budget == 1) return;
    if (succ.op inside {OP_SLL, OP_SRL, OP_SRA}) imm = {58'd0, succ.imm[5:0]};
    case (succ.operand)
      OPERAND_CHAIN: other = value;
      OPERAND_PREDICTED: begin
        if (!sp_usable(int'(succ.sp_idx), consumer_of(succ, info.ctx))) return;
        other = model_sp_value[succ.sp_idx];
      end
      default: other = imm;
    endcase
    result = succ.chain_second ? ref_alu(succ.op, succ.word_form, other, value) :
        ref_alu(succ.op, succ.word_form, value, other);
    model_operations++;
    next = find_key(key_of(succ, info));
    if (next < 0) return;
    model_entry(result, next, budget - 1, 0, 0, info);
  endfunction

  // a fork refused by the start queue: its path is run in the model and set aside as lost
  function automatic void model_refused(input logic [63:0] value, input int index, input int budget,
                                        input bit forced_slot, input path_info_t info);
    int expected_before;
    int operations_before;
    expected_before   = model_expected.size();
    operations_before = model_operations;
    model_entry(value, index, budget, 1, forced_slot, info);
    while (model_expected.size() > expected_before) begin
      model_lost.push_back(model_expected.pop_back());
    end
    model_lost_operations += model_operations - operations_before;
    model_operations = operations_before;
  endfunction

  // expected candidates and operation count of one start
  function automatic int model_start(input cpf_start_t start);
    path_info_t info;
    cpf_ct_key_t key;
    int operations_before;
    operations_before = model_operations;
    info.ctx = start.ctx;
    info.priv = start.priv;
    info.level = start.level;
    info.probation = start.probation;
    info.root_index = start.root_index;
    info.root_cpc = start.cpc;
    info.trigger = start.trigger;
    key.cpc = start.cpc;
    key.pctag = start.pctag;
    key.ctx = start.ctx;
    key.priv = start.priv;
    if (index_hit(int'(start.index), key)) begin
      model_entry(start.value, int'(start.index), int'(start.budget), 0, 0, info);
    end
    if (model_operations - operations_before > model_max_trigger_operations) begin
      model_max_trigger_operations = model_operations - operations_before;
    end
    return model_operations - operations_before;
  endfunction

endpackage
