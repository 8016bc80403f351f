module cpf_chain_executor_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cpf_control_t ingest_all_control_s2,
    input logic extractor_executor_start_valid_s2,
    input cpf_start_t extractor_executor_start_s2,
    input logic executor_extractor_start_ready_s2,
    input logic start_accept_s3,
    input logic [$clog2(START_QUEUE_ENTRIES+1)-1:0] queue_count_s3,
    input logic [CHAIN_CONTEXTS-1:0] context_load_s3,
    input logic [CHAIN_CONTEXTS-1:0] context_fork_valid_s3,
    input cpf_start_t [CHAIN_CONTEXTS-1:0] context_fork_s3,
    input logic queue_push_s3,
    input logic queue_taken_s3,
    input logic [CHAIN_CONTEXTS-1:0] fork_taken_s3,
    input logic [CHAIN_CONTEXTS-1:0] context_fork_pending_s3,
    input logic intake_direct_s3,
    input logic [CT_LOOKUP_PORTS-1:0] executor_table_lookup_valid_s3,
    input logic [$clog2(CHAIN_CONTEXTS+1)-1:0] pointer_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // starts
  start_same_context_a :
  assert property (start_accept_s3 |-> (extractor_executor_start_s2.ctx == ingest_all_control_s2.ctx) &&
      (extractor_executor_start_s2.priv == ingest_all_control_s2.priv) &&
      !ingest_all_control_s2.flush);
  start_budget_a :
  assert property (start_accept_s3 |-> extractor_executor_start_s2.budget <= BUDGET_W'(CHAIN_BUDGET));
  start_needs_ready_a :
  assert property (start_accept_s3 |-> executor_extractor_start_ready_s2);

  // start queue
  queue_bound_a :
  assert property (queue_count_s3 <= START_QUEUE_ENTRIES);
  queue_room_a :
  assert property (executor_extractor_start_ready_s2 |-> queue_count_s3 < START_QUEUE_ENTRIES);
  intake_single_a :
  assert property ($onehot0(context_load_s3));
  fork_taken_single_a :
  assert property ($onehot0(fork_taken_s3));
  fork_taken_pending_a :
  assert property ((fork_taken_s3 & ~context_fork_pending_s3) == '0);
  // a waiting fork goes ahead of every start
  fork_first_a :
  assert property ((context_fork_pending_s3 != '0) && (context_load_s3 != '0) |->
      fork_taken_s3 != '0);
  direct_not_queued_a :
  assert property (intake_direct_s3 && (context_load_s3 != '0) |-> !queue_push_s3);
  // an accepted start is never lost
  start_push_taken_a :
  assert property (queue_push_s3 |-> queue_taken_s3);
  // the queue keeps no root index, so a pushed start must begin at its root entry
  start_push_root_a :
  assert property (queue_push_s3 |->
      extractor_executor_start_s2.root_index == extractor_executor_start_s2.index);

  // the queue clear relies on every push being work of the current context
  for (genvar index = 0; index < CHAIN_CONTEXTS; index++) begin : g_fork
    fork_current_context_a :
    assert property (context_fork_valid_s3[index] |-> !ingest_all_control_s2.flush &&
        (context_fork_s3[index].ctx == ingest_all_control_s2.ctx) &&
        (context_fork_s3[index].priv == ingest_all_control_s2.priv));
  end

  // lookup ports fill from port 0
  lookup_packed_a :
  assert property (executor_table_lookup_valid_s3[1] |-> executor_table_lookup_valid_s3[0]);
  pointer_range_a :
  assert property (pointer_q <= CHAIN_CONTEXTS);

endmodule

module cpf_executor_context_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cpf_control_t ingest_all_control_s2,
    input logic [1:0] state_q,
    input logic load_exec_s3,
    input logic [BUDGET_W-1:0] budget_q,
    input logic load_go_s3,
    input logic load_fork_s3,
    input logic [BUDGET_W-1:0] load_split_s3,
    input cpf_start_t executor_context_start_s3,
    input logic stage2_done_s3,
    input logic context_executor_fork_valid_s3,
    input cpf_start_t context_executor_fork_s3,
    input logic fork_new_s3,
    input cpf_start_t context_executor_fork_new_s3,
    input logic context_arbiter_valid_s8,
    input cpf_candidate_t context_arbiter_candidate_s8,
    input logic arbiter_context_ready_s8,
    input logic stage1_go_s3,
    input logic done_any_load_s3,
    input logic [BUDGET_W-1:0] budget_after_s3,
    input logic next_hit_q,
    input logic idle_copy_q,
    input logic exec1_copy_q,
    input logic read_idle_q,
    input cpf_succ_t succ_q,
    input cpf_level_e level_q,
    input logic lookup_wanted_q,
    input logic [SP_ENTRIES-1:0] sp_context_confident_s3,
    input cpf_sp_consumer_t [SP_ENTRIES-1:0] sp_context_owner_s3,
    input logic [SP_IDX_W-1:0] sp_index_s3,
    input cpf_sp_consumer_t sp_consumer_s3,
    input logic sp_confident_s3
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_EXEC1 = 2'd1;
  localparam logic [1:0] STATE_EXEC2 = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // budget bookkeeping: operations done plus budget handed to forks plus budget left is constant
  int unsigned path_budget;
  int unsigned path_spent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_budget <= 0;
      path_spent  <= 0;
    end else if (load_go_s3) begin
      path_budget <= int'(executor_context_start_s3.budget);
      path_spent  <= load_fork_s3 ? int'(load_split_s3) : 0;
    end else begin
      path_spent <= path_spent + int'(stage2_done_s3) +
          ((fork_new_s3 && state_q == STATE_EXEC2) ? int'(context_executor_fork_new_s3.budget) : 0);
    end
  end

  budget_conserved_a :
  assert property ((state_q != STATE_IDLE) |-> path_spent + int'(budget_q) == path_budget);
  budget_bound_a :
  assert property ((state_q != STATE_IDLE) |-> path_budget <= CHAIN_BUDGET);
  // a start with carried slots never waits in EXEC1 for its first operation
  carried_first_stage_a :
  assert property (load_exec_s3 |=> state_q != STATE_EXEC1);
  operation_has_budget_a :
  assert property (stage2_done_s3 |-> budget_q != '0);
  fork_has_budget_a :
  assert property (context_executor_fork_valid_s3 |-> context_executor_fork_s3.budget != '0);
  fork_new_budget_a :
  assert property (fork_new_s3 |-> context_executor_fork_new_s3.budget != '0);
  // forks and hop continuations never report lateness
  fork_not_late_a :
  assert property (context_executor_fork_valid_s3 |-> !context_executor_fork_s3.late_report);

  // Ledger of one path: operations, fork budgets and hop budgets are spent, and what the
  // path still holds is outstanding. Together they never pass the budget it was loaded with.
  // A fork's budget is spent when the fork is made, since it may wait past the next path.
  int ledger_granted;
  int ledger_spent;
  int ledger_new;
  int ledger_outstanding;

  always_comb begin
    ledger_new = int'(stage1_go_s3);
    if (stage2_done_s3 && done_any_load_s3) begin
      ledger_new += int'(budget_after_s3);
    end
    if (fork_new_s3) begin
      ledger_new += int'(context_executor_fork_new_s3.budget);
    end
    ledger_outstanding = 0;
    if (state_q == STATE_EXEC1) begin
      ledger_outstanding += int'(budget_q);
    end
    if (state_q == STATE_EXEC2) begin
      ledger_outstanding += int'(budget_q) - 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ledger_granted <= 0;
      ledger_spent   <= 0;
    end else if (load_go_s3) begin
      ledger_granted <= int'(executor_context_start_s3.budget);
      ledger_spent   <= ledger_new;
    end else begin
      ledger_spent <= ledger_spent + ledger_new;
    end
  end

  ledger_bound_a :
  assert property (ledger_spent + ledger_outstanding <= ledger_granted);
  last_unit_no_successor_a :
  assert property (state_q == STATE_EXEC2 && budget_q == BUDGET_W'(1) |-> !next_hit_q);

  // arbiter lane holds until accepted, or until dropped for the context rule
  candidate_held_a :
  assert property (context_arbiter_valid_s8 && !arbiter_context_ready_s8 && !ingest_all_control_s2.flush &&
      context_arbiter_candidate_s8.ctx == ingest_all_control_s2.ctx &&
      context_arbiter_candidate_s8.priv == ingest_all_control_s2.priv |=>
      context_arbiter_valid_s8 && $stable(
      context_arbiter_candidate_s8
  ));
  hop_has_budget_a :
  assert property (context_arbiter_valid_s8 && context_arbiter_candidate_s8.hop_valid |->
      context_arbiter_candidate_s8.hop.budget != '0);
  hop_only_l1_a :
  assert property (context_arbiter_valid_s8 && context_arbiter_candidate_s8.hop_valid |->
      context_arbiter_candidate_s8.level == LEVEL_L1);
  // the request copies of the state follow the state register
  state_copies_a :
  assert property ((idle_copy_q == (state_q == STATE_IDLE)) &&
      (exec1_copy_q == (state_q == STATE_EXEC1)) && (read_idle_q == (state_q == STATE_IDLE)));
  state_known_a :
  assert property (state_q != 2'd3);
  // a predicted operand is confident only for the consumer that owns the entry
  sp_owner_a :
  assert property (sp_confident_s3 |-> sp_context_confident_s3[sp_index_s3] &&
      (sp_context_owner_s3[sp_index_s3] == sp_consumer_s3));
  // the request flag is loaded with the path registers and must match them wherever it is read
  lookup_wanted_a :
  assert property (state_q == STATE_EXEC1 |-> lookup_wanted_q == ((budget_q != BUDGET_W'(1)) &&
      (succ_q.op != OP_FP_LOAD) && ((succ_q.op != OP_LOAD) || (level_q == LEVEL_L1))));

endmodule

module cpf_executor_start_queue_chk
  import cpf_pkg::*;
#(
    parameter int unsigned DATA_W = 8,
    parameter int unsigned PUSH_PORTS = 1,
    parameter int unsigned RESERVE = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [PUSH_PORTS-1:0] executor_queue_push_s3,
    input logic [PUSH_PORTS-1:0][DATA_W-1:0] executor_queue_data_s3,
    input logic [PUSH_PORTS-1:0] queue_executor_taken_s3,
    input logic executor_queue_pop_s3,
    input logic executor_queue_clear_s3,
    input logic queue_executor_valid_s3,
    input logic [DATA_W-1:0] queue_executor_head_s3,
    input logic [$clog2(START_QUEUE_ENTRIES+1)-1:0] queue_executor_count_s3,
    input logic queue_executor_room_s3,
    input logic [$clog2(START_QUEUE_ENTRIES)-1:0] head_q,
    input logic [$clog2(START_QUEUE_ENTRIES)-1:0] tail_q
);

  localparam int unsigned ENTRIES = START_QUEUE_ENTRIES;
  localparam int unsigned PTR_W = $clog2(START_QUEUE_ENTRIES);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // reference queue, pushes in port order
  logic [DATA_W-1:0] expected[$];
  int push_requested;
  int push_room;

  // a clear drops the stored entries and keeps the pushes of its own cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (executor_queue_clear_s3) begin
        expected.delete();
      end else if (executor_queue_pop_s3 && expected.size() != 0) begin
        void'(expected.pop_front());
      end
      for (int port = 0; port < PUSH_PORTS; port++) begin
        if (queue_executor_taken_s3[port]) begin
          expected.push_back(executor_queue_data_s3[port]);
        end
      end
    end
  end

  assign push_requested = $countones(executor_queue_push_s3);
  assign push_room = executor_queue_clear_s3 ? int'(ENTRIES) :
      int'(ENTRIES) - int'(queue_executor_count_s3);

  start_queue_count_a :
  assert property (int'(queue_executor_count_s3) == expected.size());
  start_queue_order_a :
  assert property (queue_executor_valid_s3 |-> expected.size() != 0 &&
      queue_executor_head_s3 == expected[0]);
  start_queue_taken_a :
  assert property ($countones(
      queue_executor_taken_s3
  ) == ((push_requested < push_room) ? push_requested : push_room));
  start_queue_taken_push_a :
  assert property ((queue_executor_taken_s3 & ~executor_queue_push_s3) == '0);
  start_queue_room_a :
  assert property (queue_executor_room_s3 |-> push_room >= int'(RESERVE));
  start_queue_clear_a :
  assert property (executor_queue_clear_s3 |=> int'(queue_executor_count_s3) == $countones(
      $past(queue_executor_taken_s3)
  ));
  start_queue_clear_keeps_a :
  assert property (executor_queue_clear_s3 |-> queue_executor_taken_s3 == executor_queue_push_s3);
  // room is low in the first cycle after reset only
  start_queue_room_kept_a :
  assert property (queue_executor_count_s3 != '0 |->
      queue_executor_room_s3 == (int'(ENTRIES) - int'(queue_executor_count_s3) >= int'(RESERVE)));
  start_queue_pointers_a :
  assert property (tail_q == head_q + PTR_W'(queue_executor_count_s3));

endmodule

bind cpf_executor_start_queue cpf_executor_start_queue_chk #(
    .DATA_W(DATA_W),
    .PUSH_PORTS(PUSH_PORTS),
    .RESERVE(RESERVE)
) u_executor_start_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .executor_queue_push_s3(executor_queue_push_s3),
    .executor_queue_data_s3(executor_queue_data_s3),
    .queue_executor_taken_s3(queue_executor_taken_s3),
    .executor_queue_pop_s3(executor_queue_pop_s3),
    .executor_queue_clear_s3(executor_queue_clear_s3),
    .queue_executor_valid_s3(queue_executor_valid_s3),
    .queue_executor_head_s3(queue_executor_head_s3),
    .queue_executor_count_s3(queue_executor_count_s3),
    .queue_executor_room_s3(queue_executor_room_s3),
    .head_q(head_q),
    .tail_q(tail_q)
);

bind cpf_chain_executor cpf_chain_executor_chk u_chain_executor_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingest_all_control_s2(ingest_all_control_s2),
    .extractor_executor_start_valid_s2(extractor_executor_start_valid_s2),
    .extractor_executor_start_s2(extractor_executor_start_s2),
    .executor_extractor_start_ready_s2(executor_extractor_start_ready_s2),
    .start_accept_s3(start_accept_s3),
    .queue_count_s3(queue_count_s3),
    .context_load_s3(context_load_s3),
    .context_fork_valid_s3(context_fork_valid_s3),
    .context_fork_s3(context_fork_s3),
    .queue_push_s3(queue_push_s3),
    .queue_taken_s3(queue_taken_s3),
    .fork_taken_s3(fork_taken_s3),
    .context_fork_pending_s3(context_fork_pending_s3),
    .intake_direct_s3(intake_direct_s3),
    .executor_table_lookup_valid_s3(executor_table_lookup_valid_s3),
    .pointer_q(pointer_q)
);

bind cpf_executor_context cpf_executor_context_chk u_executor_context_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingest_all_control_s2(ingest_all_control_s2),
    .state_q(state_q),
    .load_exec_s3(load_exec_s3),
    .budget_q(budget_q),
    .load_go_s3(load_go_s3),
    .load_fork_s3(load_fork_s3),
    .load_split_s3(load_split_s3),
    .executor_context_start_s3(executor_context_start_s3),
    .stage2_done_s3(stage2_done_s3),
    .context_executor_fork_valid_s3(context_executor_fork_valid_s3),
    .context_executor_fork_s3(context_executor_fork_s3),
    .fork_new_s3(fork_new_s3),
    .context_executor_fork_new_s3(context_executor_fork_new_s3),
    .context_arbiter_valid_s8(context_arbiter_valid_s8),
    .context_arbiter_candidate_s8(context_arbiter_candidate_s8),
    .arbiter_context_ready_s8(arbiter_context_ready_s8),
    .stage1_go_s3(stage1_go_s3),
    .done_any_load_s3(done_any_load_s3),
    .budget_after_s3(budget_after_s3),
    .next_hit_q(next_hit_q),
    .idle_copy_q(idle_copy_q),
    .exec1_copy_q(exec1_copy_q),
    .read_idle_q(read_idle_q),
    .succ_q(succ_q),
    .level_q(level_q),
    .lookup_wanted_q(lookup_wanted_q),
    .sp_context_confident_s3(sp_context_confident_s3),
    .sp_context_owner_s3(sp_context_owner_s3),
    .sp_index_s3(sp_index_s3),
    .sp_consumer_s3(sp_consumer_s3),
    .sp_confident_s3(sp_confident_s3)
);
