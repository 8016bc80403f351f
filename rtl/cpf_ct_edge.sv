module cpf_ct_edge
  import cpf_pkg::*;
  import cpf_ct_pkg::*;
#(
    parameter int unsigned CT_ENTRIES = CT_ENTRIES_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input cpf_control_t ingest_all_control_s2,
    input logic detector_table_edge_valid_s4,
    input cpf_edge_t detector_table_edge_s4,
    input logic [SP_IDX_W-1:0] detector_table_sp_index_s4,
    input logic [CT_ENTRIES-1:0] table_valid,
    input cpf_ct_key_t [CT_ENTRIES-1:0] table_key,
    input logic [CT_ENTRIES-1:0] table_recent,
    input logic [CT_ENTRIES-1:0][CONF_W-1:0] table_conf,
    input cpf_ct_slot_t [CT_ENTRIES-1:0][SLOTS-1:0] table_slot,
    output logic edge_drop_s4,
    output logic edge_go_s4,
    output logic edge_hit_s4,
    output logic edge_alloc_s4,
    output logic [CT_ENTRIES-1:0] edge_write_s4,
    output logic [CT_ENTRIES-1:0] edge_recent_clear_s4,
    output cpf_ct_slot_t [SLOTS-1:0] edge_slot_s4
);

  localparam int unsigned SETS = CT_ENTRIES / CT_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = $clog2(CT_WAYS);

  // slots of an entry with the successor compares made beside the key compare
  typedef struct packed {
    logic [SLOTS-1:0] same;
    cpf_ct_slot_t [SLOTS-1:0] slot;
  } edge_read_t;

  logic [SET_W-1:0] edge_set_s4;
  logic edge_found_s4;
  cpf_ct_succ_t edge_succ_s4;
  logic edge_multiple_unused_s4;
  logic [CT_IDX_W-1:0] edge_index_unused_s4;
  logic [CT_ENTRIES-1:0] edge_match_unused_s4;
  logic [CT_ENTRIES-1:0] edge_select_s4;
  edge_read_t [CT_ENTRIES-1:0] edge_view_s4;
  edge_read_t edge_read_s4;
  logic [SETS-1:0][WAY_W-1:0] set_victim;
  logic [CT_ENTRIES-1:0] entry_victim;
  logic [SETS-1:0] set_all_recent;
  logic [SETS-1:0][CT_WAYS-1:0][WAY_W-1:0] set_age_q;

  // victim way: the lowest invalid way, else the lowest confidence and then the oldest among
  // the ways not recent, or among all four when every way is recent
  function automatic logic [CT_WAYS-1:0] pick_victim(
      input logic [CT_WAYS-1:0] valid, input logic [CT_WAYS-1:0] recent,
      input logic [CT_WAYS-1:0][CONF_W-1:0] conf, input logic [CT_WAYS-1:0][WAY_W-1:0] age);
    logic [CT_WAYS-1:0] candidate;
    logic [CT_WAYS-1:0] best;
    if (!(&valid)) begin
      best = CT_WAYS'(cpf_lowest_onehot(PICK_W'(~valid)));
    end else begin
      candidate = (&recent) ? '1 : ~recent;
      for (int way = 0; way < CT_WAYS; way++) begin
        best[way] = candidate[way];
        for (int other = 0; other < CT_WAYS; other++) begin
          if (other != way && candidate[other] && (conf[other] < conf[way] ||
              (conf[other] == conf[way] && (age[other] > age[way] ||
              (age[other] == age[way] && other < way))))) begin
            best[way] = 1'b0;
          end
        end
      end
    end
    return best;
  endfunction

  // an edge whose context tag is invalidated in the same cycle is dropped, because the tag is
  // being handed to another address space
  assign edge_drop_s4 = detector_table_edge_valid_s4 & ingest_all_control_s2.invalidate &
      (detector_table_edge_s4.key.ctx == ingest_all_control_s2.invalidate_ctx);
  assign edge_go_s4 = detector_table_edge_valid_s4 & ~edge_drop_s4;
  assign edge_set_s4 = detector_table_edge_s4.key.cpc[SET_W-1:0];

  // the source-predictor index joins the successor only here, on its way into the slot
  always_comb begin
    cpf_succ_t succ;

    succ = detector_table_edge_s4.succ;
    succ.sp_idx = detector_table_sp_index_s4;
    edge_succ_s4 = succ_pack(succ);
  end

  always_comb begin
    for (int i = 0; i < CT_ENTRIES; i++) begin
      edge_view_s4[i].same = slots_same(table_slot[i], edge_succ_s4);
      edge_view_s4[i].slot = table_slot[i];
    end
  end

  // key match and slot read
  // the match ignores the invalidate, which gates only the write, to keep the context compare
  // off the slot update
  cpf_ct_lookup #(
      .CT_ENTRIES(CT_ENTRIES),
      .SEARCH(1'b1),
      .BY_INDEX(1'b0),
      .FULL_KEY(1'b1),
      .PAYLOAD_W($bits(edge_read_t))
  ) u_lookup (
      .lookup_valid(detector_table_edge_valid_s4),
      .lookup_request('{by_index: 1'b0, index: '0, key: detector_table_edge_s4.key}),
      .table_live(table_valid),
      .table_key(table_key),
      .table_payload(edge_view_s4),
      .lookup_hit(edge_found_s4),
      .lookup_multiple(edge_multiple_unused_s4),
      .lookup_index(edge_index_unused_s4),
      .lookup_match(edge_match_unused_s4),
      .lookup_select(edge_select_s4),
      .lookup_payload(edge_read_s4)
  );

  // victim of every set, from the flops, so the set bits of the edge only decode the write
  // the ages of a set are distinct, and the lower way wins an equal age only so that the write
  // stays one-hot in states the set cannot reach, which the induction proof starts from
  for (genvar set = 0; set < SETS; set++) begin : g_victim
    logic [CT_WAYS-1:0] victim_valid;
    logic [CT_WAYS-1:0] victim_recent;
    logic [CT_WAYS-1:0][CONF_W-1:0] victim_conf;
    logic [CT_WAYS-1:0] victim_way;

    always_comb begin
      for (int way = 0; way < CT_WAYS; way++) begin
        victim_valid[way]  = table_valid[set*CT_WAYS+way];
        victim_recent[way] = table_recent[set*CT_WAYS+way];
        victim_conf[way]   = table_conf[set*CT_WAYS+way];
      end
      victim_way = pick_victim(victim_valid, victim_recent, victim_conf, set_age_q[set]);
      set_victim[set] = WAY_W'(cpf_lowest_index(PICK_W'(victim_way)));
      set_all_recent[set] = (&victim_valid) & (&victim_recent);
      for (int way = 0; way < CT_WAYS; way++) begin
        entry_victim[set*CT_WAYS+way] = victim_way[way];
      end
    end
  end

  assign edge_hit_s4   = edge_go_s4 & edge_found_s4;
  assign edge_alloc_s4 = edge_go_s4 & ~edge_found_s4;

  // written entry and slots
  // an allocation into a set that is all recent clears the set, and the write sets the victim
  // again
  always_comb begin
    for (int i = 0; i < CT_ENTRIES; i++) begin
      edge_write_s4[i] = (edge_hit_s4 & edge_select_s4[i]) |
          (edge_alloc_s4 & (edge_set_s4 == SET_W'(i / CT_WAYS)) & entry_victim[i]);
      edge_recent_clear_s4[i] = edge_alloc_s4 & (edge_set_s4 == SET_W'(i / CT_WAYS)) &
          set_all_recent[i/CT_WAYS];
    end
    if (edge_found_s4) begin
      edge_slot_s4 = slots_update(edge_read_s4.slot, edge_succ_s4, edge_read_s4.same);
    end else begin
      edge_slot_s4 = '0;
      edge_slot_s4[0].valid = 1'b1;
      edge_slot_s4[0].succ = edge_succ_s4;
      edge_slot_s4[0].count = SLOT_CNT_W'(1);
    end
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
          if (set_victim[set] == WAY_W'(way)) begin
            set_age_q[set][way] <= '0;
          end else if (set_age_q[set][way] < set_age_q[set][set_victim[set]]) begin
            set_age_q[set][way] <= set_age_q[set][way] + WAY_W'(1);
          end
        end
      end
    end
  end

  // the table writes the producer, and only the invalidate fields of the broadcast matter here
  logic unused_inputs;
  assign unused_inputs = ^{ingest_all_control_s2, detector_table_edge_s4.producer,
                           detector_table_edge_s4.succ.sp_idx,
                           edge_multiple_unused_s4, edge_index_unused_s4, edge_match_unused_s4};

endmodule
