module cpf_formal_data_extractor
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = 2
) (
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input logic l1_extractor_fill_valid_s0,
    input cpf_fill_t l1_extractor_fill_s0,
    input cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2,
    input cpf_control_t ingest_all_control_s2,
    input cpf_ct_fill_result_t [1:0] table_extractor_result_s1,
    input logic tracker_extractor_hit_s1,
    input cpf_track_t tracker_extractor_entry_s1,
    input logic executor_extractor_start_ready_s2,
    input logic queue_extractor_friendly_valid_s10,
    input cpf_friendly_key_t queue_extractor_friendly_key_s10
);

  logic [1:0] extractor_table_lookup_valid_s1;
  cpf_ct_lookup_t [1:0] extractor_table_lookup_s1;
  logic extractor_table_friendly_s1;
  logic extractor_tracker_lookup_valid_s1;
  logic [PLINE_W-1:0] extractor_tracker_pline_s1;
  logic extractor_executor_start_valid_s2;
  cpf_start_t extractor_executor_start_s2;
  cpf_ct_lookup_t extractor_executor_start_lookup_s2;
  logic [WORDS_PER_LINE-1:0] extractor_queue_friendly_word_mask_s10;
  cpf_events_t extractor_regs_events;

  cpf_data_extractor #(
      .COMMIT_WIDTH(COMMIT_WIDTH)
  ) u_extractor (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .l1_extractor_fill_valid_s0(l1_extractor_fill_valid_s0),
      .l1_extractor_fill_s0(l1_extractor_fill_s0),
      .ingest_all_lane_s2(ingest_all_lane_s2),
      .ingest_all_control_s2(ingest_all_control_s2),
      .extractor_table_lookup_valid_s1(extractor_table_lookup_valid_s1),
      .extractor_table_lookup_s1(extractor_table_lookup_s1),
      .table_extractor_result_s1(table_extractor_result_s1),
      .extractor_table_friendly_s1(extractor_table_friendly_s1),
      .extractor_tracker_lookup_valid_s1(extractor_tracker_lookup_valid_s1),
      .extractor_tracker_pline_s1(extractor_tracker_pline_s1),
      .tracker_extractor_hit_s1(tracker_extractor_hit_s1),
      .tracker_extractor_entry_s1(tracker_extractor_entry_s1),
      .extractor_executor_start_valid_s2(extractor_executor_start_valid_s2),
      .extractor_executor_start_s2(extractor_executor_start_s2),
      .extractor_executor_start_lookup_s2(extractor_executor_start_lookup_s2),
      .executor_extractor_start_ready_s2(executor_extractor_start_ready_s2),
      .queue_extractor_friendly_valid_s10(queue_extractor_friendly_valid_s10),
      .queue_extractor_friendly_key_s10(queue_extractor_friendly_key_s10),
      .extractor_queue_friendly_word_mask_s10(extractor_queue_friendly_word_mask_s10),
      .extractor_regs_events(extractor_regs_events)
  );

  // The origin tracking and its properties come from the bound simulation checker, read from
  // its own file, so this harness only adds the reset and the induction strengthening.
  logic checker_beat_valid_q;
  cpf_fill_t checker_beat_q;
  logic checker_beat_asid_match_q;
  logic [CTX_W-1:0] checker_beat_ctx_q;
  logic beat_copied;

  assign checker_beat_valid_q = u_extractor.u_data_extractor_formal_chk.beat_valid_q;
  assign checker_beat_q = u_extractor.u_data_extractor_formal_chk.beat_q;
  assign checker_beat_asid_match_q = u_extractor.u_data_extractor_formal_chk.beat_asid_match_q;
  assign checker_beat_ctx_q = u_extractor.u_data_extractor_formal_chk.beat_ctx_q;

  assign beat_copied = (u_extractor.beat_valid_q == checker_beat_valid_q) &&
      (!checker_beat_valid_q || ((u_extractor.beat_q == checker_beat_q) &&
                                 (u_extractor.beat_asid_match_q == checker_beat_asid_match_q) &&
                                 (u_extractor.beat_ctx_q == checker_beat_ctx_q)));

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      beat_copied_a : assert (beat_copied);
    end
  end

endmodule
