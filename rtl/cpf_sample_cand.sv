module cpf_sample_cand
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [CAND_ENTRIES-1:0] ingest_sample_tag_learn_s2,
    input logic [CAND_ENTRIES-1:0][PCTAG_W-1:0] ingest_sample_tag_s2,
    input logic [CAND_ENTRIES-1:0] ingest_sample_alias_s2,
    input logic detector_sample_use_valid_s3,
    input logic [CAND_IDX_W-1:0] detector_sample_use_index_s3,
    input logic select_cand_commit_s1,
    input cpf_cand_t [CAND_ENTRIES-1:0] select_cand_entry_s1,
    input logic [CAND_ENTRIES-1:0] select_cand_keep_s1,
    output cpf_cand_t [CAND_ENTRIES-1:0] sample_ingest_cand_s1,
    output logic sample_table_alias_valid_s1,
    output logic [CPC_W-1:0] sample_table_alias_cpc_s1,
    output logic sample_table_epoch_end_s1
);

  cpf_cand_t [CAND_ENTRIES-1:0] cand_q;
  cpf_cand_t [CAND_ENTRIES-1:0] cand_d;
  logic [CAND_ENTRIES-1:0] cand_learn;
  logic [CAND_ENTRIES-1:0] cand_use;
  logic [CAND_ENTRIES-1:0] cand_alias_new;

  logic [CAND_ENTRIES-1:0] alias_pending_q;
  logic [CAND_ENTRIES-1:0][CPC_W-1:0] alias_pending_cpc_q;
  logic [CAND_ENTRIES-1:0] alias_drain;
  logic [CPC_W-1:0] alias_drain_cpc;

  logic alias_valid_q;
  logic [CPC_W-1:0] alias_cpc_q;
  logic epoch_end_q;

  // alias pulse queue
  // a mark on a slot whose previous pulse is still queued is refused, and the ingest reports it
  // again on the next load with the other tag
  always_comb begin
    alias_drain = '0;
    alias_drain_cpc = '0;
    for (int c = CAND_ENTRIES - 1; c >= 0; c--) begin
      if (alias_pending_q[c]) begin
        alias_drain = '0;
        alias_drain[c] = 1'b1;
        alias_drain_cpc = alias_pending_cpc_q[c];
      end
    end
  end

  // per-slot updates
  always_comb begin
    for (int c = 0; c < CAND_ENTRIES; c++) begin
      cand_learn[c] = cand_q[c].valid & ~cand_q[c].tag_valid & ingest_sample_tag_learn_s2[c];
      cand_use[c] = detector_sample_use_valid_s3 &
          (detector_sample_use_index_s3 == CAND_IDX_W'(c)) & cand_q[c].valid &
          (cand_q[c].use_count != '0);
      cand_alias_new[c] = cand_q[c].valid & ingest_sample_alias_s2[c] & ~cand_q[c].alias_seen &
          (~alias_pending_q[c] | alias_drain[c]);

      cand_d[c] = cand_q[c];
      if (cand_learn[c]) begin
        cand_d[c].tag_valid = 1'b1;
        cand_d[c].pctag = ingest_sample_tag_s2[c];
      end
      if (cand_alias_new[c]) begin
        cand_d[c].alias_seen = 1'b1;
      end
      if (cand_use[c]) begin
        cand_d[c].use_count = cand_q[c].use_count - USE_CNT_W'(1);
      end

      // epoch turnover
      if (select_cand_commit_s1) begin
        cand_d[c] = select_cand_entry_s1[c];
        if (select_cand_keep_s1[c]) begin
          cand_d[c].tag_valid = cand_q[c].tag_valid | cand_learn[c];
          cand_d[c].pctag = cand_learn[c] ? ingest_sample_tag_s2[c] : cand_q[c].pctag;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q <= '0;
    end else begin
      cand_q <= cand_d;
    end
  end

  for (genvar c = 0; c < CAND_ENTRIES; c++) begin : g_pending
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        alias_pending_q[c] <= 1'b0;
      end else if (cand_alias_new[c] || alias_drain[c]) begin
        alias_pending_q[c] <= cand_alias_new[c];
      end
    end

    always_ff @(posedge clk) begin
      if (cand_alias_new[c]) begin
        alias_pending_cpc_q[c] <= cand_q[c].cpc;
      end
    end
  end

  // outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alias_valid_q <= 1'b0;
      alias_cpc_q   <= '0;
      epoch_end_q   <= 1'b0;
    end else begin
      alias_valid_q <= |alias_pending_q;
      if (|alias_pending_q) begin
        alias_cpc_q <= alias_drain_cpc;
      end
      epoch_end_q <= select_cand_commit_s1;
    end
  end

  assign sample_ingest_cand_s1 = cand_q;
  assign sample_table_alias_valid_s1 = alias_valid_q;
  assign sample_table_alias_cpc_s1 = alias_cpc_q;
  assign sample_table_epoch_end_s1 = epoch_end_q;

endmodule
