module cpf_formal_prefetch_queue
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t cfg_written,
    input logic regs_queue_hold_req,
    input cpf_control_t ingest_all_control_s2,
    input logic arbiter_queue_valid_s9,
    input cpf_candidate_t arbiter_queue_candidate_s9,
    input logic [1:0] l1_queue_demand_valid_s0,
    input cpf_demand_t [1:0] l1_queue_demand_s0,
    input logic dtlb_queue_req_ready_s10,
    input logic dtlb_queue_rsp_valid_s11,
    input cpf_tlb_rsp_t dtlb_queue_rsp_s11,
    input logic l1_queue_req_ready_s12,
    input logic tracker_queue_check_hit_s11,
    input logic tracker_queue_alloc_ready_s12,
    input cpf_ct_friendly_result_t table_queue_friendly_result_s10,
    input logic [WORDS_PER_LINE-1:0] extractor_queue_friendly_word_mask_s10,
    input logic [PPN_W-1:0] watched_ppn
);

  localparam int unsigned PROBE_LIMIT = 4;
  localparam int unsigned OUTSTANDING_W = 3;
  localparam int unsigned PAGE_LINE_W = PAGE_OFF_W - LINE_OFF_W;

  cpf_cfg_t regs_all_cfg;
  logic regs_queue_cfg_changed;
  logic queue_dtlb_req_valid_s10;
  cpf_tlb_req_t queue_dtlb_req_s10;
  logic queue_l1_req_valid_s12;
  cpf_request_t queue_l1_req_s12;
  logic queue_l1_req_cancel_s12;
  logic queue_tracker_check_valid_s11;
  logic [PLINE_W-1:0] queue_tracker_check_pline_s11;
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
  logic queue_regs_hold_ack;
  cpf_events_t queue_regs_events;

  cpf_prefetch_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingest_all_control_s2(ingest_all_control_s2),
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
      .queue_tracker_check_valid_s11(queue_tracker_check_valid_s11),
      .queue_tracker_check_pline_s11(queue_tracker_check_pline_s11),
      .tracker_queue_check_hit_s11(tracker_queue_check_hit_s11),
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

  always_comb begin
    if (rst_n && started_q) begin
      valid_held_a : assert (!request_wait_q || queue_l1_req_valid_s12);
      request_stable_a : assert (!request_wait_q || queue_l1_req_s12 == request_q);
      cancel_valid_a : assert (!queue_l1_req_cancel_s12 || queue_l1_req_valid_s12);
      cancel_held_a : assert (!cancel_wait_q || queue_l1_req_cancel_s12);
      probe_held_a : assert (!probe_wait_q || queue_dtlb_req_valid_s10);
      probe_stable_a : assert (!probe_wait_q || queue_dtlb_req_s10 == probe_q);
      probe_limit_a : assert (outstanding_q <= OUTSTANDING_W'(PROBE_LIMIT));
      issue_window_a : assert (!issue || (issue_enabled && issue_inside));
      issue_after_hit_a : assert (!(issue && issue_ppn == watched_ppn) || watched_hit_q);
      verdict_kept_a : assert (!u_queue.verdict_overflow);
      filter_drop_probing_a :
      assert (!u_queue.check_drop ||
              (u_queue.state_q[u_queue.check_index] == 2'd2 &&
               !u_queue.check_entry.probation && !u_queue.check_entry.track_only));
    end
  end

  // translated entries hold distinct physical lines
  logic [QUEUE_ENTRIES-1:0] translated;
  logic [QUEUE_ENTRIES-1:0][PLINE_W-1:0] entry_pline;

  always_comb begin
    for (int index = 0; index < QUEUE_ENTRIES; index++) begin
      translated[index]  = u_queue.entry_ready[index] && !u_queue.entry_q[index].track_only;
      entry_pline[index] = u_queue.entry_q[index].line;
    end
  end

  for (genvar first = 0; first < QUEUE_ENTRIES; first++) begin : g_first
    for (genvar second = first + 1; second < QUEUE_ENTRIES; second++) begin : g_second
      always_comb begin
        if (rst_n && started_q) begin
          line_once_a :
          assert (!(translated[first] && translated[second]) ||
                  entry_pline[first] != entry_pline[second]);
        end
      end
    end
  end

endmodule
