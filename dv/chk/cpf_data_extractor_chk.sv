module cpf_data_extractor_chk
  import cpf_pkg::*;
#(
    parameter int unsigned HIST_KEY_W   = CPC_W + CTX_W,
    parameter int unsigned HIST_ENTRY_W = HIST_KEY_W + WORDS_PER_LINE * HIST_CNT_W
) (
    input logic clk,
    input logic rst_n,
    input cpf_control_t ingest_all_control_s2,
    input logic beat_valid_q,
    input cpf_fill_t beat_q,
    input logic tracker_used_s1,
    input logic demand_go_s1,
    input logic track_go_s1,
    input logic track_go_s2,
    input cpf_track_kind_e track_kind_s2,
    input logic track_early_s2,
    input logic track_table_ok_s2,
    input logic extractor_table_friendly_s1,
    input cpf_level_e track_level_s2,
    input cpf_level_e new_level_s2,
    input logic demand_valid_q,
    input logic track_valid_q,
    input logic start_live_s2,
    input logic new_go_s2,
    input logic new_busy_s2,
    input logic [LINE_BUFFERS-1:0] buffer_valid_q,
    input logic [LINE_BUFFERS-1:0] buffer_live_s2,
    input logic [LINE_BUFFERS-1:0] buffer_drained_s2,
    input logic [LINE_BUFFERS-1:0] buffer_write_s2,
    input cpf_start_t [LINE_BUFFERS-1:0] buffer_start_q,
    input logic extractor_executor_start_valid_s2,
    input cpf_start_t extractor_executor_start_s2,
    input cpf_ct_lookup_t extractor_executor_start_lookup_s2,
    input logic executor_extractor_start_ready_s2,
    input logic queue_extractor_friendly_valid_s10,
    input cpf_friendly_key_t queue_extractor_friendly_key_s10,
    input logic [WORDS_PER_LINE-1:0] extractor_queue_friendly_word_mask_s10,
    input logic [HIST_ENTRIES-1:0] histogram_valid_q,
    input logic [HIST_ENTRIES-1:0][HIST_ENTRY_W-1:0] histogram_entry_q,
    input logic [HIST_ENTRIES-1:0][WORDS_PER_LINE-1:0] histogram_mask_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // poisoned beats start and continue nothing
  poison_no_demand_a :
  assert property (beat_valid_q && beat_q.poison |-> !demand_go_s1);
  poison_no_tracker_a :
  assert property (beat_valid_q && beat_q.poison |-> !track_go_s1);
  tracker_wins_a :
  assert property (tracker_used_s1 |-> !demand_go_s1);

  // starts of the current context and privilege only
  start_context_a :
  assert property (extractor_executor_start_valid_s2 && executor_extractor_start_ready_s2 &&
      start_live_s2 |-> (extractor_executor_start_s2.ctx == ingest_all_control_s2.ctx) &&
      (extractor_executor_start_s2.priv == ingest_all_control_s2.priv));
  start_budget_a :
  assert property (extractor_executor_start_valid_s2 |->
      (extractor_executor_start_s2.budget != '0) &&
      (extractor_executor_start_s2.budget <= BUDGET_W'(CHAIN_BUDGET)));

  // every start carries the root entry's slots
  start_slots_a :
  assert property (extractor_executor_start_valid_s2 |-> extractor_executor_start_s2.slot_valid &&
      (extractor_executor_start_s2.slot != '0));

  // the lookup beside the start names its chosen successor
  start_lookup_a :
  assert property (extractor_executor_start_valid_s2 |->
      !extractor_executor_start_lookup_s2.by_index &&
      (extractor_executor_start_lookup_s2.key.cpc ==
       extractor_executor_start_s2.slot[extractor_executor_start_s2.second].succ.cpc) &&
      (extractor_executor_start_lookup_s2.key.pctag ==
       extractor_executor_start_s2.slot[extractor_executor_start_s2.second].succ.pctag) &&
      (extractor_executor_start_lookup_s2.key.ctx == extractor_executor_start_s2.ctx) &&
      (extractor_executor_start_lookup_s2.key.priv == extractor_executor_start_s2.priv));

  // start held until ready, unless dropped for the context rule
  start_held_a :
  assert property (extractor_executor_start_valid_s2 && !executor_extractor_start_ready_s2 &&
      start_live_s2 |=> extractor_executor_start_valid_s2 && $stable(
      extractor_executor_start_s2
  ));

  // the table is told of every live friendly job that its answer lets start, and of no other
  friendly_told_a :
  assert property (track_go_s2 && (track_kind_s2 == TRACK_FRIENDLY) |->
      extractor_table_friendly_s1);
  friendly_told_go_a :
  assert property (extractor_table_friendly_s1 && track_table_ok_s2 |->
      track_go_s2 && (track_kind_s2 == TRACK_FRIENDLY));

  // a friendly job starts at l2 when the table answers early, off the entry's turn, and every
  // other tracker job starts at its entry's level
  early_level_a :
  assert property (track_go_s2 && (track_kind_s2 == TRACK_FRIENDLY) |->
      new_level_s2 == (track_early_s2 ? LEVEL_L2 : track_level_s2));
  track_level_a :
  assert property (track_go_s2 && (track_kind_s2 != TRACK_FRIENDLY) |->
      new_level_s2 == track_level_s2);

  // one job per beat, a demand root or a tracker entry
  single_job_a :
  assert property (!(demand_valid_q && track_valid_q));

  // line buffers never take a line over one that still has starts to hand out
  buffer_write_free_a :
  assert property ((buffer_write_s2 & buffer_live_s2 & ~buffer_drained_s2) == '0);
  buffer_write_single_a :
  assert property ($onehot0(buffer_write_s2));
  // a trigger is dropped only while both buffers keep unfinished lines
  trigger_busy_full_a :
  assert property (new_busy_s2 |-> new_go_s2 && (&(buffer_live_s2 & ~buffer_drained_s2)));
  // dropped triggers of this unit, printed on request since the counter also takes the detector's
  int unsigned trigger_busy_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_busy_total <= 0;
    end else if (new_busy_s2) begin
      trigger_busy_total <= trigger_busy_total + 1;
    end
  end

  final begin
    if ($test$plusargs("extractor_busy")) begin
      $display("extractor: %0d triggers dropped busy", trigger_busy_total);
    end
  end

  // the head choice relies on both buffers holding one context
  buffer_same_context_a :
  assert property (&buffer_valid_q |-> (buffer_start_q[0].ctx == buffer_start_q[1].ctx) &&
      (buffer_start_q[0].priv == buffer_start_q[1].priv));

  // histogram keys are unique, and a lookup answers only for a valid entry of its key
  logic [HIST_ENTRIES-1:0][HIST_KEY_W-1:0] histogram_key;
  logic histogram_key_twice;
  logic histogram_key_found;

  always_comb begin
    histogram_key_twice = 1'b0;
    histogram_key_found = 1'b0;
    for (int i = 0; i < HIST_ENTRIES; i++) begin
      histogram_key[i] = histogram_entry_q[i][HIST_ENTRY_W-1-:HIST_KEY_W];
      histogram_key_found = histogram_key_found | (histogram_valid_q[i] &&
          (histogram_key[i] == {queue_extractor_friendly_key_s10.cpc,
                                queue_extractor_friendly_key_s10.ctx}));
    end
    for (int i = 0; i < HIST_ENTRIES; i++) begin
      for (int j = i + 1; j < HIST_ENTRIES; j++) begin
        histogram_key_twice = histogram_key_twice | (histogram_valid_q[i] && histogram_valid_q[j] &&
            (histogram_key[i] == histogram_key[j]));
      end
    end
  end

  histogram_key_unique_a :
  assert property (!histogram_key_twice);
  histogram_mask_hit_a :
  assert property (extractor_queue_friendly_word_mask_s10 != '0 |->
      queue_extractor_friendly_valid_s10 && histogram_key_found);

  // a new or reallocated entry shows no qualifying word until its own counts are compared
  for (genvar i = 0; i < HIST_ENTRIES; i++) begin : g_histogram
    histogram_fresh_mask_a :
    assert property (histogram_valid_q[i] && (!$past(
        histogram_valid_q[i]
    ) || (histogram_key[i] != $past(
        histogram_key[i]
    ))) |-> histogram_mask_q[i] == '0);
    histogram_invalid_mask_a :
    assert property (!$past(histogram_valid_q[i]) |-> histogram_mask_q[i] == '0);
  end

endmodule

bind cpf_data_extractor cpf_data_extractor_chk u_data_extractor_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingest_all_control_s2(ingest_all_control_s2),
    .beat_valid_q(beat_valid_q),
    .beat_q(beat_q),
    .tracker_used_s1(tracker_used_s1),
    .demand_go_s1(demand_go_s1),
    .track_go_s1(track_go_s1),
    .track_go_s2(track_go_s2),
    .track_kind_s2(track_q.trigger.kind),
    .track_early_s2(track_result_s2.early),
    .track_table_ok_s2(track_result_s2.hit && !track_result_s2.entry.alias_mark &&
                       ((track_result_s2.entry.conf != '0) || track_result_s2.probation)),
    .extractor_table_friendly_s1(extractor_table_friendly_s1),
    .track_level_s2(track_result_s2.entry.producer.level),
    .new_level_s2(new_job_s2.start.level),
    .demand_valid_q(demand_valid_q),
    .track_valid_q(track_valid_q),
    .start_live_s2(start_live_s2),
    .new_go_s2(new_go_s2),
    .new_busy_s2(new_busy_s2),
    .buffer_valid_q(buffer_valid_q),
    .buffer_live_s2(buffer_live_s2),
    .buffer_drained_s2(buffer_drained_s2),
    .buffer_write_s2(buffer_write_s2),
    .buffer_start_q({buffer_q[1].start, buffer_q[0].start}),
    .extractor_executor_start_valid_s2(extractor_executor_start_valid_s2),
    .extractor_executor_start_s2(extractor_executor_start_s2),
    .extractor_executor_start_lookup_s2(extractor_executor_start_lookup_s2),
    .executor_extractor_start_ready_s2(executor_extractor_start_ready_s2),
    .queue_extractor_friendly_valid_s10(queue_extractor_friendly_valid_s10),
    .queue_extractor_friendly_key_s10(queue_extractor_friendly_key_s10),
    .extractor_queue_friendly_word_mask_s10(extractor_queue_friendly_word_mask_s10),
    .histogram_valid_q(u_histogram.valid_q),
    .histogram_entry_q(u_histogram.entry_q),
    .histogram_mask_q(u_histogram.mask_q)
);
