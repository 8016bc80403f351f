module cpf_source_predictor
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic [COMMIT_WIDTH-1:0] ingest_sp_insn_s1,
    input cpf_sp_consumer_t [COMMIT_WIDTH-1:0] ingest_sp_consumer_s1,
    input cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2,
    input cpf_control_t ingest_all_control_s2,
    input logic [NUM_REGS-1:1][XLEN-1:0] ingest_sp_regfile_s2,
    input cpf_sp_key_t detector_sp_lookup_key_s3,
    input logic detector_sp_alloc_valid_s4,
    input cpf_sp_key_t detector_sp_alloc_key_s4,
    output logic [SP_IDX_W-1:0] sp_detector_alloc_index_s4,
    output logic [SP_ENTRIES-1:0] sp_executor_confident_s3,
    output cpf_sp_consumer_t [SP_ENTRIES-1:0] sp_executor_owner_s3,
    output logic [SP_ENTRIES-1:0][XLEN-1:0] sp_executor_prediction_s3
);

  // entry storage, older_q[i][j] set when i was allocated before j
  logic [SP_ENTRIES-1:0] valid_q;
  logic [SP_ENTRIES-1:0] confident_q;
  cpf_sp_key_t [SP_ENTRIES-1:0] key_q;
  logic [SP_ENTRIES-1:0][XLEN-1:0] prediction_q;
  logic [SP_ENTRIES-1:0][SP_ENTRIES-1:0] older_q;

  // allocation
  logic [SP_ENTRIES-1:0] lookup_hit_s3;
  logic [SP_ENTRIES-1:0] lookup_hit_q;
  logic [SP_ENTRIES-1:0] alloc_hit_s4;
  logic alloc_any_hit_s4;
  logic [SP_IDX_W-1:0] alloc_hit_index_s4;
  logic [SP_ENTRIES-1:0] valid_next_s4;
  logic [SP_ENTRIES-1:0][SP_ENTRIES-1:0] older_next_s4;
  logic [SP_IDX_W-1:0] victim_next_s4;
  logic [SP_IDX_W-1:0] victim_q;
  logic [SP_IDX_W-1:0] victim_s4;
  logic alloc_new_s4;
  logic [SP_ENTRIES-1:0] alloc_entry_s4;
  logic [XLEN-1:0] alloc_value_s4;

  // consumer matches and learning ports
  localparam int unsigned LEARN_PORTS = 2;

  logic [COMMIT_WIDTH-1:0][SP_ENTRIES-1:0] lane_match_s1;
  logic [COMMIT_WIDTH-1:0][SP_ENTRIES-1:0] lane_match_q;
  logic [COMMIT_WIDTH-1:0][SP_ENTRIES-1:0] lane_match_s2;
  logic [COMMIT_WIDTH-1:0] lane_any_s2;
  logic [COMMIT_WIDTH-1:0] lane_several_s2;
  logic [COMMIT_WIDTH-1:0][SP_IDX_W-1:0] lane_first_s2;
  logic [COMMIT_WIDTH-1:0][SP_IDX_W-1:0] lane_second_s2;
  logic [COMMIT_WIDTH-1:0] below_none_s2;
  logic [COMMIT_WIDTH-1:0] below_one_s2;
  logic [LEARN_PORTS-1:0][COMMIT_WIDTH-1:0] learn_lane_onehot_s2;
  logic [LEARN_PORTS-1:0][SP_ENTRIES-1:0] learn_entry_onehot_s2;
  logic [SP_ENTRIES-1:0][COMMIT_WIDTH-1:0] entry_write_s2;
  logic [LEARN_PORTS-1:0] learn_valid_s2;
  logic [LEARN_PORTS-1:0][SP_IDX_W-1:0] learn_entry_s2;
  logic [LEARN_PORTS-1:0][REG_W-1:0] learn_reg_s2;
  logic [LEARN_PORTS-1:0][XLEN-1:0] learn_value_s2;
  logic [LEARN_PORTS-1:0][XLEN-1:0] learn_prior_s2;
  logic [LEARN_PORTS-1:0] learn_equal_s2;
  logic [LEARN_PORTS-1:0][COMMIT_WIDTH-1:0] learn_write_s2;
  logic [LEARN_PORTS-1:0] learn_confident_s2;
  logic [SP_ENTRIES-1:0][LEARN_PORTS-1:0] entry_learn_s2;

  // commit-side update
  logic [COMMIT_WIDTH-1:0][COMMIT_WIDTH-1:0] lane_equal_s2;
  logic [SP_ENTRIES-1:0] update_change_s2;
  logic [SP_ENTRIES-1:0][XLEN-1:0] update_prediction_s2;
  logic [SP_ENTRIES-1:0] update_confident_s2;
  logic [SP_ENTRIES-1:0] drop_s2;
  logic unused_control;

  // tables only follow the invalidate, every other event leaves them alone
  assign unused_control = ^{
      ingest_all_control_s2.flush,
      ingest_all_control_s2.trap,
      ingest_all_control_s2.context_switch,
      ingest_all_control_s2.priv_change,
      ingest_all_control_s2.ctx,
      ingest_all_control_s2.asid,
      ingest_all_control_s2.priv
  };

  // register read with x0 as zero
  function automatic logic [XLEN-1:0] read_register(input logic [NUM_REGS-1:1][XLEN-1:0] regfile,
                                                    input logic [REG_W-1:0] index);
    logic [XLEN-1:0] value;
    value = '0;
    for (int r = 1; r < NUM_REGS; r++) begin
      value = value | ({XLEN{index == REG_W'(r)}} & regfile[r]);
    end
    return value;
  endfunction

  // lookup by full key
  // the key is compared a cycle ahead, against each entry's key as it stands after this edge,
  // to keep the compare off the index that the detector hands to the table
  always_comb begin
    for (int e = 0; e < SP_ENTRIES; e++) begin
      if (alloc_entry_s4[e]) begin
        lookup_hit_s3[e] = detector_sp_alloc_key_s4 == detector_sp_lookup_key_s3;
      end else begin
        lookup_hit_s3[e] = key_q[e] == detector_sp_lookup_key_s3;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_hit_q <= '0;
    end else begin
      lookup_hit_q <= lookup_hit_s3;
    end
  end

  always_comb begin
    alloc_hit_index_s4 = '0;
    for (int e = 0; e < SP_ENTRIES; e++) begin
      alloc_hit_s4[e] = valid_q[e] && lookup_hit_q[e];
      if (alloc_hit_s4[e]) begin
        alloc_hit_index_s4 = SP_IDX_W'(e);
      end
    end
    alloc_any_hit_s4 = |alloc_hit_s4;
  end

  // invalid entry first, then the least recently allocated
  function automatic logic [SP_IDX_W-1:0] pick_victim(
      input logic [SP_ENTRIES-1:0] valid, input logic [SP_ENTRIES-1:0][SP_ENTRIES-1:0] older);
    logic [SP_IDX_W-1:0] oldest;
    logic oldest_here;
    oldest = '0;
    for (int e = 0; e < SP_ENTRIES; e++) begin
      oldest_here = 1'b1;
      for (int j = 0; j < SP_ENTRIES; j++) begin
        if (j != e) begin
          oldest_here = oldest_here & older[e][j];
        end
      end
      if (oldest_here) begin
        oldest = SP_IDX_W'(e);
      end
    end
    return (~&valid) ? SP_IDX_W'(cpf_lowest_index(PICK_W'(~valid))) : oldest;
  endfunction

  // the victim is picked a cycle ahead from the valid bits and ages as they stand after this
  // edge, so the index that the detector hands to the table starts from flops
  always_comb begin
    valid_next_s4 = valid_q;
    older_next_s4 = older_q;
    for (int e = 0; e < SP_ENTRIES; e++) begin
      if (alloc_entry_s4[e] || drop_s2[e]) begin
        valid_next_s4[e] = ~drop_s2[e];
      end
    end
    if (alloc_new_s4) begin
      for (int j = 0; j < SP_ENTRIES; j++) begin
        if (j != int'(victim_s4)) begin
          older_next_s4[victim_s4][j] = 1'b0;
          older_next_s4[j][victim_s4] = 1'b1;
        end
      end
    end
    victim_next_s4 = pick_victim(valid_next_s4, older_next_s4);
  end

  // every entry is invalid after reset, so the first victim is entry 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_q <= '0;
    end else begin
      victim_q <= victim_next_s4;
    end
  end

  assign victim_s4 = victim_q;

  assign sp_detector_alloc_index_s4 = alloc_any_hit_s4 ? alloc_hit_index_s4 : victim_s4;
  assign alloc_new_s4 = detector_sp_alloc_valid_s4 && !alloc_any_hit_s4;

  always_comb begin
    alloc_entry_s4 = '0;
    alloc_entry_s4[victim_s4] = alloc_new_s4;
  end

  // new prediction is the register after every lane of this cycle
  always_comb begin
    alloc_value_s4 = read_register(ingest_sp_regfile_s2, detector_sp_alloc_key_s4.reg_index);
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (ingest_all_lane_s2[k].valid && ingest_all_lane_s2[k].rd_write &&
          (ingest_all_lane_s2[k].rd == detector_sp_alloc_key_s4.reg_index)) begin
        alloc_value_s4 = ingest_all_lane_s2[k].value;
      end
    end
  end

  // lane value pairs, shared by every entry
  always_comb begin
    for (int j = 0; j < COMMIT_WIDTH; j++) begin
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        lane_equal_s2[j][k] = (j < k) &&
            (ingest_all_lane_s2[j].value == ingest_all_lane_s2[k].value);
      end
    end
  end

  // consumer match of every lane against every valid entry
  // the keys are compared a cycle ahead, against each entry's key as it stands after this edge,
  // to keep the compare off the learning ports
  // the register index is not part of the consumer
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic consumer_of(input cpf_sp_consumer_t consumer, input cpf_sp_key_t key);
    return (consumer.cpc == key.cpc) && (consumer.pctag == key.pctag) && (consumer.ctx == key.ctx);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      for (int e = 0; e < SP_ENTRIES; e++) begin
        if (alloc_entry_s4[e]) begin
          lane_match_s1[k][e] = ingest_sp_insn_s1[k] &&
              consumer_of(ingest_sp_consumer_s1[k], detector_sp_alloc_key_s4);
        end else begin
          lane_match_s1[k][e] = ingest_sp_insn_s1[k] &&
              consumer_of(ingest_sp_consumer_s1[k], key_q[e]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_match_q <= '0;
    end else begin
      lane_match_q <= lane_match_s1;
    end
  end

  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      for (int e = 0; e < SP_ENTRIES; e++) begin
        lane_match_s2[k][e] = valid_q[e] && lane_match_q[k][e];
      end
    end
  end

  // lowest and second lowest matching entry of each lane
  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      lane_any_s2[k] = |lane_match_s2[k];
      lane_first_s2[k] = '0;
      lane_second_s2[k] = '0;
      for (int e = SP_ENTRIES - 1; e >= 0; e--) begin
        if (lane_match_s2[k][e]) begin
          lane_second_s2[k] = lane_first_s2[k];
          lane_first_s2[k]  = SP_IDX_W'(e);
        end
      end
      lane_several_s2[k] = (lane_match_s2[k] & (lane_match_s2[k] - 1'b1)) != '0;
    end
  end

  // lanes below each lane holding no match, or exactly one
  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      logic [COMMIT_WIDTH-1:0] below;
      logic [COMMIT_WIDTH-1:0] any_below;

      below = (COMMIT_WIDTH'(1) << k) - 1'b1;
      any_below = lane_any_s2 & below;
      below_none_s2[k] = (any_below == '0);
      below_one_s2[k] = (any_below != '0) && ((any_below & (any_below - 1'b1)) == '0) &&
          ((lane_several_s2 & below) == '0);
    end
  end

  // the first two matches in lane order, then entry order, are the learning ports
  always_comb begin
    learn_entry_s2 = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      logic second_here;

      second_here = lane_several_s2[k] && below_none_s2[k];
      learn_lane_onehot_s2[0][k] = lane_any_s2[k] && below_none_s2[k];
      learn_lane_onehot_s2[1][k] = (lane_any_s2[k] && below_one_s2[k]) || second_here;
      learn_entry_s2[0] = learn_entry_s2[0] |
          ({SP_IDX_W{learn_lane_onehot_s2[0][k]}} & lane_first_s2[k]);
      learn_entry_s2[1] = learn_entry_s2[1] |
          ({SP_IDX_W{learn_lane_onehot_s2[1][k]}} &
           (second_here ? lane_second_s2[k] : lane_first_s2[k]));
    end
    for (int p = 0; p < LEARN_PORTS; p++) begin
      learn_valid_s2[p] = |learn_lane_onehot_s2[p];
      for (int e = 0; e < SP_ENTRIES; e++) begin
        learn_entry_onehot_s2[p][e] = learn_valid_s2[p] && (learn_entry_s2[p] == SP_IDX_W'(e));
      end
    end
  end

  // lanes writing each entry's register
  always_comb begin
    for (int e = 0; e < SP_ENTRIES; e++) begin
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        entry_write_s2[e][k] = ingest_all_lane_s2[k].valid && ingest_all_lane_s2[k].rd_write &&
            (ingest_all_lane_s2[k].rd == key_q[e].reg_index);
      end
    end
  end

  // register as each port's consumer reads it, from the last earlier lane writing it
  always_comb begin
    for (int p = 0; p < LEARN_PORTS; p++) begin
      logic [COMMIT_WIDTH-1:0] port_write;
      logic [COMMIT_WIDTH-1:0] earlier;
      logic [COMMIT_WIDTH-1:0] forward;
      logic [COMMIT_WIDTH-1:0] forward_last;
      logic [XLEN-1:0] forward_value;

      learn_reg_s2[p] = '0;
      port_write = '0;
      for (int e = 0; e < SP_ENTRIES; e++) begin
        learn_reg_s2[p] = learn_reg_s2[p] |
            ({REG_W{learn_entry_onehot_s2[p][e]}} & key_q[e].reg_index);
        port_write = port_write | ({COMMIT_WIDTH{learn_entry_onehot_s2[p][e]}} & entry_write_s2[e]);
      end
      learn_write_s2[p] = port_write;
      earlier = learn_lane_onehot_s2[p] - 1'b1;
      forward = port_write & earlier & ~learn_lane_onehot_s2[p];
      forward_value = '0;
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        forward_last[k] = forward[k] && ((forward >> (k + 1)) == '0);
        forward_value   = forward_value | ({XLEN{forward_last[k]}} & ingest_all_lane_s2[k].value);
      end
      learn_value_s2[p] = (forward != '0) ? forward_value :
          read_register(ingest_sp_regfile_s2, learn_reg_s2[p]);
    end
  end

  // second port of the same entry compares with what the first one left
  always_comb begin
    for (int p = 0; p < LEARN_PORTS; p++) begin
      learn_prior_s2[p] = '0;
      for (int e = 0; e < SP_ENTRIES; e++) begin
        learn_prior_s2[p] = learn_prior_s2[p] |
            ({XLEN{learn_entry_onehot_s2[p][e]}} & prediction_q[e]);
      end
    end
    if ((learn_entry_onehot_s2[0] & learn_entry_onehot_s2[1]) != '0) begin
      learn_prior_s2[1] = learn_value_s2[0];
    end
    for (int p = 0; p < LEARN_PORTS; p++) begin
      learn_equal_s2[p] = (learn_value_s2[p] == learn_prior_s2[p]);
    end
  end

  // every write of the port's register from its own lane on must equal the value it read
  always_comb begin
    for (int p = 0; p < LEARN_PORTS; p++) begin
      logic [COMMIT_WIDTH-1:0] tail;
      logic tail_all_equal;
      logic [XLEN-1:0] tail_last_value;

      tail = learn_write_s2[p] & ~(learn_lane_onehot_s2[p] - 1'b1);
      tail_all_equal = 1'b1;
      tail_last_value = '0;
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (tail[k]) begin
          tail_last_value = ingest_all_lane_s2[k].value;
        end
        for (int j = 0; j < k; j++) begin
          if (tail[j] && tail[k] && !lane_equal_s2[j][k]) begin
            tail_all_equal = 1'b0;
          end
        end
      end
      learn_confident_s2[p] = learn_equal_s2[p] &&
          ((tail == '0) || (tail_all_equal && (tail_last_value == learn_value_s2[p])));
    end
  end

  always_comb begin
    for (int e = 0; e < SP_ENTRIES; e++) begin
      for (int p = 0; p < LEARN_PORTS; p++) begin
        entry_learn_s2[e][p] = learn_entry_onehot_s2[p][e];
      end
    end
  end

  for (genvar e = 0; e < SP_ENTRIES; e++) begin : g_entry
    cpf_sp_entry_update #(
        .COMMIT_WIDTH(COMMIT_WIDTH),
        .LEARN_PORTS (LEARN_PORTS)
    ) u_update (
        .sp_update_lane_write_s2(entry_write_s2[e]),
        .sp_update_prediction_s2(prediction_q[e]),
        .sp_update_confident_s2(confident_q[e]),
        .sp_update_learn_s2(entry_learn_s2[e]),
        .sp_update_learn_value_s2(learn_value_s2),
        .sp_update_learn_confident_s2(learn_confident_s2),
        .sp_update_lane_equal_s2(lane_equal_s2),
        .ingest_all_lane_s2(ingest_all_lane_s2),
        .update_sp_change_s2(update_change_s2[e]),
        .update_sp_prediction_s2(update_prediction_s2[e]),
        .update_sp_confident_s2(update_confident_s2[e])
    );
  end

  // invalidate by context tag wins over a same-cycle allocation of that tag
  always_comb begin
    for (int e = 0; e < SP_ENTRIES; e++) begin
      drop_s2[e] = ingest_all_control_s2.invalidate &&
          ((alloc_entry_s4[e] ? detector_sp_alloc_key_s4.ctx : key_q[e].ctx) ==
           ingest_all_control_s2.invalidate_ctx);
    end
  end

  // valid, confidence and allocation age
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      confident_q <= '0;
      for (int i = 0; i < SP_ENTRIES; i++) begin
        for (int j = 0; j < SP_ENTRIES; j++) begin
          older_q[i][j] <= (i > j);
        end
      end
    end else begin
      for (int e = 0; e < SP_ENTRIES; e++) begin
        if (alloc_entry_s4[e] || drop_s2[e]) begin
          valid_q[e] <= ~drop_s2[e];
        end
        if (alloc_entry_s4[e]) begin
          confident_q[e] <= 1'b0;
        end else if (valid_q[e] && update_change_s2[e]) begin
          confident_q[e] <= update_confident_s2[e];
        end
      end
      if (alloc_new_s4) begin
        for (int j = 0; j < SP_ENTRIES; j++) begin
          if (j != int'(victim_s4)) begin
            older_q[victim_s4][j] <= 1'b0;
            older_q[j][victim_s4] <= 1'b1;
          end
        end
      end
    end
  end

  // key and prediction
  always_ff @(posedge clk) begin
    for (int e = 0; e < SP_ENTRIES; e++) begin
      if (alloc_entry_s4[e]) begin
        key_q[e] <= detector_sp_alloc_key_s4;
        prediction_q[e] <= alloc_value_s4;
      end else if (valid_q[e] && update_change_s2[e]) begin
        prediction_q[e] <= update_prediction_s2[e];
      end
    end
  end

  // entries to the executor, straight from the flops
  // every chain context selects its own entry, because a read index that crossed to the predictor
  // and back would put two unit boundaries between the start and the operand select
  always_comb begin
    for (int e = 0; e < SP_ENTRIES; e++) begin
      sp_executor_confident_s3[e]   = valid_q[e] && confident_q[e];
      sp_executor_owner_s3[e].cpc   = key_q[e].cpc;
      sp_executor_owner_s3[e].pctag = key_q[e].pctag;
      sp_executor_owner_s3[e].ctx   = key_q[e].ctx;
    end
  end

  assign sp_executor_prediction_s3 = prediction_q;

endmodule
