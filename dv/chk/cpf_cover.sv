module cpf_cover
  import cpf_pkg::*;
(
    input logic clk,
    input logic reset_all_rst_n,

    // ports
    input logic cpf_l1_req_valid_s12,
    input logic l1_cpf_req_ready_s12,
    input logic cpf_l1_req_cancel_s12,
    input logic l1_cpf_fill_valid_s0,
    input logic l1_cpf_fill_demand_s0,
    input logic [PLINE_W-1:0] l1_cpf_fill_pline_s0,
    input logic apb_cpf_psel_s0,
    input logic [APB_ADDR_W-1:0] apb_cpf_paddr_s0,

    // internal
    input logic ingest_all_flush_s2,
    input logic ingest_all_trap_s2,
    input logic ingest_all_context_switch_s2,
    input logic ingest_all_priv_change_s2,
    input logic regs_queue_hold_req,
    input logic queue_regs_hold_ack,
    input logic queue_table_verdict_valid_s12,
    input cpf_verdict_e queue_table_verdict_kind_s12,
    input logic [EVENT_INC_W-1:0] queue_regs_full_event,
    input logic [EVENT_INC_W-1:0] tracker_regs_full_event,
    input logic [EVENT_INC_W-1:0] arbiter_regs_demoted_event,
    input logic [EVENT_INC_W-1:0] executor_regs_budget_event,
    input logic queue_response_duplicate_s11,
    input logic [QUEUE_ENTRIES-1:0] queue_response_line_match_s11,
    input logic [TRACKER_ENTRIES-1:0] tracker_entry_expired,
    input logic extractor_demand_go_s1,
    input logic [CHAIN_CONTEXTS-1:0][1:0] executor_context_state,
    input logic [$clog2(START_QUEUE_ENTRIES+1)-1:0] executor_queue_count_s3,
    input logic [CHAIN_CONTEXTS-1:0] executor_arbiter_valid_s8,
    input cpf_candidate_t [CHAIN_CONTEXTS-1:0] executor_arbiter_candidate_s8,
    input logic stride_arbiter_valid_s8,
    input logic stream_arbiter_valid_s8,
    input logic spatial_arbiter_valid_s8,
    input logic arbiter_queue_valid_s9,
    input cpf_candidate_t arbiter_queue_candidate_s9,
    input cpf_events_t arbiter_regs_events,
    input cpf_events_t queue_regs_events
);

  localparam logic [APB_ADDR_W-1:0] WINDOW_OFFSET_FIRST = 12'h040;
  localparam logic [APB_ADDR_W-1:0] WINDOW_OFFSET_END = 12'h080;

  typedef enum logic [1:0] {
    KILL_NONE,
    KILL_FLUSH,
    KILL_CONTEXT,
    KILL_PRIV
  } kill_cause_e;

  logic request_stalled;
  logic request_cancelled;
  logic window_write_held;
  logic demand_beat_s0;
  logic later_target_s0;

  assign request_stalled = cpf_l1_req_valid_s12 && !l1_cpf_req_ready_s12;
  assign request_cancelled = cpf_l1_req_valid_s12 && l1_cpf_req_ready_s12 && cpf_l1_req_cancel_s12;
  assign window_write_held = regs_queue_hold_req && !queue_regs_hold_ack &&
      (apb_cpf_paddr_s0 >= WINDOW_OFFSET_FIRST) && (apb_cpf_paddr_s0 < WINDOW_OFFSET_END);

  // The cancel can rise in the cycle of the event itself, so the cause is
  // taken from that cycle first and from the last earlier event otherwise.
  kill_cause_e last_event_q;
  kill_cause_e event_now;
  kill_cause_e cancel_cause_q;
  logic cancel_q;

  always_comb begin
    if (ingest_all_flush_s2 || ingest_all_trap_s2) begin
      event_now = KILL_FLUSH;
    end else if (ingest_all_context_switch_s2) begin
      event_now = KILL_CONTEXT;
    end else if (ingest_all_priv_change_s2) begin
      event_now = KILL_PRIV;
    end else begin
      event_now = last_event_q;
    end
  end

  always_ff @(posedge clk or negedge reset_all_rst_n) begin
    if (!reset_all_rst_n) begin
      last_event_q <= KILL_NONE;
    end else begin
      last_event_q <= event_now;
    end
  end

  always_ff @(posedge clk or negedge reset_all_rst_n) begin
    if (!reset_all_rst_n) begin
      cancel_q <= 1'b0;
      cancel_cause_q <= KILL_NONE;
    end else begin
      cancel_q <= cpf_l1_req_valid_s12 && cpf_l1_req_cancel_s12;
      if (cpf_l1_req_valid_s12 && cpf_l1_req_cancel_s12 && !cancel_q) begin
        cancel_cause_q <= event_now;
      end
    end
  end

  // a demand beat for the line of the previous demand beat is a later MSHR target
  logic previous_valid_q;
  logic [PLINE_W-1:0] previous_pline_q;
  logic later_target_s1;

  assign demand_beat_s0 = l1_cpf_fill_valid_s0 && l1_cpf_fill_demand_s0;
  assign later_target_s0 = demand_beat_s0 && previous_valid_q &&
      (l1_cpf_fill_pline_s0 == previous_pline_q);

  always_ff @(posedge clk or negedge reset_all_rst_n) begin
    if (!reset_all_rst_n) begin
      previous_valid_q <= 1'b0;
      later_target_s1  <= 1'b0;
    end else begin
      later_target_s1 <= later_target_s0;
      if (demand_beat_s0) begin
        previous_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (demand_beat_s0) begin
      previous_pline_q <= l1_cpf_fill_pline_s0;
    end
  end

  // registers and request port
  cover_window_write_held :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n)
                  window_write_held && request_stalled);

  cover_cancel_after_flush :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n)
                  request_cancelled && cancel_cause_q == KILL_FLUSH);

  cover_cancel_after_context_switch :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n)
                  request_cancelled && cancel_cause_q == KILL_CONTEXT);

  cover_cancel_after_priv_change :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n)
                  request_cancelled && cancel_cause_q == KILL_PRIV);

  cover_apb_at_reset_release :
  cover property (@(posedge clk) $rose(reset_all_rst_n) && apb_cpf_psel_s0);

  // queue and tracker
  cover_queue_full_ready_low :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n)
                  (queue_regs_full_event != '0) && request_stalled);

  cover_physical_duplicate :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n)
                  queue_response_duplicate_s11 && (|queue_response_line_match_s11));

  cover_probation_restore :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n)
                  queue_table_verdict_valid_s12 &&
                  (queue_table_verdict_kind_s12 == VERDICT_RESTORE));

  cover_tracker_full :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) tracker_regs_full_event != '0);

  cover_tracker_aged_out :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) |tracker_entry_expired);

  // arbiter, executor and extractor
  cover_hop_demoted :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) arbiter_regs_demoted_event != '0);

  cover_chain_budget_end :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) executor_regs_budget_event != '0);

  cover_later_target_trigger :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n)
                  later_target_s1 && extractor_demand_go_s1);

  // event kind by chain state
  localparam logic [1:0] CONTEXT_EXEC1 = 2'd1;
  localparam logic [1:0] CONTEXT_EXEC2 = 2'd2;

  logic chain_exec1;
  logic chain_exec2;
  logic chain_queued;
  logic chain_idle;
  logic event_flush;
  logic event_trap;
  logic event_switch;
  logic event_priv;

  always_comb begin
    chain_exec1 = 1'b0;
    chain_exec2 = 1'b0;
    for (int i = 0; i < CHAIN_CONTEXTS; i++) begin
      chain_exec1 |= executor_context_state[i] == CONTEXT_EXEC1;
      chain_exec2 |= executor_context_state[i] == CONTEXT_EXEC2;
    end
  end

  assign chain_queued = executor_queue_count_s3 != '0;
  assign chain_idle = !chain_exec1 && !chain_exec2 && !chain_queued;
  assign event_flush = ingest_all_flush_s2;
  assign event_trap = ingest_all_trap_s2;
  assign event_switch = ingest_all_context_switch_s2;
  assign event_priv = ingest_all_priv_change_s2;

  cover_flush_chain_idle :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_flush && chain_idle);
  cover_flush_chain_queued :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_flush && chain_queued);
  cover_flush_chain_exec1 :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_flush && chain_exec1);
  cover_flush_chain_exec2 :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_flush && chain_exec2);
  cover_trap_chain_idle :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_trap && chain_idle);
  cover_trap_chain_queued :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_trap && chain_queued);
  cover_trap_chain_exec1 :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_trap && chain_exec1);
  cover_trap_chain_exec2 :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_trap && chain_exec2);
  cover_switch_chain_idle :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_switch && chain_idle);
  cover_switch_chain_queued :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_switch && chain_queued);
  cover_switch_chain_exec1 :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_switch && chain_exec1);
  cover_switch_chain_exec2 :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_switch && chain_exec2);
  cover_priv_chain_idle :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_priv && chain_idle);
  cover_priv_chain_queued :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_priv && chain_queued);
  cover_priv_chain_exec1 :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_priv && chain_exec1);
  cover_priv_chain_exec2 :
  cover property (@(posedge clk) disable iff (!reset_all_rst_n) event_priv && chain_exec2);

  // drop reason by requester
  localparam int unsigned DROP_WINDOW = 4;

  // The counters carry no requester, and a unit reports a drop up to three cycles after
  // its cause. A drop is therefore put on a requester only when every candidate offered to
  // the arbiter or inserted in the queue in the last four cycles came from it. Only the
  // reasons decided at the offer or at insertion are crossed.
  logic [NUM_REQUESTERS-1:0] offered_now;
  logic [DROP_WINDOW-1:0][NUM_REQUESTERS-1:0] offered_q;
  logic [NUM_REQUESTERS-1:0] offered_recent;

  always_comb begin
    offered_now = '0;
    for (int i = 0; i < CHAIN_CONTEXTS; i++) begin
      if (executor_arbiter_valid_s8[i]) begin
        offered_now[cpf_candidate_requester(ENGINE_CORR, executor_arbiter_candidate_s8[i].trigger)] = 1'b1;
      end
    end
    if (stride_arbiter_valid_s8) offered_now[REQ_STRIDE] = 1'b1;
    if (stream_arbiter_valid_s8) offered_now[REQ_STREAM] = 1'b1;
    if (spatial_arbiter_valid_s8) offered_now[REQ_SPATIAL] = 1'b1;
    if (arbiter_queue_valid_s9) begin
      offered_now[cpf_candidate_requester(arbiter_queue_candidate_s9.engine,
                                          arbiter_queue_candidate_s9.trigger)] = 1'b1;
    end
    offered_recent = offered_now;
    for (int i = 0; i < DROP_WINDOW; i++) offered_recent |= offered_q[i];
  end

  always_ff @(posedge clk or negedge reset_all_rst_n) begin
    if (!reset_all_rst_n) begin
      offered_q <= '0;
    end else begin
      offered_q <= {offered_q[DROP_WINDOW-2:0], offered_now};
    end
  end

  function automatic logic dropped_by(input cpf_event_e code, input cpf_requester_e requester,
                                      input logic arbiter_only);
    logic counted;
    counted = (arbiter_regs_events[code] != '0) ||
        (!arbiter_only && (queue_regs_events[code] != '0));
    return counted && (offered_recent == NUM_REQUESTERS'(1 << requester));
  endfunction

`define CPF_DROP_COVER(name, code, requester, arbiter_only) \
  name : cover property (@(posedge clk) disable iff (!reset_all_rst_n) \
                         dropped_by(code, requester, arbiter_only));

  `CPF_DROP_COVER(cover_throttled_corr_demand, EV_THROTTLED, REQ_CORR_DEMAND, 1'b1)
  `CPF_DROP_COVER(cover_throttled_corr_friendly, EV_THROTTLED, REQ_CORR_FRIENDLY, 1'b1)
  `CPF_DROP_COVER(cover_throttled_corr_hop, EV_THROTTLED, REQ_CORR_HOP, 1'b1)
  `CPF_DROP_COVER(cover_throttled_stride, EV_THROTTLED, REQ_STRIDE, 1'b1)
  `CPF_DROP_COVER(cover_throttled_stream, EV_THROTTLED, REQ_STREAM, 1'b1)
  `CPF_DROP_COVER(cover_throttled_spatial, EV_THROTTLED, REQ_SPATIAL, 1'b1)
  `CPF_DROP_COVER(cover_disabled_corr_demand, EV_DISABLED, REQ_CORR_DEMAND, 1'b1)
  `CPF_DROP_COVER(cover_disabled_corr_friendly, EV_DISABLED, REQ_CORR_FRIENDLY, 1'b1)
  `CPF_DROP_COVER(cover_disabled_corr_hop, EV_DISABLED, REQ_CORR_HOP, 1'b1)
  `CPF_DROP_COVER(cover_disabled_stride, EV_DISABLED, REQ_STRIDE, 1'b1)
  `CPF_DROP_COVER(cover_disabled_stream, EV_DISABLED, REQ_STREAM, 1'b1)
  `CPF_DROP_COVER(cover_disabled_spatial, EV_DISABLED, REQ_SPATIAL, 1'b1)
  `CPF_DROP_COVER(cover_noncanonical_corr_demand, EV_NONCANONICAL, REQ_CORR_DEMAND, 1'b0)
  `CPF_DROP_COVER(cover_noncanonical_corr_friendly, EV_NONCANONICAL, REQ_CORR_FRIENDLY, 1'b0)
  `CPF_DROP_COVER(cover_noncanonical_corr_hop, EV_NONCANONICAL, REQ_CORR_HOP, 1'b0)
  `CPF_DROP_COVER(cover_first_page_corr_demand, EV_FIRST_PAGE, REQ_CORR_DEMAND, 1'b0)
  `CPF_DROP_COVER(cover_first_page_corr_friendly, EV_FIRST_PAGE, REQ_CORR_FRIENDLY, 1'b0)
  `CPF_DROP_COVER(cover_first_page_corr_hop, EV_FIRST_PAGE, REQ_CORR_HOP, 1'b0)
  `CPF_DROP_COVER(cover_context_corr_demand, EV_CONTEXT, REQ_CORR_DEMAND, 1'b0)
  `CPF_DROP_COVER(cover_context_corr_friendly, EV_CONTEXT, REQ_CORR_FRIENDLY, 1'b0)
  `CPF_DROP_COVER(cover_context_corr_hop, EV_CONTEXT, REQ_CORR_HOP, 1'b0)
  `CPF_DROP_COVER(cover_context_stride, EV_CONTEXT, REQ_STRIDE, 1'b0)
  `CPF_DROP_COVER(cover_context_stream, EV_CONTEXT, REQ_STREAM, 1'b0)
  `CPF_DROP_COVER(cover_context_spatial, EV_CONTEXT, REQ_SPATIAL, 1'b0)
  `CPF_DROP_COVER(cover_queue_full_corr_demand, EV_QUEUE_FULL, REQ_CORR_DEMAND, 1'b0)
  `CPF_DROP_COVER(cover_queue_full_corr_friendly, EV_QUEUE_FULL, REQ_CORR_FRIENDLY, 1'b0)
  `CPF_DROP_COVER(cover_queue_full_corr_hop, EV_QUEUE_FULL, REQ_CORR_HOP, 1'b0)
  `CPF_DROP_COVER(cover_queue_full_stride, EV_QUEUE_FULL, REQ_STRIDE, 1'b0)
  `CPF_DROP_COVER(cover_queue_full_stream, EV_QUEUE_FULL, REQ_STREAM, 1'b0)
  `CPF_DROP_COVER(cover_queue_full_spatial, EV_QUEUE_FULL, REQ_SPATIAL, 1'b0)
  // stream and spatial candidates never leave their trigger's page
  `CPF_DROP_COVER(cover_page_cross_stride, EV_PAGE_CROSS, REQ_STRIDE, 1'b0)

`undef CPF_DROP_COVER

endmodule

bind cpf_top cpf_cover u_cpf_cover (
    .clk(clk),
    .reset_all_rst_n(reset_all_rst_n),
    .cpf_l1_req_valid_s12(cpf_l1_req_valid_s12),
    .l1_cpf_req_ready_s12(l1_cpf_req_ready_s12),
    .cpf_l1_req_cancel_s12(cpf_l1_req_cancel_s12),
    .l1_cpf_fill_valid_s0(l1_cpf_fill_valid_s0),
    .l1_cpf_fill_demand_s0(l1_cpf_fill_s0.demand),
    .l1_cpf_fill_pline_s0(l1_cpf_fill_s0.pline),
    .apb_cpf_psel_s0(apb_cpf_psel_s0),
    .apb_cpf_paddr_s0(apb_cpf_paddr_s0),
    .ingest_all_flush_s2(ingest_all_control_s2.flush),
    .ingest_all_trap_s2(ingest_all_control_s2.trap),
    .ingest_all_context_switch_s2(ingest_all_control_s2.context_switch),
    .ingest_all_priv_change_s2(ingest_all_control_s2.priv_change),
    .regs_queue_hold_req(regs_queue_hold_req),
    .queue_regs_hold_ack(queue_regs_hold_ack),
    .queue_table_verdict_valid_s12(queue_table_verdict_valid_s12),
    .queue_table_verdict_kind_s12(queue_table_verdict_s12.kind),
    .queue_regs_full_event(queue_regs_events[cpf_pkg::EV_QUEUE_FULL]),
    .tracker_regs_full_event(tracker_regs_events[cpf_pkg::EV_TRACKER_FULL]),
    .arbiter_regs_demoted_event(arbiter_regs_events[cpf_pkg::EV_HOP_DEMOTED]),
    .executor_regs_budget_event(executor_regs_events[cpf_pkg::EV_BUDGET]),
    .queue_response_duplicate_s11(u_prefetch_queue.u_response.response_duplicate),
    .queue_response_line_match_s11(u_prefetch_queue.u_response.response_line_match),
    .tracker_entry_expired(u_pf_tracker.entry_expired),
    .extractor_demand_go_s1(u_data_extractor.demand_go_s1),
    .executor_context_state({
      u_chain_executor.g_context[3].u_context.state_q,
      u_chain_executor.g_context[2].u_context.state_q,
      u_chain_executor.g_context[1].u_context.state_q,
      u_chain_executor.g_context[0].u_context.state_q
    }),
    .executor_queue_count_s3(u_chain_executor.queue_count_s3),
    .executor_arbiter_valid_s8(executor_arbiter_valid_s8),
    .executor_arbiter_candidate_s8(executor_arbiter_candidate_s8),
    .stride_arbiter_valid_s8(stride_arbiter_valid_s8),
    .stream_arbiter_valid_s8(stream_arbiter_valid_s8),
    .spatial_arbiter_valid_s8(spatial_arbiter_valid_s8),
    .arbiter_queue_valid_s9(arbiter_queue_valid_s9),
    .arbiter_queue_candidate_s9(arbiter_queue_candidate_s9),
    .arbiter_regs_events(arbiter_regs_events),
    .queue_regs_events(queue_regs_events)
);
