module cpf_corr_table_chk
  import cpf_pkg::*;
#(
    parameter int unsigned CT_ENTRIES = CT_ENTRIES_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input cpf_control_t ingest_all_control_s2,
    input logic detector_table_edge_valid_s4,
    input cpf_edge_t detector_table_edge_s4,
    input logic edge_go_s4,
    input logic edge_hit_s4,
    input logic edge_alloc_s4,
    input logic [1:0] extractor_table_lookup_valid_s1,
    input cpf_ct_fill_result_t [1:0] table_extractor_result_s1,
    input logic [CT_LOOKUP_PORTS-1:0] executor_table_lookup_valid_s3,
    input cpf_ct_result_t [CT_LOOKUP_PORTS-1:0] table_executor_result_s3,
    input logic queue_table_verdict_valid_s12,
    input cpf_verdict_t queue_table_verdict_s12,
    input logic queue_table_friendly_valid_s10,
    input cpf_friendly_key_t queue_table_friendly_key_s10,
    input cpf_ct_friendly_result_t table_queue_friendly_result_s10,
    input cpf_ct_entry_t [CT_ENTRIES-1:0] table_view
);

  localparam int unsigned SETS = CT_ENTRIES / CT_WAYS;
  localparam int unsigned IDX_W = $clog2(CT_ENTRIES);
  localparam logic [CONF_W-1:0] CONF_MAX = '1;
  localparam logic [SLOT_CNT_W-1:0] SLOT_CNT_MAX = '1;

  cpf_ct_entry_t [CT_ENTRIES-1:0] table_view_q;
  logic [CT_ENTRIES-1:0] entry_rewritten;
  logic [CT_ENTRIES-1:0] entry_stale_q;
  logic [CT_ENTRIES-1:0] entry_dead;
  int unsigned rewritten_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CT_ENTRIES; i++) begin
        table_view_q[i].valid <= 1'b0;
      end
    end else begin
      table_view_q <= table_view;
    end
  end

  // an entry counts as rewritten when it turns valid or its key, producer or slots change
  always_comb begin
    rewritten_count = 0;
    for (int i = 0; i < CT_ENTRIES; i++) begin
      entry_rewritten[i] = table_view[i].valid &&
          (!table_view_q[i].valid || table_view[i].key != table_view_q[i].key ||
           table_view[i].slot != table_view_q[i].slot ||
           table_view[i].producer != table_view_q[i].producer);
      rewritten_count += entry_rewritten[i] ? 1 : 0;
    end
  end

  // entries killed by a context invalidate, until rewritten
  for (genvar i = 0; i < CT_ENTRIES; i++) begin : g_stale
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_stale_q[i] <= 1'b0;
      end else if (ingest_all_control_s2.invalidate && table_view[i].valid &&
                   table_view[i].key.ctx == ingest_all_control_s2.invalidate_ctx) begin
        entry_stale_q[i] <= 1'b1;
      end else if (entry_rewritten[i]) begin
        entry_stale_q[i] <= 1'b0;
      end
    end

    // an entry reallocated at the invalidate edge is already rewritten when first seen
    assign entry_dead[i] = entry_stale_q[i] & ~entry_rewritten[i];

    a_stale_invalid :
    assert property (@(posedge clk) disable iff (!rst_n) entry_dead[i] |-> !table_view[i].valid);

    a_conf_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_view_q[i].valid && table_view[i].valid && !entry_rewritten[i] |->
        !(table_view_q[i].conf == CONF_MAX && table_view[i].conf == '0) &&
        !(table_view_q[i].conf == '0 && table_view[i].conf == CONF_MAX));

    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      a_slot_count_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          table_view_q[i].valid && table_view[i].valid && table_view_q[i].slot[k].valid &&
          table_view_q[i].key == table_view[i].key |->
          !(table_view_q[i].slot[k].count == SLOT_CNT_MAX && table_view[i].slot[k].count == '0) &&
          !(table_view_q[i].slot[k].count == '0 && table_view[i].slot[k].count == SLOT_CNT_MAX));
    end
  end

  // one full key per valid entry, checked within each set
  for (genvar set = 0; set < SETS; set++) begin : g_set
    for (genvar first = 0; first < CT_WAYS; first++) begin : g_first
      for (genvar second = first + 1; second < CT_WAYS; second++) begin : g_second
        a_unique_key :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(table_view[set*CT_WAYS+first].valid && table_view[set*CT_WAYS+second].valid &&
              table_view[set*CT_WAYS+first].key == table_view[set*CT_WAYS+second].key));
      end
    end
  end

  // edge writes
  a_one_edge_write :
  assert property (@(posedge clk) disable iff (!rst_n) rewritten_count <= 1);

  a_edge_hit_or_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !(edge_hit_s4 && edge_alloc_s4));

  a_edge_go_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) edge_go_s4 |-> detector_table_edge_valid_s4);

  a_edge_invalidated_ctx_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      detector_table_edge_valid_s4 && ingest_all_control_s2.invalidate &&
      detector_table_edge_s4.key.ctx == ingest_all_control_s2.invalidate_ctx |-> !edge_go_s4);

  // lookups never hit an invalid or killed entry
  for (genvar port = 0; port < 2; port++) begin : g_fill
    a_fill_hit_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_extractor_result_s1[port].hit |->
        extractor_table_lookup_valid_s1[port] && table_extractor_result_s1[port].entry.valid &&
        !entry_dead[table_extractor_result_s1[port].index[IDX_W-1:0]]);

    a_fill_hit_or_multiple :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(table_extractor_result_s1[port].hit && table_extractor_result_s1[port].multiple));

    a_probation_zero_conf :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_extractor_result_s1[port].probation |->
        table_extractor_result_s1[port].hit && table_extractor_result_s1[port].entry.conf == '0);
  end

  for (genvar port = 0; port < CT_LOOKUP_PORTS; port++) begin : g_chain
    a_chain_hit_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_executor_result_s3[port].hit |->
        executor_table_lookup_valid_s3[port] && table_executor_result_s3[port].entry.valid &&
        !entry_dead[table_executor_result_s3[port].index[IDX_W-1:0]]);
  end

  // friendly lookup: exactly one friendly load producer of that key, not alias-marked
  int unsigned friendly_matches;
  logic friendly_alias_seen;
  cpf_ct_entry_t friendly_entry;

  always_comb begin
    friendly_matches = 0;
    friendly_alias_seen = 1'b0;
    for (int i = 0; i < CT_ENTRIES; i++) begin
      if (table_view[i].valid && table_view[i].producer.is_load &&
          table_view[i].producer.friendly &&
          table_view[i].key.cpc == queue_table_friendly_key_s10.cpc &&
          table_view[i].key.ctx == queue_table_friendly_key_s10.ctx &&
          table_view[i].key.priv == queue_table_friendly_key_s10.priv) begin
        friendly_matches += 1;
        friendly_alias_seen = friendly_alias_seen | table_view[i].alias_mark;
      end
    end
    friendly_entry = table_view[table_queue_friendly_result_s10.index[IDX_W-1:0]];
  end

  a_friendly_hit_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_queue_friendly_result_s10.hit == (queue_table_friendly_valid_s10 &&
      friendly_matches == 1 && !friendly_alias_seen));

  a_friendly_hit_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_queue_friendly_result_s10.hit |->
      friendly_entry.valid && friendly_entry.producer.friendly &&
      friendly_entry.producer.is_load &&
      friendly_entry.key.cpc == queue_table_friendly_key_s10.cpc &&
      friendly_entry.key.ctx == queue_table_friendly_key_s10.ctx &&
      friendly_entry.key.priv == queue_table_friendly_key_s10.priv &&
      friendly_entry.key.pctag == table_queue_friendly_result_s10.pctag &&
      friendly_entry.producer.width == table_queue_friendly_result_s10.width &&
      friendly_entry.producer.sign == table_queue_friendly_result_s10.sign &&
      !entry_dead[table_queue_friendly_result_s10.index[IDX_W-1:0]]);

  // verdict saturation
  a_increment_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_table_verdict_valid_s12 && queue_table_verdict_s12.kind == VERDICT_INCREMENT &&
      table_view[queue_table_verdict_s12.index[IDX_W-1:0]].valid &&
      table_view[queue_table_verdict_s12.index[IDX_W-1:0]].conf == CONF_MAX && !edge_alloc_s4 |=>
      table_view[$past(
      queue_table_verdict_s12.index[IDX_W-1:0]
  )].conf == CONF_MAX);

  a_decrement_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_table_verdict_valid_s12 && queue_table_verdict_s12.kind == VERDICT_DECREMENT &&
      table_view[queue_table_verdict_s12.index[IDX_W-1:0]].valid &&
      table_view[queue_table_verdict_s12.index[IDX_W-1:0]].conf == '0 && !edge_alloc_s4 |=>
      table_view[$past(
      queue_table_verdict_s12.index[IDX_W-1:0]
  )].conf == '0);

endmodule

bind cpf_corr_table cpf_corr_table_chk #(
    .CT_ENTRIES(CT_ENTRIES)
) u_cpf_corr_table_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingest_all_control_s2(ingest_all_control_s2),
    .detector_table_edge_valid_s4(detector_table_edge_valid_s4),
    .detector_table_edge_s4(detector_table_edge_s4),
    .edge_go_s4(edge_go_s4),
    .edge_hit_s4(edge_hit_s4),
    .edge_alloc_s4(edge_alloc_s4),
    .extractor_table_lookup_valid_s1(extractor_table_lookup_valid_s1),
    .table_extractor_result_s1(table_extractor_result_s1),
    .executor_table_lookup_valid_s3(executor_table_lookup_valid_s3),
    .table_executor_result_s3(table_executor_result_s3),
    .queue_table_verdict_valid_s12(queue_table_verdict_valid_s12),
    .queue_table_verdict_s12(queue_table_verdict_s12),
    .queue_table_friendly_valid_s10(queue_table_friendly_valid_s10),
    .queue_table_friendly_key_s10(queue_table_friendly_key_s10),
    .table_queue_friendly_result_s10(table_queue_friendly_result_s10),
    .table_view(table_view)
);
