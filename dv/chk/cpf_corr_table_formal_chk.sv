module cpf_corr_table_formal_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cpf_control_t ingest_all_control_s2,
    input logic sample_table_alias_valid_s1,
    input logic sample_table_epoch_end_s1,
    input logic detector_table_edge_valid_s4,
    input logic [1:0] extractor_table_lookup_valid_s1,
    input logic [CT_LOOKUP_PORTS-1:0] executor_table_lookup_valid_s3,
    input cpf_ct_lookup_t [CT_LOOKUP_PORTS-1:0] executor_table_lookup_s3,
    input cpf_ct_result_t [CT_LOOKUP_PORTS-1:0] table_executor_result_s3,
    input logic queue_table_verdict_valid_s12,
    input logic queue_table_late_valid_s12
);

  // a cycle in which no input can change an entry
  logic quiet;
  assign quiet = !detector_table_edge_valid_s4 && !queue_table_verdict_valid_s12 &&
      !queue_table_late_valid_s12 && !sample_table_alias_valid_s1 && !sample_table_epoch_end_s1 &&
      !ingest_all_control_s2.invalidate && !ingest_all_control_s2.flush &&
      !ingest_all_control_s2.trap && !ingest_all_control_s2.context_switch &&
      (extractor_table_lookup_valid_s1 == '0);

  logic two_entries_one_key;
  assign two_entries_one_key = (&executor_table_lookup_valid_s3) &&
      executor_table_lookup_s3[0].by_index && executor_table_lookup_s3[1].by_index &&
      (executor_table_lookup_s3[0].index != executor_table_lookup_s3[1].index) &&
      (executor_table_lookup_s3[0].key == executor_table_lookup_s3[1].key) &&
      table_executor_result_s3[0].hit && table_executor_result_s3[1].hit;

  one_entry_per_key_a :
  assert property (@(posedge clk) disable iff (!rst_n) !two_entries_one_key)
  else $error("correlation table holds one key in two entries");

  // lookups of the previous cycle
  logic live_q;
  logic quiet_q;
  logic [CT_LOOKUP_PORTS-1:0] lookup_valid_q;
  cpf_ct_lookup_t [CT_LOOKUP_PORTS-1:0] lookup_q;
  cpf_ct_result_t [CT_LOOKUP_PORTS-1:0] result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      quiet_q <= 1'b0;
      lookup_valid_q <= '0;
    end else begin
      live_q <= 1'b1;
      quiet_q <= quiet;
      lookup_valid_q <= executor_table_lookup_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    lookup_q <= executor_table_lookup_s3;
    result_q <= table_executor_result_s3;
  end

  // A write in the cycle of a lookup is seen only by the next lookup. Each property is one
  // expression under an explicit clock, because the proof binds this checker and SymbiYosys
  // reads no sequences.
  logic [CT_LOOKUP_PORTS-1:0] same_lookup;

  for (genvar port = 0; port < CT_LOOKUP_PORTS; port++) begin : g_port
    assign same_lookup[port] = live_q && quiet_q && lookup_valid_q[port] &&
        executor_table_lookup_valid_s3[port] && lookup_q[port].by_index &&
        (executor_table_lookup_s3[port] == lookup_q[port]);

    old_contents_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !same_lookup[port] || (table_executor_result_s3[port] == result_q[port]))
    else $error("correlation table lookup saw a write of its own cycle");
  end

endmodule

bind cpf_corr_table cpf_corr_table_formal_chk u_corr_table_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingest_all_control_s2(ingest_all_control_s2),
    .sample_table_alias_valid_s1(sample_table_alias_valid_s1),
    .sample_table_epoch_end_s1(sample_table_epoch_end_s1),
    .detector_table_edge_valid_s4(detector_table_edge_valid_s4),
    .extractor_table_lookup_valid_s1(extractor_table_lookup_valid_s1),
    .executor_table_lookup_valid_s3(executor_table_lookup_valid_s3),
    .executor_table_lookup_s3(executor_table_lookup_s3),
    .table_executor_result_s3(table_executor_result_s3),
    .queue_table_verdict_valid_s12(queue_table_verdict_valid_s12),
    .queue_table_late_valid_s12(queue_table_late_valid_s12)
);
