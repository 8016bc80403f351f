module cpf_data_extractor_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cpf_control_t ingest_all_control_s2,
    input logic beat_valid_q,
    input cpf_fill_t beat_q,
    input logic tracker_used_s1,
    input logic demand_go_s1,
    input logic track_go_s1,
    input logic track_go_s2,
    input logic start_load_s2,
    input logic start_live_s2,
    input logic [LINE_BUFFERS-1:0] buffer_valid_q,
    input logic [LINE_BUFFERS-1:0] buffer_track_s2,
    input logic [LINE_BUFFERS-1:0] buffer_demand_s2,
    input logic extractor_executor_start_valid_s2,
    input cpf_start_t extractor_executor_start_s2,
    input logic executor_extractor_start_ready_s2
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

  // start held until ready, unless dropped for the context rule
  start_held_a :
  assert property (extractor_executor_start_valid_s2 && !executor_extractor_start_ready_s2 &&
      start_live_s2 |=> extractor_executor_start_valid_s2 && $stable(
      extractor_executor_start_s2
  ));

  // line buffers never take a line into a busy slot
  buffer_track_free_a :
  assert property ((buffer_track_s2 & buffer_valid_q) == '0);
  buffer_demand_free_a :
  assert property ((buffer_demand_s2 & buffer_valid_q) == '0);
  buffer_single_a :
  assert property ((buffer_track_s2 & buffer_demand_s2) == '0);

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
    .start_load_s2(start_load_s2),
    .start_live_s2(start_live_s2),
    .buffer_valid_q(buffer_valid_q),
    .buffer_track_s2(buffer_track_s2),
    .buffer_demand_s2(buffer_demand_s2),
    .extractor_executor_start_valid_s2(extractor_executor_start_valid_s2),
    .extractor_executor_start_s2(extractor_executor_start_s2),
    .executor_extractor_start_ready_s2(executor_extractor_start_ready_s2)
);
