module cpf_sample_table_chk
  import cpf_pkg::*;
#(
    parameter int unsigned SELECT_BOUND = 51
) (
    input logic clk,
    input logic rst_n,
    input logic [SAMPLE_ENTRIES-1:0] entry_valid_q,
    input logic [SAMPLE_ENTRIES-1:0][CPC_W-1:0] entry_cpc_q,
    input logic [SAMPLE_ENTRIES-1:0][3:0][SAMPLE_CNT_W-1:0] entry_count_q,
    input logic [SAMPLE_ENTRIES-1:0][SAMPLE_CNT_W+1:0] entry_total_q,
    input logic [SAMPLE_ENTRIES-1:0] entry_alloc_s1,
    input logic [SAMPLE_ENTRIES-1:0] entry_halve_s1,
    input logic table_select_start_s1,
    input logic select_table_busy_s1,
    input logic select_cand_commit_s1,
    input cpf_cand_t [CAND_ENTRIES-1:0] sample_ingest_cand_s1,
    input logic sample_table_epoch_end_s1,
    input logic detector_sample_use_valid_s3,
    input logic [CAND_IDX_W-1:0] detector_sample_use_index_s3,
    input logic [2:0] select_state,
    input logic [$clog2(4 * CAND_ENTRIES)-1:0] select_position
);

  int unsigned select_age_q;
  logic commit_q;
  logic [SAMPLE_ENTRIES-1:0] entry_alloc_q;
  logic [SAMPLE_ENTRIES-1:0] entry_halve_q;
  logic [SAMPLE_ENTRIES-1:0][3:0][SAMPLE_CNT_W-1:0] entry_count_prev_q;
  cpf_cand_t [CAND_ENTRIES-1:0] cand_prev_q;
  logic past_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_age_q <= 0;
      commit_q <= 1'b0;
      entry_alloc_q <= '0;
      entry_halve_q <= '0;
      past_valid_q <= 1'b0;
    end else begin
      if (table_select_start_s1 && !select_table_busy_s1) begin
        select_age_q <= 1;
      end else if (select_age_q != 0 && !sample_table_epoch_end_s1) begin
        select_age_q <= select_age_q + 1;
      end else begin
        select_age_q <= 0;
      end
      commit_q <= select_cand_commit_s1;
      entry_alloc_q <= entry_alloc_s1;
      entry_halve_q <= entry_halve_s1;
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    entry_count_prev_q <= entry_count_q;
    cand_prev_q <= sample_ingest_cand_s1;
  end

  // selection bound
  a_select_bound :
  assert property (@(posedge clk) disable iff (!rst_n) select_age_q <= SELECT_BOUND);

  a_epoch_end_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      select_age_q == SELECT_BOUND |-> sample_table_epoch_end_s1);

  a_epoch_end_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) sample_table_epoch_end_s1 == commit_q);

  // the age follows the selection state and position: scan 16, drain 1, merge 32, commit 1
  a_select_age_explained :
  assert property (@(posedge clk) disable iff (!rst_n)
      (select_state == 3'd0 -> (select_age_q == 0 || (select_age_q == SELECT_BOUND && commit_q))) &&
      (select_state == 3'd1 -> int'(select_position) < SAMPLE_ENTRIES &&
       select_age_q == select_position + 1) &&
      (select_state == 3'd2 -> select_age_q == SAMPLE_ENTRIES + 1) &&
      (select_state == 3'd3 -> int'(select_position) < 4 * CAND_ENTRIES &&
       select_age_q == select_position + SAMPLE_ENTRIES + 2) &&
      (select_state == 3'd4 -> select_age_q == SELECT_BOUND - 1) &&
      select_state <= 3'd4);

  // unique cpcs
  for (genvar i = 0; i < SAMPLE_ENTRIES; i++) begin : g_entry
    for (genvar j = i + 1; j < SAMPLE_ENTRIES; j++) begin : g_other
      a_unique_sample_cpc :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(entry_valid_q[i] && entry_valid_q[j] && entry_cpc_q[i] == entry_cpc_q[j]));
    end

    // the stored total ranks the entry
    a_total_matches_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid_q[i] |-> 32'(entry_total_q[i]) == 32'(entry_count_q[i][0]) +
        32'(entry_count_q[i][1]) + 32'(entry_count_q[i][2]) + 32'(entry_count_q[i][3]));

    // counters only fall by halving or replacement
    for (genvar k = 0; k < 4; k++) begin : g_counter
      a_counter_saturates :
      assert property (@(posedge clk) disable iff (!rst_n)
          past_valid_q && entry_valid_q[i] && !entry_alloc_q[i] && !entry_halve_q[i] |->
          entry_count_q[i][k] >= entry_count_prev_q[i][k]);

      a_halve_keeps_half :
      assert property (@(posedge clk) disable iff (!rst_n)
          past_valid_q && entry_valid_q[i] && !entry_alloc_q[i] && entry_halve_q[i] |->
          entry_count_q[i][k] >= (entry_count_prev_q[i][k] >> 1));
    end
  end

  for (genvar c = 0; c < CAND_ENTRIES; c++) begin : g_cand
    for (genvar d = c + 1; d < CAND_ENTRIES; d++) begin : g_other
      a_unique_cand_cpc :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(sample_ingest_cand_s1[c].valid && sample_ingest_cand_s1[d].valid &&
            sample_ingest_cand_s1[c].cpc == sample_ingest_cand_s1[d].cpc));
    end

    // use counts only fall, by one, except at an epoch turnover
    a_use_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && !commit_q |->
        sample_ingest_cand_s1[c].use_count <= cand_prev_q[c].use_count &&
        cand_prev_q[c].use_count - sample_ingest_cand_s1[c].use_count <= 1);

    a_use_decrement :
    assert property (@(posedge clk) disable iff (!rst_n)
        detector_sample_use_valid_s3 && detector_sample_use_index_s3 == CAND_IDX_W'(c) &&
        sample_ingest_cand_s1[c].valid && !select_cand_commit_s1 |=>
        sample_ingest_cand_s1[c].use_count ==
        ((cand_prev_q[c].use_count == '0) ? '0 : cand_prev_q[c].use_count - USE_CNT_W'(1)));

    a_learned_tag_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && !commit_q && cand_prev_q[c].tag_valid |->
        sample_ingest_cand_s1[c].tag_valid &&
        sample_ingest_cand_s1[c].pctag == cand_prev_q[c].pctag);
  end

endmodule

bind cpf_sample_table cpf_sample_table_chk u_cpf_sample_table_chk (
    .clk(clk),
    .rst_n(rst_n),
    .entry_valid_q(entry_valid_q),
    .entry_cpc_q(entry_cpc_q),
    .entry_count_q(entry_count_q),
    .entry_total_q(entry_total_q),
    .entry_alloc_s1(entry_alloc_s1),
    .entry_halve_s1(entry_halve_s1),
    .table_select_start_s1(table_select_start_s1),
    .select_table_busy_s1(select_table_busy_s1),
    .select_cand_commit_s1(select_cand_commit_s1),
    .sample_ingest_cand_s1(sample_ingest_cand_s1),
    .sample_table_epoch_end_s1(sample_table_epoch_end_s1),
    .detector_sample_use_valid_s3(detector_sample_use_valid_s3),
    .detector_sample_use_index_s3(detector_sample_use_index_s3),
    .select_state(u_select.state_q),
    .select_position(u_select.position_q)
);
