module cpf_prefetch_queue
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,
    // the shared configuration and control structs are read only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input cpf_cfg_t regs_all_cfg,
    input cpf_control_t ingest_queue_control_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic arbiter_queue_valid_s9,
    input cpf_candidate_t arbiter_queue_candidate_s9,
    input logic [DEMAND_LANES-1:0] l1_queue_demand_valid_s0,
    input cpf_demand_t [DEMAND_LANES-1:0] l1_queue_demand_s0,
    output logic queue_dtlb_req_valid_s10,
    input logic dtlb_queue_req_ready_s10,
    output cpf_tlb_req_t queue_dtlb_req_s10,
    input logic dtlb_queue_rsp_valid_s11,
    input cpf_tlb_rsp_t dtlb_queue_rsp_s11,
    output logic queue_l1_req_valid_s12,
    input logic l1_queue_req_ready_s12,
    output cpf_request_t queue_l1_req_s12,
    output logic queue_l1_req_cancel_s12,
    input logic [TRACKER_ENTRIES-1:0] tracker_queue_valid_s11,
    input logic [TRACKER_ENTRIES-1:0][PLINE_W-1:0] tracker_queue_pline_s11,
    output logic queue_tracker_alloc_valid_s12,
    output cpf_track_t queue_tracker_alloc_s12,
    // allocations are posted and the tracker counts its own refusals
    /* verilator lint_off UNUSEDSIGNAL */
    input logic tracker_queue_alloc_ready_s12,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic queue_table_verdict_valid_s12,
    output cpf_verdict_t queue_table_verdict_s12,
    output logic queue_table_late_valid_s12,
    output cpf_late_verdict_t queue_table_late_s12,
    output logic queue_table_friendly_valid_s10,
    output cpf_friendly_key_t queue_table_friendly_key_s10,
    input cpf_ct_friendly_result_t table_queue_friendly_result_s10,
    output logic queue_extractor_friendly_valid_s10,
    output cpf_friendly_key_t queue_extractor_friendly_key_s10,
    input logic [WORDS_PER_LINE-1:0] extractor_queue_friendly_word_mask_s10,
    output logic queue_arbiter_issued_valid_s12,
    output cpf_requester_e queue_arbiter_issued_requester_s12,
    output logic [LOAD_ID_W-1:0] queue_stride_issued_load_id_s12,
    input logic regs_queue_hold_req,
    output logic queue_regs_hold_ack,
    input logic regs_queue_cfg_changed,
    output cpf_events_t queue_regs_events
);

  localparam int unsigned ENTRY_IDX_W = $clog2(QUEUE_ENTRIES);
  localparam int unsigned LINE_TAG_W = SV48_VA_W - LINE_OFF_W;
  localparam int unsigned PAGE_LINE_W = PAGE_OFF_W - LINE_OFF_W;
  localparam int unsigned PROBE_SLOTS = 4;
  localparam int unsigned SELECTS = 4;
  localparam int unsigned SELECT_PROBE = 0;
  localparam int unsigned SELECT_PRESENT = 1;
  localparam int unsigned SELECT_TRACK = 2;
  localparam int unsigned SELECT_RECHECK = 3;

  typedef enum logic [1:0] {
    ENTRY_FREE    = 2'd0,
    ENTRY_PENDING = 2'd1,
    ENTRY_PROBING = 2'd2,
    ENTRY_READY   = 2'd3
  } entry_state_e;

  function automatic logic [ENTRY_IDX_W-1:0] onehot_index(input logic [QUEUE_ENTRIES-1:0] onehot);
    logic [ENTRY_IDX_W-1:0] index;
    index = '0;
    for (int i = 0; i < QUEUE_ENTRIES; i++) begin
      index = index | (onehot[i] ? ENTRY_IDX_W'(i) : '0);
    end
    return index;
  endfunction

  entry_state_e [QUEUE_ENTRIES-1:0] state_q;
  logic [QUEUE_ENTRIES-1:0] presented_q;
  logic [QUEUE_ENTRIES-1:0] recheck_q;
  cpf_queue_entry_t [QUEUE_ENTRIES-1:0] entry_q;

  // views of shared structs and entries, each read only in part
  /* verilator lint_off UNUSEDSIGNAL */
  cpf_control_t control;
  cpf_candidate_t candidate;
  cpf_queue_entry_t response_entry;
  cpf_queue_entry_t issue_entry;
  cpf_queue_entry_t check_entry;
  cpf_queue_entry_t drop_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // own copy of the control broadcast
  // The request cancel is decoded from the word, so the copy takes the reset of the output flops.
  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      control <= CONTROL_RESET;
    end else begin
      control <= ingest_queue_control_s1;
    end
  end

  // context and flush kill
  // Every live entry carries the context and privilege of the cycle before, because insertion
  // checks the candidate against the broadcast and a change kills the rest. One compare with the
  // registered broadcast therefore kills every live entry at once, off the per-entry tags.
  logic [CTX_W-1:0] control_ctx_q;
  logic [PRIV_W-1:0] control_priv_q;
  logic context_kill;
  logic [QUEUE_ENTRIES-1:0] entry_live;
  logic [QUEUE_ENTRIES-1:0] entry_killed;
  logic [QUEUE_ENTRIES-1:0] entry_ready;
  logic [QUEUE_ENTRIES-1:0] entry_hop;

  always_comb begin
    for (int i = 0; i < QUEUE_ENTRIES; i++) begin
      entry_live[i] = state_q[i] != ENTRY_FREE;
      entry_ready[i] = state_q[i] == ENTRY_READY;
      entry_hop[i] = entry_q[i].trigger_valid && (entry_q[i].trigger.kind == TRACK_HOP);
      entry_killed[i] = entry_live[i] && context_kill;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_ctx_q  <= '0;
      control_priv_q <= '0;
    end else begin
      control_ctx_q  <= control.ctx;
      control_priv_q <= control.priv;
    end
  end

  assign context_kill = control.flush || (control.ctx != control_ctx_q) ||
      (control.priv != control_priv_q) ||
      (control.invalidate && (control.invalidate_ctx == control_ctx_q));

  // entries whose line the core has demanded
  logic [DEMAND_LANES-1:0] filter_demanded_valid_s1;
  logic [DEMAND_LANES-1:0][VLINE_W-1:0] filter_demanded_vline_s1;
  logic [QUEUE_ENTRIES-1:0] demanded_watched;
  logic [QUEUE_ENTRIES-1:0][FILTER_HASH_W-1:0] demanded_hash;
  logic [QUEUE_ENTRIES-1:0] demanded;
  logic demand_drop_valid;
  logic [QUEUE_ENTRIES-1:0] demand_drop_onehot;
  logic [QUEUE_ENTRIES-1:0] demand_pick_onehot;

  always_comb begin
    for (int i = 0; i < QUEUE_ENTRIES; i++) begin
      demanded_watched[i] = entry_live[i] && !entry_q[i].probation && !entry_q[i].track_only &&
          !entry_hop[i] && (cpf_requester_engine(entry_q[i].requester) == ENGINE_CORR);
      demanded_hash[i] = entry_q[i].hash;
    end
  end

  // insertion checks
  logic [QUEUE_ENTRIES-1:0] free_onehot;
  logic insert_new;
  logic insert_allocate;
  logic [QUEUE_ENTRIES-1:0] allocate_onehot;
  cpf_queue_entry_t insert_entry;
  logic [QUEUE_ENTRIES-1:0] attach_onehot;
  logic insert_flushed;
  logic insert_decrement;
  cpf_event_e insert_event;

  assign candidate = arbiter_queue_candidate_s9;

  cpf_queue_insert #(
      .ENTRIES(QUEUE_ENTRIES)
  ) u_insert (
      .regs_all_cfg(regs_all_cfg),
      .ingest_all_control_s2(control),
      .queue_insert_entry(entry_q),
      .queue_insert_ctx(control_ctx_q),
      .queue_insert_live(entry_live),
      .queue_insert_ready(entry_ready),
      .queue_insert_hop(entry_hop),
      .arbiter_queue_valid_s9(arbiter_queue_valid_s9),
      .arbiter_queue_candidate_s9(arbiter_queue_candidate_s9),
      .insert_queue_free_onehot_s9(free_onehot),
      .insert_queue_new_s9(insert_new),
      .insert_queue_allocate_s9(insert_allocate),
      .insert_queue_allocate_onehot_s9(allocate_onehot),
      .insert_queue_entry_s9(insert_entry),
      .insert_queue_attach_onehot_s9(attach_onehot),
      .insert_queue_flushed_s9(insert_flushed),
      .insert_queue_decrement_s9(insert_decrement),
      .insert_queue_event_s9(insert_event)
  );

  // entry selection by age
  // The masks leave out the kill, which is applied to each selection's fire instead, so the age
  // choice runs from the flops. A kill takes every live entry, so no choice is lost.
  logic [SELECTS-1:0][QUEUE_ENTRIES-1:0] select_mask;
  logic [SELECTS-1:0] select_any;
  logic [SELECTS-1:0][QUEUE_ENTRIES-1:0] select_onehot;

  always_comb begin
    for (int i = 0; i < QUEUE_ENTRIES; i++) begin
      select_mask[SELECT_PROBE][i] = (state_q[i] == ENTRY_PENDING);
      select_mask[SELECT_PRESENT][i] = entry_ready[i] && !entry_q[i].track_only &&
          !recheck_q[i] && !presented_q[i] && !demanded[i];
      select_mask[SELECT_TRACK][i] = entry_ready[i] && entry_q[i].track_only;
      select_mask[SELECT_RECHECK][i] = entry_ready[i] && recheck_q[i] && !demanded[i];
    end
    for (int select = 0; select < SELECTS; select++) begin
      select_any[select] = (|select_mask[select]) && !context_kill;
    end
  end

  cpf_queue_age #(
      .ENTRIES(QUEUE_ENTRIES),
      .SELECTS(SELECTS)
  ) u_age (
      .clk(clk),
      .rst_n(rst_n),
      .queue_age_alloc_valid(insert_allocate),
      .queue_age_alloc_onehot(free_onehot),
      .queue_age_request_mask(select_mask),
      .age_queue_oldest_onehot(select_onehot)
  );

  // dtlb probe
  logic probe_room;
  logic probe_pending;
  logic probe_load_entry;
  logic probe_load_bypass;
  logic [ENTRY_IDX_W-1:0] probe_select_index;
  logic [ENTRY_IDX_W-1:0] allocate_index;
  logic [ENTRY_IDX_W-1:0] probe_index;
  cpf_tlb_req_t probe_req;
  logic [ENTRY_IDX_W-1:0] response_index;
  logic response_live;

  assign probe_pending = select_any[SELECT_PROBE];
  assign probe_load_entry = probe_room && probe_pending;
  assign probe_load_bypass = probe_room && !probe_pending && insert_allocate;
  assign probe_select_index = onehot_index(select_onehot[SELECT_PROBE]);
  assign allocate_index = onehot_index(free_onehot);
  assign probe_index = probe_pending ? probe_select_index : allocate_index;

  logic [PAGE_LINE_W-1:0] probe_line;

  always_comb begin
    probe_req.asid = control.asid;
    if (probe_pending) begin
      probe_req.vpn = entry_q[probe_select_index].line[LINE_TAG_W-1:PAGE_LINE_W];
      probe_req.priv = control_priv_q;
      probe_line = entry_q[probe_select_index].line[PAGE_LINE_W-1:0];
    end else begin
      probe_req.vpn = candidate.addr[SV48_VA_W-1:PAGE_OFF_W];
      probe_req.priv = candidate.priv;
      probe_line = candidate.addr[PAGE_OFF_W-1:LINE_OFF_W];
    end
  end

  logic probe_check;
  logic [ENTRY_IDX_W-1:0] check_index;
  logic [PAGE_LINE_W-1:0] check_line;
  logic [QUEUE_ENTRIES-1:0] check_drop_onehot;

  cpf_queue_probe #(
      .ENTRIES(QUEUE_ENTRIES),
      .PROBE_SLOTS(PROBE_SLOTS)
  ) u_probe (
      .clk(clk),
      .rst_n(rst_n),
      .port_rst_n(port_rst_n),
      .queue_probe_killed(entry_killed | check_drop_onehot),
      .queue_probe_load(probe_pending || insert_allocate),
      .queue_probe_index(probe_index),
      .queue_probe_req(probe_req),
      .queue_probe_line(probe_line),
      .probe_queue_room(probe_room),
      .probe_queue_check_s10(probe_check),
      .probe_queue_index_s10(check_index),
      .probe_queue_line_s10(check_line),
      .probe_dtlb_req_valid_s10(queue_dtlb_req_valid_s10),
      .dtlb_probe_req_ready_s10(dtlb_queue_req_ready_s10),
      .probe_dtlb_req_s10(queue_dtlb_req_s10),
      .dtlb_probe_rsp_valid_s11(dtlb_queue_rsp_valid_s11),
      .probe_queue_response_index_s11(response_index),
      .probe_queue_response_live_s11(response_live)
  );

  // line filters, matched in the first cycle of each probe
  // The hashes are formed from the probe register, and the context is the registered broadcast,
  // since an entry of another context has been killed by then.
  logic [VLINE_W-1:0] check_vline;
  logic check_active;
  logic check_skip;
  logic check_hop_l1;
  logic check_correlation;
  logic recent_hit;
  logic demand_hit;
  logic check_recent_drop;
  logic check_recent_track;
  logic check_late_drop;
  logic check_drop;
  logic [QUEUE_ENTRIES-1:0] check_track_onehot;

  assign check_entry = entry_q[check_index];
  assign check_vline = VLINE_W'({queue_dtlb_req_s10.vpn, check_line});
  assign check_active = probe_check && !entry_killed[check_index];
  assign check_skip = check_entry.probation || check_entry.track_only;
  assign check_hop_l1 = entry_hop[check_index] && (check_entry.level == LEVEL_L1);
  assign check_correlation = cpf_requester_engine(check_entry.requester) == ENGINE_CORR;

  cpf_queue_demand_filter u_demand_filter (
      .clk(clk),
      .rst_n(rst_n),
      .l1_filter_demand_valid_s0(l1_queue_demand_valid_s0),
      .l1_filter_demand_s0(l1_queue_demand_s0),
      .queue_filter_check_hash_s10(cpf_line_hash(check_vline)),
      .filter_queue_check_hit_s10(demand_hit),
      .filter_demanded_valid_s1(filter_demanded_valid_s1),
      .filter_demanded_vline_s1(filter_demanded_vline_s1)
  );

  always_comb begin
    check_recent_drop = check_active && !check_skip && recent_hit && !check_hop_l1;
    check_recent_track = check_active && !check_skip && recent_hit && check_hop_l1;
    check_late_drop = check_active && !check_skip && !recent_hit && demand_hit && check_correlation;
    check_drop = check_recent_drop || check_late_drop;
    check_drop_onehot = '0;
    check_drop_onehot[check_index] = check_drop;
    check_track_onehot = '0;
    check_track_onehot[check_index] = check_recent_track;
  end

  // a continuation taken by an entry ends its demand, so hop entries keep their own rules
  cpf_queue_demanded #(
      .ENTRIES(QUEUE_ENTRIES)
  ) u_demanded (
      .clk(clk),
      .rst_n(rst_n),
      .port_rst_n(port_rst_n),
      .filter_demanded_valid_s1(filter_demanded_valid_s1),
      .filter_demanded_vline_s1(filter_demanded_vline_s1),
      .queue_demanded_ctx(control.ctx),
      .queue_demanded_live(entry_live),
      .queue_demanded_watched(demanded_watched),
      .queue_demanded_hash(demanded_hash),
      .queue_demanded_release(check_track_onehot | attach_onehot),
      .queue_demanded_ready(entry_ready),
      .queue_demanded_presented(presented_q),
      .queue_demanded_kill(context_kill),
      .demanded_queue_demanded(demanded),
      .demanded_queue_drop_valid(demand_drop_valid),
      .demanded_queue_drop_onehot(demand_drop_onehot),
      .demanded_queue_pick_onehot(demand_pick_onehot)
  );

  // dtlb response checks
  logic [PLINE_W-1:0] response_pline;
  logic response_active;
  logic response_hit;
  logic response_fault;
  logic response_window;
  logic response_probation;
  logic response_track;
  logic response_ready;
  cpf_event_e response_event;

  assign response_entry = entry_q[response_index];

  cpf_queue_response #(
      .ENTRIES(QUEUE_ENTRIES)
  ) u_response (
      .regs_all_cfg(regs_all_cfg),
      .queue_response_entries(entry_q),
      .queue_response_entry_s11(response_entry),
      .queue_tracker_alloc_s12(queue_tracker_alloc_s12),
      .queue_response_ready(entry_ready),
      .queue_response_live_s11(response_live),
      .queue_response_killed_s11(entry_killed[response_index]),
      .dtlb_queue_rsp_valid_s11(dtlb_queue_rsp_valid_s11),
      .dtlb_queue_rsp_s11(dtlb_queue_rsp_s11),
      .queue_tracker_alloc_valid_s12(queue_tracker_alloc_valid_s12),
      .tracker_queue_valid_s11(tracker_queue_valid_s11),
      .tracker_queue_pline_s11(tracker_queue_pline_s11),
      .response_queue_pline_s11(response_pline),
      .response_queue_active_s11(response_active),
      .response_queue_hit_s11(response_hit),
      .response_queue_fault_s11(response_fault),
      .response_queue_window_s11(response_window),
      .response_queue_probation_s11(response_probation),
      .response_queue_track_s11(response_track),
      .response_queue_ready_s11(response_ready),
      .response_queue_event_s11(response_event)
  );

  // request port and tracker allocation
  logic port_load_entry;
  logic port_load_bypass;
  logic [ENTRY_IDX_W-1:0] port_index_q;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CTX_W-1:0] port_ctx_q;
  logic [PRIV_W-1:0] port_priv_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic port_accept;
  logic port_flush_cancel;
  logic port_issue;
  logic port_late_accept;
  logic track_fire;
  logic [ENTRY_IDX_W-1:0] present_index;

  assign present_index = onehot_index(select_onehot[SELECT_PRESENT]);

  cpf_queue_port #(
      .ENTRIES(QUEUE_ENTRIES)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .port_rst_n(port_rst_n),
      .ingest_all_control_s2(control),
      .queue_port_ctx(control_ctx_q),
      .queue_port_priv(control_priv_q),
      .queue_port_entry(entry_q),
      .queue_port_presented(presented_q),
      .queue_port_demanded(demanded),
      .queue_port_present_valid(select_any[SELECT_PRESENT]),
      .queue_port_present_index(present_index),
      .queue_port_bypass_valid(response_ready),
      .queue_port_bypass_index(response_index),
      .queue_port_bypass_pline(response_pline),
      .queue_port_bypass_attach(attach_onehot[response_index]),
      .queue_port_track_valid(select_any[SELECT_TRACK]),
      .queue_port_track_index(onehot_index(select_onehot[SELECT_TRACK])),
      .port_queue_load_entry(port_load_entry),
      .port_queue_load_bypass(port_load_bypass),
      .port_queue_index_s12(port_index_q),
      .port_queue_ctx_s12(port_ctx_q),
      .port_queue_priv_s12(port_priv_q),
      .port_queue_accept_s12(port_accept),
      .port_queue_flush_cancel_s12(port_flush_cancel),
      .port_queue_issue_s12(port_issue),
      .port_queue_late_accept_s12(port_late_accept),
      .port_queue_track_fire(track_fire),
      .queue_l1_req_valid_s12(queue_l1_req_valid_s12),
      .l1_queue_req_ready_s12(l1_queue_req_ready_s12),
      .queue_l1_req_s12(queue_l1_req_s12),
      .queue_l1_req_cancel_s12(queue_l1_req_cancel_s12),
      .queue_tracker_alloc_valid_s12(queue_tracker_alloc_valid_s12),
      .queue_tracker_alloc_s12(queue_tracker_alloc_s12),
      .queue_arbiter_issued_valid_s12(queue_arbiter_issued_valid_s12),
      .queue_arbiter_issued_requester_s12(queue_arbiter_issued_requester_s12),
      .queue_stride_issued_load_id_s12(queue_stride_issued_load_id_s12),
      .regs_queue_hold_req(regs_queue_hold_req),
      .queue_regs_hold_ack(queue_regs_hold_ack),
      .regs_queue_cfg_changed(regs_queue_cfg_changed)
  );

  // recent-line filter, written at issue
  assign issue_entry = entry_q[port_index_q];

  cpf_queue_filter u_filter (
      .clk(clk),
      .rst_n(rst_n),
      .queue_filter_check_hash_s10(cpf_filter_hash(check_vline, control_ctx_q)),
      .filter_queue_check_hit_s10(recent_hit),
      .queue_filter_insert_valid_s12(port_issue),
      .queue_filter_insert_hash_s12(issue_entry.hash)
  );

  // recheck after a control or window write
  logic recheck_fire;
  logic [ENTRY_IDX_W-1:0] recheck_index;
  logic recheck_enabled;
  logic recheck_inside;
  logic recheck_drop;

  assign recheck_fire  = select_any[SELECT_RECHECK];
  assign recheck_index = onehot_index(select_onehot[SELECT_RECHECK]);
  assign recheck_drop  = recheck_fire && !(recheck_enabled && recheck_inside);

  cpf_queue_window_check u_recheck_window (
      .regs_all_cfg(regs_all_cfg),
      .queue_window_ppn(entry_q[recheck_index].line[PLINE_W-1:PAGE_LINE_W]),
      .queue_window_engine(cpf_requester_engine(entry_q[recheck_index].requester)),
      .window_queue_enabled(recheck_enabled),
      .window_queue_inside(recheck_inside)
  );

  // friendly producer capture
  logic [QUEUE_ENTRIES-1:0] friendly_capture_onehot;
  cpf_track_trigger_t friendly_capture_trigger;

  cpf_queue_friendly #(
      .ENTRIES(QUEUE_ENTRIES)
  ) u_friendly (
      .clk(clk),
      .rst_n(rst_n),
      .queue_friendly_insert_s9(insert_new),
      .queue_friendly_index_s9(allocate_index),
      .queue_friendly_candidate_s9(candidate),
      .queue_friendly_killed_s10(entry_killed),
      .friendly_table_valid_s10(queue_table_friendly_valid_s10),
      .friendly_table_key_s10(queue_table_friendly_key_s10),
      .table_friendly_result_s10(table_queue_friendly_result_s10),
      .friendly_extractor_valid_s10(queue_extractor_friendly_valid_s10),
      .friendly_extractor_key_s10(queue_extractor_friendly_key_s10),
      .extractor_friendly_word_mask_s10(extractor_queue_friendly_word_mask_s10),
      .friendly_queue_capture_s10(friendly_capture_onehot),
      .friendly_queue_trigger_s10(friendly_capture_trigger)
  );

  // entry state
  // The request cancel is decoded from these flags, so they take the reset of the output flops.
  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      for (int i = 0; i < QUEUE_ENTRIES; i++) begin
        state_q[i] <= ENTRY_FREE;
      end
      presented_q <= '0;
      recheck_q   <= '0;
    end else begin
      for (int i = 0; i < QUEUE_ENTRIES; i++) begin
        if (entry_killed[i]) begin
          state_q[i] <= ENTRY_FREE;
          presented_q[i] <= 1'b0;
          recheck_q[i] <= 1'b0;
        end else if (allocate_onehot[i]) begin
          state_q[i] <= probe_load_bypass ? ENTRY_PROBING : ENTRY_PENDING;
          presented_q[i] <= 1'b0;
          recheck_q[i] <= 1'b0;
        end else if (probe_load_entry && select_onehot[SELECT_PROBE][i]) begin
          state_q[i] <= ENTRY_PROBING;
        end else if (check_drop_onehot[i]) begin
          state_q[i] <= ENTRY_FREE;
        end else if (response_active && (response_index == ENTRY_IDX_W'(i))) begin
          state_q[i] <= (response_ready || response_track) ? ENTRY_READY : ENTRY_FREE;
          presented_q[i] <= port_load_bypass;
        end else if (port_load_entry && select_onehot[SELECT_PRESENT][i]) begin
          presented_q[i] <= 1'b1;
        end else if ((port_issue || port_late_accept) && (port_index_q == ENTRY_IDX_W'(i))) begin
          state_q[i] <= ENTRY_FREE;
          presented_q[i] <= 1'b0;
        end else if (demand_drop_onehot[i]) begin
          state_q[i]   <= ENTRY_FREE;
          recheck_q[i] <= 1'b0;
        end else if (track_fire && select_onehot[SELECT_TRACK][i]) begin
          state_q[i] <= ENTRY_FREE;
        end else if (recheck_fire && select_onehot[SELECT_RECHECK][i]) begin
          state_q[i]   <= recheck_drop ? ENTRY_FREE : ENTRY_READY;
          recheck_q[i] <= 1'b0;
        end
        if (regs_queue_cfg_changed && !entry_killed[i] && entry_ready[i] &&
            !entry_q[i].track_only && !presented_q[i] &&
            !(recheck_drop && select_onehot[SELECT_RECHECK][i]) && !demand_drop_onehot[i]) begin
          recheck_q[i] <= 1'b1;
        end
      end
    end
  end

  // entry payload
  always_ff @(posedge clk) begin
    for (int i = 0; i < QUEUE_ENTRIES; i++) begin
      if (allocate_onehot[i]) begin
        entry_q[i] <= insert_entry;
      end else begin
        if (response_hit && (response_index == ENTRY_IDX_W'(i))) begin
          entry_q[i].line <= response_pline;
        end

        if (check_track_onehot[i]) begin
          entry_q[i].track_only <= 1'b1;
        end

        // a continuation replaces a friendly trigger, since the fill would follow the hop only
        if (attach_onehot[i]) begin
          entry_q[i].trigger_valid <= 1'b1;
          entry_q[i].trigger <= cpf_track_hop(candidate.hop);
          entry_q[i].level <= LEVEL_L1;
        end else if (friendly_capture_onehot[i] && !entry_hop[i]) begin
          entry_q[i].trigger_valid <= 1'b1;
          entry_q[i].trigger <= friendly_capture_trigger;
        end
      end
    end
  end

  // verdicts
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic response_verdict_valid;
  logic verdict_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  assign drop_entry = entry_q[onehot_index(demand_pick_onehot)];

  cpf_queue_verdicts u_verdicts (
      .clk(clk),
      .rst_n(rst_n),
      .queue_verdicts_issue_s12(port_issue),
      .queue_verdicts_late_accept_s12(port_late_accept),
      .queue_verdicts_issue_entry_s12(issue_entry),
      .queue_verdicts_response_entry_s11(response_entry),
      .queue_verdicts_response_fault_s11(response_fault),
      .queue_verdicts_response_window_s11(response_window),
      .queue_verdicts_response_probation_s11(response_probation),
      .queue_verdicts_probe_late_s10(check_late_drop),
      .queue_verdicts_probe_entry_s10(check_entry),
      .queue_verdicts_demanded_drop_s12(demand_drop_valid),
      .queue_verdicts_demanded_entry_s12(drop_entry),
      .queue_verdicts_insert_decrement_s9(insert_decrement),
      .queue_verdicts_insert_index_s9(candidate.root_index),
      .verdicts_queue_response_report_s11(response_verdict_valid),
      .verdicts_queue_overflow(verdict_overflow),
      .queue_table_verdict_valid_s12(queue_table_verdict_valid_s12),
      .queue_table_verdict_s12(queue_table_verdict_s12),
      .queue_table_late_valid_s12(queue_table_late_valid_s12),
      .queue_table_late_s12(queue_table_late_s12)
  );

  // events
  cpf_queue_events #(
      .ENTRIES(QUEUE_ENTRIES)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .queue_events_insert_drop_s9(arbiter_queue_valid_s9 && !insert_flushed && !insert_new),
      .queue_events_insert_event_s9(insert_event),
      .queue_events_insert_flushed_s9(arbiter_queue_valid_s9 && insert_flushed),
      .queue_events_check_drop_s10(check_drop || check_recent_track),
      .queue_events_check_late_s10(check_late_drop),
      .queue_events_response_drop_s11(response_active && !response_ready && !response_track),
      .queue_events_response_event_s11(response_event),
      .queue_events_recheck_drop_s12(recheck_drop),
      .queue_events_recheck_disabled_s12(!recheck_enabled),
      .queue_events_issue_s12(port_issue),
      .queue_events_issue_hop_s12(entry_hop[port_index_q]),
      .queue_events_demanded_drop_s12(demand_drop_valid),
      .queue_events_late_cancel_s12(port_late_accept),
      .queue_events_cancel_s12(port_accept && port_flush_cancel),
      .queue_events_killed(entry_killed & ~presented_q),
      .events_regs_events(queue_regs_events)
  );

endmodule
