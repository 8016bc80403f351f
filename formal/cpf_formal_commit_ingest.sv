module cpf_formal_commit_ingest
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = 2
) (
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input logic [COMMIT_WIDTH-1:0] core_ingest_valid_s0,
    input cpf_commit_t [COMMIT_WIDTH-1:0] core_ingest_commit_s0,
    input cpf_cand_t [CAND_ENTRIES-1:0] sample_ingest_cand_s1
);

  logic [COMMIT_WIDTH-1:0] ingest_sp_insn_s1;
  cpf_sp_consumer_t [COMMIT_WIDTH-1:0] ingest_sp_consumer_s1;
  cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2;
  cpf_control_t ingest_arbiter_control_s1;
  cpf_control_t ingest_queue_control_s1;
  cpf_control_t ingest_all_control_s2;
  logic [NUM_REGS-1:1][XLEN-1:0] ingest_sp_regfile_s2;
  logic [CAND_ENTRIES-1:0] ingest_sample_tag_learn_s2;
  logic [CAND_ENTRIES-1:0][PCTAG_W-1:0] ingest_sample_tag_s2;
  logic [CAND_ENTRIES-1:0] ingest_sample_alias_s2;

  cpf_commit_ingest #(
      .COMMIT_WIDTH(COMMIT_WIDTH)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      // both flop groups are reset together here, the lag of the output reset is a top-level matter
      .port_rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .core_ingest_valid_s0(core_ingest_valid_s0),
      .core_ingest_commit_s0(core_ingest_commit_s0),
      .sample_ingest_cand_s1(sample_ingest_cand_s1),
      .ingest_sp_insn_s1(ingest_sp_insn_s1),
      .ingest_sp_consumer_s1(ingest_sp_consumer_s1),
      .ingest_all_lane_s2(ingest_all_lane_s2),
      .ingest_arbiter_control_s1(ingest_arbiter_control_s1),
      .ingest_queue_control_s1(ingest_queue_control_s1),
      .ingest_all_control_s2(ingest_all_control_s2),
      .ingest_sp_regfile_s2(ingest_sp_regfile_s2),
      .ingest_sample_tag_learn_s2(ingest_sample_tag_learn_s2),
      .ingest_sample_tag_s2(ingest_sample_tag_s2),
      .ingest_sample_alias_s2(ingest_sample_alias_s2)
  );

  // The properties come from the bound simulation checker, read from its own file, so this
  // harness only adds the reset and the packed lanes.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
    // valid lanes are packed from lane 0
    packed_lanes_m : assume ((core_ingest_valid_s0 & (core_ingest_valid_s0 + 1'b1)) == '0);
  end

endmodule
