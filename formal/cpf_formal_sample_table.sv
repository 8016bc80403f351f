module cpf_formal_sample_table
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input logic [1:0] l1_sample_demand_valid_s0,
    input cpf_demand_t [1:0] l1_sample_demand_s0,
    input logic l1_sample_fill_valid_s0,
    input cpf_fill_t l1_sample_fill_s0,
    input logic [CAND_ENTRIES-1:0] ingest_sample_tag_learn_s2,
    input logic [CAND_ENTRIES-1:0][PCTAG_W-1:0] ingest_sample_tag_s2,
    input logic [CAND_ENTRIES-1:0] ingest_sample_alias_s2,
    input logic detector_sample_use_valid_s3,
    input logic [CAND_IDX_W-1:0] detector_sample_use_index_s3
);

  cpf_cand_t [CAND_ENTRIES-1:0] sample_ingest_cand_s1;
  logic sample_table_alias_valid_s1;
  logic [CPC_W-1:0] sample_table_alias_cpc_s1;
  logic sample_table_epoch_end_s1;

  cpf_sample_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .l1_sample_demand_valid_s0(l1_sample_demand_valid_s0),
      .l1_sample_demand_s0(l1_sample_demand_s0),
      .l1_sample_fill_valid_s0(l1_sample_fill_valid_s0),
      .l1_sample_fill_s0(l1_sample_fill_s0),
      .ingest_sample_tag_learn_s2(ingest_sample_tag_learn_s2),
      .ingest_sample_tag_s2(ingest_sample_tag_s2),
      .ingest_sample_alias_s2(ingest_sample_alias_s2),
      .detector_sample_use_valid_s3(detector_sample_use_valid_s3),
      .detector_sample_use_index_s3(detector_sample_use_index_s3),
      .sample_ingest_cand_s1(sample_ingest_cand_s1),
      .sample_table_alias_valid_s1(sample_table_alias_valid_s1),
      .sample_table_alias_cpc_s1(sample_table_alias_cpc_s1),
      .sample_table_epoch_end_s1(sample_table_epoch_end_s1)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
  end

  // selection age, counted from the start that finds the selection idle
  localparam int unsigned SELECT_BOUND = 51;
  localparam int unsigned AGE_W = 6;
  localparam logic [2:0] SELECT_IDLE = 3'd0;
  localparam logic [2:0] SELECT_SCAN = 3'd1;
  localparam logic [2:0] SELECT_DRAIN = 3'd2;
  localparam logic [2:0] SELECT_MERGE = 3'd3;
  localparam logic [2:0] SELECT_COMMIT = 3'd4;

  logic [AGE_W-1:0] select_age_q;
  logic commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_age_q <= '0;
      commit_q <= 1'b0;
    end else begin
      if (u_table.table_select_start_s1 && !u_table.select_table_busy_s1) begin
        select_age_q <= AGE_W'(1);
      end else if ((select_age_q != '0) && !sample_table_epoch_end_s1) begin
        select_age_q <= select_age_q + 1'b1;
      end else begin
        select_age_q <= '0;
      end
      commit_q <= u_table.select_cand_commit_s1;
    end
  end

  // induction strengthening: the age follows the selection state and position
  logic [2:0] select_state;
  logic [AGE_W-1:0] select_position;
  logic age_explained;

  assign select_state = u_table.u_select.state_q;
  assign select_position = AGE_W'(u_table.u_select.position_q);

  always_comb begin
    case (select_state)
      SELECT_IDLE:
      age_explained = (select_age_q == '0) || ((select_age_q == AGE_W'(SELECT_BOUND)) && commit_q);
      SELECT_SCAN:
      age_explained = (select_position < AGE_W'(SAMPLE_ENTRIES)) &&
          (select_age_q == select_position + 1'b1);
      SELECT_DRAIN: age_explained = select_age_q == AGE_W'(SAMPLE_ENTRIES + 1);
      SELECT_MERGE:
      age_explained = (select_position < AGE_W'(4 * CAND_ENTRIES)) &&
          (select_age_q == select_position + AGE_W'(SAMPLE_ENTRIES + 2));
      SELECT_COMMIT: age_explained = select_age_q == AGE_W'(SELECT_BOUND - 1);
      default: age_explained = 1'b0;
    endcase
  end

  always_comb begin
    if (rst_n) begin
      select_bound_a : assert (select_age_q <= AGE_W'(SELECT_BOUND));
      epoch_end_on_time_a :
      assert ((select_age_q != AGE_W'(SELECT_BOUND)) || sample_table_epoch_end_s1);
      epoch_end_after_commit_a : assert (sample_table_epoch_end_s1 == commit_q);
      age_explained_a : assert (age_explained);
    end
  end

endmodule
