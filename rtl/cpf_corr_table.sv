module cpf_corr_table
  import cpf_pkg::*;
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
    input logic [1:0] extractor_table_lookup_valid_s1,
    input cpf_ct_lookup_t [1:0] extractor_table_lookup_s1,
    output cpf_ct_fill_result_t [1:0] table_extractor_result_s1,
    input logic [CT_LOOKUP_PORTS-1:0] executor_table_lookup_valid_s3,
    input cpf_ct_lookup_t [CT_LOOKUP_PORTS-1:0] executor_table_lookup_s3,
    output cpf_ct_result_t [CT_LOOKUP_PORTS-1:0] table_executor_result_s3,
    input logic queue_table_friendly_valid_s10,
    input cpf_friendly_key_t queue_table_friendly_key_s10,
    output cpf_ct_friendly_result_t table_queue_friendly_result_s10,
    input logic queue_table_verdict_valid_s12,
    input cpf_verdict_t queue_table_verdict_s12,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic queue_table_late_valid_s12,
    input cpf_late_verdict_t queue_table_late_s12,
    /* verilator lint_on UNUSEDSIGNAL */
    output cpf_events_t table_regs_events
);

  localparam int unsigned SETS = CT_ENTRIES / CT_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = $clog2(CT_WAYS);
  localparam int unsigned IDX_W = SET_W + WAY_W;
  localparam int unsigned CPC_HIGH_W = CPC_W - SET_W;
  localparam int unsigned FILL_PORTS = 2;
  localparam logic [CONF_W-1:0] CONF_MAX = '1;
  localparam logic [SLOT_CNT_W-1:0] SLOT_CNT_MAX = '1;

  typedef struct packed {
    logic [CPC_HIGH_W-1:0] cpc_high;
    logic [PCTAG_W-1:0] pctag;
    logic [CTX_W-1:0] ctx;
    logic [PRIV_W-1:0] priv;
    cpf_producer_t producer;
    logic [CONF_W-1:0] conf;
    cpf_slot_t [SLOTS-1:0] slot;
  } ct_store_t;

  logic [CT_ENTRIES-1:0] entry_valid_q;
  logic [CT_ENTRIES-1:0] entry_alias_q;
  logic [CT_ENTRIES-1:0] entry_alias_recent_q;
  logic [CT_ENTRIES-1:0][PROBATION_W-1:0] entry_probation_q;
  ct_store_t [CT_ENTRIES-1:0] entry_store_q;
  logic [SETS-1:0][CT_WAYS-1:0][WAY_W-1:0] set_age_q;

  cpf_ct_entry_t [CT_ENTRIES-1:0] table_view;

  logic [FILL_PORTS-1:0] fill_hit_s1;
  logic [FILL_PORTS-1:0] fill_multiple_s1;
  logic [FILL_PORTS-1:0][CT_IDX_W-1:0] fill_index_s1;
  cpf_ct_entry_t [FILL_PORTS-1:0] fill_entry_s1;
  logic [FILL_PORTS-1:0][CT_ENTRIES-1:0] fill_match_s1;
  logic [FILL_PORTS-1:0] fill_counted_s1;
  logic [FILL_PORTS-1:0] fill_turn_s1;
  logic fill_same_entry_s1;
  logic [CT_ENTRIES-1:0] entry_due_s1;
  logic [CT_ENTRIES-1:0] entry_due_after_s1;
  logic [FILL_PORTS-1:0][CT_ENTRIES-1:0] fill_select_s1;

  logic [CT_LOOKUP_PORTS-1:0][CT_ENTRIES-1:0] chain_match_unused_s3;
  logic [CT_LOOKUP_PORTS-1:0] chain_multiple_unused_s3;

  cpf_ct_entry_t [CT_ENTRIES-1:0] friendly_view;
  cpf_ct_lookup_t friendly_request_s10;
  logic friendly_hit_s10;
  logic friendly_multiple_unused_s10;
  logic [CT_IDX_W-1:0] friendly_index_s10;
  cpf_ct_entry_t friendly_entry_s10;
  logic [CT_ENTRIES-1:0] friendly_match_unused_s10;

  logic edge_drop_s4;
  logic edge_go_s4;
  logic [SET_W-1:0] edge_set_s4;
  logic edge_hit_s4;
  logic [CT_IDX_W-1:0] edge_hit_index_s4;
  logic edge_multiple_unused_s4;
  cpf_ct_entry_t edge_entry_unused_s4;
  logic [CT_ENTRIES-1:0] edge_match_unused_s4;
  logic edge_alloc_s4;
  logic [CT_WAYS-1:0] victim_valid_s4;
  logic [CT_WAYS-1:0][CONF_W-1:0] victim_conf_s4;
  logic [CT_WAYS-1:0][WAY_W-1:0] victim_age_s4;
  logic [WAY_W-1:0] victim_way_s4;
  cpf_slot_t [CT_WAYS-1:0][SLOTS-1:0] edge_way_slot_s4;
  cpf_slot_t [SLOTS-1:0] edge_new_slot_s4;

  cpf_events_t events_q;
  logic unused_inputs;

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

  // successor slot update
  function automatic cpf_slot_t [SLOTS-1:0] slot_update(input cpf_slot_t [SLOTS-1:0] slot,
                                                        input cpf_succ_t succ);
    cpf_slot_t [SLOTS-1:0] result;
    logic [SLOTS-1:0] same;
    logic [SLOTS-1:0][SLOT_CNT_W-1:0] decayed;
    logic placed;
    result = slot;
    placed = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      same[k] = slot[k].valid && slot[k].succ.cpc == succ.cpc &&
          slot[k].succ.pctag == succ.pctag && slot[k].succ.op == succ.op;
      decayed[k] = (slot[k].count == '0) ? slot[k].count : slot[k].count - SLOT_CNT_W'(1);
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (!placed && same[k]) begin
        result[k].succ = succ;
        result[k].count = (slot[k].count == SLOT_CNT_MAX) ? slot[k].count :
            slot[k].count + SLOT_CNT_W'(1);
        placed = 1'b1;
      end
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (!placed && !slot[k].valid) begin
        result[k].valid = 1'b1;
        result[k].succ = succ;
        result[k].count = SLOT_CNT_W'(1);
        placed = 1'b1;
      end
    end
    if (!placed) begin
      for (int k = 0; k < SLOTS; k++) begin
        result[k].count = decayed[k];
      end
      for (int k = 0; k < SLOTS; k++) begin
        if (!placed && decayed[k] == '0) begin
          result[k].succ = succ;
          result[k].count = SLOT_CNT_W'(1);
          placed = 1'b1;
        end
      end
    end
    return result;
  endfunction

  // victim way
  function automatic logic [WAY_W-1:0] pick_victim(input logic [CT_WAYS-1:0] valid,
                                                   input logic [CT_WAYS-1:0][CONF_W-1:0] conf,
                                                   input logic [CT_WAYS-1:0][WAY_W-1:0] age);
    logic [WAY_W-1:0] best;
    logic found;
    best  = '0;
    found = 1'b0;
    for (int way = 0; way < CT_WAYS; way++) begin
      if (!found && !valid[way]) begin
        best  = WAY_W'(way);
        found = 1'b1;
      end
    end
    if (!found) begin
      for (int way = 1; way < CT_WAYS; way++) begin
        if (conf[way] < conf[best] || (conf[way] == conf[best] && age[way] > age[best])) begin
          best = WAY_W'(way);
        end
      end
    end
    return best;
  endfunction

  // table view
  for (genvar i = 0; i < CT_ENTRIES; i++) begin : g_view
    always_comb begin
      table_view[i].valid = entry_valid_q[i];
      table_view[i].key.cpc = {entry_store_q[i].cpc_high, SET_W'(i / CT_WAYS)};
      table_view[i].key.pctag = entry_store_q[i].pctag;
      table_view[i].key.ctx = entry_store_q[i].ctx;
      table_view[i].key.priv = entry_store_q[i].priv;
      table_view[i].producer = entry_store_q[i].producer;
      table_view[i].alias_mark = entry_alias_q[i];
      table_view[i].conf = entry_store_q[i].conf;
      table_view[i].slot = entry_store_q[i].slot;
      friendly_view[i] = table_view[i];
      friendly_view[i].valid = entry_valid_q[i] & entry_store_q[i].producer.friendly;
    end
  end

  // fill lookups
  for (genvar port = 0; port < FILL_PORTS; port++) begin : g_fill_lookup
    cpf_ct_lookup #(
        .CT_ENTRIES(CT_ENTRIES),
        .FULL_KEY  (1'b0)
    ) u_lookup (
        .lookup_valid(extractor_table_lookup_valid_s1[port]),
        .lookup_request(extractor_table_lookup_s1[port]),
        .table_entry(table_view),
        .lookup_hit(fill_hit_s1[port]),
        .lookup_multiple(fill_multiple_s1[port]),
        .lookup_index(fill_index_s1[port]),
        .lookup_entry(fill_entry_s1[port]),
        .lookup_match(fill_match_s1[port])
    );
  end

  // probation turns
  // Port 0 counts before port 1, so two hits on one entry in a cycle advance its count by two.
  // Both threshold compares are made per entry from the flops, so only a mux follows the match.
  always_comb begin
    for (int i = 0; i < CT_ENTRIES; i++) begin
      entry_due_s1[i] = entry_probation_q[i] >= regs_all_cfg.probation_period;
      entry_due_after_s1[i] = {1'b0, entry_probation_q[i]} + (PROBATION_W + 1)'(1) >=
          {1'b0, regs_all_cfg.probation_period};
    end
  end

  // Each entry finds its own lookups from the match vector or the index, so its count update
  // does not wait for the encoded index and the entry mux.
  always_comb begin
    for (int port = 0; port < FILL_PORTS; port++) begin
      for (int i = 0; i < CT_ENTRIES; i++) begin
        fill_select_s1[port][i] = fill_hit_s1[port] & (extractor_table_lookup_s1[port].by_index ?
            (extractor_table_lookup_s1[port].index == CT_IDX_W'(i)) : fill_match_s1[port][i]);
      end
    end
  end

  always_comb begin
    for (int port = 0; port < FILL_PORTS; port++) begin
      fill_counted_s1[port] = fill_hit_s1[port] & (fill_entry_s1[port].conf == '0);
    end
    fill_same_entry_s1 = fill_counted_s1[0] & fill_counted_s1[1] &
        (fill_index_s1[0] == fill_index_s1[1]);
    fill_turn_s1[0] = fill_counted_s1[0] & entry_due_s1[fill_index_s1[0][IDX_W-1:0]];
    if (fill_same_entry_s1) begin
      fill_turn_s1[1] = fill_turn_s1[0] ? (regs_all_cfg.probation_period == '0) :
          entry_due_after_s1[fill_index_s1[0][IDX_W-1:0]];
    end else begin
      fill_turn_s1[1] = fill_counted_s1[1] & entry_due_s1[fill_index_s1[1][IDX_W-1:0]];
    end

    for (int port = 0; port < FILL_PORTS; port++) begin
      table_extractor_result_s1[port].hit = fill_hit_s1[port];
      table_extractor_result_s1[port].multiple = fill_multiple_s1[port];
      table_extractor_result_s1[port].probation = fill_turn_s1[port];
      table_extractor_result_s1[port].index = fill_index_s1[port];
      table_extractor_result_s1[port].entry = fill_entry_s1[port];
    end
  end

  // chain lookups
  for (genvar port = 0; port < CT_LOOKUP_PORTS; port++) begin : g_chain_lookup
    cpf_ct_lookup #(
        .CT_ENTRIES(CT_ENTRIES),
        .FULL_KEY  (1'b1)
    ) u_lookup (
        .lookup_valid(executor_table_lookup_valid_s3[port]),
        .lookup_request(executor_table_lookup_s3[port]),
        .table_entry(table_view),
        .lookup_hit(table_executor_result_s3[port].hit),
        .lookup_multiple(chain_multiple_unused_s3[port]),
        .lookup_index(table_executor_result_s3[port].index),
        .lookup_entry(table_executor_result_s3[port].entry),
        .lookup_match(chain_match_unused_s3[port])
    );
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
      .FULL_KEY  (1'b0)
  ) u_friendly_lookup (
      .lookup_valid(queue_table_friendly_valid_s10),
      .lookup_request(friendly_request_s10),
      .table_entry(friendly_view),
      .lookup_hit(friendly_hit_s10),
      .lookup_multiple(friendly_multiple_unused_s10),
      .lookup_index(friendly_index_s10),
      .lookup_entry(friendly_entry_s10),
      .lookup_match(friendly_match_unused_s10)
  );

  always_comb begin
    table_queue_friendly_result_s10.hit   = friendly_hit_s10 & ~friendly_entry_s10.alias_mark;
    table_queue_friendly_result_s10.index = friendly_index_s10;
    table_queue_friendly_result_s10.pctag = friendly_entry_s10.key.pctag;
    table_queue_friendly_result_s10.width = friendly_entry_s10.producer.width;
    table_queue_friendly_result_s10.sign  = friendly_entry_s10.producer.sign;
  end

  // edge write
  // An edge whose context tag is invalidated in the same cycle is dropped, since the tag is
  // being handed to another address space.
  assign edge_drop_s4 = detector_table_edge_valid_s4 & ingest_all_control_s2.invalidate &
      (detector_table_edge_s4.key.ctx == ingest_all_control_s2.invalidate_ctx);
  assign edge_go_s4 = detector_table_edge_valid_s4 & ~edge_drop_s4;
  assign edge_set_s4 = detector_table_edge_s4.key.cpc[SET_W-1:0];

  cpf_ct_lookup #(
      .CT_ENTRIES(CT_ENTRIES),
      .FULL_KEY  (1'b1)
  ) u_edge_lookup (
      .lookup_valid(edge_go_s4),
      .lookup_request('{by_index: 1'b0, index: '0, key: detector_table_edge_s4.key}),
      .table_entry(table_view),
      .lookup_hit(edge_hit_s4),
      .lookup_multiple(edge_multiple_unused_s4),
      .lookup_index(edge_hit_index_s4),
      .lookup_entry(edge_entry_unused_s4),
      .lookup_match(edge_match_unused_s4)
  );

  always_comb begin
    for (int way = 0; way < CT_WAYS; way++) begin
      victim_valid_s4[way] = entry_valid_q[{edge_set_s4, WAY_W'(way)}];
      victim_conf_s4[way] = entry_store_q[{edge_set_s4, WAY_W'(way)}].conf;
      victim_age_s4[way] = set_age_q[edge_set_s4][way];
      edge_way_slot_s4[way] =
          slot_update(entry_store_q[{edge_set_s4, WAY_W'(way)}].slot, detector_table_edge_s4.succ);
    end
    victim_way_s4 = pick_victim(victim_valid_s4, victim_conf_s4, victim_age_s4);
    edge_alloc_s4 = edge_go_s4 & ~edge_hit_s4;

    edge_new_slot_s4 = '0;
    edge_new_slot_s4[0].valid = 1'b1;
    edge_new_slot_s4[0].succ = detector_table_edge_s4.succ;
    edge_new_slot_s4[0].count = SLOT_CNT_W'(1);
  end

  // allocation age, oldest at CT_WAYS-1
  for (genvar set = 0; set < SETS; set++) begin : g_set
    logic set_alloc;
    assign set_alloc = edge_alloc_s4 & (edge_set_s4 == SET_W'(set));

    for (genvar way = 0; way < CT_WAYS; way++) begin : g_way
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          set_age_q[set][way] <= WAY_W'(way);
        end else if (set_alloc) begin
          if (victim_way_s4 == WAY_W'(way)) begin
            set_age_q[set][way] <= '0;
          end else if (set_age_q[set][way] < set_age_q[set][victim_way_s4]) begin
            set_age_q[set][way] <= set_age_q[set][way] + WAY_W'(1);
          end
        end
      end
    end
  end

  // entries
  for (genvar i = 0; i < CT_ENTRIES; i++) begin : g_entry
    localparam int unsigned ENTRY_SET = i / CT_WAYS;
    localparam int unsigned ENTRY_WAY = i % CT_WAYS;

    logic entry_alloc;
    logic entry_edge_hit;
    logic entry_verdict;
    logic entry_invalidate;
    logic entry_mark;
    logic entry_alloc_mark;
    logic entry_store_write;
    ct_store_t entry_store_d;
    logic [PROBATION_W-1:0] entry_probation_d;
    logic [FILL_PORTS-1:0] entry_counted;
    logic entry_first_turn;
    logic entry_second_turn;
    logic [PROBATION_W-1:0] entry_after_first;

    always_comb begin
      entry_alloc = edge_alloc_s4 & (edge_set_s4 == SET_W'(ENTRY_SET)) &
          (victim_way_s4 == WAY_W'(ENTRY_WAY));
      entry_edge_hit = edge_go_s4 & edge_hit_s4 & (edge_hit_index_s4 == CT_IDX_W'(i));
      entry_verdict = queue_table_verdict_valid_s12 & entry_valid_q[i] &
          (queue_table_verdict_s12.index == CT_IDX_W'(i));
      entry_invalidate = ingest_all_control_s2.invalidate & entry_valid_q[i] &
          (entry_store_q[i].ctx == ingest_all_control_s2.invalidate_ctx);
      entry_mark = (sample_table_alias_valid_s1 & entry_valid_q[i] &
                    (sample_table_alias_cpc_s1 == table_view[i].key.cpc)) |
          (extractor_table_lookup_valid_s1[0] & fill_multiple_s1[0] & fill_match_s1[0][i]) |
          (extractor_table_lookup_valid_s1[1] & fill_multiple_s1[1] & fill_match_s1[1][i]);
      entry_alloc_mark = sample_table_alias_valid_s1 &
          (sample_table_alias_cpc_s1 == detector_table_edge_s4.key.cpc);
      entry_store_write = entry_alloc | entry_edge_hit | entry_verdict;

      entry_store_d = entry_store_q[i];
      if (entry_alloc) begin
        entry_store_d.cpc_high = detector_table_edge_s4.key.cpc[CPC_W-1:SET_W];
        entry_store_d.pctag = detector_table_edge_s4.key.pctag;
        entry_store_d.ctx = detector_table_edge_s4.key.ctx;
        entry_store_d.priv = detector_table_edge_s4.key.priv;
        entry_store_d.producer = detector_table_edge_s4.producer;
        entry_store_d.conf = regs_all_cfg.conf_init;
        entry_store_d.slot = edge_new_slot_s4;
      end else begin
        if (entry_edge_hit) begin
          entry_store_d.producer = detector_table_edge_s4.producer;
          entry_store_d.slot = edge_way_slot_s4[ENTRY_WAY];
        end
        if (entry_verdict) begin
          entry_store_d.conf = verdict_conf(entry_store_q[i].conf, queue_table_verdict_s12.kind);
        end
      end

      // The count restarts whenever confidence is nonzero, so every stay at zero starts
      // a fresh probation period.
      for (int port = 0; port < FILL_PORTS; port++) begin
        entry_counted[port] = fill_select_s1[port][i] & (entry_store_q[i].conf == '0);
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
      if (entry_alloc || entry_store_q[i].conf != '0) begin
        entry_probation_d = '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[i] <= 1'b0;
        entry_alias_q[i] <= 1'b0;
        entry_alias_recent_q[i] <= 1'b0;
        entry_probation_q[i] <= '0;
      end else begin
        if (entry_alloc || entry_invalidate) begin
          entry_valid_q[i] <= entry_alloc;
        end
        if (entry_alloc) begin
          entry_alias_q[i] <= entry_alloc_mark;
          entry_alias_recent_q[i] <= entry_alloc_mark;
        end else if (sample_table_epoch_end_s1) begin
          entry_alias_q[i] <= entry_alias_recent_q[i] | entry_mark;
          entry_alias_recent_q[i] <= entry_mark;
        end else if (entry_mark) begin
          entry_alias_q[i] <= 1'b1;
          entry_alias_recent_q[i] <= 1'b1;
        end
        entry_probation_q[i] <= entry_probation_d;
      end
    end

    always_ff @(posedge clk) begin
      if (entry_store_write) begin
        entry_store_q[i] <= entry_store_d;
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
    end
  end

  assign table_regs_events = events_q;

  assign unused_inputs = ^{regs_all_cfg, ingest_all_control_s2, chain_match_unused_s3,
                           chain_multiple_unused_s3, friendly_multiple_unused_s10,
                           friendly_entry_s10, friendly_match_unused_s10, edge_multiple_unused_s4,
                           edge_entry_unused_s4, edge_match_unused_s4};

endmodule
