module cpf_pf_tracker
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // the shared configuration and control structs are read only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input cpf_cfg_t regs_all_cfg,
    input cpf_control_t ingest_all_control_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic extractor_tracker_lookup_valid_s1,
    input logic [PLINE_W-1:0] extractor_tracker_pline_s1,
    output logic tracker_extractor_hit_s1,
    output cpf_track_t tracker_extractor_entry_s1,
    output logic [TRACKER_ENTRIES-1:0] tracker_queue_valid_s11,
    output logic [TRACKER_ENTRIES-1:0][PLINE_W-1:0] tracker_queue_pline_s11,
    input logic queue_tracker_alloc_valid_s12,
    input cpf_track_t queue_tracker_alloc_s12,
    output logic tracker_queue_alloc_ready_s12,
    output cpf_events_t tracker_regs_events
);

  localparam int unsigned FLUSH_COUNT_W = 6;
  localparam logic [EVENT_INC_W-1:0] EVENT_MAX = '1;

  // ages count ticks of a shared 16-cycle timer
  localparam int unsigned AGE_UNIT_W = 4;
  localparam int unsigned AGE_W = TRACKER_AGE_W - AGE_UNIT_W;

  // tracker entry, without context or privilege
  // a change of either drops every entry, so the registered copies of the cycle before stand in
  // for both
  typedef struct packed {
    logic [PLINE_W-1:0] pline;
    cpf_track_trigger_t trigger;
  } tracker_entry_t;

  logic [TRACKER_ENTRIES-1:0] valid_q;
  tracker_entry_t [TRACKER_ENTRIES-1:0] entry_q;
  logic [TRACKER_ENTRIES-1:0][AGE_W-1:0] age_q;
  logic [AGE_UNIT_W-1:0] age_timer_q;
  logic age_tick;

  // the control struct is read only in part
  /* verilator lint_off UNUSEDSIGNAL */
  cpf_control_t control;
  /* verilator lint_on UNUSEDSIGNAL */
  cpf_track_t alloc;

  assign control = ingest_all_control_s2;
  assign alloc   = queue_tracker_alloc_s12;

  // previous context tag and privilege
  logic [CTX_W-1:0] control_ctx_q;
  logic [PRIV_W-1:0] control_priv_q;
  logic context_change;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_ctx_q  <= '0;
      control_priv_q <= '0;
    end else begin
      control_ctx_q  <= control.ctx;
      control_priv_q <= control.priv;
    end
  end

  assign context_change = (control_ctx_q != control.ctx) || (control_priv_q != control.priv) ||
      (control.invalidate && (control_ctx_q == control.invalidate_ctx));

  // fill lookup
  logic [TRACKER_ENTRIES-1:0] fill_match;

  tracker_entry_t fill_entry;

  always_comb begin
    fill_entry = '0;
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      fill_match[i] = extractor_tracker_lookup_valid_s1 && valid_q[i] &&
          (entry_q[i].pline == extractor_tracker_pline_s1);
      fill_entry = fill_entry | (fill_match[i] ? entry_q[i] : '0);
    end
    tracker_extractor_entry_s1.pline = fill_entry.pline;
    tracker_extractor_entry_s1.ctx = control_ctx_q;
    tracker_extractor_entry_s1.priv = control_priv_q;
    tracker_extractor_entry_s1.trigger = fill_entry.trigger;
  end

  assign tracker_extractor_hit_s1 = |fill_match;

  // entries for the queue's duplicate check
  // The queue compares its translated line with these flops itself, because a compare here
  // would put the DTLB response, this unit and the queue's response checks in one cycle.
  always_comb begin
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      tracker_queue_valid_s11[i] = valid_q[i];
      tracker_queue_pline_s11[i] = entry_q[i].pline;
    end
  end

  // frees
  logic [TRACKER_ENTRIES-1:0] entry_expired;
  logic [TRACKER_ENTRIES-1:0] entry_dropped;
  logic [TRACKER_ENTRIES-1:0] entry_freed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_timer_q <= '0;
    end else begin
      age_timer_q <= age_timer_q + 1'b1;
    end
  end

  assign age_tick = &age_timer_q;

  // an entry expires at the tick that finds its count at tracker_age / 16, so it lives
  // between 16 * (tracker_age / 16) + 1 and 16 * (tracker_age / 16) + 16 cycles
  always_comb begin
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      entry_expired[i] = valid_q[i] && age_tick &&
          (age_q[i] >= regs_all_cfg.tracker_age[TRACKER_AGE_W-1:AGE_UNIT_W]);
      entry_dropped[i] = valid_q[i] && !fill_match[i] &&
          ((control.flush && (entry_q[i].trigger.kind == TRACK_HOP)) || context_change);
      entry_freed[i] = fill_match[i] || entry_expired[i] || entry_dropped[i];
    end
  end

  // allocation, or merge into the live entry of the same line
  logic alloc_stale;
  logic [TRACKER_ENTRIES-1:0] merge_match;
  logic [TRACKER_ENTRIES-1:0] free_onehot;
  logic alloc_merge;
  logic alloc_write;
  logic alloc_refused;

  always_comb begin
    alloc_stale = (control.flush && (alloc.trigger.kind == TRACK_HOP)) ||
        (alloc.ctx != control.ctx) ||
        (alloc.priv != control.priv) ||
        (control.invalidate && (alloc.ctx == control.invalidate_ctx));
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      merge_match[i] = valid_q[i] && !entry_freed[i] && (entry_q[i].pline == alloc.pline);
    end
    free_onehot = TRACKER_ENTRIES'(cpf_lowest_onehot(PICK_W'(~valid_q)));
    alloc_merge = queue_tracker_alloc_valid_s12 && !alloc_stale && (|merge_match);
    alloc_write = queue_tracker_alloc_valid_s12 && !alloc_stale && !(|merge_match) &&
        (|free_onehot);
    alloc_refused = queue_tracker_alloc_valid_s12 && !alloc_stale && !(|merge_match) &&
        !(|free_onehot);
  end

  assign tracker_queue_alloc_ready_s12 = |free_onehot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      age_q   <= '0;
    end else begin
      for (int i = 0; i < TRACKER_ENTRIES; i++) begin
        if (alloc_write && free_onehot[i]) begin
          valid_q[i] <= 1'b1;
          age_q[i]   <= '0;
        end else if (entry_freed[i]) begin
          valid_q[i] <= 1'b0;
        end else if (alloc_merge && merge_match[i]) begin
          age_q[i] <= '0;
        end else if (valid_q[i] && age_tick) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
      end
    end
  end

  // a merged hop replaces a friendly trigger, since the fill would continue the hop only
  always_ff @(posedge clk) begin
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      if (alloc_write && free_onehot[i]) begin
        entry_q[i].pline   <= alloc.pline;
        entry_q[i].trigger <= alloc.trigger;
      end else if (alloc_merge && merge_match[i] && (entry_q[i].trigger.kind == TRACK_FRIENDLY) &&
                   (alloc.trigger.kind == TRACK_HOP)) begin
        entry_q[i].trigger <= alloc.trigger;
      end
    end
  end

  // events
  cpf_events_t events_next;
  logic [FLUSH_COUNT_W-1:0] flushed_backlog_q;
  logic [FLUSH_COUNT_W-1:0] flushed_total;
  logic [FLUSH_COUNT_W-1:0] flushed_reported;

  always_comb begin
    events_next = '0;
    events_next[EV_TRACKER_FULL] = EVENT_INC_W'(alloc_refused);
    flushed_total = flushed_backlog_q + FLUSH_COUNT_W'($countones(entry_dropped)) +
        FLUSH_COUNT_W'(queue_tracker_alloc_valid_s12 && alloc_stale);
    flushed_reported = (flushed_total > FLUSH_COUNT_W'(EVENT_MAX)) ?
        FLUSH_COUNT_W'(EVENT_MAX) : flushed_total;
    events_next[EV_FLUSHED] = flushed_reported[EVENT_INC_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_backlog_q   <= '0;
      tracker_regs_events <= '0;
    end else begin
      flushed_backlog_q   <= flushed_total - flushed_reported;
      tracker_regs_events <= events_next;
    end
  end

endmodule
