module cpf_data_extractor
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input logic l1_extractor_fill_valid_s0,
    input cpf_fill_t l1_extractor_fill_s0,
    input cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2,
    input cpf_control_t ingest_all_control_s2,
    output logic [FILL_PORTS-1:0] extractor_table_lookup_valid_s1,
    output cpf_ct_lookup_t [FILL_PORTS-1:0] extractor_table_lookup_s1,
    input cpf_ct_fill_result_t [FILL_PORTS-1:0] table_extractor_result_s1,
    output logic extractor_table_friendly_s1,
    output logic extractor_tracker_lookup_valid_s1,
    output logic [PLINE_W-1:0] extractor_tracker_pline_s1,
    input logic tracker_extractor_hit_s1,
    input cpf_track_t tracker_extractor_entry_s1,
    output logic extractor_executor_start_valid_s2,
    output cpf_start_t extractor_executor_start_s2,
    output cpf_ct_lookup_t extractor_executor_start_lookup_s2,
    input logic executor_extractor_start_ready_s2,
    input logic queue_extractor_friendly_valid_s10,
    input cpf_friendly_key_t queue_extractor_friendly_key_s10,
    output logic [WORDS_PER_LINE-1:0] extractor_queue_friendly_word_mask_s10,
    output cpf_events_t extractor_regs_events
);

  localparam int unsigned PENDING_W = 8;
  localparam int unsigned ELEMENT_BYTES = 4;

  // a line with the byte offsets that still have to start a chain
  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic [LINE_BYTES-1:0] offsets;
    cpf_width_e width;
    logic sign;
    cpf_start_t start;
  } job_t;

  // root entry fields kept for a demand start
  typedef struct packed {
    logic [CT_IDX_W-1:0] index;
    logic [CPC_W-1:0] cpc;
    logic [PCTAG_W-1:0] pctag;
    cpf_producer_t producer;
    logic probation;
    logic late_report;
    cpf_slot_t [SLOTS-1:0] slot;
    logic second;
  } root_t;

  function automatic logic context_live(input logic [CTX_W-1:0] ctx, input logic [PRIV_W-1:0] priv,
                                        input logic flush, input logic [CTX_W-1:0] current_ctx,
                                        input logic [PRIV_W-1:0] current_priv);
    return !flush && (ctx == current_ctx) && (priv == current_priv);
  endfunction

  // stage 0: beat registered at the port
  logic beat_valid_q;
  cpf_fill_t beat_q;
  logic beat_asid_match_q;
  logic [CTX_W-1:0] beat_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= l1_extractor_fill_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (l1_extractor_fill_valid_s0) begin
      beat_q <= l1_extractor_fill_s0;
      beat_asid_match_q <= (l1_extractor_fill_s0.asid == ingest_all_control_s2.asid) &&
          (l1_extractor_fill_s0.priv == ingest_all_control_s2.priv);
      beat_ctx_q <= ingest_all_control_s2.ctx;
    end
  end

  // stage 1: tracker match and root lookup
  logic beat_poison_s1;
  logic demand_live_s1;
  logic tracker_used_s1;
  logic tracker_live_s1;
  logic demand_try_s1;
  logic demand_go_s1;
  logic track_go_s1;
  cpf_ct_fill_result_t root_s1;
  logic track_valid_q;
  cpf_ct_lookup_t track_lookup_s2;

  assign beat_poison_s1 = beat_valid_q && beat_q.poison;
  assign demand_live_s1 = beat_asid_match_q && context_live(
      beat_ctx_q,
      beat_q.priv,
      ingest_all_control_s2.flush,
      ingest_all_control_s2.ctx,
      ingest_all_control_s2.priv
  );

  assign extractor_tracker_lookup_valid_s1 = beat_valid_q;
  assign extractor_tracker_pline_s1 = beat_q.pline;

  always_comb begin
    extractor_table_lookup_valid_s1 = '0;
    extractor_table_lookup_s1 = '0;
    extractor_table_lookup_valid_s1[0] = beat_valid_q && beat_q.demand && !beat_q.poison &&
        demand_live_s1;
    extractor_table_lookup_s1[0].key.cpc = beat_q.cpc;
    extractor_table_lookup_s1[0].key.ctx = beat_ctx_q;
    extractor_table_lookup_s1[0].key.priv = beat_q.priv;
    extractor_table_lookup_valid_s1[1] = track_valid_q;
    extractor_table_lookup_s1[1] = track_lookup_s2;
  end

  // a tracker hit wins over the demand root of the same beat
  assign tracker_used_s1 = beat_valid_q && tracker_extractor_hit_s1 && !beat_q.poison;
  assign tracker_live_s1 = context_live(
      tracker_extractor_entry_s1.ctx,
      tracker_extractor_entry_s1.priv,
      ingest_all_control_s2.flush,
      ingest_all_control_s2.ctx,
      ingest_all_control_s2.priv
  );
  assign track_go_s1 = tracker_used_s1 && tracker_live_s1;
  assign demand_try_s1 = extractor_table_lookup_valid_s1[0] && !tracker_used_s1;

  assign root_s1 = table_extractor_result_s1[0];
  assign demand_go_s1 = demand_try_s1 && root_s1.hit && !root_s1.multiple &&
      !root_s1.entry.alias_mark && ((root_s1.entry.conf != '0) || root_s1.probation);

  // stage 1 registers, loaded on every beat to keep the lookup answers off the enables
  logic demand_valid_q;
  logic [LINE_W-1:0] line_q;
  root_t root_q;
  logic [LINE_OFF_W-1:0] demand_offset_q;
  logic [CTX_W-1:0] demand_ctx_q;
  logic [PRIV_W-1:0] demand_priv_q;
  cpf_track_t track_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demand_valid_q <= 1'b0;
      track_valid_q  <= 1'b0;
    end else begin
      demand_valid_q <= demand_go_s1;
      track_valid_q  <= track_go_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_q) begin
      line_q <= beat_q.data;
      root_q.index <= root_s1.index;
      root_q.cpc <= root_s1.entry.key.cpc;
      root_q.pctag <= root_s1.entry.key.pctag;
      root_q.producer <= root_s1.entry.producer;
      root_q.probation <= root_s1.probation;
      root_q.late_report <= root_s1.late_report;
      root_q.slot <= root_s1.entry.slot;
      root_q.second <= root_s1.second;
      demand_offset_q <= beat_q.offset;
      demand_ctx_q <= beat_ctx_q;
      demand_priv_q <= beat_q.priv;
      track_q <= tracker_extractor_entry_s1;
    end
  end

  // stage 2: tracker entry checked against the table by index
  cpf_ct_fill_result_t track_result_s2;
  logic track_live_s2;
  logic track_go_s2;
  logic demand_live_s2;
  logic demand_go_s2;
  job_t new_job_s2;
  logic new_valid_s2;
  logic new_go_s2;

  always_comb begin
    track_lookup_s2 = '0;
    track_lookup_s2.by_index = 1'b1;
    track_lookup_s2.key.ctx = track_q.ctx;
    track_lookup_s2.key.priv = track_q.priv;
    track_lookup_s2.index = track_q.trigger.index;
    track_lookup_s2.key.cpc = track_q.trigger.cpc;
    track_lookup_s2.key.pctag = track_q.trigger.pctag;
  end

  assign track_result_s2 = table_extractor_result_s1[1];
  assign track_live_s2 = context_live(
      track_q.ctx,
      track_q.priv,
      ingest_all_control_s2.flush,
      ingest_all_control_s2.ctx,
      ingest_all_control_s2.priv
  );
  assign track_go_s2 = track_valid_q && track_live_s2 && track_result_s2.hit &&
      !track_result_s2.entry.alias_mark &&
      ((track_result_s2.entry.conf != '0) || track_result_s2.probation) &&
      (new_job_s2.offsets != '0);

  // early turns: the table keeps each entry's turn count and answers early only off its turn, so
  // it is told of a live friendly job before the job's own verdict on the answer
  logic early_l2_s2;

  assign early_l2_s2 = track_result_s2.early;
  assign extractor_table_friendly_s1 = track_valid_q && track_live_s2 &&
      (track_q.trigger.kind == TRACK_FRIENDLY) &&
      (track_q.trigger.detail.friendly.word_mask != '0);

  assign demand_live_s2 = context_live(
      demand_ctx_q,
      demand_priv_q,
      ingest_all_control_s2.flush,
      ingest_all_control_s2.ctx,
      ingest_all_control_s2.priv
  );
  assign demand_go_s2 = demand_valid_q && demand_live_s2;

  // one beat gives either a demand job or a tracker job, never both
  // friendly lines start at every qualifying word, and at both halves for a 4-byte producer
  always_comb begin
    new_job_s2 = '0;
    new_job_s2.line = line_q;
    if (track_valid_q) begin
      new_job_s2.width = track_q.trigger.width;
      new_job_s2.sign  = track_q.trigger.sign;
      if (track_q.trigger.kind == TRACK_HOP) begin
        new_job_s2.offsets = LINE_BYTES'(1) << track_q.trigger.detail.hop.offset;
        new_job_s2.start.budget = track_q.trigger.detail.hop.budget;
        new_job_s2.start.trigger = TRIGGER_HOP;
      end else begin
        for (int word = 0; word < WORDS_PER_LINE; word++) begin
          new_job_s2.offsets[word*XLEN/8] = track_q.trigger.detail.friendly.word_mask[word];
          new_job_s2.offsets[word*XLEN/8+ELEMENT_BYTES] =
              track_q.trigger.detail.friendly.word_mask[word] &&
              (track_q.trigger.width == WIDTH_WORD);
        end
        new_job_s2.start.budget  = BUDGET_W'(CHAIN_BUDGET);
        new_job_s2.start.trigger = TRIGGER_BASELINE;
      end
      new_job_s2.start.level = track_result_s2.entry.producer.level;
      if ((track_q.trigger.kind == TRACK_FRIENDLY) && early_l2_s2) begin
        new_job_s2.start.level = LEVEL_L2;
      end
      new_job_s2.start.index = track_result_s2.index;
      new_job_s2.start.cpc = track_q.trigger.cpc;
      new_job_s2.start.pctag = track_q.trigger.pctag;
      new_job_s2.start.ctx = track_q.ctx;
      new_job_s2.start.priv = track_q.priv;
      new_job_s2.start.probation = track_result_s2.probation;
      new_job_s2.start.late_report = track_result_s2.late_report;
      new_job_s2.start.root_index = track_result_s2.index;
      new_job_s2.start.slot = track_result_s2.entry.slot;
      new_job_s2.start.second = track_result_s2.second;
    end else begin
      new_job_s2.offsets = LINE_BYTES'(1) << demand_offset_q;
      new_job_s2.width = root_q.producer.width;
      new_job_s2.sign = root_q.producer.sign;
      new_job_s2.start.index = root_q.index;
      new_job_s2.start.cpc = root_q.cpc;
      new_job_s2.start.pctag = root_q.pctag;
      new_job_s2.start.budget = BUDGET_W'(CHAIN_BUDGET);
      new_job_s2.start.ctx = demand_ctx_q;
      new_job_s2.start.priv = demand_priv_q;
      new_job_s2.start.level = root_q.producer.level;
      new_job_s2.start.probation = root_q.probation;
      new_job_s2.start.root_index = root_q.index;
      new_job_s2.start.trigger = TRIGGER_DEMAND;
      new_job_s2.start.late_report = root_q.late_report;
      new_job_s2.start.slot = root_q.slot;
      new_job_s2.start.second = root_q.second;
    end
    new_job_s2.start.slot_valid = 1'b1;
  end

  // a demand or hop job starts once, and a friendly job once when one narrow word qualifies
  logic new_single_s2;
  logic [WORDS_PER_LINE-1:0] friendly_mask_s2;

  assign friendly_mask_s2 = track_q.trigger.detail.friendly.word_mask;
  assign new_single_s2 = !track_valid_q || (track_q.trigger.kind == TRACK_HOP) ||
      ((friendly_mask_s2 != '0) && ((friendly_mask_s2 & (friendly_mask_s2 - 1'b1)) == '0) &&
       (track_q.trigger.width != WIDTH_WORD));
  assign new_valid_s2 = track_valid_q || demand_valid_q;
  assign new_go_s2 = track_go_s2 || demand_go_s2;

  // line buffers, drained oldest first
  // a change of context or privilege kills every buffer of the old one, so all valid buffers
  // share one context and privilege
  logic [LINE_BUFFERS-1:0] buffer_valid_q;
  job_t [LINE_BUFFERS-1:0] buffer_q;
  logic buffer_old_q;
  logic [LINE_BUFFERS-1:0] buffer_live_s2;
  logic buffer_any_s2;
  logic buffer_head_s2;
  logic buffer_head_live_s2;

  always_comb begin
    for (int index = 0; index < LINE_BUFFERS; index++) begin
      buffer_live_s2[index] = buffer_valid_q[index] && context_live(
        buffer_q[index].start.ctx,
        buffer_q[index].start.priv,
        ingest_all_control_s2.flush,
        ingest_all_control_s2.ctx,
        ingest_all_control_s2.priv
      );
    end
  end

  assign buffer_any_s2 = |buffer_valid_q;
  assign buffer_head_s2 = (&buffer_valid_q) ? buffer_old_q : buffer_valid_q[1];
  assign buffer_head_live_s2 = buffer_live_s2[buffer_head_s2];

  // one word select, on the head buffer or else the new job
  job_t select_job_s2;
  logic [LINE_OFF_W-1:0] select_offset_s2;
  logic [LINE_BYTES-1:0] select_rest_s2;
  logic [XLEN-1:0] select_value_s2;

  assign select_job_s2 = buffer_any_s2 ? buffer_q[buffer_head_s2] : new_job_s2;
  assign select_offset_s2 = cpf_lowest_index(select_job_s2.offsets);
  assign select_rest_s2 = select_job_s2.offsets & ~(LINE_BYTES'(1) << select_offset_s2);

  cpf_extractor_word_select u_select (
      .extractor_select_line_s1  (select_job_s2.line),
      .extractor_select_offset_s1(select_offset_s2),
      .extractor_select_width_s1 (select_job_s2.width),
      .extractor_select_sign_s1  (select_job_s2.sign),
      .select_extractor_value_s1 (select_value_s2)
  );

  // start register
  // the executor's lookup of the start comes worked out with it, because that lookup goes to the
  // table in the cycle the start arrives, so only a register crosses to the executor
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cpf_ct_lookup_t start_lookup(input cpf_start_t start);
    cpf_ct_lookup_t lookup;
    lookup = '0;
    lookup.key.ctx = start.ctx;
    lookup.key.priv = start.priv;
    if (start.slot_valid) begin
      lookup.key.cpc   = start.slot[start.second].succ.cpc;
      lookup.key.pctag = start.slot[start.second].succ.pctag;
    end else begin
      lookup.by_index = 1'b1;
      lookup.index = start.index;
      lookup.key.cpc = start.cpc;
      lookup.key.pctag = start.pctag;
    end
    return lookup;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic start_valid_q;
  cpf_start_t start_q;
  cpf_ct_lookup_t start_lookup_q;
  logic start_live_s2;
  logic start_taken_s2;
  logic start_free_s2;
  logic start_valid_d;
  cpf_start_t start_d;

  assign start_live_s2 = context_live(
      start_q.ctx,
      start_q.priv,
      ingest_all_control_s2.flush,
      ingest_all_control_s2.ctx,
      ingest_all_control_s2.priv
  );
  assign start_taken_s2 = start_valid_q && executor_extractor_start_ready_s2 && start_live_s2;
  assign start_free_s2 = !start_valid_q || executor_extractor_start_ready_s2 || !start_live_s2;

  // waiting lines go first, then the new job
  always_comb begin
    start_d = select_job_s2.start;
    start_d.value = select_value_s2;
    if (!start_free_s2) begin
      start_valid_d = start_valid_q;
    end else if (buffer_any_s2) begin
      start_valid_d = buffer_head_live_s2;
    end else begin
      start_valid_d = new_go_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q <= 1'b0;
    end else begin
      start_valid_q <= start_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (start_free_s2) begin
      start_q <= start_d;
      start_lookup_q <= start_lookup(start_d);
    end
  end

  // buffer write, to the lowest free buffer whatever the lookup said
  // only the valid bit takes the verdict, and a buffer is free when it is empty, dead or hands
  // out its last start
  logic head_advance_s2;
  logic new_direct_s2;
  logic new_store_s2;
  logic new_busy_s2;
  logic [LINE_BUFFERS-1:0] buffer_drained_s2;
  logic [LINE_BUFFERS-1:0] buffer_free_s2;
  logic [LINE_BUFFERS-1:0] buffer_write_s2;
  job_t new_rest_s2;

  always_comb begin
    head_advance_s2 = buffer_any_s2 && buffer_head_live_s2 && start_free_s2;
    new_direct_s2 = !buffer_any_s2 && start_free_s2;
    buffer_drained_s2 = '0;
    if (head_advance_s2 && (select_rest_s2 == '0)) begin
      buffer_drained_s2[buffer_head_s2] = 1'b1;
    end
    buffer_free_s2 = ~buffer_live_s2 | buffer_drained_s2;
    new_rest_s2 = new_job_s2;
    if (new_direct_s2) begin
      new_rest_s2.offsets = select_rest_s2;
    end
    new_store_s2 = new_valid_s2 && !(new_direct_s2 && new_single_s2);
    buffer_write_s2 = '0;
    if (new_store_s2) begin
      buffer_write_s2 = LINE_BUFFERS'(cpf_lowest_onehot(PICK_W'(buffer_free_s2)));
    end
    new_busy_s2 = new_go_s2 && new_store_s2 && !(|buffer_free_s2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_valid_q <= '0;
      buffer_old_q   <= 1'b0;
    end else begin
      for (int index = 0; index < LINE_BUFFERS; index++) begin
        buffer_valid_q[index] <= (buffer_write_s2[index] && new_go_s2) ||
            (buffer_live_s2[index] && !buffer_drained_s2[index]);
      end
      // a new line is younger than the line it joins
      if (new_go_s2 && (|buffer_write_s2)) begin
        buffer_old_q <= buffer_write_s2[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < LINE_BUFFERS; index++) begin
      if (buffer_write_s2[index]) begin
        buffer_q[index] <= new_rest_s2;
      end else if (head_advance_s2 && (buffer_head_s2 == 1'(index))) begin
        buffer_q[index].offsets <= select_rest_s2;
      end
    end
  end

  assign extractor_executor_start_valid_s2 = start_valid_q;
  assign extractor_executor_start_s2 = start_q;
  assign extractor_executor_start_lookup_s2 = start_lookup_q;

  // offset histogram for friendly producers
  cpf_extractor_histogram #(
      .COMMIT_WIDTH(COMMIT_WIDTH)
  ) u_histogram (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingest_all_lane_s2(ingest_all_lane_s2),
      .ingest_all_control_s2(ingest_all_control_s2),
      .extractor_histogram_lookup_valid_s10(queue_extractor_friendly_valid_s10),
      .extractor_histogram_lookup_cpc_s10(queue_extractor_friendly_key_s10.cpc),
      .extractor_histogram_lookup_ctx_s10(queue_extractor_friendly_key_s10.ctx),
      .histogram_extractor_word_mask_s10(extractor_queue_friendly_word_mask_s10)
  );

  // fields read elsewhere or already matched
  logic unused_fields;
  assign unused_fields = ^{beat_q, track_q, track_result_s2, root_s1,
                           queue_extractor_friendly_key_s10.priv};

  // raw event flags, registered ahead of the adders
  typedef struct packed {
    logic poison;
    logic tracker_flushed;
    logic demand_context;
    logic demand_flushed;
    logic demand_alias;
    logic demand_zero;
    logic job_flushed;
    logic track_miss;
    logic track_alias;
    logic track_zero;
    logic start_flushed;
    logic [LINE_BUFFERS-1:0][LINE_OFF_W:0] buffer_flushed;
    logic busy;
    logic chain_start;
  } event_flags_t;

  event_flags_t event_flags_d;
  event_flags_t event_flags_q;

  always_comb begin
    event_flags_d = '0;
    event_flags_d.poison = beat_poison_s1;
    event_flags_d.tracker_flushed = tracker_used_s1 && !tracker_live_s1;
    if (beat_valid_q && beat_q.demand && !beat_q.poison && !tracker_used_s1) begin
      event_flags_d.demand_context = !beat_asid_match_q;
      event_flags_d.demand_flushed = beat_asid_match_q && !demand_live_s1;
    end
    event_flags_d.demand_alias = demand_try_s1 &&
        (root_s1.multiple || (root_s1.hit && root_s1.entry.alias_mark));
    event_flags_d.demand_zero = demand_try_s1 && !root_s1.multiple && root_s1.hit &&
        !root_s1.entry.alias_mark && (root_s1.entry.conf == '0) && !root_s1.probation;
    event_flags_d.job_flushed = (demand_valid_q && !demand_live_s2) ||
        (track_valid_q && !track_live_s2);
    if (track_valid_q && track_live_s2) begin
      event_flags_d.track_miss = !track_result_s2.hit;
      event_flags_d.track_alias = track_result_s2.hit && track_result_s2.entry.alias_mark;
      event_flags_d.track_zero = track_result_s2.hit && !track_result_s2.entry.alias_mark &&
          (track_result_s2.entry.conf == '0) && !track_result_s2.probation;
    end
    event_flags_d.start_flushed = start_valid_q && !start_live_s2;
    for (int index = 0; index < LINE_BUFFERS; index++) begin
      if (buffer_valid_q[index] && !buffer_live_s2[index]) begin
        event_flags_d.buffer_flushed[index] = (LINE_OFF_W + 1)
            '($countones(buffer_q[index].offsets));
      end
    end
    event_flags_d.busy = new_busy_s2;
    event_flags_d.chain_start = start_taken_s2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_flags_q <= '0;
    end else begin
      event_flags_q <= event_flags_d;
    end
  end

  // events, with overflow carried into later cycles
  logic [NUM_EVENTS-1:0][PENDING_W-1:0] event_new_s3;

  always_comb begin
    event_new_s3 = '0;
    event_new_s3[EV_POISON] = PENDING_W'(event_flags_q.poison);
    event_new_s3[EV_CONTEXT] = PENDING_W'(event_flags_q.demand_context);
    event_new_s3[EV_ALIAS] = PENDING_W'(event_flags_q.demand_alias) +
        PENDING_W'(event_flags_q.track_alias);
    event_new_s3[EV_ZERO_CONFIDENCE] = PENDING_W'(event_flags_q.demand_zero) +
        PENDING_W'(event_flags_q.track_zero);
    event_new_s3[EV_TABLE_MISS] = PENDING_W'(event_flags_q.track_miss);
    event_new_s3[EV_FLUSHED] = PENDING_W'(event_flags_q.tracker_flushed) +
        PENDING_W'(event_flags_q.demand_flushed) + PENDING_W'(event_flags_q.job_flushed) +
        PENDING_W'(event_flags_q.start_flushed);
    for (int index = 0; index < LINE_BUFFERS; index++) begin
      event_new_s3[EV_FLUSHED] += PENDING_W'(event_flags_q.buffer_flushed[index]);
    end
    event_new_s3[EV_TRIGGER_BUSY] = PENDING_W'(event_flags_q.busy);
    event_new_s3[EV_CHAIN_START]  = PENDING_W'(event_flags_q.chain_start);
  end

  // codes this unit reports
  localparam logic [NUM_EVENTS-1:0] EXTRACTOR_EVENTS = (NUM_EVENTS'(1) << EV_POISON) |
      (NUM_EVENTS'(1) << EV_FLUSHED) |
      (NUM_EVENTS'(1) << EV_CONTEXT) |
      (NUM_EVENTS'(1) << EV_ALIAS) |
      (NUM_EVENTS'(1) << EV_ZERO_CONFIDENCE) |
      (NUM_EVENTS'(1) << EV_TABLE_MISS) |
      (NUM_EVENTS'(1) << EV_TRIGGER_BUSY) |
      (NUM_EVENTS'(1) << EV_CHAIN_START);

  cpf_event_carry #(
      .PENDING_W(PENDING_W),
      .USED(EXTRACTOR_EVENTS)
  ) u_event_carry (
      .clk(clk),
      .rst_n(rst_n),
      .unit_carry_count(event_new_s3),
      .carry_regs_events(extractor_regs_events)
  );

endmodule
