module cpf_queue_insert
  import cpf_pkg::*;
#(
    parameter int unsigned ENTRIES = QUEUE_ENTRIES
) (
    // the shared configuration, control and entry structs are read only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input cpf_cfg_t regs_all_cfg,
    input cpf_control_t ingest_all_control_s2,
    input cpf_queue_entry_t [ENTRIES-1:0] queue_insert_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CTX_W-1:0] queue_insert_ctx,
    input logic [ENTRIES-1:0] queue_insert_live,
    input logic [ENTRIES-1:0] queue_insert_ready,
    input logic [ENTRIES-1:0] queue_insert_hop,
    input logic arbiter_queue_valid_s9,
    input cpf_candidate_t arbiter_queue_candidate_s9,
    output logic [ENTRIES-1:0] insert_queue_free_onehot_s9,
    output logic insert_queue_new_s9,
    output logic insert_queue_allocate_s9,
    output logic [ENTRIES-1:0] insert_queue_allocate_onehot_s9,
    output cpf_queue_entry_t insert_queue_entry_s9,
    output logic [ENTRIES-1:0] insert_queue_attach_onehot_s9,
    output logic insert_queue_flushed_s9,
    output logic insert_queue_decrement_s9,
    output cpf_event_e insert_queue_event_s9
);

  localparam int unsigned LINE_TAG_W = SV48_VA_W - LINE_OFF_W;

  // views of shared structs, each read only in part
  /* verilator lint_off UNUSEDSIGNAL */
  cpf_control_t control;
  cpf_candidate_t candidate;
  /* verilator lint_on UNUSEDSIGNAL */
  cpf_queue_entry_t [ENTRIES-1:0] entry_q;

  assign control   = ingest_all_control_s2;
  assign candidate = arbiter_queue_candidate_s9;
  assign entry_q   = queue_insert_entry;

  // matches with the live entries
  logic [LINE_TAG_W-1:0] candidate_line;
  logic [FILTER_HASH_W-1:0] candidate_hash;
  logic candidate_context_match;
  logic [ENTRIES-1:0] line_match;
  logic [ENTRIES-1:0] hash_match;
  logic [ENTRIES-1:0] duplicate_match;
  logic [ENTRIES-1:0] attach_target;
  logic [ENTRIES-1:0] free_onehot;
  logic queue_full;

  assign candidate_line = candidate.addr[SV48_VA_W-1:LINE_OFF_W];
  assign candidate_hash = cpf_filter_hash(candidate.addr[VA_W-1:LINE_OFF_W], candidate.ctx);

  assign candidate_context_match = candidate.ctx == queue_insert_ctx;

  // A translated entry keeps only the filter hash of its virtual line and is matched by it,
  // so a continuation attaches to untranslated entries only, on the full line.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      line_match[i] = queue_insert_live[i] && !queue_insert_ready[i] && !entry_q[i].probation &&
          (entry_q[i].line[LINE_TAG_W-1:0] == candidate_line);
      hash_match[i] = queue_insert_ready[i] && !entry_q[i].probation &&
          (entry_q[i].hash == candidate_hash);
      duplicate_match[i] = candidate_context_match && (line_match[i] || hash_match[i]);
      attach_target[i] = candidate_context_match && line_match[i] && !queue_insert_hop[i];
    end
    free_onehot = ENTRIES'(cpf_lowest_onehot(PICK_W'(~queue_insert_live)));
  end

  assign queue_full = &queue_insert_live;

  // checks and outcome
  logic insert_flushed;
  logic insert_context;
  logic insert_noncanonical;
  logic insert_first_page;
  logic insert_page_cross;
  logic insert_duplicate_queue;
  logic insert_duplicate_line;
  logic insert_checked;
  logic insert_new;
  logic insert_track_only;
  logic insert_allocate;
  logic [ENTRIES-1:0] allocate_onehot;
  logic attach_hop;
  logic [ENTRIES-1:0] attach_onehot;
  cpf_event_e insert_event;
  cpf_queue_entry_t insert_entry;

  always_comb begin
    insert_flushed = control.flush ||
        (control.invalidate && (candidate.ctx == control.invalidate_ctx));
    insert_context = (candidate.ctx != control.ctx) || (candidate.priv != control.priv);
    insert_noncanonical = !cpf_canonical(candidate.addr);
    insert_first_page = candidate.addr[VA_W-1:PAGE_OFF_W] == '0;
    insert_page_cross = (candidate.engine != ENGINE_CORR) && !regs_all_cfg.page_cross_allow &&
        candidate.page_cross;
    insert_duplicate_queue = !candidate.probation && (|duplicate_match);
    insert_duplicate_line = candidate_context_match && (|line_match);

    insert_checked = arbiter_queue_valid_s9 && !insert_flushed && !insert_context &&
        !insert_noncanonical && !insert_first_page && !insert_page_cross;
    insert_new = insert_checked && !insert_duplicate_queue && !queue_full;

    // a hop at l1 that meets only translated entries by hash keeps its continuation in a
    // track-only entry, since the hash cannot tell whether the line is its own
    insert_track_only = insert_checked && insert_duplicate_queue && !insert_duplicate_line &&
        candidate.hop_valid && (candidate.level == LEVEL_L1) && !queue_full;
    insert_allocate = insert_new || insert_track_only;
    allocate_onehot = insert_allocate ? free_onehot : '0;

    // a hop that duplicates an untranslated line hands its continuation to that entry
    attach_hop = insert_checked && !candidate.probation && candidate.hop_valid && (|attach_target);
    attach_onehot = attach_hop ? attach_target : '0;

    if (insert_context) begin
      insert_event = EV_CONTEXT;
    end else if (insert_noncanonical) begin
      insert_event = EV_NONCANONICAL;
    end else if (insert_first_page) begin
      insert_event = EV_FIRST_PAGE;
    end else if (insert_page_cross) begin
      insert_event = EV_PAGE_CROSS;
    end else if (insert_duplicate_queue) begin
      insert_event = EV_DUP_QUEUE;
    end else begin
      insert_event = EV_QUEUE_FULL;
    end

    insert_entry.line = PLINE_W'(candidate_line);
    insert_entry.hash = candidate_hash;
    insert_entry.requester = cpf_candidate_requester(candidate.engine, candidate.trigger);
    insert_entry.load_id = (insert_entry.requester == REQ_STRIDE) ?
        candidate.trigger_cpc[LOAD_ID_W-1:0] : '0;
    insert_entry.level = candidate.level;
    insert_entry.probation = candidate.probation;
    insert_entry.root_valid = candidate.root_valid;
    insert_entry.root_index = candidate.root_index;
    insert_entry.late_report = candidate.late_report;
    insert_entry.trigger_valid = candidate.hop_valid || candidate.friendly_valid;
    insert_entry.trigger = candidate.hop_valid ? cpf_track_hop(candidate.hop) :
        cpf_track_friendly(candidate.friendly);
    insert_entry.track_only = insert_track_only;
  end

  assign insert_queue_free_onehot_s9 = free_onehot;
  assign insert_queue_new_s9 = insert_new;
  assign insert_queue_allocate_s9 = insert_allocate;
  assign insert_queue_allocate_onehot_s9 = allocate_onehot;
  assign insert_queue_entry_s9 = insert_entry;
  assign insert_queue_attach_onehot_s9 = attach_onehot;
  assign insert_queue_flushed_s9 = insert_flushed;
  assign insert_queue_decrement_s9 = arbiter_queue_valid_s9 && !insert_flushed &&
      !insert_context && insert_noncanonical && candidate.root_valid;
  assign insert_queue_event_s9 = insert_event;

endmodule
