module cpf_corr_table
  import cpf_pkg::*;
  import cpf_ct_pkg::*;
#(
    parameter int unsigned CT_ENTRIES = CT_ENTRIES_DEFAULT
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
    input logic [FILL_PORTS-1:0] extractor_table_lookup_valid_s1,
    input cpf_ct_lookup_t [FILL_PORTS-1:0] extractor_table_lookup_s1,
    output cpf_ct_fill_result_t [FILL_PORTS-1:0] table_extractor_result_s1,
    input logic tracker_table_hit_s1,
    input logic extractor_table_friendly_s1,
    input logic [CT_LOOKUP_PORTS-1:0] executor_table_lookup_valid_s3,
    input cpf_ct_lookup_t [CT_LOOKUP_PORTS-1:0] executor_table_lookup_s3,
    output cpf_ct_result_t [CT_LOOKUP_PORTS-1:0] table_executor_result_s3,
    input logic queue_table_friendly_valid_s10,
    input cpf_friendly_key_t queue_table_friendly_key_s10,
    output cpf_ct_friendly_result_t table_queue_friendly_result_s10,
    input logic queue_table_verdict_valid_s12,
    input cpf_verdict_t queue_table_verdict_s12,
    input logic queue_table_late_valid_s12,
    input cpf_late_verdict_t queue_table_late_s12,
    input logic l1_table_feedback_valid_s0,
    input cpf_feedback_t l1_table_feedback_s0,
    output cpf_events_t table_regs_events
);

  localparam int unsigned SETS = CT_ENTRIES / CT_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned CPC_HIGH_W = CPC_W - SET_W;
  localparam logic [CONF_W-1:0] CONF_MAX = '1;
  localparam logic [LATE_CNT_W-1:0] LATE_MAX = '1;
  localparam logic [EARLY_CNT_W-1:0] EARLY_MAX = '1;
  localparam logic [LATE_TURN_W-1:0] LATE_TURN_LAST = '1;
  localparam logic [EARLY_TURN_W-1:0] EARLY_TURN_LAST = '1;

  typedef struct packed {
    logic [CPC_HIGH_W-1:0] cpc_high;
    logic [PCTAG_W-1:0] pctag;
    logic [CTX_W-1:0] ctx;
    logic [PRIV_W-1:0] priv;
  } key_store_t;

  // fields read by a chain lookup, with the continuing successor picked before the read
  typedef struct packed {
    logic is_load;
    cpf_ct_slot_t [SLOTS-1:0] slot;
    cpf_ct_shape_t [SLOTS-1:0] shape;
    logic second;
    cpf_ct_succ_t chosen;
    cpf_ct_shape_t chosen_shape;
  } chain_read_t;

  // fields read by the friendly lookup
  typedef struct packed {
    logic alias_mark;
    logic [PCTAG_W-1:0] pctag;
    cpf_width_e width;
    logic sign;
  } friendly_read_t;

  logic [CT_ENTRIES-1:0] entry_valid_q;
  logic [CT_ENTRIES-1:0] entry_alias_q;
  logic [CT_ENTRIES-1:0] entry_alias_recent_q;
  logic [CT_ENTRIES-1:0] entry_recent_q;
  logic [CT_ENTRIES-1:0][PROBATION_W-1:0] entry_probation_q;
  logic [CT_ENTRIES-1:0][LATE_CNT_W-1:0] entry_late_q;
  logic [CT_ENTRIES-1:0][EARLY_CNT_W-1:0] entry_early_q;
  logic [CT_ENTRIES-1:0][LATE_TURN_W-1:0] entry_late_turn_q;
  logic [CT_ENTRIES-1:0][EARLY_TURN_W-1:0] entry_early_turn_q;
  key_store_t [CT_ENTRIES-1:0] entry_key_q;
  cpf_producer_t [CT_ENTRIES-1:0] entry_producer_q;
  logic [CT_ENTRIES-1:0][CONF_W-1:0] entry_conf_q;
  cpf_ct_slot_t [CT_ENTRIES-1:0][SLOTS-1:0] entry_slot_q;

  cpf_ct_key_t [CT_ENTRIES-1:0] table_key;
  cpf_ct_shape_t [CT_ENTRIES-1:0][SLOTS-1:0] table_shape;
  logic [CT_ENTRIES-1:0] table_second;
  logic [CT_ENTRIES-1:0] entry_due_s1;
  logic [CT_ENTRIES-1:0] entry_due_after_s1;
  logic [CT_ENTRIES-1:0] entry_late_full;
  logic [CT_ENTRIES-1:0] entry_late_turn;
  logic [CT_ENTRIES-1:0] entry_early_full;
  logic [CT_ENTRIES-1:0] entry_early_turn;
  logic [CT_ENTRIES-1:0] friendly_live;
  chain_read_t [CT_ENTRIES-1:0] chain_view;
  friendly_read_t [CT_ENTRIES-1:0] friendly_view;

  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker only
  cpf_ct_entry_t [CT_ENTRIES-1:0] table_view;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [FILL_PORTS-1:0][CT_ENTRIES-1:0] fill_counted_s1;
  logic [CT_ENTRIES-1:0] fill_alias_mark_s1;
  logic [CT_ENTRIES-1:0] fill_recent_s1;
  logic [CT_ENTRIES-1:0] fill_late_turn_s1;
  logic [CT_ENTRIES-1:0] fill_early_turn_s1;
  logic fill_late_held_s1;

  chain_read_t [CT_LOOKUP_PORTS-1:0] chain_read_s3;
  logic [CT_LOOKUP_PORTS-1:0] chain_multiple_unused_s3;
  logic [CT_LOOKUP_PORTS-1:0][CT_ENTRIES-1:0] chain_match_unused_s3;
  logic [CT_LOOKUP_PORTS-1:0][CT_ENTRIES-1:0] chain_select_s3;
  logic [CT_LOOKUP_PORTS-1:0][CT_ENTRIES-1:0] chain_found_s3;

  cpf_ct_lookup_t friendly_request_s10;
  logic friendly_hit_s10;
  logic [CT_IDX_W-1:0] friendly_index_s10;
  friendly_read_t friendly_read_s10;
  logic friendly_multiple_unused_s10;
  logic [CT_ENTRIES-1:0] friendly_match_unused_s10;
  logic [CT_ENTRIES-1:0] friendly_select_unused_s10;

  logic edge_drop_s4;
  logic edge_go_s4;
  logic edge_hit_s4;
  logic edge_alloc_s4;
  logic [CT_ENTRIES-1:0] edge_write_s4;
  logic [CT_ENTRIES-1:0] edge_recent_clear_s4;
  cpf_ct_slot_t [SLOTS-1:0] edge_slot_s4;
  logic edge_alloc_mark_s4;

  cpf_events_t events_q;

  function automatic logic [CONF_W-1:0] verdict_conf(input logic [CONF_W-1:0] conf,
                                                     input cpf_verdict_e kind);
    logic [CONF_W-1:0] result;
    result = conf;
    case (kind)
      VERDICT_INCREMENT: result = (conf == CONF_MAX) ? conf : conf + CONF_W'(1);
      VERDICT_DECREMENT: result = (conf == '0) ? conf : conf - CONF_W'(1);
      VERDICT_RESTORE: result = CONF_W'(1);
      default: result = conf;
    endcase
    return result;
  endfunction

  // entry views
  for (genvar i = 0; i < CT_ENTRIES; i++) begin : g_view
    always_comb begin
      table_key[i].cpc = {entry_key_q[i].cpc_high, SET_W'(i / CT_WAYS)};
      table_key[i].pctag = entry_key_q[i].pctag;
      table_key[i].ctx = entry_key_q[i].ctx;
      table_key[i].priv = entry_key_q[i].priv;
      table_shape[i] = slots_shape(entry_slot_q[i]);
      table_second[i] = slots_second(entry_slot_q[i]);

      entry_due_s1[i] = entry_probation_q[i] >= regs_all_cfg.probation_period;
      entry_due_after_s1[i] = {1'b0, entry_probation_q[i]} + (PROBATION_W + 1)'(1) >=
          {1'b0, regs_all_cfg.probation_period};
      entry_late_full[i] = entry_late_q[i] == LATE_MAX;
      entry_late_turn[i] = entry_late_turn_q[i] == LATE_TURN_LAST;
      entry_early_full[i] = entry_early_q[i] == EARLY_MAX;
      entry_early_turn[i] = entry_early_turn_q[i] == EARLY_TURN_LAST;

      chain_view[i].is_load = entry_producer_q[i].is_load;
      chain_view[i].slot = entry_slot_q[i];
      chain_view[i].shape = table_shape[i];
      chain_view[i].second = table_second[i];
      chain_view[i].chosen = entry_slot_q[i][table_second[i]].succ;
      chain_view[i].chosen_shape = table_shape[i][table_second[i]];

      friendly_live[i] = entry_valid_q[i] & entry_producer_q[i].is_load &
          entry_producer_q[i].friendly;
      friendly_view[i].alias_mark = entry_alias_q[i];
      friendly_view[i].pctag = entry_key_q[i].pctag;
      friendly_view[i].width = entry_producer_q[i].width;
      friendly_view[i].sign = entry_producer_q[i].sign;

      table_view[i].valid = entry_valid_q[i];
      table_view[i].key = table_key[i];
      table_view[i].producer = entry_producer_q[i];
      table_view[i].alias_mark = entry_alias_q[i];
      table_view[i].conf = entry_conf_q[i];
      table_view[i].slot = slots_unpack(entry_slot_q[i], table_shape[i]);
    end
  end

  // fill lookups
  cpf_ct_fill #(
      .CT_ENTRIES(CT_ENTRIES)
  ) u_fill (
      .regs_all_cfg(regs_all_cfg),
      .extractor_table_lookup_valid_s1(extractor_table_lookup_valid_s1),
      .extractor_table_lookup_s1(extractor_table_lookup_s1),
      .table_extractor_result_s1(table_extractor_result_s1),
      .tracker_table_hit_s1(tracker_table_hit_s1),
      .extractor_table_friendly_s1(extractor_table_friendly_s1),
      .table_valid(entry_valid_q),
      .table_key(table_key),
      .table_producer(entry_producer_q),
      .table_alias(entry_alias_q),
      .table_conf(entry_conf_q),
      .table_due(entry_due_s1),
      .table_due_after(entry_due_after_s1),
      .table_late_full(entry_late_full),
      .table_late_turn(entry_late_turn),
      .table_early_full(entry_early_full),
      .table_early_turn(entry_early_turn),
      .table_slot(entry_slot_q),
      .table_shape(table_shape),
      .table_second(table_second),
      .fill_counted_s1(fill_counted_s1),
      .fill_alias_mark_s1(fill_alias_mark_s1),
      .fill_recent_s1(fill_recent_s1),
      .fill_late_turn_s1(fill_late_turn_s1),
      .fill_early_turn_s1(fill_early_turn_s1),
      .fill_late_held_s1(fill_late_held_s1)
  );

  // chain lookups
  for (genvar port = 0; port < CT_LOOKUP_PORTS; port++) begin : g_chain_lookup
    logic chain_hit;
    logic [CT_IDX_W-1:0] chain_index;

    cpf_ct_lookup #(
        .CT_ENTRIES(CT_ENTRIES),
        .SEARCH(1'b1),
        .BY_INDEX(1'b1),
        .FULL_KEY(1'b1),
        .PAYLOAD_W($bits(chain_read_t))
    ) u_lookup (
        .lookup_valid(executor_table_lookup_valid_s3[port]),
        .lookup_request(executor_table_lookup_s3[port]),
        .table_live(entry_valid_q),
        .table_key(table_key),
        .table_payload(chain_view),
        .lookup_hit(chain_hit),
        .lookup_multiple(chain_multiple_unused_s3[port]),
        .lookup_index(chain_index),
        .lookup_match(chain_match_unused_s3[port]),
        .lookup_select(chain_select_s3[port]),
        .lookup_payload(chain_read_s3[port])
    );

    assign chain_found_s3[port] = chain_select_s3[port] & {CT_ENTRIES{chain_hit}};

    // the executor reads the slots, the chosen successor and the load flag only
    always_comb begin
      table_executor_result_s3[port] = '0;
      table_executor_result_s3[port].hit = chain_hit;
      table_executor_result_s3[port].index = chain_index;
      table_executor_result_s3[port].entry.valid = chain_hit;
      table_executor_result_s3[port].entry.key = executor_table_lookup_s3[port].key;
      table_executor_result_s3[port].entry.producer.is_load = chain_read_s3[port].is_load;
      table_executor_result_s3[port].entry.slot =
          slots_unpack(chain_read_s3[port].slot, chain_read_s3[port].shape);
      table_executor_result_s3[port].choice.second = chain_read_s3[port].second;
      table_executor_result_s3[port].choice.succ =
          succ_unpack(chain_read_s3[port].chosen, chain_read_s3[port].chosen_shape);
    end
  end

  // friendly producer lookup for a queued baseline candidate
  always_comb begin
    friendly_request_s10 = '0;
    friendly_request_s10.key.cpc = queue_table_friendly_key_s10.cpc;
    friendly_request_s10.key.ctx = queue_table_friendly_key_s10.ctx;
    friendly_request_s10.key.priv = queue_table_friendly_key_s10.priv;
  end

  cpf_ct_lookup #(
      .CT_ENTRIES(CT_ENTRIES),
      .SEARCH(1'b1),
      .BY_INDEX(1'b0),
      .FULL_KEY(1'b0),
      .PAYLOAD_W($bits(friendly_read_t))
  ) u_friendly_lookup (
      .lookup_valid(queue_table_friendly_valid_s10),
      .lookup_request(friendly_request_s10),
      .table_live(friendly_live),
      .table_key(table_key),
      .table_payload(friendly_view),
      .lookup_hit(friendly_hit_s10),
      .lookup_multiple(friendly_multiple_unused_s10),
      .lookup_index(friendly_index_s10),
      .lookup_match(friendly_match_unused_s10),
      .lookup_select(friendly_select_unused_s10),
      .lookup_payload(friendly_read_s10)
  );

  always_comb begin
    table_queue_friendly_result_s10.hit   = friendly_hit_s10 & ~friendly_read_s10.alias_mark;
    table_queue_friendly_result_s10.index = friendly_index_s10;
    table_queue_friendly_result_s10.pctag = friendly_read_s10.pctag;
    table_queue_friendly_result_s10.width = friendly_read_s10.width;
    table_queue_friendly_result_s10.sign  = friendly_read_s10.sign;
  end

  // edge write
  cpf_ct_edge #(
      .CT_ENTRIES(CT_ENTRIES)
  ) u_edge (
      .clk(clk),
      .rst_n(rst_n),
      .ingest_all_control_s2(ingest_all_control_s2),
      .detector_table_edge_valid_s4(detector_table_edge_valid_s4),
      .detector_table_edge_s4(detector_table_edge_s4),
      .detector_table_sp_index_s4(detector_table_sp_index_s4),
      .table_valid(entry_valid_q),
      .table_key(table_key),
      .table_recent(entry_recent_q),
      .table_conf(entry_conf_q),
      .table_slot(entry_slot_q),
      .edge_drop_s4(edge_drop_s4),
      .edge_go_s4(edge_go_s4),
      .edge_hit_s4(edge_hit_s4),
      .edge_alloc_s4(edge_alloc_s4),
      .edge_write_s4(edge_write_s4),
      .edge_recent_clear_s4(edge_recent_clear_s4),
      .edge_slot_s4(edge_slot_s4)
  );

  assign edge_alloc_mark_s4 = sample_table_alias_valid_s1 &
      (sample_table_alias_cpc_s1 == detector_table_edge_s4.key.cpc);

  // friendly feedback, registered on arrival and again before the entries compare its index
  logic early_valid_s1;
  logic early_unused_s1;
  logic [REQUEST_ID_W-1:0] early_index_s1;
  logic early_valid_s2;
  logic early_unused_s2;
  logic [REQUEST_ID_W-1:0] early_index_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_valid_s1 <= 1'b0;
      early_valid_s2 <= 1'b0;
    end else begin
      early_valid_s1 <= l1_table_feedback_valid_s0 &&
          (l1_table_feedback_s0.requester == REQ_CORR_FRIENDLY);
      early_valid_s2 <= early_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (l1_table_feedback_valid_s0) begin
      early_unused_s1 <= l1_table_feedback_s0.kind == FEEDBACK_UNUSED_EVICT;
      early_index_s1  <= l1_table_feedback_s0.load_id;
    end
    if (early_valid_s1) begin
      early_unused_s2 <= early_unused_s1;
      early_index_s2  <= early_index_s1;
    end
  end

  // entries
  for (genvar i = 0; i < CT_ENTRIES; i++) begin : g_entry
    logic entry_alloc;
    logic entry_verdict;
    logic entry_late_verdict;
    logic entry_early_event;
    logic entry_invalidate;
    logic entry_mark;
    logic entry_seen;
    logic [CONF_W-1:0] entry_conf_d;
    logic [LATE_CNT_W-1:0] entry_late_d;
    logic [EARLY_CNT_W-1:0] entry_early_d;
    logic [PROBATION_W-1:0] entry_probation_d;
    logic [FILL_PORTS-1:0] entry_counted;
    logic entry_first_turn;
    logic entry_second_turn;
    logic [PROBATION_W-1:0] entry_after_first;

    always_comb begin
      entry_alloc = edge_alloc_s4 & edge_write_s4[i];
      entry_verdict = queue_table_verdict_valid_s12 & entry_valid_q[i] &
          (queue_table_verdict_s12.index == CT_IDX_W'(i));
      entry_late_verdict = queue_table_late_valid_s12 & entry_valid_q[i] &
          (queue_table_late_s12.index == CT_IDX_W'(i));
      entry_early_event = early_valid_s2 & entry_valid_q[i] & (early_index_s2 == REQUEST_ID_W'(i));
      entry_invalidate = ingest_all_control_s2.invalidate & entry_valid_q[i] &
          (entry_key_q[i].ctx == ingest_all_control_s2.invalidate_ctx);
      entry_mark = (sample_table_alias_valid_s1 & entry_valid_q[i] &
                    (sample_table_alias_cpc_s1 == table_key[i].cpc)) | fill_alias_mark_s1[i];

      entry_seen = edge_write_s4[i] | fill_recent_s1[i];
      for (int port = 0; port < CT_LOOKUP_PORTS; port++) begin
        entry_seen = entry_seen | chain_found_s3[port][i];
      end

      entry_conf_d = entry_alloc ? regs_all_cfg.conf_init :
          verdict_conf(entry_conf_q[i], queue_table_verdict_s12.kind);

      entry_late_d = '0;
      if (!entry_alloc) begin
        if (queue_table_late_s12.late) begin
          entry_late_d = (entry_late_q[i] == LATE_MAX) ? entry_late_q[i] :
              entry_late_q[i] + LATE_CNT_W'(1);
        end else begin
          entry_late_d = (entry_late_q[i] == '0) ? entry_late_q[i] :
              entry_late_q[i] - LATE_CNT_W'(1);
        end
      end

      entry_early_d = '0;
      if (!entry_alloc) begin
        if (early_unused_s2) begin
          entry_early_d = (entry_early_q[i] == EARLY_MAX) ? entry_early_q[i] :
              entry_early_q[i] + EARLY_CNT_W'(1);
        end else begin
          entry_early_d = (entry_early_q[i] == '0) ? entry_early_q[i] :
              entry_early_q[i] - EARLY_CNT_W'(1);
        end
      end

      // probation count, restarted whenever confidence is nonzero
      for (int port = 0; port < FILL_PORTS; port++) begin
        entry_counted[port] = fill_counted_s1[port][i] & (entry_conf_q[i] == '0);
      end
      entry_first_turn = entry_due_s1[i];
      entry_after_first = entry_first_turn ? '0 : entry_probation_q[i] + PROBATION_W'(1);
      entry_second_turn = entry_first_turn ? (regs_all_cfg.probation_period == '0) :
          entry_due_after_s1[i];
      entry_probation_d = entry_probation_q[i];
      if (&entry_counted) begin
        entry_probation_d = entry_second_turn ? '0 : entry_after_first + PROBATION_W'(1);
      end else if (|entry_counted) begin
        entry_probation_d = entry_after_first;
      end
      if (entry_alloc || entry_conf_q[i] != '0) begin
        entry_probation_d = '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[i] <= 1'b0;
        entry_alias_q[i] <= 1'b0;
        entry_alias_recent_q[i] <= 1'b0;
        entry_probation_q[i] <= '0;
        entry_late_q[i] <= '0;
        entry_early_q[i] <= '0;
        entry_recent_q[i] <= 1'b0;
        entry_late_turn_q[i] <= '0;
        entry_early_turn_q[i] <= '0;
      end else begin
        if (entry_alloc || entry_invalidate) begin
          entry_valid_q[i] <= entry_alloc;
        end
        if (entry_alloc) begin
          entry_alias_q[i] <= edge_alloc_mark_s4;
          entry_alias_recent_q[i] <= edge_alloc_mark_s4;
        end else if (sample_table_epoch_end_s1) begin
          entry_alias_q[i] <= entry_alias_recent_q[i] | entry_mark;
          entry_alias_recent_q[i] <= entry_mark;
        end else if (entry_mark) begin
          entry_alias_q[i] <= 1'b1;
          entry_alias_recent_q[i] <= 1'b1;
        end
        entry_probation_q[i] <= entry_probation_d;
        if (entry_alloc || entry_late_verdict) begin
          entry_late_q[i] <= entry_late_d;
        end
        if (entry_alloc || entry_early_event) begin
          entry_early_q[i] <= entry_early_d;
        end
        if (entry_seen || edge_recent_clear_s4[i]) begin
          entry_recent_q[i] <= entry_seen;
        end
        if (entry_alloc) begin
          entry_late_turn_q[i] <= '0;
        end else if (fill_late_turn_s1[i]) begin
          entry_late_turn_q[i] <= entry_late_turn_q[i] + LATE_TURN_W'(1);
        end
        if (entry_alloc) begin
          entry_early_turn_q[i] <= '0;
        end else if (fill_early_turn_s1[i]) begin
          entry_early_turn_q[i] <= entry_early_turn_q[i] + EARLY_TURN_W'(1);
        end
      end
    end

    // datapath fields are read only behind the valid bit
    always_ff @(posedge clk) begin
      if (entry_alloc) begin
        entry_key_q[i].cpc_high <= detector_table_edge_s4.key.cpc[CPC_W-1:SET_W];
        entry_key_q[i].pctag <= detector_table_edge_s4.key.pctag;
        entry_key_q[i].ctx <= detector_table_edge_s4.key.ctx;
        entry_key_q[i].priv <= detector_table_edge_s4.key.priv;
      end
      if (edge_write_s4[i]) begin
        entry_producer_q[i] <= detector_table_edge_s4.producer;
        entry_slot_q[i] <= edge_slot_s4;
      end
      if (entry_alloc || entry_verdict) begin
        entry_conf_q[i] <= entry_conf_d;
      end
    end
  end

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= '0;
      events_q[EV_FLUSHED] <= EVENT_INC_W'(edge_drop_s4);
      events_q[EV_LATE_HELD] <= EVENT_INC_W'(fill_late_held_s1);
    end
  end

  assign table_regs_events = events_q;

  logic unused_lookups;
  assign unused_lookups = ^{chain_multiple_unused_s3, chain_match_unused_s3,
                            friendly_multiple_unused_s10, friendly_match_unused_s10,
                            friendly_select_unused_s10, edge_go_s4, edge_hit_s4};

endmodule
