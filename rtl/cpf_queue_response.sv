module cpf_queue_response
  import cpf_pkg::*;
#(
    parameter int unsigned ENTRIES = QUEUE_ENTRIES
) (
    // the shared configuration and the entries are read only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input cpf_cfg_t regs_all_cfg,
    input cpf_queue_entry_t [ENTRIES-1:0] queue_response_entries,
    input cpf_queue_entry_t queue_response_entry_s11,
    input cpf_track_t queue_tracker_alloc_s12,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ENTRIES-1:0] queue_response_ready,
    input logic queue_response_live_s11,
    input logic queue_response_killed_s11,
    input logic dtlb_queue_rsp_valid_s11,
    input cpf_tlb_rsp_t dtlb_queue_rsp_s11,
    input logic queue_tracker_alloc_valid_s12,
    input logic [TRACKER_ENTRIES-1:0] tracker_queue_valid_s11,
    input logic [TRACKER_ENTRIES-1:0][PLINE_W-1:0] tracker_queue_pline_s11,
    output logic [PLINE_W-1:0] response_queue_pline_s11,
    output logic response_queue_active_s11,
    output logic response_queue_hit_s11,
    output logic response_queue_fault_s11,
    output logic response_queue_window_s11,
    output logic response_queue_probation_s11,
    output logic response_queue_track_s11,
    output logic response_queue_ready_s11,
    output cpf_event_e response_queue_event_s11
);

  localparam int unsigned PAGE_LINE_W = PAGE_OFF_W - LINE_OFF_W;

  // views of the entries, each read only in part
  /* verilator lint_off UNUSEDSIGNAL */
  cpf_queue_entry_t [ENTRIES-1:0] entry_q;
  cpf_queue_entry_t response_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic response_live;
  logic response_killed;

  assign entry_q = queue_response_entries;
  assign response_entry = queue_response_entry_s11;
  assign response_live = queue_response_live_s11;
  assign response_killed = queue_response_killed_s11;

  // checks of the entry the dtlb answers for
  logic [PLINE_W-1:0] response_pline;
  logic response_active;
  logic response_enabled;
  logic response_inside;
  logic response_hit;
  logic response_miss;
  logic response_fault;
  logic response_disabled;
  logic response_window;
  logic response_probation;
  logic response_track;
  logic response_duplicate;
  logic response_ready;
  logic [ENTRIES-1:0] response_line_match;
  logic alloc_line_match;
  logic [TRACKER_ENTRIES-1:0] tracker_line_match;
  cpf_event_e response_event;

  assign response_pline  = {dtlb_queue_rsp_s11.ppn, response_entry.line[PAGE_LINE_W-1:0]};
  assign response_active = dtlb_queue_rsp_valid_s11 && response_live && !response_killed;

  cpf_queue_window_check u_response_window (
      .regs_all_cfg(regs_all_cfg),
      .queue_window_ppn(dtlb_queue_rsp_s11.ppn),
      .queue_window_engine(cpf_requester_engine(response_entry.requester)),
      .window_queue_enabled(response_enabled),
      .window_queue_inside(response_inside)
  );

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      response_line_match[i] = queue_response_ready[i] && !entry_q[i].track_only &&
          (entry_q[i].line == response_pline);
    end
    alloc_line_match = queue_tracker_alloc_valid_s12 &&
        (queue_tracker_alloc_s12.pline == response_pline);
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      tracker_line_match[i] = tracker_queue_valid_s11[i] &&
          (tracker_queue_pline_s11[i] == response_pline);
    end

    response_hit = response_active && (dtlb_queue_rsp_s11.status == TLB_HIT);
    response_miss = response_active && (dtlb_queue_rsp_s11.status == TLB_MISS);
    response_fault = response_active && !response_hit && !response_miss;
    response_disabled = response_hit && !response_enabled;
    response_window = response_hit && response_enabled && !response_inside;
    response_probation = response_hit && response_enabled && response_inside &&
        response_entry.probation;
    response_track = response_hit && response_enabled && response_inside &&
        !response_entry.probation && response_entry.track_only;
    response_duplicate = response_hit && response_enabled && response_inside &&
        !response_entry.probation && !response_entry.track_only &&
        ((|response_line_match) || alloc_line_match || (|tracker_line_match));
    response_ready = response_hit && response_enabled && response_inside &&
        !response_entry.probation && !response_entry.track_only && !response_duplicate;

    if (response_miss) begin
      response_event = EV_TLB_MISS;
    end else if (response_fault) begin
      response_event = EV_TLB_FAULT;
    end else if (response_disabled) begin
      response_event = EV_DISABLED;
    end else if (response_window) begin
      response_event = EV_WINDOW;
    end else if (response_probation) begin
      response_event = EV_PROBATION;
    end else begin
      response_event = EV_DUP_QUEUE;
    end
  end

  assign response_queue_pline_s11 = response_pline;
  assign response_queue_active_s11 = response_active;
  assign response_queue_hit_s11 = response_hit;
  assign response_queue_fault_s11 = response_fault;
  assign response_queue_window_s11 = response_window;
  assign response_queue_probation_s11 = response_probation;
  assign response_queue_track_s11 = response_track;
  assign response_queue_ready_s11 = response_ready;
  assign response_queue_event_s11 = response_event;

endmodule
