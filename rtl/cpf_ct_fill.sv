module cpf_ct_fill
  import cpf_pkg::*;
  import cpf_ct_pkg::*;
#(
    parameter int unsigned CT_ENTRIES = CT_ENTRIES_DEFAULT
) (
    input cpf_cfg_t regs_all_cfg,
    input logic [FILL_PORTS-1:0] extractor_table_lookup_valid_s1,
    input cpf_ct_lookup_t [FILL_PORTS-1:0] extractor_table_lookup_s1,
    output cpf_ct_fill_result_t [FILL_PORTS-1:0] table_extractor_result_s1,
    input logic tracker_table_hit_s1,
    input logic extractor_table_friendly_s1,
    input logic [CT_ENTRIES-1:0] table_valid,
    input cpf_ct_key_t [CT_ENTRIES-1:0] table_key,
    input cpf_producer_t [CT_ENTRIES-1:0] table_producer,
    input logic [CT_ENTRIES-1:0] table_alias,
    input logic [CT_ENTRIES-1:0][CONF_W-1:0] table_conf,
    input logic [CT_ENTRIES-1:0] table_due,
    input logic [CT_ENTRIES-1:0] table_due_after,
    input logic [CT_ENTRIES-1:0] table_late_full,
    input logic [CT_ENTRIES-1:0] table_late_turn,
    input logic [CT_ENTRIES-1:0] table_early_full,
    input logic [CT_ENTRIES-1:0] table_early_turn,
    input cpf_ct_slot_t [CT_ENTRIES-1:0][SLOTS-1:0] table_slot,
    input cpf_ct_shape_t [CT_ENTRIES-1:0][SLOTS-1:0] table_shape,
    input logic [CT_ENTRIES-1:0] table_second,
    output logic [FILL_PORTS-1:0][CT_ENTRIES-1:0] fill_counted_s1,
    output logic [CT_ENTRIES-1:0] fill_alias_mark_s1,
    output logic [CT_ENTRIES-1:0] fill_recent_s1,
    output logic [CT_ENTRIES-1:0] fill_late_turn_s1,
    output logic [CT_ENTRIES-1:0] fill_early_turn_s1,
    output logic fill_late_held_s1
);

  // fields read by the demand lookup
  typedef struct packed {
    logic alias_mark;
    logic [CONF_W-1:0] conf;
    logic due;
    logic late_full;
    logic late_turn;
    logic [PCTAG_W-1:0] pctag;
    cpf_width_e width;
    logic sign;
    cpf_level_e level;
    cpf_ct_slot_t [SLOTS-1:0] slot;
    cpf_ct_shape_t [SLOTS-1:0] shape;
    logic second;
  } demand_read_t;

  // fields read by the tracker lookup, with what the demand lookup compares
  typedef struct packed {
    logic demand_live;
    cpf_ct_key_t key;
    logic alias_mark;
    logic [CONF_W-1:0] conf;
    logic due;
    logic due_after;
    logic early_full;
    logic early_turn;
    cpf_level_e level;
    cpf_ct_slot_t [SLOTS-1:0] slot;
    cpf_ct_shape_t [SLOTS-1:0] shape;
    logic second;
  } track_read_t;

  logic [CT_ENTRIES-1:0] demand_live;
  demand_read_t [CT_ENTRIES-1:0] demand_view;
  track_read_t [CT_ENTRIES-1:0] track_view;

  logic [FILL_PORTS-1:0] fill_hit_s1;
  logic [FILL_PORTS-1:0] fill_multiple_s1;
  logic [FILL_PORTS-1:0][CT_IDX_W-1:0] fill_index_s1;
  logic [FILL_PORTS-1:0][CT_ENTRIES-1:0] fill_match_s1;
  logic [FILL_PORTS-1:0][CT_ENTRIES-1:0] fill_select_s1;
  demand_read_t demand_read_s1;
  track_read_t track_read_s1;
  logic [FILL_PORTS-1:0][CONF_W-1:0] fill_conf_s1;
  logic [FILL_PORTS-1:0] fill_zero_s1;
  logic [FILL_PORTS-1:0] fill_turn_s1;
  logic fill_same_entry_s1;
  logic track_holds_demand_s1;

  logic late_candidate_s1;
  logic late_hold_s1;
  logic late_count_s1;
  logic early_lookup_s1;

  always_comb begin
    for (int i = 0; i < CT_ENTRIES; i++) begin
      demand_live[i] = table_valid[i] & table_producer[i].is_load;
      demand_view[i].alias_mark = table_alias[i];
      demand_view[i].conf = table_conf[i];
      demand_view[i].due = table_due[i];
      demand_view[i].late_full = table_late_full[i];
      demand_view[i].late_turn = table_late_turn[i];
      demand_view[i].pctag = table_key[i].pctag;
      demand_view[i].width = table_producer[i].width;
      demand_view[i].sign = table_producer[i].sign;
      demand_view[i].level = table_producer[i].level;
      demand_view[i].slot = table_slot[i];
      demand_view[i].shape = table_shape[i];
      demand_view[i].second = table_second[i];
      track_view[i].demand_live = demand_live[i];
      track_view[i].key = table_key[i];
      track_view[i].alias_mark = table_alias[i];
      track_view[i].conf = table_conf[i];
      track_view[i].due = table_due[i];
      track_view[i].due_after = table_due_after[i];
      track_view[i].early_full = table_early_full[i];
      track_view[i].early_turn = table_early_turn[i];
      track_view[i].level = table_producer[i].level;
      track_view[i].slot = table_slot[i];
      track_view[i].shape = table_shape[i];
      track_view[i].second = table_second[i];
    end
  end

  // demand beat, by key
  cpf_ct_lookup #(
      .CT_ENTRIES(CT_ENTRIES),
      .SEARCH(1'b1),
      .BY_INDEX(1'b0),
      .FULL_KEY(1'b0),
      .PAYLOAD_W($bits(demand_read_t))
  ) u_demand_lookup (
      .lookup_valid(extractor_table_lookup_valid_s1[0]),
      .lookup_request(extractor_table_lookup_s1[0]),
      .table_live(demand_live),
      .table_key(table_key),
      .table_payload(demand_view),
      .lookup_hit(fill_hit_s1[0]),
      .lookup_multiple(fill_multiple_s1[0]),
      .lookup_index(fill_index_s1[0]),
      .lookup_match(fill_match_s1[0]),
      .lookup_select(fill_select_s1[0]),
      .lookup_payload(demand_read_s1)
  );

  // tracker hit, by index with the key checked after the read
  cpf_ct_lookup #(
      .CT_ENTRIES(CT_ENTRIES),
      .SEARCH(1'b0),
      .BY_INDEX(1'b1),
      .FULL_KEY(1'b1),
      .PAYLOAD_W($bits(track_read_t))
  ) u_track_lookup (
      .lookup_valid(extractor_table_lookup_valid_s1[1]),
      .lookup_request(extractor_table_lookup_s1[1]),
      .table_live(table_valid),
      .table_key(table_key),
      .table_payload(track_view),
      .lookup_hit(fill_hit_s1[1]),
      .lookup_multiple(fill_multiple_s1[1]),
      .lookup_index(fill_index_s1[1]),
      .lookup_match(fill_match_s1[1]),
      .lookup_select(fill_select_s1[1]),
      .lookup_payload(track_read_s1)
  );

  // probation turns, where two hits on one entry in a cycle advance its count by two
  // port 1 reads both threshold compares itself, to keep the encoded index of port 0 off its
  // result
  always_comb begin
    fill_conf_s1[0] = demand_read_s1.conf;
    fill_conf_s1[1] = track_read_s1.conf;
    for (int port = 0; port < FILL_PORTS; port++) begin
      fill_zero_s1[port] = fill_hit_s1[port] & (fill_conf_s1[port] == '0);
      fill_counted_s1[port] = fill_select_s1[port] & {CT_ENTRIES{fill_hit_s1[port]}};
    end
    // a demand hit is the only entry that matches its key, so the entry that port 1 reads is the
    // same one when it matches too, which keeps the demand select off port 1's result
    track_holds_demand_s1 = extractor_table_lookup_valid_s1[0] & track_read_s1.demand_live &
        (track_read_s1.key.cpc == extractor_table_lookup_s1[0].key.cpc) &
        (track_read_s1.key.ctx == extractor_table_lookup_s1[0].key.ctx) &
        (track_read_s1.key.priv == extractor_table_lookup_s1[0].key.priv);
    fill_same_entry_s1 = fill_zero_s1[0] & track_holds_demand_s1;
    fill_turn_s1[0] = fill_zero_s1[0] & demand_read_s1.due;
    if (fill_same_entry_s1) begin
      fill_turn_s1[1] = fill_zero_s1[1] & (track_read_s1.due ?
          (regs_all_cfg.probation_period == '0) : track_read_s1.due_after);
    end else begin
      fill_turn_s1[1] = fill_zero_s1[1] & track_read_s1.due;
    end
    fill_alias_mark_s1 = fill_match_s1[0] & {CT_ENTRIES{fill_multiple_s1[0]}};
  end

  // late hold of a demand start, against the entry's counter and turn count as they were at the
  // start of the cycle
  // a beat that also hits the tracker starts nothing from its demand lookup and leaves the turn
  // count alone
  assign late_candidate_s1 = fill_hit_s1[0] & ~demand_read_s1.alias_mark &
      ((demand_read_s1.conf != '0) | fill_turn_s1[0]) & demand_read_s1.late_full;
  assign late_hold_s1 = late_candidate_s1 & ~demand_read_s1.late_turn;
  assign late_count_s1 = late_candidate_s1 & ~tracker_table_hit_s1;
  assign fill_late_held_s1 = late_count_s1 & late_hold_s1;

  // early lookup of a live friendly trigger, decided here from port 1's own read so that the
  // turn count does not wait for the extractor's start decision
  assign early_lookup_s1 = extractor_table_friendly_s1 & fill_hit_s1[1] &
      ~track_read_s1.alias_mark & ((track_read_s1.conf != '0) | fill_turn_s1[1]) &
      track_read_s1.early_full;

  // turn counts and recent bits of the entries looked up
  always_comb begin
    fill_recent_s1 = fill_match_s1[0] | fill_counted_s1[1];
    fill_late_turn_s1 = fill_select_s1[0] & {CT_ENTRIES{late_count_s1}};
    fill_early_turn_s1 = fill_select_s1[1] & {CT_ENTRIES{early_lookup_s1}};
  end

  // results, with the fields each reader uses
  always_comb begin
    table_extractor_result_s1 = '0;

    table_extractor_result_s1[0].hit = fill_hit_s1[0] & ~late_hold_s1;
    table_extractor_result_s1[0].multiple = fill_multiple_s1[0];
    table_extractor_result_s1[0].probation = fill_turn_s1[0] & ~late_hold_s1;
    table_extractor_result_s1[0].late_report = fill_hit_s1[0] & ~late_hold_s1;
    table_extractor_result_s1[0].index = fill_index_s1[0];
    table_extractor_result_s1[0].entry.valid = fill_hit_s1[0];
    table_extractor_result_s1[0].entry.key = extractor_table_lookup_s1[0].key;
    table_extractor_result_s1[0].entry.key.pctag = demand_read_s1.pctag;
    table_extractor_result_s1[0].entry.producer.is_load = 1'b1;
    table_extractor_result_s1[0].entry.producer.width = demand_read_s1.width;
    table_extractor_result_s1[0].entry.producer.sign = demand_read_s1.sign;
    table_extractor_result_s1[0].entry.producer.level = demand_read_s1.level;
    table_extractor_result_s1[0].entry.alias_mark = demand_read_s1.alias_mark;
    table_extractor_result_s1[0].entry.conf = demand_read_s1.conf;
    table_extractor_result_s1[0].entry.slot =
        slots_unpack(demand_read_s1.slot, demand_read_s1.shape);
    table_extractor_result_s1[0].second = demand_read_s1.second;

    table_extractor_result_s1[1].hit = fill_hit_s1[1];
    table_extractor_result_s1[1].probation = fill_turn_s1[1];
    table_extractor_result_s1[1].early = track_read_s1.early_full & ~track_read_s1.early_turn;
    table_extractor_result_s1[1].index = fill_index_s1[1];
    table_extractor_result_s1[1].entry.valid = fill_hit_s1[1];
    table_extractor_result_s1[1].entry.key = extractor_table_lookup_s1[1].key;
    table_extractor_result_s1[1].entry.producer.level = track_read_s1.level;
    table_extractor_result_s1[1].entry.alias_mark = track_read_s1.alias_mark;
    table_extractor_result_s1[1].entry.conf = track_read_s1.conf;
    table_extractor_result_s1[1].entry.slot = slots_unpack(track_read_s1.slot, track_read_s1.shape);
    table_extractor_result_s1[1].second = track_read_s1.second;
  end

  logic unused_inputs;
  assign unused_inputs = ^{regs_all_cfg, fill_multiple_s1[1], fill_match_s1[1]};

endmodule
