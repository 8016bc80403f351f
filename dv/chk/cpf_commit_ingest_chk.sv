module cpf_commit_ingest_chk
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic [COMMIT_WIDTH-1:0] core_ingest_valid_s0,
    input cpf_commit_t [COMMIT_WIDTH-1:0] core_ingest_commit_s0,
    input logic [COMMIT_WIDTH-1:0] ingest_sp_insn_s1,
    input cpf_sp_consumer_t [COMMIT_WIDTH-1:0] ingest_sp_consumer_s1,
    input cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2,
    input cpf_control_t ingest_all_control_s2,
    input logic [NUM_REGS-1:1][XLEN-1:0] ingest_sp_regfile_s2,
    input logic [CAND_ENTRIES-1:0] ingest_sample_tag_learn_s2,
    input logic [CAND_ENTRIES-1:0] ingest_sample_alias_s2,
    input logic [ASID_MAP_ENTRIES-1:0] map_valid_q,
    input logic [ASID_MAP_ENTRIES-1:0][ASID_W-1:0] map_asid_q
);

  // two-cycle copy of the commit port
  logic [1:0][COMMIT_WIDTH-1:0] valid_delay;
  cpf_commit_t [1:0][COMMIT_WIDTH-1:0] commit_delay;
  logic [1:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_delay <= '0;
      settled <= '0;
    end else begin
      valid_delay <= {valid_delay[0], core_ingest_valid_s0};
      settled <= {settled[0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    commit_delay <= {commit_delay[0], core_ingest_commit_s0};
  end

  // reference register file, lanes applied in order
  logic [NUM_REGS-1:1][XLEN-1:0] shadow_regfile;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_regfile <= '0;
    end else begin
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (ingest_all_lane_s2[k].valid && ingest_all_lane_s2[k].rd_write) begin
          shadow_regfile[ingest_all_lane_s2[k].rd] <= ingest_all_lane_s2[k].value;
        end
      end
    end
  end

  // context and privilege after the last lane
  logic any_lane_s2;
  logic [CTX_W-1:0] last_ctx_s2;
  logic [PRIV_W-1:0] last_priv_s2;
  logic [ASID_MAP_ENTRIES-1:0] invalidate_onehot_s2;

  always_comb begin
    any_lane_s2  = 1'b0;
    last_ctx_s2  = '0;
    last_priv_s2 = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (ingest_all_lane_s2[k].valid) begin
        any_lane_s2  = 1'b1;
        last_ctx_s2  = ingest_all_lane_s2[k].ctx;
        last_priv_s2 = ingest_all_lane_s2[k].priv;
      end
    end
    invalidate_onehot_s2 = '0;
    if (ingest_all_control_s2.invalidate) begin
      invalidate_onehot_s2[ingest_all_control_s2.invalidate_ctx] = 1'b1;
    end
  end

  // commit port
  for (genvar k = 1; k < COMMIT_WIDTH; k++) begin : g_input_packed
    a_input_packed :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_ingest_valid_s0[k] |-> core_ingest_valid_s0[k-1]);
  end

  // every record comes out two cycles later, in its own lane
  for (genvar k = 0; k < COMMIT_WIDTH; k++) begin : g_lane
    a_lane_delivered :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled[1] |-> ingest_all_lane_s2[k].valid == valid_delay[1][k]);

    a_lane_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        ingest_all_lane_s2[k].valid |->
        ingest_all_lane_s2[k].kind == commit_delay[1][k].kind &&
        ingest_all_lane_s2[k].value == commit_delay[1][k].value &&
        ingest_all_lane_s2[k].rd == commit_delay[1][k].rd &&
        ingest_all_lane_s2[k].priv == commit_delay[1][k].priv &&
        ingest_all_lane_s2[k].cpc == cpf_cpc(
        commit_delay[1][k].pc
    ) && ingest_all_lane_s2[k].pctag == cpf_pctag(
        commit_delay[1][k].pc
    ));

    a_rd_write_real :
    assert property (@(posedge clk) disable iff (!rst_n)
        ingest_all_lane_s2[k].valid && ingest_all_lane_s2[k].rd_write |->
        ingest_all_lane_s2[k].rd != '0 && ingest_all_lane_s2[k].kind == REC_INSN);

    a_candidate_on_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        ingest_all_lane_s2[k].valid && ingest_all_lane_s2[k].cand_hit |->
        ingest_all_lane_s2[k].op inside {OP_LOAD, OP_FP_LOAD});

    a_producer_integer_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        ingest_all_lane_s2[k].valid && (ingest_all_lane_s2[k].producer ||
        ingest_all_lane_s2[k].target) |-> ingest_all_lane_s2[k].cand_hit &&
        (ingest_all_lane_s2[k].op == OP_LOAD || !ingest_all_lane_s2[k].producer));
  end

  for (genvar k = 1; k < COMMIT_WIDTH; k++) begin : g_output_packed
    a_lanes_packed :
    assert property (@(posedge clk) disable iff (!rst_n)
        ingest_all_lane_s2[k].valid |-> ingest_all_lane_s2[k-1].valid);
  end

  // control broadcast
  a_control_follows_last_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_lane_s2 |-> ingest_all_control_s2.ctx == last_ctx_s2 &&
      ingest_all_control_s2.priv == last_priv_s2);

  a_control_holds :
  assert property (@(posedge clk) disable iff (!rst_n) settled[1] && !any_lane_s2 |-> $stable(
      ingest_all_control_s2.ctx
  ) && $stable(
      ingest_all_control_s2.asid
  ) && $stable(
      ingest_all_control_s2.priv
  ));

  a_invalidate_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(invalidate_onehot_s2));

  a_invalidate_on_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_all_control_s2.invalidate |-> ingest_all_control_s2.context_switch);

  a_current_never_evicted :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled[0] && ingest_all_control_s2.invalidate |->
      ingest_all_control_s2.invalidate_ctx != $past(
      ingest_all_control_s2.ctx
  ));

  // asid map
  a_current_mapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_valid_q[ingest_all_control_s2.ctx] &&
      map_asid_q[ingest_all_control_s2.ctx] == ingest_all_control_s2.asid);

  for (genvar i = 0; i < ASID_MAP_ENTRIES; i++) begin : g_map_row
    for (genvar j = i + 1; j < ASID_MAP_ENTRIES; j++) begin : g_map_col
      a_map_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          map_valid_q[i] && map_valid_q[j] |-> map_asid_q[i] != map_asid_q[j]);
    end
  end

  // the source predictor compares the consumer keys a cycle ahead of the lanes
  for (genvar k = 0; k < COMMIT_WIDTH; k++) begin : g_consumer
    a_consumer_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        ingest_sp_insn_s1[k] |=>
        ingest_all_lane_s2[k].valid && ingest_all_lane_s2[k].kind == REC_INSN &&
        ingest_all_lane_s2[k].cpc == $past(ingest_sp_consumer_s1[k].cpc) &&
        ingest_all_lane_s2[k].pctag == $past(ingest_sp_consumer_s1[k].pctag) &&
        ingest_all_lane_s2[k].ctx == $past(ingest_sp_consumer_s1[k].ctx));

    a_consumer_none :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ingest_sp_insn_s1[k] |=>
        !(ingest_all_lane_s2[k].valid && ingest_all_lane_s2[k].kind == REC_INSN));
  end

  // register file and sample updates
  a_regfile_last_write_wins :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_sp_regfile_s2 == shadow_regfile);

  a_learn_or_alias_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      ingest_sample_tag_learn_s2
  ) && !$isunknown(
      ingest_sample_alias_s2
  ));

endmodule

bind cpf_commit_ingest cpf_commit_ingest_chk #(
    .COMMIT_WIDTH(COMMIT_WIDTH)
) u_commit_ingest_chk (
    .clk(clk),
    .rst_n(rst_n),
    .core_ingest_valid_s0(core_ingest_valid_s0),
    .core_ingest_commit_s0(core_ingest_commit_s0),
    .ingest_sp_insn_s1(ingest_sp_insn_s1),
    .ingest_sp_consumer_s1(ingest_sp_consumer_s1),
    .ingest_all_lane_s2(ingest_all_lane_s2),
    .ingest_all_control_s2(ingest_all_control_s2),
    .ingest_sp_regfile_s2(ingest_sp_regfile_s2),
    .ingest_sample_tag_learn_s2(ingest_sample_tag_learn_s2),
    .ingest_sample_alias_s2(ingest_sample_alias_s2),
    .map_valid_q(u_context.map_valid_q),
    .map_asid_q(u_context.map_asid_q)
);
