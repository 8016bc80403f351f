module cpf_source_predictor_chk
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2,
    input cpf_control_t ingest_all_control_s2,
    input logic [NUM_REGS-1:1][XLEN-1:0] ingest_sp_regfile_s2,
    input cpf_sp_key_t detector_sp_lookup_key_s3,
    input logic detector_sp_alloc_valid_s4,
    input cpf_sp_key_t detector_sp_alloc_key_s4,
    input logic [SP_IDX_W-1:0] sp_detector_alloc_index_s4,
    input logic [SP_ENTRIES-1:0] sp_executor_confident_s3,
    input cpf_sp_consumer_t [SP_ENTRIES-1:0] sp_executor_owner_s3,
    input logic [SP_ENTRIES-1:0] valid_q,
    input logic [SP_ENTRIES-1:0] confident_q,
    input cpf_sp_key_t [SP_ENTRIES-1:0] key_q,
    input logic [SP_ENTRIES-1:0][XLEN-1:0] prediction_q,
    input logic [SP_ENTRIES-1:0][SP_ENTRIES-1:0] older_q,
    input logic [SP_ENTRIES-1:0] lookup_hit_q,
    input logic [COMMIT_WIDTH-1:0][SP_ENTRIES-1:0] lane_match_q,
    input logic [SP_IDX_W-1:0] victim_q
);

  // writes of every entry's register this cycle
  logic [SP_ENTRIES-1:0] written_s2;
  logic [SP_ENTRIES-1:0] consumed_s2;
  logic [SP_ENTRIES-1:0] written_other_s2;
  logic [SP_ENTRIES-1:0][XLEN-1:0] last_write_s2;
  logic [SP_ENTRIES-1:0] key_held_s4;
  logic [XLEN-1:0] alloc_value_s4;

  always_comb begin
    for (int e = 0; e < SP_ENTRIES; e++) begin
      written_s2[e] = 1'b0;
      consumed_s2[e] = 1'b0;
      written_other_s2[e] = 1'b0;
      last_write_s2[e] = '0;
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (ingest_all_lane_s2[k].valid && ingest_all_lane_s2[k].rd_write &&
            ingest_all_lane_s2[k].rd == key_q[e].reg_index) begin
          written_s2[e] = 1'b1;
          last_write_s2[e] = ingest_all_lane_s2[k].value;
          written_other_s2[e] = written_other_s2[e] |
              (ingest_all_lane_s2[k].value != prediction_q[e]);
        end
        if (ingest_all_lane_s2[k].valid && ingest_all_lane_s2[k].kind == REC_INSN &&
            ingest_all_lane_s2[k].cpc == key_q[e].cpc &&
            ingest_all_lane_s2[k].pctag == key_q[e].pctag &&
            ingest_all_lane_s2[k].ctx == key_q[e].ctx) begin
          consumed_s2[e] = 1'b1;
        end
      end
      key_held_s4[e] = valid_q[e] && key_q[e] == detector_sp_alloc_key_s4;
    end

    alloc_value_s4 = (detector_sp_alloc_key_s4.reg_index == '0) ? '0 :
        ingest_sp_regfile_s2[detector_sp_alloc_key_s4.reg_index];
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (ingest_all_lane_s2[k].valid && ingest_all_lane_s2[k].rd_write &&
          ingest_all_lane_s2[k].rd == detector_sp_alloc_key_s4.reg_index) begin
        alloc_value_s4 = ingest_all_lane_s2[k].value;
      end
    end
  end

  logic alloc_new_s4;
  assign alloc_new_s4 = detector_sp_alloc_valid_s4 && key_held_s4 == '0;

  for (genvar e = 0; e < SP_ENTRIES; e++) begin : g_entry
    // confidence never survives a write of another value
    a_confidence_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[e] && written_s2[e] &&
        !(alloc_new_s4 && sp_detector_alloc_index_s4 == SP_IDX_W'(e)) ##1
        valid_q[e] && confident_q[e] |-> prediction_q[e] == $past(
        last_write_s2[e]
    ));

    a_write_clears_without_consumer :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[e] && written_other_s2[e] && !consumed_s2[e] &&
        !(alloc_new_s4 && sp_detector_alloc_index_s4 == SP_IDX_W'(e)) |=>
        !(valid_q[e] && confident_q[e]));

    a_invalidate_by_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        ingest_all_control_s2.invalidate |=>
        !(valid_q[e] && key_q[e].ctx == $past(
        ingest_all_control_s2.invalidate_ctx
    )));

    for (genvar j = e + 1; j < SP_ENTRIES; j++) begin : g_pair
      a_keys_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid_q[e] && valid_q[j] |-> key_q[e] != key_q[j]);
    end
  end

  // allocation
  // the key compare runs a cycle ahead, so the detector must present the key a cycle early and
  // the registered match must equal the compare it replaces
  a_lookup_key_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 detector_sp_alloc_key_s4 == $past(detector_sp_lookup_key_s3));

  a_lookup_hit_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_q & lookup_hit_q) == key_held_s4);

  // the consumer compare also runs a cycle ahead of the lanes
  for (genvar k = 0; k < COMMIT_WIDTH; k++) begin : g_lane_match
    logic [SP_ENTRIES-1:0] lane_consumes;

    always_comb begin
      for (int e = 0; e < SP_ENTRIES; e++) begin
        lane_consumes[e] = ingest_all_lane_s2[k].valid && ingest_all_lane_s2[k].kind == REC_INSN &&
            ingest_all_lane_s2[k].cpc == key_q[e].cpc &&
            ingest_all_lane_s2[k].pctag == key_q[e].pctag &&
            ingest_all_lane_s2[k].ctx == key_q[e].ctx;
      end
    end

    a_lane_match_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        (valid_q & lane_match_q[k]) == (valid_q & lane_consumes));
  end

  // the victim register always names the lowest invalid entry, else the oldest
  logic [SP_IDX_W-1:0] victim_model;

  always_comb begin
    victim_model = '0;
    for (int e = SP_ENTRIES - 1; e >= 0; e--) begin
      if ((older_q[e] | (SP_ENTRIES'(1) << e)) == '1) begin
        victim_model = SP_IDX_W'(e);
      end
    end
    for (int e = SP_ENTRIES - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        victim_model = SP_IDX_W'(e);
      end
    end
  end

  a_victim_current :
  assert property (@(posedge clk) disable iff (!rst_n) victim_q == victim_model);

  a_alloc_finds_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      detector_sp_alloc_valid_s4 && key_held_s4 != '0 |->
      key_held_s4[sp_detector_alloc_index_s4]);

  a_alloc_takes_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_new_s4 && valid_q != '1 |-> !valid_q[sp_detector_alloc_index_s4]);

  a_alloc_loads_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_new_s4 && !(ingest_all_control_s2.invalidate &&
      ingest_all_control_s2.invalidate_ctx == detector_sp_alloc_key_s4.ctx) |=>
      valid_q[$past(
      sp_detector_alloc_index_s4
  )] && key_q[$past(
      sp_detector_alloc_index_s4
  )] == $past(
      detector_sp_alloc_key_s4
  ) && prediction_q[$past(
      sp_detector_alloc_index_s4
  )] == $past(
      alloc_value_s4
  ) && !confident_q[$past(
      sp_detector_alloc_index_s4
  )]);

  // allocation age is a strict total order, so the victim is unique
  a_alloc_takes_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_new_s4 && valid_q == '1 |->
      (older_q[sp_detector_alloc_index_s4] | (SP_ENTRIES'(1) << sp_detector_alloc_index_s4)) ==
      '1);

  a_alloc_newest :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_new_s4 |=> older_q[$past(
      sp_detector_alloc_index_s4
  )] == '0);

  for (genvar i = 0; i < SP_ENTRIES; i++) begin : g_age
    a_older_irreflexive :
    assert property (@(posedge clk) disable iff (!rst_n) !older_q[i][i]);

    for (genvar j = 0; j < SP_ENTRIES; j++) begin : g_pair
      if (j > i) begin : g_total
        a_older_total :
        assert property (@(posedge clk) disable iff (!rst_n) older_q[i][j] != older_q[j][i]);
      end
      for (genvar k = 0; k < SP_ENTRIES; k++) begin : g_third
        if (i != j && j != k && i != k) begin : g_transitive
          a_older_transitive :
          assert property (@(posedge clk) disable iff (!rst_n)
              older_q[i][j] && older_q[j][k] |-> older_q[i][k]);
        end
      end
    end
  end

  // entries as the executor reads them
  for (genvar e = 0; e < SP_ENTRIES; e++) begin : g_read
    a_confident_needs_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        sp_executor_confident_s3[e] |-> valid_q[e]);

    a_confident_needs_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        sp_executor_confident_s3[e] |->
        key_q[e].cpc == sp_executor_owner_s3[e].cpc &&
        key_q[e].pctag == sp_executor_owner_s3[e].pctag &&
        key_q[e].ctx == sp_executor_owner_s3[e].ctx);
  end

endmodule

bind cpf_source_predictor cpf_source_predictor_chk #(
    .COMMIT_WIDTH(COMMIT_WIDTH)
) u_source_predictor_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingest_all_lane_s2(ingest_all_lane_s2),
    .ingest_all_control_s2(ingest_all_control_s2),
    .ingest_sp_regfile_s2(ingest_sp_regfile_s2),
    .detector_sp_lookup_key_s3(detector_sp_lookup_key_s3),
    .detector_sp_alloc_valid_s4(detector_sp_alloc_valid_s4),
    .detector_sp_alloc_key_s4(detector_sp_alloc_key_s4),
    .sp_detector_alloc_index_s4(sp_detector_alloc_index_s4),
    .sp_executor_confident_s3(sp_executor_confident_s3),
    .sp_executor_owner_s3(sp_executor_owner_s3),
    .valid_q(valid_q),
    .confident_q(confident_q),
    .key_q(key_q),
    .prediction_q(prediction_q),
    .older_q(older_q),
    .lookup_hit_q(lookup_hit_q),
    .lane_match_q(lane_match_q),
    .victim_q(victim_q)
);
