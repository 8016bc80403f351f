module cpf_formal_corr_table
  import cpf_pkg::*;
#(
    parameter int unsigned CT_ENTRIES = 8
) (
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input cpf_control_t ingest_all_control_s2,
    input logic sample_table_alias_valid_s1,
    input logic [CPC_W-1:0] sample_table_alias_cpc_s1,
    input logic sample_table_epoch_end_s1,
    input logic detector_table_edge_valid_s4,
    input cpf_edge_t detector_table_edge_s4,
    input logic [SP_IDX_W-1:0] detector_table_sp_index_s4,
    input logic [1:0] extractor_table_lookup_valid_s1,
    input cpf_ct_lookup_t [1:0] extractor_table_lookup_s1,
    input logic extractor_table_friendly_s1,
    input logic [CT_LOOKUP_PORTS-1:0] executor_table_lookup_valid_s3,
    input cpf_ct_lookup_t [CT_LOOKUP_PORTS-1:0] executor_table_lookup_s3,
    input logic queue_table_friendly_valid_s10,
    input cpf_friendly_key_t queue_table_friendly_key_s10,
    input logic queue_table_verdict_valid_s12,
    input cpf_verdict_t queue_table_verdict_s12,
    input logic queue_table_late_valid_s12,
    input cpf_late_verdict_t queue_table_late_s12,
    input logic l1_table_feedback_valid_s0,
    input cpf_feedback_t l1_table_feedback_s0
);

  cpf_ct_fill_result_t [1:0] table_extractor_result_s1;
  cpf_ct_result_t [CT_LOOKUP_PORTS-1:0] table_executor_result_s3;
  cpf_ct_friendly_result_t table_queue_friendly_result_s10;
  cpf_events_t table_regs_events;

  cpf_corr_table #(
      .CT_ENTRIES(CT_ENTRIES)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingest_all_control_s2(ingest_all_control_s2),
      .sample_table_alias_valid_s1(sample_table_alias_valid_s1),
      .sample_table_alias_cpc_s1(sample_table_alias_cpc_s1),
      .sample_table_epoch_end_s1(sample_table_epoch_end_s1),
      .detector_table_edge_valid_s4(detector_table_edge_valid_s4),
      .detector_table_edge_s4(detector_table_edge_s4),
      .detector_table_sp_index_s4(detector_table_sp_index_s4),
      .extractor_table_lookup_valid_s1(extractor_table_lookup_valid_s1),
      .extractor_table_lookup_s1(extractor_table_lookup_s1),
      .table_extractor_result_s1(table_extractor_result_s1),
      .extractor_table_friendly_s1(extractor_table_friendly_s1),
      .executor_table_lookup_valid_s3(executor_table_lookup_valid_s3),
      .executor_table_lookup_s3(executor_table_lookup_s3),
      .table_executor_result_s3(table_executor_result_s3),
      .queue_table_friendly_valid_s10(queue_table_friendly_valid_s10),
      .queue_table_friendly_key_s10(queue_table_friendly_key_s10),
      .table_queue_friendly_result_s10(table_queue_friendly_result_s10),
      .queue_table_verdict_valid_s12(queue_table_verdict_valid_s12),
      .queue_table_verdict_s12(queue_table_verdict_s12),
      .queue_table_late_valid_s12(queue_table_late_valid_s12),
      .queue_table_late_s12(queue_table_late_s12),
      .l1_table_feedback_valid_s0(l1_table_feedback_valid_s0),
      .l1_table_feedback_s0(l1_table_feedback_s0),
      .table_regs_events(table_regs_events)
  );

  // The properties come from the bound simulation checker, read from its own file, so this
  // harness only adds the reset and the induction strengthening on the stored keys.
  logic duplicate_key;

  always_comb begin
    duplicate_key = 1'b0;
    for (int first = 0; first < CT_ENTRIES; first++) begin
      for (int second = first + 1; second < CT_ENTRIES; second++) begin
        if (u_table.table_view[first].valid && u_table.table_view[second].valid &&
            (u_table.table_view[first].key == u_table.table_view[second].key)) begin
          duplicate_key = 1'b1;
        end
      end
    end
  end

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
      stored_keys_distinct_a : assert (!duplicate_key);
    end
  end

endmodule
