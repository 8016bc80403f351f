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
    input logic extractor_demand_go_s1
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
    .extractor_demand_go_s1(u_data_extractor.demand_go_s1)
);
