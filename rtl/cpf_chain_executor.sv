module cpf_chain_executor
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input cpf_control_t ingest_all_control_s2,
    input logic extractor_executor_start_valid_s2,
    input cpf_start_t extractor_executor_start_s2,
    input cpf_ct_lookup_t extractor_executor_start_lookup_s2,
    output logic executor_extractor_start_ready_s2,
    output logic [CT_LOOKUP_PORTS-1:0] executor_table_lookup_valid_s3,
    output cpf_ct_lookup_t [CT_LOOKUP_PORTS-1:0] executor_table_lookup_s3,
    input cpf_ct_result_t [CT_LOOKUP_PORTS-1:0] table_executor_result_s3,
    input logic [SP_ENTRIES-1:0] sp_executor_confident_s3,
    input cpf_sp_consumer_t [SP_ENTRIES-1:0] sp_executor_owner_s3,
    input logic [SP_ENTRIES-1:0][XLEN-1:0] sp_executor_prediction_s3,
    output logic [CHAIN_CONTEXTS-1:0] executor_arbiter_valid_s8,
    output cpf_candidate_t [CHAIN_CONTEXTS-1:0] executor_arbiter_candidate_s8,
    input logic [CHAIN_CONTEXTS-1:0] arbiter_executor_ready_s8,
    output cpf_events_t executor_regs_events
);

  // lookup requesters: the contexts, then the intake
  localparam int unsigned REQUESTERS = CHAIN_CONTEXTS + 1;
  localparam int unsigned REQ_IDX_W = $clog2(REQUESTERS);
  localparam int unsigned INTAKE = CHAIN_CONTEXTS;
  localparam int unsigned CTX_IDX_W = $clog2(CHAIN_CONTEXTS);
  localparam int unsigned COUNT_W = $clog2(START_QUEUE_ENTRIES + 1);
  localparam int unsigned PENDING_W = 8;

  // path end causes of one context
  localparam int unsigned FLUSH_ENDS = 3;
  localparam int unsigned BUDGET_ENDS = 2;

  // queued start
  // only the extractor pushes, so the root index is the entry index, and context and privilege
  // are held once for the whole queue
  typedef struct packed {
    logic [XLEN-1:0] value;
    logic [CT_IDX_W-1:0] index;
    logic [CPC_W-1:0] cpc;
    logic [PCTAG_W-1:0] pctag;
    logic [BUDGET_W-1:0] budget;
    cpf_level_e level;
    logic probation;
    cpf_trigger_e trigger;
    logic late_report;
  } queued_t;

  // the queue keeps no slots, and a queued start reads its entry again at intake
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic queued_t enqueue(input cpf_start_t start);
    queued_t entry;
    entry.value = start.value;
    entry.index = start.index;
    entry.cpc = start.cpc;
    entry.pctag = start.pctag;
    entry.budget = start.budget;
    entry.level = start.level;
    entry.probation = start.probation;
    entry.trigger = start.trigger;
    entry.late_report = start.late_report;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic cpf_start_t dequeue(input queued_t entry);
    cpf_start_t start;
    start = '0;
    start.value = entry.value;
    start.index = entry.index;
    start.cpc = entry.cpc;
    start.pctag = entry.pctag;
    start.budget = entry.budget;
    start.level = entry.level;
    start.probation = entry.probation;
    start.root_index = entry.index;
    start.trigger = entry.trigger;
    start.late_report = entry.late_report;
    return start;
  endfunction

  localparam int unsigned QUEUED_W = $bits(queued_t);

  // port award of one cycle
  typedef struct packed {
    logic [REQUESTERS-1:0] grant;
    logic [REQUESTERS-1:0] grant_port;
    logic [CT_LOOKUP_PORTS-1:0][REQUESTERS-1:0] port_select;
    logic [REQ_IDX_W-1:0] pointer_next;
  } award_t;

  award_t award_with_s3;
  award_t award_without_s3;
  award_t award_s3;

  logic start_match_s3;
  logic start_accept_s3;
  logic queue_valid_s3;
  queued_t queue_stored_s3;
  cpf_start_t queue_head_s3;
  logic [CTX_W-1:0] queue_ctx_q;
  logic [PRIV_W-1:0] queue_priv_q;
  logic [COUNT_W-1:0] queue_count_s3;
  logic queue_room_s3;
  logic queue_clear_s3;
  logic queue_pop_s3;
  logic queue_push_s3;
  queued_t queue_data_s3;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker only
  logic queue_taken_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  logic fork_any_s3;
  logic [CTX_IDX_W-1:0] fork_index_s3;
  logic [CHAIN_CONTEXTS-1:0] fork_taken_s3;
  logic intake_from_fork_s3;
  logic intake_from_queue_s3;
  logic intake_bypass_s3;
  logic intake_direct_s3;
  logic intake_live_s3;
  cpf_start_t intake_start_s3;
  logic intake_forced_s3;
  logic intake_forced_slot_s3;
  logic [CPC_W-1:0] intake_root_cpc_s3;
  logic idle_any_s3;
  logic [CTX_IDX_W-1:0] idle_index_s3;

  logic [CHAIN_CONTEXTS-1:0] context_idle_s3;
  logic [CHAIN_CONTEXTS-1:0] context_request_s3;
  cpf_ct_lookup_t [CHAIN_CONTEXTS-1:0] context_lookup_s3;
  logic [CHAIN_CONTEXTS-1:0] context_load_s3;
  logic [CHAIN_CONTEXTS-1:0] context_port_s3;
  logic [CHAIN_CONTEXTS-1:0] context_fork_pending_s3;
  logic [CHAIN_CONTEXTS-1:0] context_fork_valid_s3;
  cpf_start_t [CHAIN_CONTEXTS-1:0] context_fork_s3;
  logic [CHAIN_CONTEXTS-1:0] context_fork_slot_s3;
  logic [CHAIN_CONTEXTS-1:0][CPC_W-1:0] context_fork_root_cpc_s3;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker and the unit testbench only
  logic [CHAIN_CONTEXTS-1:0] context_operation_s3;
  cpf_start_t [CHAIN_CONTEXTS-1:0] context_fork_new_s3;
  logic [CHAIN_CONTEXTS-1:0] context_fork_new_slot_s3;
  logic [CHAIN_CONTEXTS-1:0][CPC_W-1:0] context_fork_new_root_cpc_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHAIN_CONTEXTS-1:0] context_fork_drop_s3;
  logic [CHAIN_CONTEXTS-1:0][FLUSH_ENDS-1:0] context_flushed_s3;
  logic [CHAIN_CONTEXTS-1:0] context_table_miss_s3;
  logic [CHAIN_CONTEXTS-1:0][BUDGET_ENDS-1:0] context_budget_s3;
  logic [CHAIN_CONTEXTS-1:0] context_unconfident_s3;

  logic [REQUESTERS-1:0] request_s3;
  logic [REQUESTERS-1:0] grant_s3;
  logic [REQUESTERS-1:0] grant_port_s3;
  logic [REQ_IDX_W-1:0] pointer_q;
  logic [REQ_IDX_W-1:0] pointer_next_s3;
  logic [REQUESTERS-1:0] pointer_select_s3;
  logic [CT_LOOKUP_PORTS-1:0][REQUESTERS-1:0] port_select_s3;
  logic intake_held_s3;
  logic intake_request_s3;
  cpf_ct_lookup_t intake_lookup_s3;

  // configuration is applied downstream of the executor
  logic unused_cfg;
  assign unused_cfg = ^regs_all_cfg;

  // start handshake, void for a start of another context or privilege
  assign start_match_s3 = !ingest_all_control_s2.flush &&
      (extractor_executor_start_s2.ctx == ingest_all_control_s2.ctx) &&
      (extractor_executor_start_s2.priv == ingest_all_control_s2.priv);
  assign start_accept_s3 = extractor_executor_start_valid_s2 && queue_room_s3 && start_match_s3;
  assign executor_extractor_start_ready_s2 = queue_room_s3;

  // the queue only ever holds work of one context, so a mismatch at the head empties it
  assign queue_clear_s3 = queue_valid_s3 && (ingest_all_control_s2.flush ||
      (queue_ctx_q != ingest_all_control_s2.ctx) || (queue_priv_q != ingest_all_control_s2.priv));

  // intake to the lowest idle context
  always_comb begin
    idle_any_s3   = |context_idle_s3;
    idle_index_s3 = CTX_IDX_W'(cpf_lowest_index(PICK_W'(context_idle_s3)));
  end

  // waiting forks go first, lowest context first, then the queue head, then the arriving start
  always_comb begin
    fork_any_s3   = |context_fork_pending_s3;
    fork_index_s3 = CTX_IDX_W'(cpf_lowest_index(PICK_W'(context_fork_pending_s3)));
  end

  assign intake_from_fork_s3 = fork_any_s3 && context_fork_valid_s3[fork_index_s3];
  assign intake_from_queue_s3 = !fork_any_s3 && queue_valid_s3 && !queue_clear_s3;
  assign intake_bypass_s3 = !fork_any_s3 && !queue_valid_s3 && start_accept_s3;

  assign intake_live_s3 = intake_from_fork_s3 || intake_from_queue_s3 || intake_bypass_s3;

  always_comb begin
    if (fork_any_s3) begin
      intake_start_s3 = context_fork_s3[fork_index_s3];
      intake_forced_s3 = 1'b1;
      intake_forced_slot_s3 = context_fork_slot_s3[fork_index_s3];
      intake_root_cpc_s3 = context_fork_root_cpc_s3[fork_index_s3];
    end else if (queue_valid_s3) begin
      intake_start_s3 = queue_head_s3;
      intake_forced_s3 = 1'b0;
      intake_forced_slot_s3 = 1'b0;
      intake_root_cpc_s3 = queue_head_s3.cpc;
    end else begin
      intake_start_s3 = extractor_executor_start_s2;
      intake_forced_s3 = 1'b0;
      intake_forced_slot_s3 = 1'b0;
      intake_root_cpc_s3 = extractor_executor_start_s2.cpc;
    end
  end

  // direct start
  // a start that brings its slots skips the root read, and the intake port looks up the entry of
  // the chosen successor instead, with the lookup that the extractor registers beside the start
  assign intake_direct_s3 = !fork_any_s3 && !queue_valid_s3 &&
      extractor_executor_start_s2.slot_valid;

  always_comb begin
    if (fork_any_s3 || queue_valid_s3) begin
      intake_lookup_s3 = '0;
      intake_lookup_s3.by_index = 1'b1;
      intake_lookup_s3.index = intake_start_s3.index;
      intake_lookup_s3.key.cpc = intake_start_s3.cpc;
      intake_lookup_s3.key.pctag = intake_start_s3.pctag;
      intake_lookup_s3.key.ctx = intake_start_s3.ctx;
      intake_lookup_s3.key.priv = intake_start_s3.priv;
    end else begin
      intake_lookup_s3 = extractor_executor_start_lookup_s2;
    end
  end

  // round-robin over the two lookup ports
  // each grant uses constant masks picked by the pointer, to keep the port selects in front of
  // the table compare a few gates deep
  function automatic award_t award(input logic [REQUESTERS-1:0] request,
                                   input logic [REQUESTERS-1:0] pointer_select,
                                   input logic [REQ_IDX_W-1:0] pointer);
    award_t result;
    logic [REQUESTERS-1:0] ahead_one;
    logic [REQUESTERS-1:0] ahead_two;
    for (int index = 0; index < REQUESTERS; index++) begin
      ahead_one[index] = 1'b0;
      ahead_two[index] = 1'b0;
      for (int start = 0; start < REQUESTERS; start++) begin
        logic seen_one;
        logic seen_two;
        seen_one = 1'b0;
        seen_two = 1'b0;
        for (int other = 0; other < REQUESTERS; other++) begin
          // other is ahead when it comes earlier counting from the pointer
          if ((other - start + REQUESTERS) % REQUESTERS <
              (index - start + REQUESTERS) % REQUESTERS) begin
            seen_two = seen_two | (seen_one & request[other]);
            seen_one = seen_one | request[other];
          end
        end
        ahead_one[index] = ahead_one[index] | (pointer_select[start] & seen_one);
        ahead_two[index] = ahead_two[index] | (pointer_select[start] & seen_two);
      end
    end

    // the first requester takes port 0 and the second port 1
    for (int index = 0; index < REQUESTERS; index++) begin
      result.grant[index] = request[index] & ~ahead_two[index];
      result.grant_port[index] = result.grant[index] & ahead_one[index];
      result.port_select[0][index] = result.grant[index] & ~ahead_one[index];
      result.port_select[1][index] = result.grant[index] & ahead_one[index];
    end

    // the pointer moves past the last grant
    result.pointer_next = pointer;
    for (int index = 0; index < REQUESTERS; index++) begin
      if (result.grant[index] && (result.grant_port[index] || (result.port_select[1] == '0))) begin
        result.pointer_next = (index == REQUESTERS - 1) ? '0 : REQ_IDX_W'(index + 1);
      end
    end
    return result;
  endfunction

  always_comb begin
    pointer_select_s3 = '0;
    pointer_select_s3[pointer_q] = 1'b1;
  end

  // the intake asks for a port before the context check, to keep the broadcast compare off the
  // grant, so a dying start can hold a port for one cycle
  // both awards are worked out ahead of the arriving start's valid, which only picks one, to keep
  // the extractor crossing off the round-robin logic
  assign intake_held_s3 = fork_any_s3 || queue_valid_s3;
  assign intake_request_s3 = idle_any_s3 && (intake_held_s3 ||
      (extractor_executor_start_valid_s2 && queue_room_s3));
  assign award_with_s3 = award({1'b1, context_request_s3}, pointer_select_s3, pointer_q);
  assign award_without_s3 = award({1'b0, context_request_s3}, pointer_select_s3, pointer_q);
  assign award_s3 = intake_request_s3 ? award_with_s3 : award_without_s3;

  assign request_s3 = {intake_request_s3, context_request_s3};
  assign grant_s3 = award_s3.grant;
  assign grant_port_s3 = award_s3.grant_port;
  assign port_select_s3 = award_s3.port_select;
  assign pointer_next_s3 = award_s3.pointer_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (|request_s3) begin
      pointer_q <= pointer_next_s3;
    end
  end

  always_comb begin
    for (int port = 0; port < CT_LOOKUP_PORTS; port++) begin
      executor_table_lookup_valid_s3[port] = |port_select_s3[port];
      executor_table_lookup_s3[port] = intake_lookup_s3 &
          {$bits(cpf_ct_lookup_t) {port_select_s3[port][INTAKE]}};
      for (int index = 0; index < CHAIN_CONTEXTS; index++) begin
        executor_table_lookup_s3[port] = executor_table_lookup_s3[port] |
            (context_lookup_s3[index] & {$bits(cpf_ct_lookup_t) {port_select_s3[port][index]}});
      end
    end
  end

  assign queue_pop_s3 = intake_from_queue_s3 && grant_s3[INTAKE];

  always_comb begin
    fork_taken_s3 = '0;
    fork_taken_s3[fork_index_s3] = intake_from_fork_s3 && grant_s3[INTAKE];
  end

  // the queue takes the starts of the extractor only
  assign queue_push_s3 = start_accept_s3 && !(intake_bypass_s3 && grant_s3[INTAKE]);
  assign queue_data_s3 = enqueue(extractor_executor_start_s2);

  cpf_executor_start_queue #(
      .DATA_W(QUEUED_W),
      .PUSH_PORTS(1),
      .RESERVE(1)
  ) u_start_queue (
      .clk(clk),
      .rst_n(rst_n),
      .executor_queue_push_s3(queue_push_s3),
      .executor_queue_data_s3(queue_data_s3),
      .queue_executor_taken_s3(queue_taken_s3),
      .executor_queue_pop_s3(queue_pop_s3),
      .executor_queue_clear_s3(queue_clear_s3),
      .queue_executor_valid_s3(queue_valid_s3),
      .queue_executor_head_s3(queue_stored_s3),
      .queue_executor_count_s3(queue_count_s3),
      .queue_executor_room_s3(queue_room_s3)
  );

  // queue context and privilege, from the last push
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_ctx_q  <= '0;
      queue_priv_q <= '0;
    end else if (queue_push_s3) begin
      queue_ctx_q  <= extractor_executor_start_s2.ctx;
      queue_priv_q <= extractor_executor_start_s2.priv;
    end
  end

  always_comb begin
    queue_head_s3 = dequeue(queue_stored_s3);
    queue_head_s3.ctx = queue_ctx_q;
    queue_head_s3.priv = queue_priv_q;
  end

  // chain contexts
  for (genvar index = 0; index < CHAIN_CONTEXTS; index++) begin : g_context
    assign context_load_s3[index] = grant_s3[INTAKE] && intake_live_s3 &&
        (idle_index_s3 == CTX_IDX_W'(index));
    assign context_port_s3[index] = context_load_s3[index] ? grant_port_s3[INTAKE] :
        grant_port_s3[index];

    cpf_executor_context #(
        .FLUSH_ENDS (FLUSH_ENDS),
        .BUDGET_ENDS(BUDGET_ENDS)
    ) u_context (
        .clk(clk),
        .rst_n(rst_n),
        .ingest_all_control_s2(ingest_all_control_s2),
        .executor_context_load_s3(context_load_s3[index]),
        .executor_context_start_s3(intake_start_s3),
        .executor_context_forced_s3(intake_forced_s3),
        .executor_context_forced_slot_s3(intake_forced_slot_s3),
        .executor_context_root_cpc_s3(intake_root_cpc_s3),
        .executor_context_direct_s3(intake_direct_s3),
        .executor_context_arrival_s3(extractor_executor_start_s2),
        .context_executor_lookup_request_s3(context_request_s3[index]),
        .context_executor_lookup_s3(context_lookup_s3[index]),
        .executor_context_grant_s3(grant_s3[index]),
        .executor_context_result_s3(table_executor_result_s3[context_port_s3[index]]),
        .sp_context_confident_s3(sp_executor_confident_s3),
        .sp_context_owner_s3(sp_executor_owner_s3),
        .sp_context_prediction_s3(sp_executor_prediction_s3),
        .context_executor_fork_pending_s3(context_fork_pending_s3[index]),
        .context_executor_fork_valid_s3(context_fork_valid_s3[index]),
        .context_executor_fork_s3(context_fork_s3[index]),
        .context_executor_fork_slot_s3(context_fork_slot_s3[index]),
        .context_executor_fork_root_cpc_s3(context_fork_root_cpc_s3[index]),
        .executor_context_fork_taken_s3(fork_taken_s3[index]),
        .context_executor_fork_drop_s3(context_fork_drop_s3[index]),
        .context_executor_fork_new_s3(context_fork_new_s3[index]),
        .context_executor_fork_new_slot_s3(context_fork_new_slot_s3[index]),
        .context_executor_fork_new_root_cpc_s3(context_fork_new_root_cpc_s3[index]),
        .context_arbiter_valid_s8(executor_arbiter_valid_s8[index]),
        .context_arbiter_candidate_s8(executor_arbiter_candidate_s8[index]),
        .arbiter_context_ready_s8(arbiter_executor_ready_s8[index]),
        .context_executor_idle_s3(context_idle_s3[index]),
        .context_executor_operation_s3(context_operation_s3[index]),
        .context_executor_flushed_s3(context_flushed_s3[index]),
        .context_executor_table_miss_s3(context_table_miss_s3[index]),
        .context_executor_budget_s3(context_budget_s3[index]),
        .context_executor_unconfident_s3(context_unconfident_s3[index])
    );
  end

  // raw event flags, registered ahead of the adders
  typedef struct packed {
    logic [COUNT_W-1:0] cleared;
    logic [CHAIN_CONTEXTS-1:0] fork_drop;
    logic [CHAIN_CONTEXTS-1:0][FLUSH_ENDS-1:0] flushed;
    logic [CHAIN_CONTEXTS-1:0] table_miss;
    logic [CHAIN_CONTEXTS-1:0][BUDGET_ENDS-1:0] budget;
    logic [CHAIN_CONTEXTS-1:0] unconfident;
  } event_flags_t;

  event_flags_t event_flags_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_flags_q <= '0;
    end else begin
      event_flags_q.cleared <= queue_clear_s3 ? queue_count_s3 : '0;
      event_flags_q.fork_drop <= context_fork_drop_s3;
      event_flags_q.flushed <= context_flushed_s3;
      event_flags_q.table_miss <= context_table_miss_s3;
      event_flags_q.budget <= context_budget_s3;
      event_flags_q.unconfident <= context_unconfident_s3;
    end
  end

  // event counts, with overflow carried into later cycles
  logic [NUM_EVENTS-1:0][PENDING_W-1:0] event_new_s4;

  always_comb begin
    event_new_s4 = '0;
    event_new_s4[EV_FLUSHED] = PENDING_W'(event_flags_q.cleared);
    for (int index = 0; index < CHAIN_CONTEXTS; index++) begin
      event_new_s4[EV_START_FULL] += PENDING_W'(event_flags_q.fork_drop[index]);
      event_new_s4[EV_TABLE_MISS] += PENDING_W'(event_flags_q.table_miss[index]);
      event_new_s4[EV_SOURCE_UNCONFIDENT] += PENDING_W'(event_flags_q.unconfident[index]);
      for (int cause = 0; cause < FLUSH_ENDS; cause++) begin
        event_new_s4[EV_FLUSHED] += PENDING_W'(event_flags_q.flushed[index][cause]);
      end
      for (int cause = 0; cause < BUDGET_ENDS; cause++) begin
        event_new_s4[EV_BUDGET] += PENDING_W'(event_flags_q.budget[index][cause]);
      end
    end
  end

  // codes this unit reports
  localparam logic [NUM_EVENTS-1:0] EXECUTOR_EVENTS = (NUM_EVENTS'(1) << EV_FLUSHED) |
      (NUM_EVENTS'(1) << EV_START_FULL) |
      (NUM_EVENTS'(1) << EV_TABLE_MISS) |
      (NUM_EVENTS'(1) << EV_BUDGET) |
      (NUM_EVENTS'(1) << EV_SOURCE_UNCONFIDENT);

  cpf_event_carry #(
      .PENDING_W(PENDING_W),
      .USED(EXECUTOR_EVENTS)
  ) u_event_carry (
      .clk(clk),
      .rst_n(rst_n),
      .unit_carry_count(event_new_s4),
      .carry_regs_events(executor_regs_events)
  );

endmodule
