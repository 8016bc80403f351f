module cpf_formal_executor_context
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cpf_control_t ingest_all_control_s2,
    input logic executor_context_load_s3,
    input cpf_start_t executor_context_start_s3,
    input logic executor_context_forced_s3,
    input logic executor_context_forced_slot_s3,
    input logic [CPC_W-1:0] executor_context_root_cpc_s3,
    input logic executor_context_direct_s3,
    input logic executor_context_grant_s3,
    input cpf_ct_result_t executor_context_result_s3,
    input logic [SP_ENTRIES-1:0] sp_context_confident_s3,
    input cpf_sp_consumer_t [SP_ENTRIES-1:0] sp_context_owner_s3,
    input logic [SP_ENTRIES-1:0][XLEN-1:0] sp_context_prediction_s3,
    input logic arbiter_context_ready_s8,
    input logic executor_context_fork_taken_s3
);

  localparam int unsigned LEDGER_W = 6;
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_EXEC1 = 2'd1;
  localparam logic [1:0] STATE_EXEC2 = 2'd2;

  logic context_executor_lookup_request_s3;
  cpf_ct_lookup_t context_executor_lookup_s3;
  logic context_executor_fork_pending_s3;
  logic context_executor_fork_valid_s3;
  cpf_start_t context_executor_fork_s3;
  logic context_executor_fork_drop_s3;
  cpf_start_t context_executor_fork_new_s3;
  logic context_executor_fork_new_slot_s3;
  logic [CPC_W-1:0] context_executor_fork_new_root_cpc_s3;
  logic context_executor_fork_slot_s3;
  logic [CPC_W-1:0] context_executor_fork_root_cpc_s3;
  logic context_arbiter_valid_s8;
  cpf_candidate_t context_arbiter_candidate_s8;
  logic context_executor_idle_s3;
  logic context_executor_operation_s3;
  logic [2:0] context_executor_flushed_s3;
  logic context_executor_table_miss_s3;
  logic [1:0] context_executor_budget_s3;
  logic context_executor_unconfident_s3;

  cpf_executor_context u_context (
      .clk(clk),
      .rst_n(rst_n),
      .ingest_all_control_s2(ingest_all_control_s2),
      .executor_context_load_s3(executor_context_load_s3),
      .executor_context_start_s3(executor_context_start_s3),
      .executor_context_forced_s3(executor_context_forced_s3),
      .executor_context_forced_slot_s3(executor_context_forced_slot_s3),
      .executor_context_root_cpc_s3(executor_context_root_cpc_s3),
      .executor_context_direct_s3(executor_context_direct_s3),
      .executor_context_arrival_s3(executor_context_start_s3),
      .context_executor_lookup_request_s3(context_executor_lookup_request_s3),
      .context_executor_lookup_s3(context_executor_lookup_s3),
      .executor_context_grant_s3(executor_context_grant_s3),
      .executor_context_result_s3(executor_context_result_s3),
      .sp_context_confident_s3(sp_context_confident_s3),
      .sp_context_owner_s3(sp_context_owner_s3),
      .sp_context_prediction_s3(sp_context_prediction_s3),
      .context_executor_fork_pending_s3(context_executor_fork_pending_s3),
      .context_executor_fork_valid_s3(context_executor_fork_valid_s3),
      .context_executor_fork_s3(context_executor_fork_s3),
      .context_executor_fork_slot_s3(context_executor_fork_slot_s3),
      .context_executor_fork_root_cpc_s3(context_executor_fork_root_cpc_s3),
      .executor_context_fork_taken_s3(executor_context_fork_taken_s3),
      .context_executor_fork_drop_s3(context_executor_fork_drop_s3),
      .context_executor_fork_new_s3(context_executor_fork_new_s3),
      .context_executor_fork_new_slot_s3(context_executor_fork_new_slot_s3),
      .context_executor_fork_new_root_cpc_s3(context_executor_fork_new_root_cpc_s3),
      .context_arbiter_valid_s8(context_arbiter_valid_s8),
      .context_arbiter_candidate_s8(context_arbiter_candidate_s8),
      .arbiter_context_ready_s8(arbiter_context_ready_s8),
      .context_executor_idle_s3(context_executor_idle_s3),
      .context_executor_operation_s3(context_executor_operation_s3),
      .context_executor_flushed_s3(context_executor_flushed_s3),
      .context_executor_table_miss_s3(context_executor_table_miss_s3),
      .context_executor_budget_s3(context_executor_budget_s3),
      .context_executor_unconfident_s3(context_executor_unconfident_s3)
  );

  // budget ledger of one path: operations, forks and hop continuations spend it
  logic [1:0] state;
  logic [BUDGET_W-1:0] budget;
  logic loaded_q;
  logic [LEDGER_W-1:0] granted_q;
  logic [LEDGER_W-1:0] operations_q;
  logic [LEDGER_W-1:0] consumed_q;
  logic [LEDGER_W-1:0] consumed_new;
  logic [LEDGER_W-1:0] outstanding;

  assign state  = u_context.state_q;
  assign budget = u_context.budget_q;

  always_comb begin
    consumed_new = LEDGER_W'(u_context.stage1_go_s3);
    if (u_context.stage2_done_s3 && u_context.done_any_load_s3) begin
      consumed_new += LEDGER_W'(u_context.budget_after_s3);
    end
    // a waiting fork is outstanding until the intake takes it
    if (u_context.fork_pending_q && executor_context_fork_taken_s3) begin
      consumed_new += LEDGER_W'(u_context.fork_start_q.budget);
    end
    outstanding = '0;
    if (state == STATE_EXEC1) begin
      outstanding += LEDGER_W'(budget);
    end
    if (state == STATE_EXEC2) begin
      outstanding += LEDGER_W'(budget) - 1'b1;
    end
    if (u_context.fork_pending_q) begin
      outstanding += LEDGER_W'(u_context.fork_start_q.budget);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
      granted_q <= '0;
      operations_q <= '0;
      consumed_q <= '0;
    end else begin
      if (u_context.load_go_s3) begin
        loaded_q  <= 1'b1;
        granted_q <= LEDGER_W'(executor_context_start_s3.budget);
      end
      operations_q <= operations_q + LEDGER_W'(u_context.stage1_go_s3);
      consumed_q <= consumed_q + consumed_new;
    end
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // the executor loads only an idle context, and one path is followed here
  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
    load_idle_m : assume (!executor_context_load_s3 || context_executor_idle_s3);
    single_load_m : assume (!executor_context_load_s3 || !loaded_q);
    start_budget_m : assume (executor_context_start_s3.budget <= BUDGET_W'(CHAIN_BUDGET));
    // the executor takes a start directly only when it carries its slots and is not a fork
    direct_slots_m :
    assume (!executor_context_direct_s3 || (executor_context_start_s3.slot_valid &&
                                            !executor_context_forced_s3));
  end

  always_comb begin
    if (rst_n) begin
      operations_bound_a : assert (operations_q <= granted_q);
      budget_ledger_a : assert (consumed_q + outstanding <= granted_q);
      operations_consumed_a : assert (operations_q <= consumed_q);
      consumed_bound_a : assert (consumed_q <= granted_q);
      outstanding_bound_a : assert (outstanding <= granted_q);
      granted_bound_a : assert (granted_q <= LEDGER_W'(CHAIN_BUDGET));
      active_budget_a : assert (state == STATE_IDLE || budget != '0);
      idle_before_load_a : assert (loaded_q || (outstanding == '0 && consumed_q == '0));
      last_unit_no_successor_a :
      assert (!(state == STATE_EXEC2 && budget == BUDGET_W'(1)) || !u_context.next_hit_q);
      fork_budget_a :
      assert (!context_executor_fork_valid_s3 || context_executor_fork_s3.budget != '0);
      fork_late_a : assert (!context_executor_fork_valid_s3 || !context_executor_fork_s3.late_report);
      hop_budget_a :
      assert (!(context_arbiter_valid_s8 && context_arbiter_candidate_s8.hop_valid) ||
              context_arbiter_candidate_s8.hop.budget != '0);
    end
  end

endmodule
