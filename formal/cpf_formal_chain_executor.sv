module cpf_formal_chain_executor
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input cpf_control_t ingest_all_control_s2,
    input logic extractor_executor_start_valid_s2,
    input cpf_start_t extractor_executor_start_s2,
    input cpf_ct_result_t [CT_LOOKUP_PORTS-1:0] table_executor_result_s3,
    input logic [SP_ENTRIES-1:0] sp_executor_confident_s3,
    input cpf_sp_consumer_t [SP_ENTRIES-1:0] sp_executor_owner_s3,
    input logic [SP_ENTRIES-1:0][XLEN-1:0] sp_executor_prediction_s3,
    input logic [CHAIN_CONTEXTS-1:0] arbiter_executor_ready_s8
);

  localparam int unsigned LEDGER_W = 8;
  localparam int unsigned PTR_W = $clog2(START_QUEUE_ENTRIES);
  localparam int unsigned REQ_IDX_W = $clog2(CHAIN_CONTEXTS + 1);
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_EXEC1 = 2'd1;
  localparam logic [1:0] STATE_EXEC2 = 2'd2;

  logic executor_extractor_start_ready_s2;

  // the extractor registers the start's lookup beside it
  function automatic cpf_ct_lookup_t start_lookup(input cpf_start_t start);
    cpf_ct_lookup_t lookup;
    lookup = '0;
    lookup.key.ctx = start.ctx;
    lookup.key.priv = start.priv;
    if (start.slot_valid) begin
      lookup.key.cpc   = start.slot[start.second].succ.cpc;
      lookup.key.pctag = start.slot[start.second].succ.pctag;
    end else begin
      lookup.by_index = 1'b1;
      lookup.index = start.index;
      lookup.key.cpc = start.cpc;
      lookup.key.pctag = start.pctag;
    end
    return lookup;
  endfunction

  cpf_ct_lookup_t extractor_executor_start_lookup_s2;
  assign extractor_executor_start_lookup_s2 = start_lookup(extractor_executor_start_s2);
  logic [CT_LOOKUP_PORTS-1:0] executor_table_lookup_valid_s3;
  cpf_ct_lookup_t [CT_LOOKUP_PORTS-1:0] executor_table_lookup_s3;
  logic [CHAIN_CONTEXTS-1:0] executor_arbiter_valid_s8;
  cpf_candidate_t [CHAIN_CONTEXTS-1:0] executor_arbiter_candidate_s8;
  cpf_events_t executor_regs_events;

  cpf_chain_executor u_executor (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingest_all_control_s2(ingest_all_control_s2),
      .extractor_executor_start_valid_s2(extractor_executor_start_valid_s2),
      .extractor_executor_start_s2(extractor_executor_start_s2),
      .extractor_executor_start_lookup_s2(extractor_executor_start_lookup_s2),
      .executor_extractor_start_ready_s2(executor_extractor_start_ready_s2),
      .executor_table_lookup_valid_s3(executor_table_lookup_valid_s3),
      .executor_table_lookup_s3(executor_table_lookup_s3),
      .table_executor_result_s3(table_executor_result_s3),
      .sp_executor_confident_s3(sp_executor_confident_s3),
      .sp_executor_owner_s3(sp_executor_owner_s3),
      .sp_executor_prediction_s3(sp_executor_prediction_s3),
      .executor_arbiter_valid_s8(executor_arbiter_valid_s8),
      .executor_arbiter_candidate_s8(executor_arbiter_candidate_s8),
      .arbiter_executor_ready_s8(arbiter_executor_ready_s8),
      .executor_regs_events(executor_regs_events)
  );

  // context internals
  logic [CHAIN_CONTEXTS-1:0][1:0] state;
  logic [CHAIN_CONTEXTS-1:0][BUDGET_W-1:0] budget;
  logic [CHAIN_CONTEXTS-1:0] stage1_go;
  logic [CHAIN_CONTEXTS-1:0] stage2_done;
  logic [CHAIN_CONTEXTS-1:0] any_load;
  logic [CHAIN_CONTEXTS-1:0][BUDGET_W-1:0] budget_after;
  logic [CHAIN_CONTEXTS-1:0] fork_pending;
  logic [CHAIN_CONTEXTS-1:0][BUDGET_W-1:0] fork_budget;
  logic [CHAIN_CONTEXTS-1:0] last_unit_successor;

  for (genvar index = 0; index < CHAIN_CONTEXTS; index++) begin : g_probe
    assign state[index] = u_executor.g_context[index].u_context.state_q;
    assign budget[index] = u_executor.g_context[index].u_context.budget_q;
    assign stage1_go[index] = u_executor.g_context[index].u_context.stage1_go_s3;
    assign stage2_done[index] = u_executor.g_context[index].u_context.stage2_done_s3;
    assign any_load[index] = u_executor.g_context[index].u_context.done_any_load_s3;
    assign budget_after[index] = u_executor.g_context[index].u_context.budget_after_s3;
    assign fork_pending[index] = u_executor.g_context[index].u_context.fork_pending_q;
    assign fork_budget[index] = u_executor.g_context[index].u_context.fork_start_q.budget;
    assign last_unit_successor[index] = (state[index] == STATE_EXEC2) &&
        (budget[index] == BUDGET_W'(1)) && u_executor.g_context[index].u_context.next_hit_q;
  end

  // budget ledger of a single trigger
  logic start_taken_q;
  logic [LEDGER_W-1:0] granted_q;
  logic [LEDGER_W-1:0] operations_q;
  logic [LEDGER_W-1:0] consumed_q;
  logic [LEDGER_W-1:0] operations_new;
  logic [LEDGER_W-1:0] consumed_new;
  logic [LEDGER_W-1:0] outstanding;
  logic [CHAIN_CONTEXTS-1:0] budget_live_empty;

  always_comb begin
    operations_new = '0;
    consumed_new = '0;
    outstanding = '0;
    budget_live_empty = '0;
    for (int index = 0; index < CHAIN_CONTEXTS; index++) begin
      operations_new += LEDGER_W'(stage1_go[index]);
      if (stage2_done[index] && any_load[index]) begin
        consumed_new += LEDGER_W'(budget_after[index]);
      end
      if (state[index] == STATE_EXEC1) begin
        outstanding += LEDGER_W'(budget[index]);
      end
      if (state[index] == STATE_EXEC2) begin
        outstanding += LEDGER_W'(budget[index]) - 1'b1;
      end
      budget_live_empty[index] = (state[index] != STATE_IDLE) && (budget[index] == '0);
      if (fork_pending[index]) begin
        outstanding += LEDGER_W'(fork_budget[index]);
      end
    end
    consumed_new += operations_new;
    // one trigger leaves at most one start in the queue, at its head
    if (u_executor.u_start_queue.count_q != '0) begin
      outstanding += LEDGER_W'(u_executor.queue_head_s3.budget);
    end
  end

  logic [CHAIN_CONTEXTS-1:0] context_quiet;

  for (genvar index = 0; index < CHAIN_CONTEXTS; index++) begin : g_quiet
    assign context_quiet[index] = (state[index] == STATE_IDLE) && !fork_pending[index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_taken_q <= 1'b0;
      granted_q <= '0;
      operations_q <= '0;
      consumed_q <= '0;
    end else begin
      if (u_executor.start_accept_s3) begin
        start_taken_q <= 1'b1;
        granted_q <= LEDGER_W'(extractor_executor_start_s2.budget);
      end
      operations_q <= operations_q + operations_new;
      consumed_q   <= consumed_q + consumed_new;
    end
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // one trigger, whose budget the extractor caps
  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
    single_start_m : assume (!extractor_executor_start_valid_s2 || !start_taken_q);
    start_budget_m : assume (extractor_executor_start_s2.budget <= BUDGET_W'(CHAIN_BUDGET));
  end

  always_comb begin
    if (rst_n) begin
      operations_bound_a : assert (operations_q <= granted_q);
      operations_consumed_a : assert (operations_q <= consumed_q);
      budget_ledger_a : assert (consumed_q + outstanding <= granted_q);
      granted_bound_a : assert (granted_q <= LEDGER_W'(CHAIN_BUDGET));
      consumed_bound_a : assert (consumed_q <= granted_q);
      outstanding_bound_a : assert (outstanding <= granted_q);
      idle_before_start_a :
      assert (start_taken_q || (granted_q == '0 && consumed_q == '0 && (&context_quiet) &&
                                u_executor.u_start_queue.count_q == '0));
      queue_single_a : assert (u_executor.u_start_queue.count_q <= 1);
      queue_pointers_a :
      assert (u_executor.u_start_queue.tail_q ==
              u_executor.u_start_queue.head_q + PTR_W'(u_executor.u_start_queue.count_q));
      active_budget_a : assert (budget_live_empty == '0);
      last_unit_no_successor_a : assert (last_unit_successor == '0);
      queue_bound_a : assert (u_executor.u_start_queue.count_q <= START_QUEUE_ENTRIES);
      // room is low in the first cycle after reset only
      queue_room_a :
      assert (u_executor.u_start_queue.room_q ==
              (u_executor.u_start_queue.count_q < START_QUEUE_ENTRIES) ||
              (!u_executor.u_start_queue.room_q && u_executor.u_start_queue.count_q == '0));
      pointer_range_a : assert (u_executor.pointer_q < REQ_IDX_W'(CHAIN_CONTEXTS + 1));
    end
  end

  // state copies that drive the intake and the port requests
  for (genvar index = 0; index < CHAIN_CONTEXTS; index++) begin : g_state
    always_comb begin
      if (rst_n) begin
        state_known_a : assert (state[index] != 2'd3);
        idle_copy_a :
        assert (u_executor.g_context[index].u_context.idle_copy_q == (state[index] == STATE_IDLE));
        exec1_copy_a :
        assert (u_executor.g_context[index].u_context.exec1_copy_q ==
                (state[index] == STATE_EXEC1));
        read_idle_a :
        assert (u_executor.g_context[index].u_context.read_idle_q == (state[index] == STATE_IDLE));
      end
    end
  end

endmodule
