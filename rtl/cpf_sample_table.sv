module cpf_sample_table
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input logic [DEMAND_LANES-1:0] l1_sample_demand_valid_s0,
    input cpf_demand_t [DEMAND_LANES-1:0] l1_sample_demand_s0,
    input logic l1_sample_fill_valid_s0,
    input cpf_fill_t l1_sample_fill_s0,
    input logic [CAND_ENTRIES-1:0] ingest_sample_tag_learn_s2,
    input logic [CAND_ENTRIES-1:0][PCTAG_W-1:0] ingest_sample_tag_s2,
    input logic [CAND_ENTRIES-1:0] ingest_sample_alias_s2,
    input logic detector_sample_use_valid_s3,
    input logic [CAND_IDX_W-1:0] detector_sample_use_index_s3,
    output cpf_cand_t [CAND_ENTRIES-1:0] sample_ingest_cand_s1,
    output logic sample_table_alias_valid_s1,
    output logic [CPC_W-1:0] sample_table_alias_cpc_s1,
    output logic sample_table_epoch_end_s1
);

  localparam int unsigned EVENTS = DEMAND_LANES + 1;
  localparam int unsigned FILL_EVENT = DEMAND_LANES;
  localparam int unsigned DEMAND_COUNT_W = $clog2(DEMAND_LANES + 1);
  localparam int unsigned SAMPLE_IDX_W = $clog2(SAMPLE_ENTRIES);
  localparam int unsigned COUNTERS = 4;
  localparam int unsigned TOTAL_W = SAMPLE_CNT_W + 2;
  localparam int unsigned RANK_W = SAMPLE_IDX_W + 1;
  localparam int unsigned VICTIM_RANKS = 2 * EVENTS;
  localparam int unsigned INC_W = 2;
  localparam logic [SAMPLE_CNT_W-1:0] COUNT_MAX = '1;

  typedef enum logic [1:0] {
    COUNT_L1_MISS   = 2'd0,
    COUNT_L1_PF_HIT = 2'd1,
    COUNT_L2_MISS   = 2'd2,
    COUNT_L2_PF_HIT = 2'd3
  } count_sel_e;

  typedef struct packed {
    count_sel_e counter;
    logic [CPC_W-1:0] cpc;
  } sample_event_t;

  typedef logic [COUNTERS-1:0][SAMPLE_CNT_W-1:0] sample_counts_t;

  logic [EVENTS-1:0] event_valid_s0;
  sample_event_t [EVENTS-1:0] event_s0;
  logic [DEMAND_COUNT_W-1:0] demand_access_count_s0;

  logic [EVENTS-1:0] event_valid_s1;
  sample_event_t [EVENTS-1:0] event_s1;
  logic [DEMAND_COUNT_W-1:0] demand_access_count_s1;

  logic [SAMPLE_ENTRIES-1:0] entry_valid_q;
  logic [SAMPLE_ENTRIES-1:0][CPC_W-1:0] entry_cpc_q;
  sample_counts_t [SAMPLE_ENTRIES-1:0] entry_count_q;
  logic [SAMPLE_ENTRIES-1:0][TOTAL_W-1:0] entry_total_q;

  logic [EVENTS-1:0][SAMPLE_ENTRIES-1:0] event_hit_s1;
  logic [EVENTS-1:0] event_hit_any_s1;
  logic [SAMPLE_ENTRIES-1:0] entry_touched_s1;

  logic [SAMPLE_ENTRIES-1:0][TOTAL_W:0] victim_key_s1;
  logic [SAMPLE_ENTRIES-1:0][SAMPLE_ENTRIES-1:0] victim_before_s1;
  logic [SAMPLE_ENTRIES-1:0][SAMPLE_ENTRIES-1:0] victim_behind_s1;
  logic [SAMPLE_ENTRIES-1:0][RANK_W-1:0] victim_rank_s1;
  logic [VICTIM_RANKS-1:0][SAMPLE_ENTRIES-1:0] victim_rank_onehot_s1;
  logic [VICTIM_RANKS-1:0] victim_rank_usable_s1;
  logic [EVENTS-1:0][SAMPLE_ENTRIES-1:0] victim_pick_s1;

  logic [EVENTS-1:0] event_alloc_s1;
  logic [EVENTS-1:0][SAMPLE_ENTRIES-1:0] event_alloc_entry_s1;
  logic [EVENTS-1:0][SAMPLE_ENTRIES-1:0] event_dest_s1;
  logic event1_dup0_s1;
  logic event2_dup0_s1;
  logic event2_dup1_s1;
  logic [SAMPLE_ENTRIES-1:0] entry_alloc_s1;

  logic [SAMPLE_ENTRIES-1:0] entry_halve_s1;
  logic [SAMPLE_ENTRIES-1:0] entry_write_s1;
  logic [SAMPLE_ENTRIES-1:0][CPC_W-1:0] entry_cpc_d;
  sample_counts_t [SAMPLE_ENTRIES-1:0] entry_count_d;
  logic [SAMPLE_ENTRIES-1:0][TOTAL_W-1:0] entry_total_d;
  logic [EVENTS-1:0][COUNTERS-1:0][INC_W-1:0] alloc_increment_s1;

  logic [EPOCH_W-1:0] epoch_count_q;
  logic [EPOCH_W:0] epoch_sum_s1;
  logic [EPOCH_W-1:0] epoch_length_s1;
  logic epoch_reached_s1;
  logic [EPOCH_W-1:0] epoch_count_d;

  logic unused_fill_s0;
  logic unused_cfg_s1;

  logic table_select_start_s1;
  logic select_table_busy_s1;
  logic select_table_scan_valid_s1;
  logic [SAMPLE_IDX_W-1:0] select_table_scan_index_s1;
  sample_counts_t scan_count_s1;
  logic select_cand_commit_s1;
  cpf_cand_t [CAND_ENTRIES-1:0] select_cand_entry_s1;
  logic [CAND_ENTRIES-1:0] select_cand_keep_s1;

  // port events
  always_comb begin
    for (int lane = 0; lane < DEMAND_LANES; lane++) begin
      event_valid_s0[lane] = l1_sample_demand_valid_s0[lane] &
          (l1_sample_demand_s0[lane].outcome == DEMAND_MISS ||
           l1_sample_demand_s0[lane].outcome == DEMAND_PREFETCH_HIT);
      event_s0[lane].counter = (l1_sample_demand_s0[lane].outcome == DEMAND_MISS) ?
          COUNT_L1_MISS : COUNT_L1_PF_HIT;
      event_s0[lane].cpc = l1_sample_demand_s0[lane].cpc;
    end
    event_valid_s0[FILL_EVENT] = l1_sample_fill_valid_s0 & l1_sample_fill_s0.demand &
        (l1_sample_fill_s0.source == FILL_FROM_MEMORY ||
         l1_sample_fill_s0.source == FILL_FROM_L2_PREFETCHED);
    event_s0[FILL_EVENT].counter = (l1_sample_fill_s0.source == FILL_FROM_MEMORY) ?
        COUNT_L2_MISS : COUNT_L2_PF_HIT;
    event_s0[FILL_EVENT].cpc = l1_sample_fill_s0.cpc;
    demand_access_count_s0 = DEMAND_COUNT_W'($countones(l1_sample_demand_valid_s0));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demand_access_count_s1 <= '0;
    end else begin
      demand_access_count_s1 <= demand_access_count_s0;
    end
  end

  for (genvar ev = 0; ev < EVENTS; ev++) begin : g_event_reg
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_valid_s1[ev] <= 1'b0;
      end else begin
        event_valid_s1[ev] <= event_valid_s0[ev];
      end
    end

    always_ff @(posedge clk) begin
      if (event_valid_s0[ev]) begin
        event_s1[ev].counter <= event_s0[ev].counter;
        event_s1[ev].cpc <= event_s0[ev].cpc;
      end
    end
  end

  // cpc match
  always_comb begin
    entry_touched_s1 = '0;
    for (int ev = 0; ev < EVENTS; ev++) begin
      for (int i = 0; i < SAMPLE_ENTRIES; i++) begin
        event_hit_s1[ev][i] = event_valid_s1[ev] & entry_valid_q[i] &
            (entry_cpc_q[i] == event_s1[ev].cpc);
      end
      event_hit_any_s1[ev] = |event_hit_s1[ev];
      entry_touched_s1 = entry_touched_s1 | event_hit_s1[ev];
    end
  end

  // victim ranking from the stored totals, the lower index on a tie
  always_comb begin
    for (int i = 0; i < SAMPLE_ENTRIES; i++) begin
      victim_key_s1[i] = entry_valid_q[i] ? {1'b1, entry_total_q[i]} : '0;
    end
    for (int i = 0; i < SAMPLE_ENTRIES; i++) begin
      for (int j = 0; j < SAMPLE_ENTRIES; j++) begin
        if (j > i) begin
          victim_before_s1[i][j] = victim_key_s1[i] <= victim_key_s1[j];
        end else begin
          victim_before_s1[i][j] = 1'b0;
        end
      end
    end
    for (int i = 0; i < SAMPLE_ENTRIES; i++) begin
      for (int j = 0; j < SAMPLE_ENTRIES; j++) begin
        if (j < i) begin
          victim_behind_s1[i][j] = victim_before_s1[j][i];
        end else if (j > i) begin
          victim_behind_s1[i][j] = !victim_before_s1[i][j];
        end else begin
          victim_behind_s1[i][j] = 1'b0;
        end
      end
      victim_rank_s1[i] = RANK_W'($countones(victim_behind_s1[i]));
    end
    for (int rank = 0; rank < VICTIM_RANKS; rank++) begin
      for (int i = 0; i < SAMPLE_ENTRIES; i++) begin
        victim_rank_onehot_s1[rank][i] = victim_rank_s1[i] == RANK_W'(rank);
      end
      victim_rank_usable_s1[rank] = ~|(victim_rank_onehot_s1[rank] & entry_touched_s1);
    end
  end

  // first three usable victims, skipping entries hit this cycle
  always_comb begin
    int unsigned picked;
    picked = 0;
    victim_pick_s1 = '0;
    for (int rank = 0; rank < VICTIM_RANKS; rank++) begin
      if (victim_rank_usable_s1[rank]) begin
        for (int pick = 0; pick < EVENTS; pick++) begin
          if (picked == pick) begin
            victim_pick_s1[pick] = victim_rank_onehot_s1[rank];
          end
        end
        picked = picked + 1;
      end
    end
  end

  // allocation, one entry per new cpc
  always_comb begin
    event_alloc_s1[0] = event_valid_s1[0] & ~event_hit_any_s1[0];
    event1_dup0_s1 = event_valid_s1[1] & event_alloc_s1[0] & (event_s1[1].cpc == event_s1[0].cpc);
    event_alloc_s1[1] = event_valid_s1[1] & ~event_hit_any_s1[1] & ~event1_dup0_s1;
    event2_dup0_s1 = event_valid_s1[FILL_EVENT] & event_alloc_s1[0] &
        (event_s1[FILL_EVENT].cpc == event_s1[0].cpc);
    event2_dup1_s1 = event_valid_s1[FILL_EVENT] & event_alloc_s1[1] &
        (event_s1[FILL_EVENT].cpc == event_s1[1].cpc);
    event_alloc_s1[FILL_EVENT] = event_valid_s1[FILL_EVENT] & ~event_hit_any_s1[FILL_EVENT] &
        ~event2_dup0_s1 & ~event2_dup1_s1;

    event_alloc_entry_s1 = '0;
    if (event_alloc_s1[0]) begin
      event_alloc_entry_s1[0] = victim_pick_s1[0];
    end
    if (event_alloc_s1[1]) begin
      event_alloc_entry_s1[1] = event_alloc_s1[0] ? victim_pick_s1[1] : victim_pick_s1[0];
    end
    if (event_alloc_s1[FILL_EVENT]) begin
      case ({
        event_alloc_s1[0], event_alloc_s1[1]
      })
        2'b00:   event_alloc_entry_s1[FILL_EVENT] = victim_pick_s1[0];
        2'b11:   event_alloc_entry_s1[FILL_EVENT] = victim_pick_s1[2];
        default: event_alloc_entry_s1[FILL_EVENT] = victim_pick_s1[1];
      endcase
    end
    entry_alloc_s1 = event_alloc_entry_s1[0] | event_alloc_entry_s1[1] |
        event_alloc_entry_s1[FILL_EVENT];

    event_dest_s1[0] = event_hit_s1[0] | event_alloc_entry_s1[0];
    event_dest_s1[1] = event_hit_s1[1] | event_alloc_entry_s1[1] |
        (event1_dup0_s1 ? event_alloc_entry_s1[0] : '0);
    event_dest_s1[FILL_EVENT] = event_hit_s1[FILL_EVENT] | event_alloc_entry_s1[FILL_EVENT] |
        (event2_dup0_s1 ? event_alloc_entry_s1[0] : '0) |
        (event2_dup1_s1 ? event_alloc_entry_s1[1] : '0);
  end

  // counts of a new entry, per allocating event and its duplicates
  always_comb begin
    alloc_increment_s1 = '0;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      alloc_increment_s1[0][counter] = INC_W'(event_s1[0].counter == count_sel_e'(counter)) +
          INC_W'(event1_dup0_s1 && (event_s1[1].counter == count_sel_e'(counter))) +
          INC_W'(event2_dup0_s1 && (event_s1[FILL_EVENT].counter == count_sel_e'(counter)));
      alloc_increment_s1[1][counter] = INC_W'(event_s1[1].counter == count_sel_e'(counter)) +
          INC_W'(event2_dup1_s1 && (event_s1[FILL_EVENT].counter == count_sel_e'(counter)));
      alloc_increment_s1[FILL_EVENT][counter] =
          INC_W'(event_s1[FILL_EVENT].counter == count_sel_e'(counter));
    end
  end

  // counter update
  // a halved entry adds the events of the cycle after the shift, so none is lost, and an
  // allocated entry takes its counts from the allocating event alone
  always_comb begin
    for (int i = 0; i < SAMPLE_ENTRIES; i++) begin
      entry_halve_s1[i] = select_table_scan_valid_s1 &
          (select_table_scan_index_s1 == SAMPLE_IDX_W'(i));
      entry_write_s1[i] = entry_alloc_s1[i] | entry_halve_s1[i] | event_dest_s1[0][i] |
          event_dest_s1[1][i] | event_dest_s1[FILL_EVENT][i];

      // the events allocate distinct entries, so an and-or select is enough
      entry_cpc_d[i] = '0;
      for (int ev = 0; ev < EVENTS; ev++) begin
        entry_cpc_d[i] = entry_cpc_d[i] | ({CPC_W{event_alloc_entry_s1[ev][i]}} & event_s1[ev].cpc);
      end

      for (int counter = 0; counter < COUNTERS; counter++) begin
        logic [SAMPLE_CNT_W-1:0] base;
        logic [INC_W-1:0] increment;
        logic [SAMPLE_CNT_W:0] sum;
        logic [INC_W-1:0] alloc_count;
        base = entry_count_q[i][counter];
        if (entry_halve_s1[i]) begin
          base = base >> 1;
        end
        increment   = '0;
        alloc_count = '0;
        for (int ev = 0; ev < EVENTS; ev++) begin
          if (event_hit_s1[ev][i] && event_s1[ev].counter == count_sel_e'(counter)) begin
            increment = increment + INC_W'(1);
          end
          if (event_alloc_entry_s1[ev][i]) begin
            alloc_count = alloc_count | alloc_increment_s1[ev][counter];
          end
        end
        sum = {1'b0, base} + (SAMPLE_CNT_W + 1)'(increment);
        entry_count_d[i][counter] = sum[SAMPLE_CNT_W] ? COUNT_MAX : sum[SAMPLE_CNT_W-1:0];
        if (entry_alloc_s1[i]) begin
          entry_count_d[i][counter] = SAMPLE_CNT_W'(alloc_count);
        end
      end
    end
  end

  // ranking totals, summed from the hit path to keep the adders off the victim pick
  always_comb begin
    for (int i = 0; i < SAMPLE_ENTRIES; i++) begin
      logic [TOTAL_W-1:0] kept_total;
      logic [TOTAL_W-1:0] new_total;

      kept_total = '0;
      for (int counter = 0; counter < COUNTERS; counter++) begin
        logic [SAMPLE_CNT_W-1:0] base;
        logic [INC_W-1:0] increment;
        logic [SAMPLE_CNT_W:0] sum;

        base = entry_count_q[i][counter];
        if (entry_halve_s1[i]) begin
          base = base >> 1;
        end
        increment = '0;
        for (int ev = 0; ev < EVENTS; ev++) begin
          if (event_hit_s1[ev][i] && event_s1[ev].counter == count_sel_e'(counter)) begin
            increment = increment + INC_W'(1);
          end
        end
        sum = {1'b0, base} + (SAMPLE_CNT_W + 1)'(increment);
        kept_total = kept_total + TOTAL_W'(sum[SAMPLE_CNT_W] ? COUNT_MAX : sum[SAMPLE_CNT_W-1:0]);
      end

      new_total = '0;
      for (int ev = 0; ev < EVENTS; ev++) begin
        logic [TOTAL_W-1:0] event_total;

        event_total = '0;
        for (int counter = 0; counter < COUNTERS; counter++) begin
          event_total = event_total + TOTAL_W'(alloc_increment_s1[ev][counter]);
        end
        if (event_alloc_entry_s1[ev][i]) begin
          new_total = new_total | event_total;
        end
      end

      entry_total_d[i] = entry_alloc_s1[i] ? new_total : kept_total;
    end
  end

  for (genvar i = 0; i < SAMPLE_ENTRIES; i++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[i] <= 1'b0;
      end else if (entry_alloc_s1[i]) begin
        entry_valid_q[i] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (entry_alloc_s1[i]) begin
        entry_cpc_q[i] <= entry_cpc_d[i];
      end
    end

    always_ff @(posedge clk) begin
      if (entry_write_s1[i]) begin
        entry_count_q[i] <= entry_count_d[i];
        entry_total_q[i] <= entry_total_d[i];
      end
    end
  end

  // epoch count, with an end held while the previous selection still runs
  always_comb begin
    epoch_length_s1 = (regs_all_cfg.epoch_length == '0) ? EPOCH_W'(1) : regs_all_cfg.epoch_length;
    epoch_sum_s1 = {1'b0, epoch_count_q} + (EPOCH_W + 1)'(demand_access_count_s1);
    epoch_reached_s1 = epoch_sum_s1 >= {1'b0, epoch_length_s1};
    table_select_start_s1 = epoch_reached_s1 & ~select_table_busy_s1;
    if (table_select_start_s1) begin
      epoch_count_d = '0;
    end else if (epoch_sum_s1[EPOCH_W]) begin
      epoch_count_d = '1;
    end else begin
      epoch_count_d = epoch_sum_s1[EPOCH_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_count_q <= '0;
    end else if (table_select_start_s1 || demand_access_count_s1 != '0) begin
      epoch_count_q <= epoch_count_d;
    end
  end

  // only the cpc, type and source of a beat are counted
  assign unused_fill_s0 = ^l1_sample_fill_s0;
  assign unused_cfg_s1  = ^regs_all_cfg;

  assign scan_count_s1  = entry_count_q[select_table_scan_index_s1];

  cpf_sample_select u_select (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .table_select_start_s1(table_select_start_s1),
      .select_table_busy_s1(select_table_busy_s1),
      .select_table_scan_valid_s1(select_table_scan_valid_s1),
      .select_table_scan_index_s1(select_table_scan_index_s1),
      .table_select_valid_s1(entry_valid_q[select_table_scan_index_s1]),
      .table_select_cpc_s1(entry_cpc_q[select_table_scan_index_s1]),
      .table_select_l1_miss_s1(scan_count_s1[COUNT_L1_MISS]),
      .table_select_l1_pf_hit_s1(scan_count_s1[COUNT_L1_PF_HIT]),
      .table_select_l2_miss_s1(scan_count_s1[COUNT_L2_MISS]),
      .table_select_l2_pf_hit_s1(scan_count_s1[COUNT_L2_PF_HIT]),
      .cand_select_entry_s1(sample_ingest_cand_s1),
      .select_cand_commit_s1(select_cand_commit_s1),
      .select_cand_entry_s1(select_cand_entry_s1),
      .select_cand_keep_s1(select_cand_keep_s1)
  );

  cpf_sample_cand u_cand (
      .clk(clk),
      .rst_n(rst_n),
      .ingest_sample_tag_learn_s2(ingest_sample_tag_learn_s2),
      .ingest_sample_tag_s2(ingest_sample_tag_s2),
      .ingest_sample_alias_s2(ingest_sample_alias_s2),
      .detector_sample_use_valid_s3(detector_sample_use_valid_s3),
      .detector_sample_use_index_s3(detector_sample_use_index_s3),
      .select_cand_commit_s1(select_cand_commit_s1),
      .select_cand_entry_s1(select_cand_entry_s1),
      .select_cand_keep_s1(select_cand_keep_s1),
      .sample_ingest_cand_s1(sample_ingest_cand_s1),
      .sample_table_alias_valid_s1(sample_table_alias_valid_s1),
      .sample_table_alias_cpc_s1(sample_table_alias_cpc_s1),
      .sample_table_epoch_end_s1(sample_table_epoch_end_s1)
  );

endmodule
