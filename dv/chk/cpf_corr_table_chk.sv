module cpf_corr_table_chk
  import cpf_pkg::*;
#(
    parameter int unsigned CT_ENTRIES = CT_ENTRIES_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input cpf_control_t ingest_all_control_s2,
    input logic detector_table_edge_valid_s4,
    input cpf_edge_t detector_table_edge_s4,
    input logic edge_go_s4,
    input logic edge_hit_s4,
    input logic edge_alloc_s4,
    input logic [CT_ENTRIES-1:0] edge_write_s4,
    input logic [1:0] extractor_table_lookup_valid_s1,
    input cpf_ct_lookup_t [1:0] extractor_table_lookup_s1,
    input cpf_ct_fill_result_t [1:0] table_extractor_result_s1,
    input logic tracker_table_hit_s1,
    input logic extractor_table_friendly_s1,
    input logic [CT_LOOKUP_PORTS-1:0] executor_table_lookup_valid_s3,
    input cpf_ct_lookup_t [CT_LOOKUP_PORTS-1:0] executor_table_lookup_s3,
    input cpf_ct_result_t [CT_LOOKUP_PORTS-1:0] table_executor_result_s3,
    input logic queue_table_verdict_valid_s12,
    input cpf_verdict_t queue_table_verdict_s12,
    input logic queue_table_friendly_valid_s10,
    input cpf_friendly_key_t queue_table_friendly_key_s10,
    input cpf_ct_friendly_result_t table_queue_friendly_result_s10,
    input logic queue_table_late_valid_s12,
    input cpf_late_verdict_t queue_table_late_s12,
    input logic l1_table_feedback_valid_s0,
    input cpf_feedback_t l1_table_feedback_s0,
    input cpf_events_t table_regs_events,
    input logic [CT_ENTRIES-1:0][PROBATION_W-1:0] entry_probation_q,
    input logic [CT_ENTRIES-1:0][LATE_CNT_W-1:0] entry_late_q,
    input logic [CT_ENTRIES-1:0][EARLY_CNT_W-1:0] entry_early_q,
    input logic [CT_ENTRIES-1:0] entry_recent_q,
    input logic [CT_ENTRIES-1:0][LATE_TURN_W-1:0] entry_late_turn_q,
    input logic [CT_ENTRIES-1:0][EARLY_TURN_W-1:0] entry_early_turn_q,
    input cpf_ct_entry_t [CT_ENTRIES-1:0] table_view
);

  localparam int unsigned SETS = CT_ENTRIES / CT_WAYS;
  localparam int unsigned IDX_W = $clog2(CT_ENTRIES);
  localparam int unsigned SET_W = $clog2(SETS);
  localparam logic [CONF_W-1:0] CONF_MAX = '1;
  localparam logic [SLOT_CNT_W-1:0] SLOT_CNT_MAX = '1;
  localparam logic [LATE_CNT_W-1:0] LATE_MAX = '1;
  localparam logic [LATE_TURN_W-1:0] LATE_TURN_LAST = '1;
  localparam logic [EARLY_CNT_W-1:0] EARLY_MAX = '1;
  localparam logic [EARLY_TURN_W-1:0] EARLY_TURN_LAST = '1;

  cpf_ct_entry_t [CT_ENTRIES-1:0] table_view_q;
  logic [CT_ENTRIES-1:0] entry_rewritten;
  logic [CT_ENTRIES-1:0] entry_stale_q;
  logic [CT_ENTRIES-1:0] entry_dead;
  int unsigned rewritten_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CT_ENTRIES; i++) begin
        table_view_q[i].valid <= 1'b0;
      end
    end else begin
      table_view_q <= table_view;
    end
  end

  // an entry counts as rewritten when it turns valid or its key, producer or slots change
  always_comb begin
    rewritten_count = 0;
    for (int i = 0; i < CT_ENTRIES; i++) begin
      entry_rewritten[i] = table_view[i].valid &&
          (!table_view_q[i].valid || table_view[i].key != table_view_q[i].key ||
           table_view[i].slot != table_view_q[i].slot ||
           table_view[i].producer != table_view_q[i].producer);
      rewritten_count += entry_rewritten[i] ? 1 : 0;
    end
  end

  // entries killed by a context invalidate, until rewritten
  for (genvar i = 0; i < CT_ENTRIES; i++) begin : g_stale
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_stale_q[i] <= 1'b0;
      end else if (ingest_all_control_s2.invalidate && table_view[i].valid &&
                   table_view[i].key.ctx == ingest_all_control_s2.invalidate_ctx) begin
        entry_stale_q[i] <= 1'b1;
      end else if (entry_rewritten[i]) begin
        entry_stale_q[i] <= 1'b0;
      end
    end

    // an entry reallocated at the invalidate edge is already rewritten when first seen
    assign entry_dead[i] = entry_stale_q[i] & ~entry_rewritten[i];

    a_stale_invalid :
    assert property (@(posedge clk) disable iff (!rst_n) entry_dead[i] |-> !table_view[i].valid);

    a_conf_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_view_q[i].valid && table_view[i].valid && !entry_rewritten[i] |->
        !(table_view_q[i].conf == CONF_MAX && table_view[i].conf == '0) &&
        !(table_view_q[i].conf == '0 && table_view[i].conf == CONF_MAX));

    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      a_slot_count_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          table_view_q[i].valid && table_view[i].valid && table_view_q[i].slot[k].valid &&
          table_view_q[i].key == table_view[i].key |->
          !(table_view_q[i].slot[k].count == SLOT_CNT_MAX && table_view[i].slot[k].count == '0) &&
          !(table_view_q[i].slot[k].count == '0 && table_view[i].slot[k].count == SLOT_CNT_MAX));
    end
  end

  // one full key per valid entry, checked within each set
  for (genvar set = 0; set < SETS; set++) begin : g_set
    for (genvar first = 0; first < CT_WAYS; first++) begin : g_first
      for (genvar second = first + 1; second < CT_WAYS; second++) begin : g_second
        a_unique_key :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(table_view[set*CT_WAYS+first].valid && table_view[set*CT_WAYS+second].valid &&
              table_view[set*CT_WAYS+first].key == table_view[set*CT_WAYS+second].key));
      end
    end
  end

  // edge writes
  a_one_edge_write :
  assert property (@(posedge clk) disable iff (!rst_n) rewritten_count <= 1);

  a_edge_hit_or_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !(edge_hit_s4 && edge_alloc_s4));

  a_edge_go_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) edge_go_s4 |-> detector_table_edge_valid_s4);

  a_edge_invalidated_ctx_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      detector_table_edge_valid_s4 && ingest_all_control_s2.invalidate &&
      detector_table_edge_s4.key.ctx == ingest_all_control_s2.invalidate_ctx |-> !edge_go_s4);

  // lookups never hit an invalid or killed entry
  for (genvar port = 0; port < 2; port++) begin : g_fill
    a_fill_hit_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_extractor_result_s1[port].hit |->
        extractor_table_lookup_valid_s1[port] && table_extractor_result_s1[port].entry.valid &&
        !entry_dead[table_extractor_result_s1[port].index[IDX_W-1:0]]);

    a_fill_hit_or_multiple :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(table_extractor_result_s1[port].hit && table_extractor_result_s1[port].multiple));

    a_probation_zero_conf :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_extractor_result_s1[port].probation |->
        table_extractor_result_s1[port].hit && table_extractor_result_s1[port].entry.conf == '0);
  end

  for (genvar port = 0; port < CT_LOOKUP_PORTS; port++) begin : g_chain
    a_chain_hit_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_executor_result_s3[port].hit |->
        executor_table_lookup_valid_s3[port] && table_executor_result_s3[port].entry.valid &&
        !entry_dead[table_executor_result_s3[port].index[IDX_W-1:0]]);
  end

  // friendly lookup: exactly one friendly load producer of that key, not alias-marked
  int unsigned friendly_matches;
  logic friendly_alias_seen;
  cpf_ct_entry_t friendly_entry;

  always_comb begin
    friendly_matches = 0;
    friendly_alias_seen = 1'b0;
    for (int i = 0; i < CT_ENTRIES; i++) begin
      if (table_view[i].valid && table_view[i].producer.is_load &&
          table_view[i].producer.friendly &&
          table_view[i].key.cpc == queue_table_friendly_key_s10.cpc &&
          table_view[i].key.ctx == queue_table_friendly_key_s10.ctx &&
          table_view[i].key.priv == queue_table_friendly_key_s10.priv) begin
        friendly_matches += 1;
        friendly_alias_seen = friendly_alias_seen | table_view[i].alias_mark;
      end
    end
    friendly_entry = table_view[table_queue_friendly_result_s10.index[IDX_W-1:0]];
  end

  a_friendly_hit_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_queue_friendly_result_s10.hit == (queue_table_friendly_valid_s10 &&
      friendly_matches == 1 && !friendly_alias_seen));

  a_friendly_hit_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_queue_friendly_result_s10.hit |->
      friendly_entry.valid && friendly_entry.producer.friendly &&
      friendly_entry.producer.is_load &&
      friendly_entry.key.cpc == queue_table_friendly_key_s10.cpc &&
      friendly_entry.key.ctx == queue_table_friendly_key_s10.ctx &&
      friendly_entry.key.priv == queue_table_friendly_key_s10.priv &&
      friendly_entry.key.pctag == table_queue_friendly_result_s10.pctag &&
      friendly_entry.producer.width == table_queue_friendly_result_s10.width &&
      friendly_entry.producer.sign == table_queue_friendly_result_s10.sign &&
      !entry_dead[table_queue_friendly_result_s10.index[IDX_W-1:0]]);

  // verdict saturation
  a_increment_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_table_verdict_valid_s12 && queue_table_verdict_s12.kind == VERDICT_INCREMENT &&
      table_view[queue_table_verdict_s12.index[IDX_W-1:0]].valid &&
      table_view[queue_table_verdict_s12.index[IDX_W-1:0]].conf == CONF_MAX && !edge_alloc_s4 |=>
      table_view[$past(
      queue_table_verdict_s12.index[IDX_W-1:0]
  )].conf == CONF_MAX);

  a_decrement_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_table_verdict_valid_s12 && queue_table_verdict_s12.kind == VERDICT_DECREMENT &&
      table_view[queue_table_verdict_s12.index[IDX_W-1:0]].valid &&
      table_view[queue_table_verdict_s12.index[IDX_W-1:0]].conf == '0 && !edge_alloc_s4 |=>
      table_view[$past(
      queue_table_verdict_s12.index[IDX_W-1:0]
  )].conf == '0);

  // port modes: the demand port searches by key, the tracker port reads by index
  a_demand_by_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      extractor_table_lookup_valid_s1[0] |-> !extractor_table_lookup_s1[0].by_index);

  a_track_by_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      extractor_table_lookup_valid_s1[1] |-> extractor_table_lookup_s1[1].by_index);

  // demand lookup recomputed from the entries, with its own late-turn count per entry
  int unsigned demand_matches;
  logic [IDX_W-1:0] demand_index;
  cpf_ct_entry_t demand_entry;
  logic demand_single;
  logic demand_turn;
  logic demand_would_start;
  logic demand_late_candidate;
  logic demand_held;
  logic demand_turn_count;
  logic [CT_ENTRIES-1:0][LATE_TURN_W-1:0] late_turn_model_q;
  logic late_held_q;

  always_comb begin
    demand_matches = 0;
    demand_index   = '0;
    for (int i = CT_ENTRIES - 1; i >= 0; i--) begin
      if (table_view[i].valid && table_view[i].producer.is_load &&
          table_view[i].key.cpc == extractor_table_lookup_s1[0].key.cpc &&
          table_view[i].key.ctx == extractor_table_lookup_s1[0].key.ctx &&
          table_view[i].key.priv == extractor_table_lookup_s1[0].key.priv) begin
        demand_matches += 1;
        demand_index = IDX_W'(i);
      end
    end
    demand_entry = table_view[demand_index];
    demand_single = extractor_table_lookup_valid_s1[0] && demand_matches == 1;
    demand_turn = demand_entry.conf == '0 &&
        entry_probation_q[demand_index] >= regs_all_cfg.probation_period;
    demand_would_start = demand_single && !demand_entry.alias_mark &&
        (demand_entry.conf != '0 || demand_turn);
    demand_late_candidate = demand_would_start && entry_late_q[demand_index] == LATE_MAX;
    demand_held = demand_late_candidate && late_turn_model_q[demand_index] != LATE_TURN_LAST;
    demand_turn_count = demand_late_candidate && !tracker_table_hit_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_held_q <= 1'b0;
    end else begin
      late_held_q <= demand_turn_count && demand_held;
    end
  end

  // a late-turn count moves only by a late candidate of its own entry, and an allocation clears it
  for (genvar i = 0; i < CT_ENTRIES; i++) begin : g_late_turn
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        late_turn_model_q[i] <= '0;
      end else if (edge_alloc_s4 && edge_write_s4[i]) begin
        late_turn_model_q[i] <= '0;
      end else if (demand_turn_count && demand_index == IDX_W'(i)) begin
        late_turn_model_q[i] <= late_turn_model_q[i] + LATE_TURN_W'(1);
      end
    end

    a_late_turn_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_late_turn_q[i] == late_turn_model_q[i]);
  end

  a_demand_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_extractor_result_s1[0].hit == (demand_single && !demand_held));

  a_demand_multiple :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_extractor_result_s1[0].multiple ==
      (extractor_table_lookup_valid_s1[0] && demand_matches > 1));

  a_demand_late_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_extractor_result_s1[0].late_report == table_extractor_result_s1[0].hit);

  a_track_no_late_report :
  assert property (@(posedge clk) disable iff (!rst_n) !table_extractor_result_s1[1].late_report);

  a_late_held_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_regs_events[EV_LATE_HELD] == EVENT_INC_W'(late_held_q));

  a_demand_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_extractor_result_s1[0].hit |->
      table_extractor_result_s1[0].index[IDX_W-1:0] == demand_index &&
      table_extractor_result_s1[0].entry.key == demand_entry.key &&
      table_extractor_result_s1[0].entry.producer.width == demand_entry.producer.width &&
      table_extractor_result_s1[0].entry.producer.sign == demand_entry.producer.sign &&
      table_extractor_result_s1[0].entry.producer.level == demand_entry.producer.level &&
      table_extractor_result_s1[0].entry.alias_mark == demand_entry.alias_mark &&
      table_extractor_result_s1[0].entry.conf == demand_entry.conf &&
      table_extractor_result_s1[0].entry.slot == demand_entry.slot);

  function automatic logic continuing(input cpf_slot_t [SLOTS-1:0] slot);
    return slot[1].valid && (!slot[0].valid || (slot[1].count > slot[0].count));
  endfunction

  // tracker and chain results against the entry they name
  cpf_ct_entry_t track_entry;
  assign track_entry = table_view[table_extractor_result_s1[1].index[IDX_W-1:0]];

  // a tracker hit on the entry that the demand lookup counts in the same cycle takes the second
  // turn of the probation count
  logic track_shared;
  logic track_due;
  logic track_due_after;
  logic track_turn;

  always_comb begin
    track_shared = demand_single && demand_entry.conf == '0 &&
        demand_index == table_extractor_result_s1[1].index[IDX_W-1:0];
    track_due = entry_probation_q[table_extractor_result_s1[1].index[IDX_W-1:0]] >=
        regs_all_cfg.probation_period;
    track_due_after = {1'b0, entry_probation_q[table_extractor_result_s1[1].index[IDX_W-1:0]]} +
        (PROBATION_W + 1)'(1) >= {1'b0, regs_all_cfg.probation_period};
    track_turn = track_entry.conf == '0 && (track_shared ?
        (track_due ? (regs_all_cfg.probation_period == '0) : track_due_after) : track_due);
  end

  a_track_probation :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_extractor_result_s1[1].hit |->
      table_extractor_result_s1[1].probation == track_turn);

  a_track_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_extractor_result_s1[1].hit |->
      track_entry.valid && track_entry.key == extractor_table_lookup_s1[1].key &&
      table_extractor_result_s1[1].index == extractor_table_lookup_s1[1].index &&
      table_extractor_result_s1[1].entry.producer.level == track_entry.producer.level &&
      table_extractor_result_s1[1].entry.alias_mark == track_entry.alias_mark &&
      table_extractor_result_s1[1].entry.conf == track_entry.conf &&
      table_extractor_result_s1[1].entry.slot == track_entry.slot);

  for (genvar port = 0; port < CT_LOOKUP_PORTS; port++) begin : g_chain_fields
    cpf_ct_entry_t chain_entry;
    assign chain_entry = table_view[table_executor_result_s3[port].index[IDX_W-1:0]];

    a_chain_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_executor_result_s3[port].hit |->
        chain_entry.key == executor_table_lookup_s3[port].key &&
        table_executor_result_s3[port].entry.producer.is_load == chain_entry.producer.is_load &&
        table_executor_result_s3[port].entry.slot == chain_entry.slot);

    // the continuing successor is the slot with the higher count, slot 0 on a tie
    a_chain_choice :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_executor_result_s3[port].hit |->
        table_executor_result_s3[port].choice.second == continuing(chain_entry.slot) &&
        table_executor_result_s3[port].choice.succ ==
        chain_entry.slot[table_executor_result_s3[port].choice.second].succ);
  end

  a_demand_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_extractor_result_s1[0].hit |->
      table_extractor_result_s1[0].second == continuing(demand_entry.slot));

  a_track_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_extractor_result_s1[1].hit |->
      table_extractor_result_s1[1].second == continuing(track_entry.slot));

  // late counters follow their verdicts, and an allocation clears them
  logic [CT_ENTRIES-1:0][LATE_CNT_W-1:0] late_model_q;

  for (genvar i = 0; i < CT_ENTRIES; i++) begin : g_late
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        late_model_q[i] <= '0;
      end else if (edge_alloc_s4 && edge_write_s4[i]) begin
        late_model_q[i] <= '0;
      end else if (queue_table_late_valid_s12 && table_view[i].valid &&
                   queue_table_late_s12.index == CT_IDX_W'(i)) begin
        if (queue_table_late_s12.late && late_model_q[i] != LATE_MAX) begin
          late_model_q[i] <= late_model_q[i] + LATE_CNT_W'(1);
        end else if (!queue_table_late_s12.late && late_model_q[i] != '0) begin
          late_model_q[i] <= late_model_q[i] - LATE_CNT_W'(1);
        end
      end
    end

    a_late_count :
    assert property (@(posedge clk) disable iff (!rst_n) entry_late_q[i] == late_model_q[i]);
  end

  // early counters follow the l1 feedback of friendly requests two cycles after it is sampled
  logic [1:0] early_valid_q;
  logic [1:0] early_unused_q;
  logic [1:0][REQUEST_ID_W-1:0] early_index_q;
  logic [CT_ENTRIES-1:0][EARLY_CNT_W-1:0] early_model_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_valid_q  <= '0;
      early_unused_q <= '0;
      early_index_q  <= '0;
    end else begin
      early_valid_q[0] <= l1_table_feedback_valid_s0 &&
          (l1_table_feedback_s0.requester == REQ_CORR_FRIENDLY);
      early_unused_q[0] <= l1_table_feedback_s0.kind == FEEDBACK_UNUSED_EVICT;
      early_index_q[0] <= l1_table_feedback_s0.load_id;
      early_valid_q[1] <= early_valid_q[0];
      early_unused_q[1] <= early_unused_q[0];
      early_index_q[1] <= early_index_q[0];
    end
  end

  for (genvar i = 0; i < CT_ENTRIES; i++) begin : g_early
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        early_model_q[i] <= '0;
      end else if (edge_alloc_s4 && edge_write_s4[i]) begin
        early_model_q[i] <= '0;
      end else if (early_valid_q[1] && table_view[i].valid &&
                   early_index_q[1] == REQUEST_ID_W'(i)) begin
        if (early_unused_q[1] && early_model_q[i] != EARLY_MAX) begin
          early_model_q[i] <= early_model_q[i] + EARLY_CNT_W'(1);
        end else if (!early_unused_q[1] && early_model_q[i] != '0) begin
          early_model_q[i] <= early_model_q[i] - EARLY_CNT_W'(1);
        end
      end
    end

    a_early_count :
    assert property (@(posedge clk) disable iff (!rst_n) entry_early_q[i] == early_model_q[i]);
  end

  // an early lookup is a live friendly read on port 1 that would start chains from an entry whose
  // early counter is saturated, and only it moves the entry's early-turn count
  logic [IDX_W-1:0] track_index;
  logic track_early_lookup;
  logic [CT_ENTRIES-1:0][EARLY_TURN_W-1:0] early_turn_model_q;

  always_comb begin
    track_index = table_extractor_result_s1[1].index[IDX_W-1:0];
    track_early_lookup = extractor_table_friendly_s1 && table_extractor_result_s1[1].hit &&
        !track_entry.alias_mark && (track_entry.conf != '0 || track_turn) &&
        entry_early_q[track_index] == EARLY_MAX;
  end

  for (genvar i = 0; i < CT_ENTRIES; i++) begin : g_early_turn
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        early_turn_model_q[i] <= '0;
      end else if (edge_alloc_s4 && edge_write_s4[i]) begin
        early_turn_model_q[i] <= '0;
      end else if (track_early_lookup && track_index == IDX_W'(i)) begin
        early_turn_model_q[i] <= early_turn_model_q[i] + EARLY_TURN_W'(1);
      end
    end

    a_early_turn_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_early_turn_q[i] == early_turn_model_q[i]);
  end

  // the tracker lookup answers early for a saturated early counter off its entry's turn, and the
  // demand lookup never does
  a_track_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_extractor_result_s1[1].hit |->
      table_extractor_result_s1[1].early ==
      (entry_early_q[track_index] == EARLY_MAX &&
       early_turn_model_q[track_index] != EARLY_TURN_LAST));

  a_demand_no_early :
  assert property (@(posedge clk) disable iff (!rst_n) !table_extractor_result_s1[0].early);

  // recent bits, set by every edge write and every lookup that finds the entry, and cleared by an
  // allocation into a set whose four ways are valid and recent
  logic [CT_ENTRIES-1:0] recent_seen;
  logic [CT_ENTRIES-1:0] recent_model_q;
  logic [SET_W-1:0] edge_set;
  logic [CT_WAYS-1:0] edge_set_valid;
  logic [CT_WAYS-1:0] edge_set_recent;
  logic edge_set_full;
  logic edge_set_all_recent;
  int unsigned victim_way;
  logic victim_seen;

  always_comb begin
    recent_seen = edge_write_s4;
    for (int i = 0; i < CT_ENTRIES; i++) begin
      if (extractor_table_lookup_valid_s1[0] && table_view[i].valid && table_view[i].producer.is_load &&
          table_view[i].key.cpc == extractor_table_lookup_s1[0].key.cpc &&
          table_view[i].key.ctx == extractor_table_lookup_s1[0].key.ctx &&
          table_view[i].key.priv == extractor_table_lookup_s1[0].key.priv) begin
        recent_seen[i] = 1'b1;
      end
    end
    if (table_extractor_result_s1[1].hit) begin
      recent_seen[track_index] = 1'b1;
    end
    for (int port = 0; port < CT_LOOKUP_PORTS; port++) begin
      if (table_executor_result_s3[port].hit) begin
        recent_seen[table_executor_result_s3[port].index[IDX_W-1:0]] = 1'b1;
      end
    end

    edge_set = detector_table_edge_s4.key.cpc[SET_W-1:0];
    victim_way = 0;
    victim_seen = 1'b0;
    for (int way = 0; way < CT_WAYS; way++) begin
      edge_set_valid[way] = table_view[int'(edge_set)*CT_WAYS+way].valid;
      edge_set_recent[way] = entry_recent_q[int'(edge_set)*CT_WAYS+way];
      if (edge_write_s4[int'(edge_set)*CT_WAYS+way] && !victim_seen) begin
        victim_way = way;
        victim_seen = 1'b1;
      end
    end
    edge_set_full = &edge_set_valid;
    edge_set_all_recent = edge_set_full && (&edge_set_recent);
  end

  for (genvar i = 0; i < CT_ENTRIES; i++) begin : g_recent
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        recent_model_q[i] <= 1'b0;
      end else if (recent_seen[i]) begin
        recent_model_q[i] <= 1'b1;
      end else if (edge_alloc_s4 && edge_set_all_recent && edge_set == SET_W'(i / CT_WAYS)) begin
        recent_model_q[i] <= 1'b0;
      end
    end

    a_recent_bit :
    assert property (@(posedge clk) disable iff (!rst_n) entry_recent_q[i] == recent_model_q[i]);
  end

  // victim of an allocation: the lowest invalid way, else a way of the lowest confidence among
  // those not recent, or among all four when every way is recent
  a_victim_written :
  assert property (@(posedge clk) disable iff (!rst_n) edge_alloc_s4 |-> victim_seen);

  a_victim_invalid_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      edge_alloc_s4 && !edge_set_full |->
      victim_way == 32'(cpf_lowest_index(PICK_W'(~edge_set_valid))));

  a_victim_not_recent :
  assert property (@(posedge clk) disable iff (!rst_n)
      edge_alloc_s4 && edge_set_full && !edge_set_all_recent |-> !edge_set_recent[victim_way]);

  for (genvar way = 0; way < CT_WAYS; way++) begin : g_victim_conf
    a_victim_lowest_conf :
    assert property (@(posedge clk) disable iff (!rst_n)
        edge_alloc_s4 && edge_set_full && (edge_set_all_recent || !edge_set_recent[way]) |->
        table_view[int'(edge_set)*CT_WAYS+victim_way].conf <=
        table_view[int'(edge_set)*CT_WAYS+way].conf);
  end

endmodule

bind cpf_corr_table cpf_corr_table_chk #(
    .CT_ENTRIES(CT_ENTRIES)
) u_cpf_corr_table_chk (
    .clk(clk),
    .rst_n(rst_n),
    .regs_all_cfg(regs_all_cfg),
    .ingest_all_control_s2(ingest_all_control_s2),
    .detector_table_edge_valid_s4(detector_table_edge_valid_s4),
    .detector_table_edge_s4(detector_table_edge_s4),
    .edge_go_s4(edge_go_s4),
    .edge_hit_s4(edge_hit_s4),
    .edge_alloc_s4(edge_alloc_s4),
    .edge_write_s4(edge_write_s4),
    .extractor_table_lookup_valid_s1(extractor_table_lookup_valid_s1),
    .extractor_table_lookup_s1(extractor_table_lookup_s1),
    .table_extractor_result_s1(table_extractor_result_s1),
    .tracker_table_hit_s1(tracker_table_hit_s1),
    .extractor_table_friendly_s1(extractor_table_friendly_s1),
    .executor_table_lookup_valid_s3(executor_table_lookup_valid_s3),
    .executor_table_lookup_s3(executor_table_lookup_s3),
    .table_executor_result_s3(table_executor_result_s3),
    .queue_table_verdict_valid_s12(queue_table_verdict_valid_s12),
    .queue_table_verdict_s12(queue_table_verdict_s12),
    .queue_table_friendly_valid_s10(queue_table_friendly_valid_s10),
    .queue_table_friendly_key_s10(queue_table_friendly_key_s10),
    .table_queue_friendly_result_s10(table_queue_friendly_result_s10),
    .queue_table_late_valid_s12(queue_table_late_valid_s12),
    .queue_table_late_s12(queue_table_late_s12),
    .l1_table_feedback_valid_s0(l1_table_feedback_valid_s0),
    .l1_table_feedback_s0(l1_table_feedback_s0),
    .table_regs_events(table_regs_events),
    .entry_probation_q(entry_probation_q),
    .entry_late_q(entry_late_q),
    .entry_early_q(entry_early_q),
    .entry_recent_q(entry_recent_q),
    .entry_late_turn_q(entry_late_turn_q),
    .entry_early_turn_q(entry_early_turn_q),
    .table_view(table_view)
);
