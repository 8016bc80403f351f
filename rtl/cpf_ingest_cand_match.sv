module cpf_ingest_cand_match
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic [COMMIT_WIDTH-1:0] ingest_match_load_s1,
    input logic [COMMIT_WIDTH-1:0] ingest_match_int_load_s1,
    input logic [COMMIT_WIDTH-1:0][CPC_W-1:0] ingest_match_cpc_s1,
    input logic [COMMIT_WIDTH-1:0][PCTAG_W-1:0] ingest_match_pctag_s1,
    input cpf_cand_t [CAND_ENTRIES-1:0] sample_ingest_cand_s1,
    output logic [COMMIT_WIDTH-1:0] match_ingest_hit_s1,
    output logic [COMMIT_WIDTH-1:0][CAND_IDX_W-1:0] match_ingest_index_s1,
    output logic [COMMIT_WIDTH-1:0] match_ingest_producer_s1,
    output logic [COMMIT_WIDTH-1:0] match_ingest_target_s1,
    output logic [COMMIT_WIDTH-1:0] match_ingest_friendly_s1,
    output cpf_level_e [COMMIT_WIDTH-1:0] match_ingest_level_s1,
    output logic [CAND_ENTRIES-1:0] ingest_sample_tag_learn_s2,
    output logic [CAND_ENTRIES-1:0][PCTAG_W-1:0] ingest_sample_tag_s2,
    output logic [CAND_ENTRIES-1:0] ingest_sample_alias_s2
);

  // candidate state as the sample table will hold it after its next edge
  logic [CAND_ENTRIES-1:0][CPC_W-1:0] pending_cpc_s2;
  logic [CAND_ENTRIES-1:0] pending_same_s1;
  logic [CAND_ENTRIES-1:0] cand_tag_valid_s1;
  logic [CAND_ENTRIES-1:0][PCTAG_W-1:0] cand_tag_s1;
  logic [CAND_ENTRIES-1:0] cand_alias_s1;

  // lane by candidate match
  logic [COMMIT_WIDTH-1:0][CAND_ENTRIES-1:0] lane_match_s1;
  logic [COMMIT_WIDTH-1:0][CAND_ENTRIES-1:0] lane_tag_ok_s1;
  logic [COMMIT_WIDTH-1:0][CAND_ENTRIES-1:0] lane_alias_s1;
  logic [CAND_ENTRIES-1:0][PCTAG_W-1:0] first_tag_s1;
  logic [CAND_ENTRIES-1:0][PCTAG_W-1:0] reference_tag_s1;
  logic [CAND_ENTRIES-1:0] any_match_s1;
  logic [CAND_ENTRIES-1:0] any_mismatch_s1;

  logic [CAND_ENTRIES-1:0] learn_next;
  logic [CAND_ENTRIES-1:0] alias_next;

  // forward the learn and alias still in flight to the sample table
  always_comb begin
    for (int c = 0; c < CAND_ENTRIES; c++) begin
      pending_same_s1[c] = sample_ingest_cand_s1[c].valid &&
          (sample_ingest_cand_s1[c].cpc == pending_cpc_s2[c]);
      cand_tag_valid_s1[c] = sample_ingest_cand_s1[c].tag_valid |
          (pending_same_s1[c] & ingest_sample_tag_learn_s2[c]);
      cand_tag_s1[c] = (pending_same_s1[c] & ingest_sample_tag_learn_s2[c]) ?
          ingest_sample_tag_s2[c] : sample_ingest_cand_s1[c].pctag;
      cand_alias_s1[c] = sample_ingest_cand_s1[c].alias_seen |
          (pending_same_s1[c] & ingest_sample_alias_s2[c]);
    end
  end

  // cpc match of every load lane
  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      for (int c = 0; c < CAND_ENTRIES; c++) begin
        lane_match_s1[k][c] = ingest_match_load_s1[k] && sample_ingest_cand_s1[c].valid &&
            (sample_ingest_cand_s1[c].cpc == ingest_match_cpc_s1[k]);
      end
    end
  end

  // tag of the first matching lane
  always_comb begin
    for (int c = 0; c < CAND_ENTRIES; c++) begin
      first_tag_s1[c] = '0;
      any_match_s1[c] = 1'b0;
      for (int k = COMMIT_WIDTH - 1; k >= 0; k--) begin
        if (lane_match_s1[k][c]) begin
          first_tag_s1[c] = ingest_match_pctag_s1[k];
          any_match_s1[c] = 1'b1;
        end
      end
    end
  end

  // a lane sees the tag learned before it and every alias raised at or before it
  always_comb begin
    for (int c = 0; c < CAND_ENTRIES; c++) begin
      reference_tag_s1[c] = cand_tag_valid_s1[c] ? cand_tag_s1[c] : first_tag_s1[c];
      any_mismatch_s1[c]  = 1'b0;
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        lane_tag_ok_s1[k][c] = (ingest_match_pctag_s1[k] == reference_tag_s1[c]);
        any_mismatch_s1[c]   = any_mismatch_s1[c] | (lane_match_s1[k][c] & ~lane_tag_ok_s1[k][c]);
        lane_alias_s1[k][c]  = cand_alias_s1[c] | any_mismatch_s1[c];
      end
    end
  end

  // per lane result from the lowest matching candidate
  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      match_ingest_hit_s1[k] = |lane_match_s1[k];
      match_ingest_index_s1[k] = '0;
      match_ingest_producer_s1[k] = 1'b0;
      match_ingest_target_s1[k] = 1'b0;
      match_ingest_friendly_s1[k] = 1'b0;
      match_ingest_level_s1[k] = LEVEL_L1;
      for (int c = CAND_ENTRIES - 1; c >= 0; c--) begin
        if (lane_match_s1[k][c]) begin
          match_ingest_index_s1[k] = CAND_IDX_W'(c);
          match_ingest_producer_s1[k] = ingest_match_int_load_s1[k] &&
              (sample_ingest_cand_s1[c].target || sample_ingest_cand_s1[c].friendly) &&
              (sample_ingest_cand_s1[c].use_count != '0) && lane_tag_ok_s1[k][c] &&
              !lane_alias_s1[k][c];
          match_ingest_target_s1[k] = sample_ingest_cand_s1[c].target && lane_tag_ok_s1[k][c] &&
              !lane_alias_s1[k][c];
          match_ingest_friendly_s1[k] = sample_ingest_cand_s1[c].friendly;
          match_ingest_level_s1[k] = sample_ingest_cand_s1[c].level;
        end
      end
    end
  end

  // updates for the sample table
  always_comb begin
    for (int c = 0; c < CAND_ENTRIES; c++) begin
      learn_next[c] = any_match_s1[c] & ~cand_tag_valid_s1[c];
      alias_next[c] = any_mismatch_s1[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_sample_tag_learn_s2 <= '0;
      ingest_sample_alias_s2 <= '0;
    end else begin
      ingest_sample_tag_learn_s2 <= learn_next;
      ingest_sample_alias_s2 <= alias_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CAND_ENTRIES; c++) begin
      if (learn_next[c] || alias_next[c]) begin
        ingest_sample_tag_s2[c] <= first_tag_s1[c];
        pending_cpc_s2[c] <= sample_ingest_cand_s1[c].cpc;
      end
    end
  end

endmodule
