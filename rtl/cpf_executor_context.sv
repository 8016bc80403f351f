module cpf_executor_context
  import cpf_pkg::*;
#(
    parameter int unsigned FLUSH_ENDS  = 3,
    parameter int unsigned BUDGET_ENDS = 2
) (
    input logic clk,
    input logic rst_n,
    input cpf_control_t ingest_all_control_s2,

    // new path from the intake
    input logic executor_context_load_s3,
    input cpf_start_t executor_context_start_s3,
    input logic executor_context_forced_s3,
    input logic executor_context_forced_slot_s3,
    input logic [CPC_W-1:0] executor_context_root_cpc_s3,

    // arriving start for a direct load
    input logic executor_context_direct_s3,
    input cpf_start_t executor_context_arrival_s3,

    // table lookup for the successor entry
    output logic context_executor_lookup_request_s3,
    output cpf_ct_lookup_t context_executor_lookup_s3,
    input logic executor_context_grant_s3,
    input cpf_ct_result_t executor_context_result_s3,

    // source predictor entries
    input logic [SP_ENTRIES-1:0] sp_context_confident_s3,
    input cpf_sp_consumer_t [SP_ENTRIES-1:0] sp_context_owner_s3,
    input logic [SP_ENTRIES-1:0][XLEN-1:0] sp_context_prediction_s3,

    // fork register
    output logic context_executor_fork_pending_s3,
    output logic context_executor_fork_valid_s3,
    output cpf_start_t context_executor_fork_s3,
    output logic context_executor_fork_slot_s3,
    output logic [CPC_W-1:0] context_executor_fork_root_cpc_s3,
    input logic executor_context_fork_taken_s3,
    output logic context_executor_fork_drop_s3,
    output cpf_start_t context_executor_fork_new_s3,
    output logic context_executor_fork_new_slot_s3,
    output logic [CPC_W-1:0] context_executor_fork_new_root_cpc_s3,

    // arbiter lane
    output logic context_arbiter_valid_s8,
    output cpf_candidate_t context_arbiter_candidate_s8,
    input logic arbiter_context_ready_s8,

    output logic context_executor_idle_s3,
    output logic context_executor_operation_s3,
    output logic [FLUSH_ENDS-1:0] context_executor_flushed_s3,
    output logic context_executor_table_miss_s3,
    output logic [BUDGET_ENDS-1:0] context_executor_budget_s3,
    output logic context_executor_unconfident_s3
);

  typedef enum logic [1:0] {
    STATE_IDLE  = 2'd0,
    STATE_EXEC1 = 2'd1,
    STATE_EXEC2 = 2'd2
  } state_e;

  // path end causes
  localparam int unsigned FLUSH_PATH = 0;
  localparam int unsigned FLUSH_CANDIDATE = 1;
  localparam int unsigned FLUSH_FORK = 2;
  localparam int unsigned BUDGET_PATH = 0;
  localparam int unsigned BUDGET_OPERAND = 1;

  // waiting fork, without slots or late report
  typedef struct packed {
    logic [XLEN-1:0] value;
    logic [CT_IDX_W-1:0] index;
    logic [CPC_W-1:0] cpc;
    logic [PCTAG_W-1:0] pctag;
    logic [BUDGET_W-1:0] budget;
    logic [CTX_W-1:0] ctx;
    logic [PRIV_W-1:0] priv;
    cpf_level_e level;
    logic probation;
    logic [CT_IDX_W-1:0] root_index;
    cpf_trigger_e trigger;
  } fork_t;

  // slot choice
  typedef struct packed {
    logic live;
    cpf_succ_t succ;
    logic split;
    logic split_slot;
  } choice_t;

  // the continuing slot comes decided with the slots, to keep the count compare off the table
  // answer and the arriving start
  function automatic choice_t choose_slot(input cpf_slot_t [SLOTS-1:0] slot, input logic second,
                                          input cpf_succ_t succ);
    choice_t choice;
    choice.live = slot[0].valid || slot[1].valid;
    choice.succ = succ;
    choice.split = slot[0].valid && slot[1].valid;
    choice.split_slot = !second;
    return choice;
  endfunction

  // the same rule as need_lookup_s3, on the values the path registers take
  function automatic logic wants_lookup(input logic [BUDGET_W-1:0] budget, input cpf_op_e op,
                                        input cpf_level_e level);
    return (budget != BUDGET_W'(1)) && (op != OP_FP_LOAD) &&
        ((op != OP_LOAD) || (level == LEVEL_L1));
  endfunction

  function automatic choice_t force_slot(input cpf_slot_t [SLOTS-1:0] slot,
                                         input logic forced_slot);
    choice_t choice;
    choice = '0;
    choice.live = slot[forced_slot].valid;
    choice.succ = slot[forced_slot].succ;
    return choice;
  endfunction

  state_e state_q;
  state_e state_d;
  logic idle_copy_q;
  logic exec1_copy_q;
  logic read_idle_q;
  logic [XLEN-1:0] value_q;
  logic [BUDGET_W-1:0] budget_q;
  logic [CTX_W-1:0] ctx_q;
  logic [PRIV_W-1:0] priv_q;
  cpf_level_e level_q;
  logic probation_q;
  logic [CT_IDX_W-1:0] root_index_q;
  logic [CPC_W-1:0] root_cpc_q;
  cpf_trigger_e trigger_q;
  logic late_report_q;
  cpf_succ_t succ_q;
  logic lookup_wanted_q;

  // successor entry read during stage 1
  logic next_hit_q;
  logic [CT_IDX_W-1:0] next_index_q;
  logic next_is_load_q;
  choice_t next_choice_q;

  logic fork_pending_q;
  fork_t fork_start_q;
  logic fork_slot_q;
  logic [CPC_W-1:0] fork_root_cpc_q;

  logic candidate_valid_q;
  cpf_candidate_t candidate_q;

  logic context_match_s3;
  logic candidate_match_s3;
  logic candidate_free_s3;
  logic successor_load_s3;
  logic successor_any_load_s3;
  logic need_lookup_s3;
  logic operand_ready_s3;
  logic budget_last_s3;
  logic [SP_IDX_W-1:0] sp_index_s3;
  cpf_sp_consumer_t sp_consumer_s3;
  logic [XLEN-1:0] sp_value_s3;
  logic sp_confident_s3;
  logic stage1_go_s3;
  logic stage2_done_s3;
  logic [XLEN-1:0] immediate_s3;
  logic [XLEN-1:0] other_s3;
  logic [XLEN-1:0] first_s3;
  logic [XLEN-1:0] second_s3;
  cpf_op_e alu_op_s3;
  logic [XLEN-1:0] result_s3;
  logic [BUDGET_W-1:0] budget_after_s3;
  logic [BUDGET_W-1:0] split_budget_s3;
  logic [BUDGET_W-1:0] keep_budget_s3;
  logic load_direct_s3;
  choice_t direct_choice_s3;
  logic [BUDGET_W-1:0] direct_split_s3;
  logic [BUDGET_W-1:0] direct_budget_s3;
  logic alu_enable_s3;
  logic load_hit_s3;
  cpf_slot_t [SLOTS-1:0] load_slot_s3;
  choice_t load_choice_s3;
  logic [BUDGET_W-1:0] load_split_s3;
  logic [BUDGET_W-1:0] load_budget_s3;
  logic load_fork_s3;
  logic load_go_s3;
  logic load_exec_s3;
  cpf_succ_t op_succ_s3;
  logic [XLEN-1:0] op_value_s3;
  cpf_level_e op_level_s3;
  logic [BUDGET_W-1:0] op_budget_s3;
  logic exec1_active_s3;
  logic done_load_s3;
  logic done_any_load_s3;

  // inputs read only in part
  logic unused_inputs;
  assign unused_inputs = ^{ingest_all_control_s2, succ_q.target, executor_context_arrival_s3};

  // load shape comes from succ_q in stage 2, and the source predictor read has its own select
  logic unused_operation;
  assign unused_operation = ^{op_succ_s3.width, op_succ_s3.sign, op_succ_s3.target,
                              op_succ_s3.cpc, op_succ_s3.pctag, op_succ_s3.sp_idx};

  // context and privilege check
  assign context_match_s3 = !ingest_all_control_s2.flush && (ctx_q == ingest_all_control_s2.ctx) &&
      (priv_q == ingest_all_control_s2.priv);
  assign candidate_match_s3 = !ingest_all_control_s2.flush &&
      (candidate_q.ctx == ingest_all_control_s2.ctx) &&
      (candidate_q.priv == ingest_all_control_s2.priv);
  assign candidate_free_s3 = !candidate_valid_q || arbiter_context_ready_s8 || !candidate_match_s3;

  // intake of a new path
  // direct operands come from the arriving start rather than the intake mux, to keep the queue
  // and fork select off the alu path
  assign load_direct_s3 = executor_context_load_s3 && executor_context_direct_s3;
  assign load_slot_s3 = executor_context_result_s3.entry.slot;
  assign load_hit_s3 = executor_context_direct_s3 || executor_context_result_s3.hit;
  assign direct_choice_s3 = choose_slot(
      executor_context_arrival_s3.slot,
      executor_context_arrival_s3.second,
      executor_context_arrival_s3.slot[executor_context_arrival_s3.second].succ
  );
  always_comb begin
    if (executor_context_direct_s3) begin
      load_choice_s3 = direct_choice_s3;
    end else if (executor_context_forced_s3) begin
      load_choice_s3 = force_slot(load_slot_s3, executor_context_forced_slot_s3);
    end else begin
      load_choice_s3 = choose_slot(
        load_slot_s3,
        executor_context_result_s3.choice.second,
        executor_context_result_s3.choice.succ
      );
    end
  end
  assign load_split_s3 = executor_context_start_s3.budget >> 1;
  assign direct_split_s3 = executor_context_arrival_s3.budget >> 1;
  assign direct_budget_s3 = executor_context_arrival_s3.budget -
      ((direct_choice_s3.split && (direct_split_s3 != '0)) ? direct_split_s3 : '0);
  assign load_fork_s3 = load_choice_s3.split && (load_split_s3 != '0);
  assign load_budget_s3 = executor_context_start_s3.budget - (load_fork_s3 ? load_split_s3 : '0);
  assign load_go_s3 = executor_context_load_s3 && load_hit_s3 && load_choice_s3.live &&
      (executor_context_start_s3.budget != '0);
  assign load_exec_s3 = load_direct_s3 && direct_choice_s3.live &&
      (executor_context_arrival_s3.budget != '0);

  // operand select, from the arriving start in IDLE
  // the select reads only the state flop and the carried slots, to keep the grant and the table
  // response off the operand path
  assign op_succ_s3 = (state_q == STATE_IDLE) ? direct_choice_s3.succ : succ_q;
  assign op_value_s3 = (state_q == STATE_IDLE) ? executor_context_arrival_s3.value : value_q;
  assign op_budget_s3 = (state_q == STATE_IDLE) ? direct_budget_s3 : budget_q;
  assign op_level_s3 = (state_q == STATE_IDLE) ? executor_context_arrival_s3.level : level_q;
  assign exec1_active_s3 = load_exec_s3 || ((state_q == STATE_EXEC1) && context_match_s3);

  // stage 1 operands
  assign successor_load_s3 = (op_succ_s3.op == OP_LOAD);
  assign successor_any_load_s3 = successor_load_s3 || (op_succ_s3.op == OP_FP_LOAD);
  assign budget_last_s3 = (op_budget_s3 == BUDGET_W'(1));
  // an l2 path skips the lookup after a load, because that lookup only finds the hop entry and
  // l2 requests are never snooped
  assign need_lookup_s3 = !budget_last_s3 && (op_succ_s3.op != OP_FP_LOAD) &&
      (!successor_load_s3 || (op_level_s3 == LEVEL_L1));
  assign operand_ready_s3 = successor_any_load_s3 || (op_succ_s3.operand != OPERAND_PREDICTED) ||
      sp_confident_s3;

  // source predictor read, keyed by consumer to skip a reallocated entry
  // the read selects on its own copy of the idle state, because the entry answers into the
  // operand select of the same cycle
  always_comb begin
    if (read_idle_q) begin
      sp_index_s3 = direct_choice_s3.succ.sp_idx;
      sp_consumer_s3.cpc = direct_choice_s3.succ.cpc;
      sp_consumer_s3.pctag = direct_choice_s3.succ.pctag;
      sp_consumer_s3.ctx = executor_context_arrival_s3.ctx;
    end else begin
      sp_index_s3 = succ_q.sp_idx;
      sp_consumer_s3.cpc = succ_q.cpc;
      sp_consumer_s3.pctag = succ_q.pctag;
      sp_consumer_s3.ctx = ctx_q;
    end
    sp_value_s3 = sp_context_prediction_s3[sp_index_s3];
    sp_confident_s3 = sp_context_confident_s3[sp_index_s3] &&
        (sp_context_owner_s3[sp_index_s3] == sp_consumer_s3);
  end

  // lookup port request, from a flag loaded with the path registers, to keep the budget compare
  // off the grant
  // the context check is left out to keep the broadcast compare off the grant, so a path that
  // dies in this cycle can hold a port for that cycle
  assign context_executor_lookup_request_s3 = exec1_copy_q && lookup_wanted_q;
  always_comb begin
    context_executor_lookup_s3 = '0;
    context_executor_lookup_s3.key.cpc = succ_q.cpc;
    context_executor_lookup_s3.key.pctag = succ_q.pctag;
    context_executor_lookup_s3.key.ctx = ctx_q;
    context_executor_lookup_s3.key.priv = priv_q;
  end

  assign stage1_go_s3 = exec1_active_s3 && operand_ready_s3 &&
      (successor_any_load_s3 || !budget_last_s3) &&
      (!need_lookup_s3 || executor_context_grant_s3 || load_direct_s3);

  always_comb begin
    immediate_s3 = {{(XLEN - IMM_W) {op_succ_s3.imm[IMM_W-1]}}, op_succ_s3.imm};
    case (op_succ_s3.op)
      OP_SLL, OP_SRL, OP_SRA:
      immediate_s3 = {{(XLEN - SHAMT_W) {1'b0}}, op_succ_s3.imm[SHAMT_W-1:0]};
      default: ;
    endcase
    case (op_succ_s3.operand)
      OPERAND_CHAIN: other_s3 = op_value_s3;
      OPERAND_PREDICTED: other_s3 = sp_value_s3;
      default: other_s3 = immediate_s3;
    endcase
    first_s3  = op_succ_s3.chain_second ? other_s3 : op_value_s3;
    second_s3 = op_succ_s3.chain_second ? op_value_s3 : other_s3;
    alu_op_s3 = op_succ_s3.op;
    if (successor_any_load_s3) begin
      first_s3  = op_value_s3;
      second_s3 = immediate_s3;
      alu_op_s3 = OP_ADD;
    end
  end

  // the alu input register loads on state alone, to keep the grant and context compare off its
  // enable, and stage 2 reads it only after a stage 1 step
  assign alu_enable_s3 = (state_q != STATE_EXEC2);

  cpf_executor_alu u_alu (
      .clk(clk),
      .context_alu_enable_s1(alu_enable_s3),
      .context_alu_op_s1(alu_op_s3),
      .context_alu_word_s1(op_succ_s3.word_form && !successor_any_load_s3),
      .context_alu_first_s1(first_s3),
      .context_alu_second_s1(second_s3),
      .alu_context_result_s2(result_s3)
  );

  // stage 2 completion and budget split
  assign done_load_s3 = (succ_q.op == OP_LOAD);
  assign done_any_load_s3 = done_load_s3 || (succ_q.op == OP_FP_LOAD);
  assign budget_after_s3 = budget_q - BUDGET_W'(1);
  assign split_budget_s3 = budget_after_s3 >> 1;
  assign keep_budget_s3 = budget_after_s3 - split_budget_s3;
  assign stage2_done_s3 = (state_q == STATE_EXEC2) && context_match_s3 &&
      (!done_any_load_s3 || candidate_free_s3);

  always_comb begin
    state_d = state_q;
    case (state_q)
      STATE_IDLE: begin
        if (load_exec_s3) begin
          state_d = stage1_go_s3 ? STATE_EXEC2 : STATE_IDLE;
        end else if (load_go_s3) begin
          state_d = STATE_EXEC1;
        end
      end
      STATE_EXEC1: begin
        if (!context_match_s3 || !operand_ready_s3 ||
            (!successor_any_load_s3 && budget_last_s3)) begin
          state_d = STATE_IDLE;
        end else if (stage1_go_s3) begin
          state_d = STATE_EXEC2;
        end
      end
      STATE_EXEC2: begin
        if (!context_match_s3) begin
          state_d = STATE_IDLE;
        end else if (stage2_done_s3) begin
          if (done_any_load_s3 || !next_hit_q || !next_choice_q.live) begin
            state_d = STATE_IDLE;
          end else begin
            state_d = STATE_EXEC1;
          end
        end
      end
      default: state_d = STATE_IDLE;
    endcase
  end

  // state, with idle and EXEC1 duplicated for the port requests and the source predictor read
  // to keep the fanout of the state register off the port grant and the read index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
      idle_copy_q <= 1'b1;
      exec1_copy_q <= 1'b0;
      read_idle_q <= 1'b1;
    end else begin
      state_q <= state_d;
      idle_copy_q <= (state_d == STATE_IDLE);
      exec1_copy_q <= (state_d == STATE_EXEC1);
      read_idle_q <= (state_d == STATE_IDLE);
    end
  end

  // path value, loaded on state alone to keep the grant and the table answer off its enable
  always_ff @(posedge clk) begin
    if (state_q == STATE_IDLE) begin
      value_q <= executor_context_start_s3.value;
    end else if (state_q == STATE_EXEC2) begin
      value_q <= result_s3;
    end
  end

  // path registers
  // loaded on the intake grant alone to keep the table answer off the enables, since a start
  // that misses stays in IDLE where nothing reads them
  always_ff @(posedge clk) begin
    if (executor_context_load_s3) begin
      budget_q <= load_budget_s3;
      ctx_q <= executor_context_start_s3.ctx;
      priv_q <= executor_context_start_s3.priv;
      level_q <= executor_context_start_s3.level;
      probation_q <= executor_context_start_s3.probation;
      root_index_q <= executor_context_start_s3.root_index;
      root_cpc_q <= executor_context_root_cpc_s3;
      trigger_q <= executor_context_start_s3.trigger;
      late_report_q <= executor_context_start_s3.late_report;
      succ_q <= load_choice_s3.succ;
      lookup_wanted_q <= wants_lookup(
          load_budget_s3, load_choice_s3.succ.op, executor_context_start_s3.level
      );
    end else if (stage2_done_s3 && !done_any_load_s3) begin
      budget_q <= next_choice_q.split && (split_budget_s3 != '0) ? keep_budget_s3 : budget_after_s3;
      succ_q <= next_choice_q.succ;
      lookup_wanted_q <= wants_lookup(
          next_choice_q.split && (split_budget_s3 != '0) ? keep_budget_s3 : budget_after_s3,
          next_choice_q.succ.op,
          level_q
      );
    end
  end

  // successor read, held from the cycle that enters EXEC2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_hit_q <= 1'b0;
      next_is_load_q <= 1'b0;
      next_choice_q <= '0;
    end else if (state_q != STATE_EXEC2) begin
      next_hit_q <= need_lookup_s3 && executor_context_result_s3.hit;
      next_is_load_q <= executor_context_result_s3.entry.producer.is_load;
      next_choice_q <= choose_slot(
          executor_context_result_s3.entry.slot,
          executor_context_result_s3.choice.second,
          executor_context_result_s3.choice.succ
      );
    end
  end

  always_ff @(posedge clk) begin
    if (state_q != STATE_EXEC2) begin
      next_index_q <= executor_context_result_s3.index;
    end
  end

  // forks
  // a fork that finds the register still full is dropped, because waiting could deadlock four
  // busy contexts
  logic fork_live_s3;
  logic fork_free_s3;
  logic fork_intake_s3;
  logic fork_step_s3;
  logic fork_new_s3;
  logic fork_write_s3;
  cpf_start_t fork_intake_start_s3;
  cpf_start_t fork_step_start_s3;

  assign fork_live_s3 = !ingest_all_control_s2.flush &&
      (fork_start_q.ctx == ingest_all_control_s2.ctx) &&
      (fork_start_q.priv == ingest_all_control_s2.priv);
  assign fork_free_s3 = !fork_pending_q || executor_context_fork_taken_s3 || !fork_live_s3;
  assign fork_intake_s3 = load_go_s3 && load_fork_s3;
  assign fork_step_s3 = stage2_done_s3 && !done_any_load_s3 && next_hit_q &&
      next_choice_q.split && (split_budget_s3 != '0);
  assign fork_new_s3 = fork_intake_s3 || fork_step_s3;
  assign fork_write_s3 = (executor_context_load_s3 || (state_q == STATE_EXEC2)) && fork_free_s3;

  always_comb begin
    fork_intake_start_s3 = executor_context_start_s3;
    fork_intake_start_s3.budget = load_split_s3;
    fork_intake_start_s3.late_report = 1'b0;
    fork_intake_start_s3.slot_valid = 1'b0;
    fork_intake_start_s3.slot = '0;
    fork_step_start_s3 = '0;
    fork_step_start_s3.value = result_s3;
    fork_step_start_s3.index = next_index_q;
    fork_step_start_s3.cpc = succ_q.cpc;
    fork_step_start_s3.pctag = succ_q.pctag;
    fork_step_start_s3.budget = split_budget_s3;
    fork_step_start_s3.ctx = ctx_q;
    fork_step_start_s3.priv = priv_q;
    fork_step_start_s3.level = level_q;
    fork_step_start_s3.probation = probation_q;
    fork_step_start_s3.root_index = root_index_q;
    fork_step_start_s3.trigger = trigger_q;
  end

  always_comb begin
    if (state_q == STATE_EXEC2) begin
      context_executor_fork_new_s3 = fork_step_start_s3;
      context_executor_fork_new_slot_s3 = next_choice_q.split_slot;
      context_executor_fork_new_root_cpc_s3 = root_cpc_q;
    end else begin
      context_executor_fork_new_s3 = fork_intake_start_s3;
      context_executor_fork_new_slot_s3 = load_choice_s3.split_slot;
      context_executor_fork_new_root_cpc_s3 = executor_context_root_cpc_s3;
    end
  end

  assign context_executor_fork_drop_s3 = fork_new_s3 && !fork_free_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fork_pending_q <= 1'b0;
    end else begin
      fork_pending_q <= (fork_new_s3 && fork_free_s3) ||
          (fork_pending_q && fork_live_s3 && !executor_context_fork_taken_s3);
    end
  end

  // fork data, with the verdict on the pending bit alone
  always_ff @(posedge clk) begin
    if (fork_write_s3) begin
      fork_start_q.value <= context_executor_fork_new_s3.value;
      fork_start_q.index <= context_executor_fork_new_s3.index;
      fork_start_q.cpc <= context_executor_fork_new_s3.cpc;
      fork_start_q.pctag <= context_executor_fork_new_s3.pctag;
      fork_start_q.budget <= context_executor_fork_new_s3.budget;
      fork_start_q.ctx <= context_executor_fork_new_s3.ctx;
      fork_start_q.priv <= context_executor_fork_new_s3.priv;
      fork_start_q.level <= context_executor_fork_new_s3.level;
      fork_start_q.probation <= context_executor_fork_new_s3.probation;
      fork_start_q.root_index <= context_executor_fork_new_s3.root_index;
      fork_start_q.trigger <= context_executor_fork_new_s3.trigger;
      fork_slot_q <= context_executor_fork_new_slot_s3;
      fork_root_cpc_q <= context_executor_fork_new_root_cpc_s3;
    end
  end

  assign context_executor_fork_pending_s3 = fork_pending_q;
  assign context_executor_fork_valid_s3   = fork_pending_q && fork_live_s3;
  always_comb begin
    context_executor_fork_s3 = '0;
    context_executor_fork_s3.value = fork_start_q.value;
    context_executor_fork_s3.index = fork_start_q.index;
    context_executor_fork_s3.cpc = fork_start_q.cpc;
    context_executor_fork_s3.pctag = fork_start_q.pctag;
    context_executor_fork_s3.budget = fork_start_q.budget;
    context_executor_fork_s3.ctx = fork_start_q.ctx;
    context_executor_fork_s3.priv = fork_start_q.priv;
    context_executor_fork_s3.level = fork_start_q.level;
    context_executor_fork_s3.probation = fork_start_q.probation;
    context_executor_fork_s3.root_index = fork_start_q.root_index;
    context_executor_fork_s3.trigger = fork_start_q.trigger;
  end
  assign context_executor_fork_slot_s3 = fork_slot_q;
  assign context_executor_fork_root_cpc_s3 = fork_root_cpc_q;

  // candidate lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid_q <= 1'b0;
    end else if (stage2_done_s3 && done_any_load_s3) begin
      candidate_valid_q <= 1'b1;
    end else if (candidate_valid_q && (arbiter_context_ready_s8 || !candidate_match_s3)) begin
      candidate_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_done_s3 && done_any_load_s3) begin
      candidate_q <= '0;
      candidate_q.addr <= result_s3;
      candidate_q.engine <= ENGINE_CORR;
      candidate_q.level <= level_q;
      candidate_q.trigger_cpc <= root_cpc_q;
      candidate_q.ctx <= ctx_q;
      candidate_q.priv <= priv_q;
      candidate_q.probation <= probation_q;
      candidate_q.root_valid <= 1'b1;
      candidate_q.root_index <= root_index_q;
      candidate_q.trigger <= trigger_q;
      candidate_q.late_report <= late_report_q;
      candidate_q.hop_valid <= done_load_s3 && next_hit_q && next_is_load_q;
      candidate_q.hop.index <= next_index_q;
      candidate_q.hop.cpc <= succ_q.cpc;
      candidate_q.hop.pctag <= succ_q.pctag;
      candidate_q.hop.offset <= result_s3[LINE_OFF_W-1:0];
      candidate_q.hop.width <= succ_q.width;
      candidate_q.hop.sign <= succ_q.sign;
      candidate_q.hop.budget <= budget_after_s3;
    end
  end

  assign context_arbiter_valid_s8 = candidate_valid_q;
  assign context_arbiter_candidate_s8 = candidate_q;
  assign context_executor_idle_s3 = idle_copy_q;
  assign context_executor_operation_s3 = stage2_done_s3;

  // path ends, one flag per cause, summed after the event register
  // a load comes only in IDLE and a stage 2 step only in EXEC2, so their budget ends share a flag
  always_comb begin
    context_executor_flushed_s3 = '0;
    context_executor_table_miss_s3 = 1'b0;
    context_executor_budget_s3 = '0;
    context_executor_unconfident_s3 = 1'b0;
    context_executor_flushed_s3[FLUSH_PATH] = (state_q != STATE_IDLE) && !context_match_s3;
    context_executor_flushed_s3[FLUSH_CANDIDATE] = candidate_valid_q && !candidate_match_s3;
    context_executor_flushed_s3[FLUSH_FORK] = fork_pending_q && !fork_live_s3;
    if (executor_context_load_s3) begin
      if (!load_hit_s3 || !load_choice_s3.live) begin
        context_executor_table_miss_s3 = 1'b1;
      end else if (executor_context_start_s3.budget == '0) begin
        context_executor_budget_s3[BUDGET_PATH] = 1'b1;
      end else if (load_choice_s3.split && (load_split_s3 == '0)) begin
        context_executor_budget_s3[BUDGET_PATH] = 1'b1;
      end
    end
    if (exec1_active_s3) begin
      if (!operand_ready_s3) begin
        context_executor_unconfident_s3 = 1'b1;
      end else if (!successor_any_load_s3 && budget_last_s3) begin
        context_executor_budget_s3[BUDGET_OPERAND] = 1'b1;
      end
    end
    if (stage2_done_s3 && !done_any_load_s3) begin
      if (!next_hit_q || !next_choice_q.live) begin
        context_executor_table_miss_s3 = 1'b1;
      end else if (next_choice_q.split && (split_budget_s3 == '0)) begin
        context_executor_budget_s3[BUDGET_PATH] = 1'b1;
      end
    end
    if (stage2_done_s3 && done_load_s3 && (budget_after_s3 == '0)) begin
      context_executor_budget_s3[BUDGET_PATH] = 1'b1;
    end
  end

endmodule
