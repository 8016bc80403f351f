module cpf_prefetch_queue_chk
  import cpf_pkg::*;
#(
    parameter int unsigned LINE_TAG_W  = SV48_VA_W - LINE_OFF_W,
    parameter int unsigned PAGE_LINE_W = PAGE_OFF_W - LINE_OFF_W
) (
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input cpf_control_t ingest_all_control_s2,
    input cpf_candidate_t arbiter_queue_candidate_s9,
    input logic queue_dtlb_req_valid_s10,
    input logic dtlb_queue_req_ready_s10,
    input cpf_tlb_req_t queue_dtlb_req_s10,
    input logic dtlb_queue_rsp_valid_s11,
    input cpf_tlb_rsp_t dtlb_queue_rsp_s11,
    input logic queue_l1_req_valid_s12,
    input logic l1_queue_req_ready_s12,
    input cpf_request_t queue_l1_req_s12,
    input logic queue_l1_req_cancel_s12,
    input logic regs_queue_hold_req,
    input logic queue_regs_hold_ack,
    input logic [QUEUE_ENTRIES-1:0][1:0] state_q,
    input logic [QUEUE_ENTRIES-1:0] presented_q,
    input logic [QUEUE_ENTRIES-1:0][PLINE_W-1:0] entry_line,
    input logic [QUEUE_ENTRIES-1:0][FILTER_HASH_W-1:0] entry_hash,
    input logic [QUEUE_ENTRIES-1:0] entry_probation,
    input logic [QUEUE_ENTRIES-1:0] entry_track_only,
    input logic [$clog2(QUEUE_ENTRIES)-1:0] port_index_q,
    input logic [CTX_W-1:0] port_ctx_q,
    input logic [PRIV_W-1:0] port_priv_q,
    input logic insert_allocate,
    input logic [QUEUE_ENTRIES-1:0] allocate_onehot,
    input logic response_active,
    input logic [$clog2(QUEUE_ENTRIES)-1:0] response_index,
    input logic response_fault,
    input logic response_root_valid,
    input cpf_requester_e response_requester,
    input logic response_verdict_valid,
    input logic [2:0] probe_outstanding,
    input logic verdict_overflow,
    input logic queue_table_late_valid_s12,
    input cpf_late_verdict_t queue_table_late_s12,
    input logic check_drop,
    input logic check_late_drop,
    input logic [$clog2(QUEUE_ENTRIES)-1:0] check_index,
    input logic [QUEUE_ENTRIES-1:0] entry_late_report,
    input logic [5:0] flushed_backlog_q,
    input logic queue_tracker_alloc_valid_s12,
    input cpf_track_t queue_tracker_alloc_s12,
    input logic [TRACKER_ENTRIES-1:0] tracker_queue_valid_s11,
    input logic [TRACKER_ENTRIES-1:0][PLINE_W-1:0] tracker_queue_pline_s11,
    input logic response_ready,
    input logic [PLINE_W-1:0] response_pline,
    input logic friendly_request_load,
    input logic friendly_request_valid_q,
    input logic [$clog2(QUEUE_ENTRIES)-1:0] friendly_request_index_q,
    input logic friendly_capture,
    input logic context_kill,
    input logic [QUEUE_ENTRIES-1:0] demanded,
    input logic [QUEUE_ENTRIES-1:0] entry_hop,
    input logic [QUEUE_ENTRIES-1:0] demand_drop_onehot,
    input logic port_load_entry,
    input logic port_load_bypass,
    input logic [$clog2(QUEUE_ENTRIES)-1:0] present_index,
    input logic port_late_accept,
    input logic [QUEUE_ENTRIES-1:0] recheck_q,
    input cpf_requester_e [QUEUE_ENTRIES-1:0] entry_requester,
    input logic port_valid_q,
    input logic port_cancel_q,
    input logic [CTX_W-1:0] control_ctx_q,
    input logic [PRIV_W-1:0] control_priv_q,
    input logic regs_queue_cfg_changed,
    input logic probe_valid_q,
    input logic probe_live_q,
    input logic probe_first_q,
    input logic [$clog2(QUEUE_ENTRIES)-1:0] probe_index_q,
    input logic [3:0] slot_live_q,
    input logic [3:0][$clog2(QUEUE_ENTRIES)-1:0] slot_index_q,
    input logic [1:0] slot_head_q,
    input logic [1:0] slot_tail_q,
    input logic [QUEUE_ENTRIES-1:0][QUEUE_ENTRIES-1:0] age_older_q,
    input logic [$clog2(QUEUE_ENTRIES+2)-1:0] verdict_count_q,
    input logic [3:0] report_valid
);

  localparam logic [1:0] STATE_FREE = 2'd0;
  localparam logic [1:0] STATE_READY = 2'd3;

  logic request_issue;
  logic window_inside;
  logic pline_twice;
  logic line_twice;
  logic hash_lost;

  // virtual line of every entry, kept here because the entry drops it at translation
  logic [QUEUE_ENTRIES-1:0][LINE_TAG_W-1:0] shadow_line;
  logic [CTX_W-1:0] control_ctx_past;

  always_ff @(posedge clk) begin
    control_ctx_past <= ingest_all_control_s2.ctx;
  end

  always @(posedge clk) begin
    for (int i = 0; i < QUEUE_ENTRIES; i++) begin
      if (allocate_onehot[i]) begin
        shadow_line[i] <= arbiter_queue_candidate_s9.addr[SV48_VA_W-1:LINE_OFF_W];
      end
    end
  end

  assign request_issue = queue_l1_req_valid_s12 && l1_queue_req_ready_s12 &&
      !queue_l1_req_cancel_s12;

  always_comb begin
    window_inside = 1'b0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      window_inside = window_inside | (regs_all_cfg.window[w].enable &&
          (queue_l1_req_s12.pline[PLINE_W-1:PAGE_LINE_W] >= regs_all_cfg.window[w].base) &&
          (queue_l1_req_s12.pline[PLINE_W-1:PAGE_LINE_W] <= regs_all_cfg.window[w].limit));
    end
    pline_twice = 1'b0;
    line_twice  = 1'b0;
    hash_lost   = 1'b0;
    for (int i = 0; i < QUEUE_ENTRIES; i++) begin
      hash_lost = hash_lost |
          ((state_q[i] != STATE_FREE) &&
           (entry_hash[i] != cpf_filter_hash(VLINE_W'(shadow_line[i]), control_ctx_past)));
      hash_lost = hash_lost | ((state_q[i] != STATE_FREE) && (state_q[i] != STATE_READY) &&
          (entry_line[i] != PLINE_W'(shadow_line[i])));
      for (int j = i + 1; j < QUEUE_ENTRIES; j++) begin
        pline_twice = pline_twice | ((state_q[i] == STATE_READY) && !entry_track_only[i] &&
            (state_q[j] == STATE_READY) && !entry_track_only[j] &&
            (entry_line[i] == entry_line[j]));
        line_twice = line_twice | ((state_q[i] != STATE_FREE) && !entry_probation[i] &&
            !entry_track_only[i] && (state_q[j] != STATE_FREE) && !entry_probation[j] &&
            !entry_track_only[j] && (shadow_line[i] == shadow_line[j]));
      end
    end
  end

  // request port handshake
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_l1_req_valid_s12 && !l1_queue_req_ready_s12 |=> queue_l1_req_valid_s12);

  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_l1_req_valid_s12 && !l1_queue_req_ready_s12 |=> $stable(
      queue_l1_req_s12
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_l1_req_valid_s12 && queue_l1_req_cancel_s12 && !l1_queue_req_ready_s12
                   |=> queue_l1_req_cancel_s12);

  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_l1_req_cancel_s12 |-> queue_l1_req_valid_s12);

  // nothing leaves outside the enabled windows or with the block disabled
  assert property (@(posedge clk) disable iff (!rst_n)
                   request_issue |-> window_inside && regs_all_cfg.enable &&
                       regs_all_cfg.engine_enable[cpf_requester_engine(
      queue_l1_req_s12.requester
  )]);

  // nothing leaves for another context or privilege
  assert property (@(posedge clk) disable iff (!rst_n)
                   request_issue |-> !ingest_all_control_s2.flush &&
                       (port_ctx_q == ingest_all_control_s2.ctx) &&
                       (port_priv_q == ingest_all_control_s2.priv) &&
                       (queue_l1_req_s12.asid == ingest_all_control_s2.asid));

  // nothing leaves for a probation or track-only entry
  assert property (@(posedge clk) disable iff (!rst_n)
                   request_issue |-> (state_q[port_index_q] == STATE_READY) &&
                       presented_q[port_index_q] && !entry_probation[port_index_q] &&
                       !entry_track_only[port_index_q]);

  // only canonical addresses are queued
  assert property (@(posedge clk) disable iff (!rst_n) insert_allocate |-> cpf_canonical(
      arbiter_queue_candidate_s9.addr
  ));

  // a dtlb miss or fault frees the entry
  assert property (@(posedge clk) disable iff (!rst_n)
                   response_active && (dtlb_queue_rsp_s11.status != TLB_HIT) |=>
                   state_q[$past(
      response_index
  )] == STATE_FREE);

  // a fault decrements the root of every requester but a friendly producer
  assert property (@(posedge clk) disable iff (!rst_n)
                   response_fault |-> response_verdict_valid == (response_root_valid &&
                       (response_requester != REQ_CORR_FRIENDLY)));

  // one physical line once between the dtlb and the port
  assert property (@(posedge clk) disable iff (!rst_n) !pline_twice);

  assert property (@(posedge clk) disable iff (!rst_n) !line_twice);

  // a line that a live tracker entry holds is never made ready at the response
  logic response_tracked;

  always_comb begin
    response_tracked = 1'b0;
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      response_tracked = response_tracked |
          (tracker_queue_valid_s11[i] && (tracker_queue_pline_s11[i] == response_pline));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) response_ready |-> !response_tracked);

  // the line field holds the virtual line until translation, and the hash is kept throughout
  assert property (@(posedge clk) disable iff (!rst_n) !hash_lost);

  // a late drop frees a probing correlation entry
  assert property (@(posedge clk) disable iff (!rst_n)
                   check_drop |-> (state_q[check_index] == 2'd2) &&
                       !entry_probation[check_index] && !entry_track_only[check_index]);

  assert property (@(posedge clk) disable iff (!rst_n) check_drop |=> state_q[$past(
      check_index
  )] != STATE_READY);

  logic [5:0] late_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_pending <= '0;
    end else begin
      late_pending <= late_pending + 6'(request_issue && entry_late_report[port_index_q]) +
          6'(check_late_drop && entry_late_report[check_index]) +
          6'($countones(demand_drop_onehot & entry_late_report)) +
          6'(port_late_accept && entry_late_report[port_index_q]) - 6'(queue_table_late_valid_s12);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_table_late_valid_s12 |-> late_pending != '0);

  assert property (@(posedge clk) disable iff (!rst_n) late_pending <= 6'(QUEUE_ENTRIES + 4));

  // demanded entries
  logic [QUEUE_ENTRIES-1:0] entry_live;
  logic [QUEUE_ENTRIES-1:0] entry_droppable;

  always_comb begin
    for (int i = 0; i < QUEUE_ENTRIES; i++) begin
      entry_live[i] = state_q[i] != STATE_FREE;
      entry_droppable[i] = demanded[i] && (state_q[i] == STATE_READY) && !presented_q[i];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (demanded & ~entry_live) == '0);

  assert property (@(posedge clk) disable iff (!rst_n) (demanded & entry_probation) == '0);

  assert property (@(posedge clk) disable iff (!rst_n)
                   (demanded & (entry_track_only | entry_hop)) == '0);

  // a demanded entry stays demanded until it leaves or takes a continuation
  assert property (@(posedge clk) disable iff (!rst_n) (($past(
      demanded
  ) & entry_live & ~entry_track_only & ~entry_hop) & ~demanded) == '0);

  // never loaded, never issued
  assert property (@(posedge clk) disable iff (!rst_n) port_load_entry |-> !demanded[present_index]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   port_load_bypass |-> !demanded[response_index]);

  assert property (@(posedge clk) disable iff (!rst_n) request_issue |-> !demanded[port_index_q]);

  // at most one drop a cycle, of a ready entry that is not presented
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(demand_drop_onehot));

  assert property (@(posedge clk) disable iff (!rst_n)
                   (demand_drop_onehot & ~entry_droppable) == '0);

  assert property (@(posedge clk) disable iff (!rst_n)
                   (entry_droppable != '0) && !context_kill |-> demand_drop_onehot != '0);

  assert property (@(posedge clk) disable iff (!rst_n) (demand_drop_onehot != '0) |=> (($past(
      demand_drop_onehot
  ) & entry_live) == '0));

  // cancel from the first demanded cycle, held to the handshake by the port assertions above
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_l1_req_valid_s12 && presented_q[port_index_q] && demanded[port_index_q]
                   |-> queue_l1_req_cancel_s12);

  // dtlb probe handshake
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_dtlb_req_valid_s10 && !dtlb_queue_req_ready_s10 |=>
                   queue_dtlb_req_valid_s10 && $stable(
      queue_dtlb_req_s10
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
                   dtlb_queue_rsp_valid_s11 |-> probe_outstanding != '0);

  // apb hold
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_queue_hold_req && (!queue_l1_req_valid_s12 || l1_queue_req_ready_s12)
                   |-> queue_regs_hold_ack);

  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_queue_hold_req && !queue_l1_req_valid_s12 |=> !queue_l1_req_valid_s12);

  assert property (@(posedge clk) disable iff (!rst_n) queue_regs_hold_ack |-> regs_queue_hold_req);

  assert property (@(posedge clk) disable iff (!rst_n) !verdict_overflow);

  // friendly capture: asked for baseline l1 entries only, answered before the first present
  assert property (@(posedge clk) disable iff (!rst_n)
                   friendly_request_load |-> insert_allocate &&
                       (arbiter_queue_candidate_s9.engine != ENGINE_CORR) &&
                       (arbiter_queue_candidate_s9.level == LEVEL_L1));

  assert property (@(posedge clk) disable iff (!rst_n)
                   friendly_request_load |=> friendly_request_valid_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   friendly_request_valid_q |-> (state_q[friendly_request_index_q] != STATE_FREE) &&
                       !presented_q[friendly_request_index_q] &&
                       !entry_track_only[friendly_request_index_q]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   friendly_capture |-> friendly_request_valid_q);

  // a friendly trigger reaches the tracker only with its qualifying words
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_tracker_alloc_valid_s12 &&
                       queue_tracker_alloc_s12.trigger.kind == TRACK_FRIENDLY |->
                       queue_tracker_alloc_s12.trigger.detail.friendly.word_mask != '0);

  assert property (@(posedge clk) disable iff (!rst_n) flushed_backlog_q < 6'd16);

  // invariants that close the formal induction
  localparam logic [1:0] STATE_PROBING = 2'd2;
  localparam int unsigned SLOTS = 4;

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

  // physical pages the dtlb has returned on a hit
  bit hit_page[logic [PPN_W-1:0]];
  int probes_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_page.delete();
      probes_open <= 0;
    end else begin
      if (dtlb_queue_rsp_valid_s11 && dtlb_queue_rsp_s11.status == TLB_HIT) begin
        hit_page[dtlb_queue_rsp_s11.ppn] = 1'b1;
      end
      probes_open <= probes_open + int'(queue_dtlb_req_valid_s10 && dtlb_queue_req_ready_s10) -
          int'(dtlb_queue_rsp_valid_s11);
    end
  end

  logic [QUEUE_ENTRIES-1:0] entry_translated;
  logic [SLOTS-1:0] slot_held;
  logic age_cycle;
  logic slot_bad;
  logic entry_bad;
  logic page_unseen;

  always_comb begin
    for (int i = 0; i < QUEUE_ENTRIES; i++) begin
      entry_translated[i] = (state_q[i] == STATE_READY) && !entry_track_only[i];
    end
    for (int k = 0; k < SLOTS; k++) begin
      slot_held[k] = slot_live_q[k] && (2'(k - int'(slot_head_q)) < probe_outstanding);
    end
    age_cycle = 1'b0;
    for (int i = 0; i < QUEUE_ENTRIES; i++) begin
      for (int j = i + 1; j < QUEUE_ENTRIES; j++) begin
        for (int k = j + 1; k < QUEUE_ENTRIES; k++) begin
          age_cycle = age_cycle ||
              (age_older_q[i][j] && age_older_q[j][k] && !age_older_q[i][k]) ||
              (!age_older_q[i][j] && !age_older_q[j][k] && age_older_q[i][k]);
        end
      end
    end
    slot_bad = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      slot_bad = slot_bad || (slot_held[k] && (state_q[slot_index_q[k]] != STATE_PROBING));
      slot_bad = slot_bad || (slot_held[k] && probe_valid_q && probe_live_q &&
          (slot_index_q[k] == probe_index_q));
      for (int m = k + 1; m < SLOTS; m++) begin
        slot_bad = slot_bad ||
            (slot_held[k] && slot_held[m] && (slot_index_q[k] == slot_index_q[m]));
      end
    end
    entry_bad   = 1'b0;
    page_unseen = port_valid_q && !hit_page.exists(queue_l1_req_s12.pline[PLINE_W-1:PAGE_LINE_W]);
    for (int i = 0; i < QUEUE_ENTRIES; i++) begin
      entry_bad = entry_bad || (presented_q[i] &&
          !(port_valid_q && !port_cancel_q && (port_index_q == ($clog2(QUEUE_ENTRIES))'(i))));
      entry_bad = entry_bad || (recheck_q[i] && !(entry_translated[i] && !presented_q[i]));
      entry_bad = entry_bad || (entry_translated[i] && !recheck_q[i] && !regs_queue_cfg_changed &&
          !line_allowed(regs_all_cfg, entry_line[i], entry_requester[i]));
      page_unseen = page_unseen ||
          (entry_translated[i] && !hit_page.exists(entry_line[i][PLINE_W-1:PAGE_LINE_W]));
    end
  end

  age_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) !age_cycle);
  report_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(verdict_count_q) + $countones(
      entry_live
  ) <= QUEUE_ENTRIES + 1);
  slot_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   int'(probe_outstanding) + int'(probe_valid_q) <= SLOTS);
  slot_outstanding_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(probe_outstanding) == probes_open);
  slot_pointers_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot_tail_q == slot_head_q + 2'(probe_outstanding));
  probe_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) probe_first_q |-> probe_valid_q);
  probe_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   probe_valid_q && probe_live_q |-> state_q[probe_index_q] == STATE_PROBING);
  slot_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_bad);
  port_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   port_valid_q && !port_cancel_q |-> (port_ctx_q == control_ctx_q) &&
                       (port_priv_q == control_priv_q) && entry_translated[port_index_q] &&
                       presented_q[port_index_q]);
  port_allowed_a :
  assert property (@(posedge clk) disable iff (!rst_n) port_valid_q |-> line_allowed(
      regs_all_cfg, queue_l1_req_s12.pline, queue_l1_req_s12.requester
  ));
  port_empty_changed_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_queue_cfg_changed |-> !port_valid_q);
  entry_state_a :
  assert property (@(posedge clk) disable iff (!rst_n) !entry_bad);
  page_seen_a :
  assert property (@(posedge clk) disable iff (!rst_n) !page_unseen);

  // entries that push a verdict, and the live set they leave for the next cycle
  localparam int unsigned LANE_ISSUE = 0;
  localparam int unsigned LANE_RESPONSE = 1;
  localparam int unsigned LANE_PROBE = 2;
  localparam int unsigned LANE_DEMANDED = 3;

  logic [QUEUE_ENTRIES-1:0] report_issue;
  logic [QUEUE_ENTRIES-1:0] report_response;
  logic [QUEUE_ENTRIES-1:0] report_probe;
  logic [QUEUE_ENTRIES-1:0] report_demanded;
  logic [QUEUE_ENTRIES-1:0] report_entries;
  logic report_overlap;
  logic [QUEUE_ENTRIES-1:0] live_bound;

  always_comb begin
    report_issue = '0;
    report_issue[port_index_q] = report_valid[LANE_ISSUE];
    report_response = '0;
    report_response[response_index] = report_valid[LANE_RESPONSE];
    report_probe = '0;
    report_probe[check_index] = report_valid[LANE_PROBE];
    report_demanded = report_valid[LANE_DEMANDED] ? demand_drop_onehot : '0;
    report_entries = report_issue | report_response | report_probe | report_demanded;
    report_overlap = ((report_issue & (report_response | report_probe | report_demanded)) |
                      (report_response & (report_probe | report_demanded)) |
                      (report_probe & report_demanded)) != '0;
    live_bound = (entry_live & ~report_entries) | allocate_onehot;
  end

  report_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n) !report_overlap);
  report_live_a :
  assert property (@(posedge clk) disable iff (!rst_n) (report_entries & ~entry_live) == '0);
  report_leave_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (entry_live & ~$past(
      live_bound
  )) == '0);

  // the same in numbers
  int report_lanes;
  int bound_count;

  always_comb begin
    report_lanes = $countones(report_valid);
    bound_count  = $countones(live_bound);
  end

  report_lanes_a :
  assert property (@(posedge clk) disable iff (!rst_n) report_lanes <= $countones(entry_live));
  report_sum_a :
  assert property (@(posedge clk) disable iff (!rst_n) bound_count + report_lanes <= $countones(
      entry_live
  ) + int'(insert_allocate));
  report_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> $countones(
      entry_live
  ) <= $past(
      bound_count
  ));

endmodule

bind cpf_prefetch_queue cpf_prefetch_queue_chk u_prefetch_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .regs_all_cfg(regs_all_cfg),
    .ingest_all_control_s2(control),
    .arbiter_queue_candidate_s9(arbiter_queue_candidate_s9),
    .queue_dtlb_req_valid_s10(queue_dtlb_req_valid_s10),
    .dtlb_queue_req_ready_s10(dtlb_queue_req_ready_s10),
    .queue_dtlb_req_s10(queue_dtlb_req_s10),
    .dtlb_queue_rsp_valid_s11(dtlb_queue_rsp_valid_s11),
    .dtlb_queue_rsp_s11(dtlb_queue_rsp_s11),
    .queue_l1_req_valid_s12(queue_l1_req_valid_s12),
    .l1_queue_req_ready_s12(l1_queue_req_ready_s12),
    .queue_l1_req_s12(queue_l1_req_s12),
    .queue_l1_req_cancel_s12(queue_l1_req_cancel_s12),
    .regs_queue_hold_req(regs_queue_hold_req),
    .queue_regs_hold_ack(queue_regs_hold_ack),
    .state_q(state_q),
    .presented_q(presented_q),
    .entry_line({
      entry_q[15].line,
      entry_q[14].line,
      entry_q[13].line,
      entry_q[12].line,
      entry_q[11].line,
      entry_q[10].line,
      entry_q[9].line,
      entry_q[8].line,
      entry_q[7].line,
      entry_q[6].line,
      entry_q[5].line,
      entry_q[4].line,
      entry_q[3].line,
      entry_q[2].line,
      entry_q[1].line,
      entry_q[0].line
    }),
    .entry_hash({
      entry_q[15].hash,
      entry_q[14].hash,
      entry_q[13].hash,
      entry_q[12].hash,
      entry_q[11].hash,
      entry_q[10].hash,
      entry_q[9].hash,
      entry_q[8].hash,
      entry_q[7].hash,
      entry_q[6].hash,
      entry_q[5].hash,
      entry_q[4].hash,
      entry_q[3].hash,
      entry_q[2].hash,
      entry_q[1].hash,
      entry_q[0].hash
    }),
    .entry_probation({
      entry_q[15].probation,
      entry_q[14].probation,
      entry_q[13].probation,
      entry_q[12].probation,
      entry_q[11].probation,
      entry_q[10].probation,
      entry_q[9].probation,
      entry_q[8].probation,
      entry_q[7].probation,
      entry_q[6].probation,
      entry_q[5].probation,
      entry_q[4].probation,
      entry_q[3].probation,
      entry_q[2].probation,
      entry_q[1].probation,
      entry_q[0].probation
    }),
    .entry_track_only({
      entry_q[15].track_only,
      entry_q[14].track_only,
      entry_q[13].track_only,
      entry_q[12].track_only,
      entry_q[11].track_only,
      entry_q[10].track_only,
      entry_q[9].track_only,
      entry_q[8].track_only,
      entry_q[7].track_only,
      entry_q[6].track_only,
      entry_q[5].track_only,
      entry_q[4].track_only,
      entry_q[3].track_only,
      entry_q[2].track_only,
      entry_q[1].track_only,
      entry_q[0].track_only
    }),
    .port_index_q(port_index_q),
    .port_ctx_q(port_ctx_q),
    .port_priv_q(port_priv_q),
    .insert_allocate(insert_allocate),
    .allocate_onehot(allocate_onehot),
    .response_active(response_active),
    .response_index(response_index),
    .response_fault(response_fault),
    .response_root_valid(response_entry.root_valid),
    .response_requester(response_entry.requester),
    .response_verdict_valid(response_verdict_valid),
    .probe_outstanding(u_probe.slot_count_q),
    .verdict_overflow(verdict_overflow),
    .queue_table_late_valid_s12(queue_table_late_valid_s12),
    .queue_table_late_s12(queue_table_late_s12),
    .check_drop(check_drop),
    .check_late_drop(check_late_drop),
    .check_index(check_index),
    .entry_late_report({
      entry_q[15].late_report,
      entry_q[14].late_report,
      entry_q[13].late_report,
      entry_q[12].late_report,
      entry_q[11].late_report,
      entry_q[10].late_report,
      entry_q[9].late_report,
      entry_q[8].late_report,
      entry_q[7].late_report,
      entry_q[6].late_report,
      entry_q[5].late_report,
      entry_q[4].late_report,
      entry_q[3].late_report,
      entry_q[2].late_report,
      entry_q[1].late_report,
      entry_q[0].late_report
    }),
    .flushed_backlog_q(u_events.flushed_backlog_q),
    .queue_tracker_alloc_valid_s12(queue_tracker_alloc_valid_s12),
    .queue_tracker_alloc_s12(queue_tracker_alloc_s12),
    .tracker_queue_valid_s11(tracker_queue_valid_s11),
    .tracker_queue_pline_s11(tracker_queue_pline_s11),
    .response_ready(response_ready),
    .response_pline(response_pline),
    .friendly_request_load(u_friendly.request_load),
    .friendly_request_valid_q(u_friendly.request_valid_q),
    .friendly_request_index_q(u_friendly.request_index_q),
    .friendly_capture(u_friendly.capture),
    .context_kill(context_kill),
    .demanded(demanded),
    .entry_hop(entry_hop),
    .demand_drop_onehot(demand_drop_onehot),
    .port_load_entry(port_load_entry),
    .port_load_bypass(port_load_bypass),
    .present_index(present_index),
    .port_late_accept(port_late_accept),
    .recheck_q(recheck_q),
    .entry_requester({
      entry_q[15].requester,
      entry_q[14].requester,
      entry_q[13].requester,
      entry_q[12].requester,
      entry_q[11].requester,
      entry_q[10].requester,
      entry_q[9].requester,
      entry_q[8].requester,
      entry_q[7].requester,
      entry_q[6].requester,
      entry_q[5].requester,
      entry_q[4].requester,
      entry_q[3].requester,
      entry_q[2].requester,
      entry_q[1].requester,
      entry_q[0].requester
    }),
    .port_valid_q(u_port.port_valid_q),
    .port_cancel_q(u_port.port_cancel_q),
    .control_ctx_q(control_ctx_q),
    .control_priv_q(control_priv_q),
    .regs_queue_cfg_changed(regs_queue_cfg_changed),
    .probe_valid_q(u_probe.probe_valid_q),
    .probe_live_q(u_probe.probe_live_q),
    .probe_first_q(u_probe.probe_first_q),
    .probe_index_q(u_probe.probe_index_q),
    .slot_live_q(u_probe.slot_live_q),
    .slot_index_q(u_probe.slot_index_q),
    .slot_head_q(u_probe.slot_head_q),
    .slot_tail_q(u_probe.slot_tail_q),
    .age_older_q(u_age.older_q),
    .verdict_count_q(u_verdicts.u_verdict_fifo.count_q),
    .report_valid(u_verdicts.report_valid[3:0])
);
