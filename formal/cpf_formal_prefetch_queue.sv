module cpf_formal_prefetch_queue
  import cpf_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t cfg_written,
    input logic regs_queue_hold_req,
    input cpf_control_t ingest_queue_control_s1,
    input logic arbiter_queue_valid_s9,
    input cpf_candidate_t arbiter_queue_candidate_s9,
    input logic [1:0] l1_queue_demand_valid_s0,
    input cpf_demand_t [1:0] l1_queue_demand_s0,
    input logic dtlb_queue_req_ready_s10,
    input logic dtlb_queue_rsp_valid_s11,
    input cpf_tlb_rsp_t dtlb_queue_rsp_s11,
    input logic l1_queue_req_ready_s12,
    input logic [TRACKER_ENTRIES-1:0] tracker_queue_valid_s11,
    input logic [TRACKER_ENTRIES-1:0][PLINE_W-1:0] tracker_queue_pline_s11,
    input logic tracker_queue_alloc_ready_s12,
    input cpf_ct_friendly_result_t table_queue_friendly_result_s10,
    input logic [WORDS_PER_LINE-1:0] extractor_queue_friendly_word_mask_s10,
    input logic [PPN_W-1:0] watched_ppn,
    input logic [$clog2(QUEUE_ENTRIES)-1:0] entry_pick,
    input logic [$clog2(QUEUE_ENTRIES)-1:0] other_pick,
    input logic [$clog2(QUEUE_ENTRIES)-1:0] third_pick
);

  localparam int unsigned PROBE_LIMIT = 4;
  localparam int unsigned OUTSTANDING_W = 3;
  localparam int unsigned PAGE_LINE_W = PAGE_OFF_W - LINE_OFF_W;

  // groups of properties and invariants, one task each
  localparam int unsigned GROUPS = 11;
  localparam int unsigned GROUP_PORT = 1;
  localparam int unsigned GROUP_ISSUE = 2;
  localparam int unsigned GROUP_PROBE = 3;
  localparam int unsigned GROUP_LINES = 4;
  localparam int unsigned GROUP_AGE = 5;
  localparam int unsigned GROUP_REPORT = 6;
  localparam int unsigned GROUP_ENTRY = 7;
  localparam int unsigned GROUP_LEAVE = 8;
  localparam int unsigned GROUP_COUNT = 9;
  localparam int unsigned GROUP_LANES = 10;
  localparam int unsigned GROUP_SUM = 11;

  cpf_cfg_t regs_all_cfg;
  logic regs_queue_cfg_changed;
  logic queue_dtlb_req_valid_s10;
  cpf_tlb_req_t queue_dtlb_req_s10;
  logic queue_l1_req_valid_s12;
  cpf_request_t queue_l1_req_s12;
  logic queue_l1_req_cancel_s12;
  logic queue_tracker_alloc_valid_s12;
  cpf_track_t queue_tracker_alloc_s12;
  logic queue_table_verdict_valid_s12;
  cpf_verdict_t queue_table_verdict_s12;
  logic queue_table_late_valid_s12;
  cpf_late_verdict_t queue_table_late_s12;
  logic queue_table_friendly_valid_s10;
  cpf_friendly_key_t queue_table_friendly_key_s10;
  logic queue_extractor_friendly_valid_s10;
  cpf_friendly_key_t queue_extractor_friendly_key_s10;
  logic queue_arbiter_issued_valid_s12;
  cpf_requester_e queue_arbiter_issued_requester_s12;
  logic [LOAD_ID_W-1:0] queue_stride_issued_load_id_s12;
  logic queue_regs_hold_ack;
  cpf_events_t queue_regs_events;

  cpf_prefetch_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      // both flop groups are reset together here, the lag of the output reset is a top-level matter
      .port_rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingest_queue_control_s1(ingest_queue_control_s1),
      .arbiter_queue_valid_s9(arbiter_queue_valid_s9),
      .arbiter_queue_candidate_s9(arbiter_queue_candidate_s9),
      .l1_queue_demand_valid_s0(l1_queue_demand_valid_s0),
      .l1_queue_demand_s0(l1_queue_demand_s0),
      .queue_dtlb_req_valid_s10(queue_dtlb_req_valid_s10),
      .dtlb_queue_req_ready_s10(dtlb_queue_req_ready_s10),
      .queue_dtlb_req_s10(queue_dtlb_req_s10),
      .dtlb_queue_rsp_valid_s11(dtlb_queue_rsp_valid_s11),
      .dtlb_queue_rsp_s11(dtlb_queue_rsp_s11),
      .queue_l1_req_valid_s12(queue_l1_req_valid_s12),
      .l1_queue_req_ready_s12(l1_queue_req_ready_s12),
      .queue_l1_req_s12(queue_l1_req_s12),
      .queue_l1_req_cancel_s12(queue_l1_req_cancel_s12),
      .tracker_queue_valid_s11(tracker_queue_valid_s11),
      .tracker_queue_pline_s11(tracker_queue_pline_s11),
      .queue_tracker_alloc_valid_s12(queue_tracker_alloc_valid_s12),
      .queue_tracker_alloc_s12(queue_tracker_alloc_s12),
      .tracker_queue_alloc_ready_s12(tracker_queue_alloc_ready_s12),
      .queue_table_verdict_valid_s12(queue_table_verdict_valid_s12),
      .queue_table_verdict_s12(queue_table_verdict_s12),
      .queue_table_late_valid_s12(queue_table_late_valid_s12),
      .queue_table_late_s12(queue_table_late_s12),
      .queue_table_friendly_valid_s10(queue_table_friendly_valid_s10),
      .queue_table_friendly_key_s10(queue_table_friendly_key_s10),
      .table_queue_friendly_result_s10(table_queue_friendly_result_s10),
      .queue_extractor_friendly_valid_s10(queue_extractor_friendly_valid_s10),
      .queue_extractor_friendly_key_s10(queue_extractor_friendly_key_s10),
      .extractor_queue_friendly_word_mask_s10(extractor_queue_friendly_word_mask_s10),
      .queue_arbiter_issued_valid_s12(queue_arbiter_issued_valid_s12),
      .queue_arbiter_issued_requester_s12(queue_arbiter_issued_requester_s12),
      .queue_stride_issued_load_id_s12(queue_stride_issued_load_id_s12),
      .regs_queue_hold_req(regs_queue_hold_req),
      .queue_regs_hold_ack(queue_regs_hold_ack),
      .regs_queue_cfg_changed(regs_queue_cfg_changed),
      .queue_regs_events(queue_regs_events)
  );

  // register block: control and window writes are held and land on the acknowledge
  logic started_q = 1'b0;
  logic hold_done;

  assign hold_done = regs_queue_hold_req && queue_regs_hold_ack;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n || hold_done) begin
      regs_all_cfg <= cfg_written;
    end
    regs_queue_cfg_changed <= rst_n && hold_done;
  end

  // history of both handshakes
  logic request_wait_q;
  logic cancel_wait_q;
  cpf_request_t request_q;
  logic probe_wait_q;
  cpf_tlb_req_t probe_q;
  logic hold_wait_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic watched_hit_q;
  logic [PPN_W-1:0] watched_ppn_q;
  logic issue;

  assign issue = queue_l1_req_valid_s12 && l1_queue_req_ready_s12 && !queue_l1_req_cancel_s12;

  always_ff @(posedge clk) begin
    if (!rst_n || !started_q) begin
      request_wait_q <= 1'b0;
      cancel_wait_q <= 1'b0;
      probe_wait_q <= 1'b0;
      hold_wait_q <= 1'b0;
      outstanding_q <= '0;
      watched_hit_q <= 1'b0;
    end else begin
      request_wait_q <= queue_l1_req_valid_s12 && !l1_queue_req_ready_s12;
      cancel_wait_q <= queue_l1_req_cancel_s12 && !l1_queue_req_ready_s12;
      probe_wait_q <= queue_dtlb_req_valid_s10 && !dtlb_queue_req_ready_s10;
      hold_wait_q <= regs_queue_hold_req && !queue_regs_hold_ack;
      outstanding_q <= outstanding_q +
          OUTSTANDING_W'(queue_dtlb_req_valid_s10 && dtlb_queue_req_ready_s10) -
          OUTSTANDING_W'(dtlb_queue_rsp_valid_s11);
      if (dtlb_queue_rsp_valid_s11 && dtlb_queue_rsp_s11.status == TLB_HIT &&
          dtlb_queue_rsp_s11.ppn == watched_ppn) begin
        watched_hit_q <= 1'b1;
      end
    end
    request_q <= queue_l1_req_s12;
    probe_q <= queue_dtlb_req_s10;
    watched_ppn_q <= watched_ppn;
  end

  // enable and window check of an issued line under the current setting
  logic issue_enabled;
  logic issue_inside;
  logic [PPN_W-1:0] issue_ppn;

  assign issue_ppn = queue_l1_req_s12.pline[PLINE_W-1:PAGE_LINE_W];
  assign issue_enabled = regs_all_cfg.enable && regs_all_cfg.engine_enable[cpf_requester_engine(
      queue_l1_req_s12.requester
  )];

  always_comb begin
    issue_inside = 1'b0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      issue_inside = issue_inside || (regs_all_cfg.window[w].enable &&
          issue_ppn >= regs_all_cfg.window[w].base && issue_ppn <= regs_all_cfg.window[w].limit);
    end
  end

  // dtlb answers each accepted probe once, in a later cycle, and the hold waits for its acknowledge
  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
    response_outstanding_m : assume (!dtlb_queue_rsp_valid_s11 || outstanding_q != '0);
    hold_kept_m : assume (!hold_wait_q || regs_queue_hold_req);
    watched_fixed_m : assume (!started_q || watched_ppn == watched_ppn_q);
  end

  // window check of a line under the current setting
  function automatic logic line_allowed(input cpf_cfg_t cfg, input logic [PLINE_W-1:0] pline,
                                        input cpf_requester_e requester);
    logic window_hit;
    window_hit = 1'b0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      window_hit = window_hit || (cfg.window[w].enable &&
          pline[PLINE_W-1:PAGE_LINE_W] >= cfg.window[w].base &&
          pline[PLINE_W-1:PAGE_LINE_W] <= cfg.window[w].limit);
    end
    return window_hit && cfg.enable && cfg.engine_enable[cpf_requester_engine(requester)];
  endfunction

  // entry, slot and age views
  localparam logic [1:0] ENTRY_FREE = 2'd0;
  localparam logic [1:0] ENTRY_PROBING = 2'd2;
  localparam logic [1:0] ENTRY_READY = 2'd3;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned LIVE_W = $clog2(QUEUE_ENTRIES + 1);

  logic [QUEUE_ENTRIES-1:0] entry_probing;
  logic [QUEUE_ENTRIES-1:0] entry_translated;
  logic [QUEUE_ENTRIES-1:0] entry_live;
  logic [LIVE_W-1:0] live_count;
  logic [SLOTS-1:0] slot_held;
  logic probe_held;
  logic age_cycle;
  logic slot_entry_lost;
  logic slot_twice;
  logic presented_stray;
  logic recheck_stray;
  logic [QUEUE_ENTRIES-1:0] entry_outside;
  logic [QUEUE_ENTRIES-1:0] entry_unseen;
  logic line_twice;
  logic pick_line_twice;
  logic pick_age_cycle;

  assign probe_held = u_queue.u_probe.probe_valid_q && u_queue.u_probe.probe_live_q;

  always_comb begin
    live_count = '0;
    for (int index = 0; index < QUEUE_ENTRIES; index++) begin
      entry_probing[index] = u_queue.state_q[index] == ENTRY_PROBING;
      entry_translated[index] = u_queue.state_q[index] == ENTRY_READY &&
          !u_queue.entry_q[index].track_only;
      entry_live[index] = u_queue.state_q[index] != ENTRY_FREE;
      live_count += LIVE_W'(entry_live[index]);
    end

    // slots between head and tail, whose entries are still wanted
    slot_entry_lost = 1'b0;
    slot_twice = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_held[slot] = u_queue.u_probe.slot_live_q[slot] &&
          (2'(slot - int'(u_queue.u_probe.slot_head_q)) < u_queue.u_probe.slot_count_q);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_entry_lost = slot_entry_lost ||
          (slot_held[slot] && !entry_probing[u_queue.u_probe.slot_index_q[slot]]);
      slot_twice = slot_twice || (slot_held[slot] && probe_held &&
          u_queue.u_probe.slot_index_q[slot] == u_queue.u_probe.probe_index_q);
      for (int other = slot + 1; other < SLOTS; other++) begin
        slot_twice = slot_twice || (slot_held[slot] && slot_held[other] &&
            u_queue.u_probe.slot_index_q[slot] == u_queue.u_probe.slot_index_q[other]);
      end
    end

    // the age matrix is a tournament, so it is an order exactly when it has no 3-cycle
    age_cycle = 1'b0;
    for (int first = 0; first < QUEUE_ENTRIES; first++) begin
      for (int second = first + 1; second < QUEUE_ENTRIES; second++) begin
        for (int third = second + 1; third < QUEUE_ENTRIES; third++) begin
          age_cycle = age_cycle ||
              (u_queue.u_age.older_q[first][second] && u_queue.u_age.older_q[second][third] &&
               !u_queue.u_age.older_q[first][third]) ||
              (!u_queue.u_age.older_q[first][second] && !u_queue.u_age.older_q[second][third] &&
               u_queue.u_age.older_q[first][third]);
        end
      end
    end

    presented_stray = 1'b0;
    recheck_stray = 1'b0;
    line_twice = 1'b0;
    for (int index = 0; index < QUEUE_ENTRIES; index++) begin
      presented_stray = presented_stray || (u_queue.presented_q[index] &&
          !(u_queue.u_port.port_valid_q && !u_queue.u_port.port_cancel_q &&
            u_queue.port_index_q == ($clog2(QUEUE_ENTRIES))'(index)));
      recheck_stray = recheck_stray || (u_queue.recheck_q[index] &&
          !(entry_translated[index] && !u_queue.presented_q[index]));
      entry_outside[index] = entry_translated[index] && !u_queue.recheck_q[index] &&
          !regs_queue_cfg_changed && !line_allowed(regs_all_cfg, u_queue.entry_q[index].line,
                                                   u_queue.entry_q[index].requester);
      entry_unseen[index] = entry_translated[index] &&
          u_queue.entry_q[index].line[PLINE_W-1:PAGE_LINE_W] == watched_ppn && !watched_hit_q;
      for (int other = index + 1; other < QUEUE_ENTRIES; other++) begin
        line_twice = line_twice || (entry_translated[index] && entry_translated[other] &&
            u_queue.entry_q[index].line == u_queue.entry_q[other].line);
      end
    end
  end

  // the same checks at a free choice of entries, which stands for every choice
  function automatic logic older(input logic [QUEUE_ENTRIES-1:0][QUEUE_ENTRIES-1:0] matrix,
                                 input int unsigned first, input int unsigned second);
    return (first < second) ? matrix[first][second] : !matrix[second][first];
  endfunction

  always_comb begin
    pick_line_twice = entry_pick != other_pick && entry_translated[entry_pick] &&
        entry_translated[other_pick] &&
        u_queue.entry_q[entry_pick].line == u_queue.entry_q[other_pick].line;
    pick_age_cycle = entry_pick != other_pick && other_pick != third_pick &&
        third_pick != entry_pick && older(u_queue.u_age.older_q, entry_pick, other_pick) &&
        older(u_queue.u_age.older_q, other_pick, third_pick) &&
        older(u_queue.u_age.older_q, third_pick, entry_pick);
  end

  // entries that push a verdict this cycle, and the live set they leave for the next
  localparam int unsigned LANE_ISSUE = 0;
  localparam int unsigned LANE_RESPONSE = 1;
  localparam int unsigned LANE_PROBE = 2;
  localparam int unsigned LANE_DEMANDED = 3;

  logic [QUEUE_ENTRIES-1:0] report_issue;
  logic [QUEUE_ENTRIES-1:0] report_response;
  logic [QUEUE_ENTRIES-1:0] report_probe;
  logic [QUEUE_ENTRIES-1:0] report_demanded;
  logic [QUEUE_ENTRIES-1:0] report_entries;
  logic report_apart;
  logic [QUEUE_ENTRIES-1:0] live_bound;
  logic [QUEUE_ENTRIES-1:0] live_bound_q;

  always_comb begin
    report_issue = '0;
    report_issue[u_queue.port_index_q] = u_queue.u_verdicts.report_valid[LANE_ISSUE];
    report_response = '0;
    report_response[u_queue.response_index] = u_queue.u_verdicts.report_valid[LANE_RESPONSE];
    report_probe = '0;
    report_probe[u_queue.check_index] = u_queue.u_verdicts.report_valid[LANE_PROBE];
    report_demanded = u_queue.u_verdicts.report_valid[LANE_DEMANDED] ?
        u_queue.demand_pick_onehot : '0;
    report_entries = report_issue | report_response | report_probe | report_demanded;
    report_apart = ((report_issue & (report_response | report_probe | report_demanded)) |
                    (report_response & (report_probe | report_demanded)) |
                    (report_probe & report_demanded)) == '0;
    live_bound = (entry_live & ~report_entries) | u_queue.allocate_onehot;
  end

  // the same in numbers: the live entries of the next cycle and the lanes of this one
  logic [2:0] report_lanes;
  logic [LIVE_W-1:0] bound_count;
  logic [LIVE_W-1:0] live_limit_q;

  always_comb begin
    bound_count = '0;
    for (int index = 0; index < QUEUE_ENTRIES; index++) begin
      bound_count += LIVE_W'(live_bound[index]);
    end
  end

  assign report_lanes = 3'(u_queue.u_verdicts.report_valid[LANE_ISSUE]) +
      3'(u_queue.u_verdicts.report_valid[LANE_RESPONSE]) +
      3'(u_queue.u_verdicts.report_valid[LANE_PROBE]) +
      3'(u_queue.u_verdicts.report_valid[LANE_DEMANDED]);

  always_ff @(posedge clk) begin
    live_bound_q <= live_bound;
    live_limit_q <= bound_count;
  end

  // properties and the invariants that close their induction, in groups
  logic [GROUPS:1] group_holds;

  always_comb begin
    group_holds[GROUP_PORT] = (!request_wait_q || queue_l1_req_valid_s12) &&
        (!request_wait_q || queue_l1_req_s12 == request_q) &&
        (!queue_l1_req_cancel_s12 || queue_l1_req_valid_s12) &&
        (!cancel_wait_q || queue_l1_req_cancel_s12) &&
        (!(u_queue.u_port.port_valid_q && !u_queue.u_port.port_cancel_q) ||
         (u_queue.port_ctx_q == u_queue.control_ctx_q &&
          u_queue.port_priv_q == u_queue.control_priv_q &&
          entry_translated[u_queue.port_index_q] && u_queue.presented_q[u_queue.port_index_q])) &&
        !presented_stray && !recheck_stray &&
        (!regs_queue_cfg_changed || !u_queue.u_port.port_valid_q);
    group_holds[GROUP_ISSUE] = (!issue || (issue_enabled && issue_inside)) &&
        (!(issue && issue_ppn == watched_ppn) || watched_hit_q) &&
        (!u_queue.u_port.port_valid_q ||
         line_allowed(regs_all_cfg, queue_l1_req_s12.pline, queue_l1_req_s12.requester)) &&
        (!(u_queue.u_port.port_valid_q && issue_ppn == watched_ppn) || watched_hit_q);
    group_holds[GROUP_ENTRY] = (entry_outside == '0) && (entry_unseen == '0);
    group_holds[GROUP_PROBE] = (!probe_wait_q || queue_dtlb_req_valid_s10) &&
        (!probe_wait_q || queue_dtlb_req_s10 == probe_q) &&
        (outstanding_q <= OUTSTANDING_W'(PROBE_LIMIT)) &&
        (u_queue.u_probe.slot_count_q + u_queue.u_probe.probe_valid_q <= SLOTS) &&
        (u_queue.u_probe.slot_count_q == outstanding_q) &&
        (u_queue.u_probe.slot_tail_q ==
         u_queue.u_probe.slot_head_q + 2'(u_queue.u_probe.slot_count_q)) &&
        (!u_queue.u_probe.probe_first_q || u_queue.u_probe.probe_valid_q) &&
        (!probe_held || entry_probing[u_queue.u_probe.probe_index_q]) &&
        !slot_entry_lost && !slot_twice &&
        (!u_queue.check_drop ||
         (entry_probing[u_queue.check_index] && !u_queue.check_entry.probation &&
          !u_queue.check_entry.track_only));
    group_holds[GROUP_LINES] = !line_twice;
    group_holds[GROUP_AGE] = !age_cycle;
    group_holds[GROUP_REPORT] = !u_queue.verdict_overflow &&
        (u_queue.u_verdicts.u_verdict_fifo.count_q + live_count <= QUEUE_ENTRIES + 1);
    group_holds[GROUP_LEAVE] = ((entry_live & ~live_bound_q) == '0) && report_apart &&
        ((report_entries & ~entry_live) == '0);
    group_holds[GROUP_COUNT] = live_count <= live_limit_q;
    group_holds[GROUP_LANES] = LIVE_W'(report_lanes) <= live_count;
    group_holds[GROUP_SUM] = bound_count + LIVE_W'(report_lanes) <=
        live_count + LIVE_W'(u_queue.insert_allocate);
  end

  // Every group is asserted in its own task and assumed in the cycles before. The verdict tasks
  // also assume groups of their own cycle, in the order leave, then count, lanes and sum, then
  // report, which has no loop. In the first cycle in which any group fails, the first failing
  // group in that order fails in its own task, so the tasks together prove every group. A task
  // may assume fewer groups than all, which keeps the argument.
  logic checked;
  logic past_holds_q = 1'b1;
  logic [GROUPS:1] history_groups;

  assign checked = rst_n && started_q;

  // the entry the port would load, read through the port's own view of it
  logic present_outside;
  logic present_unseen;

  always_comb begin
    present_outside = entry_translated[u_queue.present_index] &&
        !u_queue.recheck_q[u_queue.present_index] && !regs_queue_cfg_changed &&
        !line_allowed(regs_all_cfg, u_queue.u_port.present_entry.line,
                      u_queue.u_port.present_entry.requester);
    present_unseen = entry_translated[u_queue.present_index] &&
        u_queue.u_port.present_entry.line[PLINE_W-1:PAGE_LINE_W] == watched_ppn && !watched_hit_q;
  end

  // The verdict groups are assumed by the verdict tasks only, which count entries and verdicts
  // and leave out the line, window and issue groups. The issue task assumes the entry group at
  // the presented entry only, because with the window compares of every entry assumed the solver
  // did not relate them to the compare of the selected line within 15 minutes.
  localparam bit VERDICT_TASK = GROUP inside {GROUP_REPORT, GROUP_LEAVE, GROUP_COUNT, GROUP_LANES,
                                              GROUP_SUM};

  always_comb begin
    history_groups = group_holds;
    history_groups[GROUP_REPORT] = 1'b1;
    if (VERDICT_TASK) begin
      history_groups[GROUP_ISSUE] = 1'b1;
      history_groups[GROUP_LINES] = 1'b1;
      history_groups[GROUP_ENTRY] = 1'b1;
    end else begin
      history_groups[GROUP_LEAVE] = 1'b1;
      history_groups[GROUP_COUNT] = 1'b1;
      history_groups[GROUP_LANES] = 1'b1;
      history_groups[GROUP_SUM]   = 1'b1;
    end
    if (GROUP == GROUP_ISSUE) begin
      history_groups[GROUP_ENTRY] = !present_outside && !present_unseen;
    end
  end

  always_ff @(posedge clk) begin
    past_holds_q <= past_holds_q && (!checked || (&history_groups));
  end

  always_comb begin
    past_holds_m : assume (past_holds_q);
    if (VERDICT_TASK && GROUP != GROUP_LEAVE && checked) begin
      leave_now_m : assume (group_holds[GROUP_LEAVE]);
    end
    if (GROUP == GROUP_REPORT && checked) begin
      count_now_m : assume (group_holds[GROUP_COUNT]);
      lanes_now_m : assume (group_holds[GROUP_LANES]);
    end
    if (checked) begin
      if (GROUP == 0 || GROUP == GROUP_PORT) begin
        port_a : assert (group_holds[GROUP_PORT]);
      end
      if (GROUP == 0 || GROUP == GROUP_ISSUE) begin
        issue_a : assert (group_holds[GROUP_ISSUE]);
      end
      if (GROUP == 0 || GROUP == GROUP_PROBE) begin
        probe_a : assert (group_holds[GROUP_PROBE]);
      end
      if (GROUP == 0 || GROUP == GROUP_LINES) begin
        lines_a : assert (!pick_line_twice);
      end
      if (GROUP == 0 || GROUP == GROUP_AGE) begin
        age_a : assert (!pick_age_cycle);
      end
      if (GROUP == 0 || GROUP == GROUP_REPORT) begin
        report_a : assert (group_holds[GROUP_REPORT]);
      end
      if (GROUP == 0 || GROUP == GROUP_ENTRY) begin
        entry_a : assert (group_holds[GROUP_ENTRY]);
      end
      if (GROUP == 0 || GROUP == GROUP_LEAVE) begin
        leave_a : assert (group_holds[GROUP_LEAVE]);
      end
      if (GROUP == 0 || GROUP == GROUP_COUNT) begin
        count_a : assert (group_holds[GROUP_COUNT]);
      end
      if (GROUP == 0 || GROUP == GROUP_LANES) begin
        lanes_a : assert (group_holds[GROUP_LANES]);
      end
      if (GROUP == 0 || GROUP == GROUP_SUM) begin
        sum_a : assert (group_holds[GROUP_SUM]);
      end
    end
  end

endmodule
