module cpf_sample_select
  import cpf_pkg::*;
#(
    localparam int unsigned SAMPLE_IDX_W = $clog2(SAMPLE_ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input logic table_select_start_s1,
    output logic select_table_busy_s1,
    output logic select_table_scan_valid_s1,
    output logic [SAMPLE_IDX_W-1:0] select_table_scan_index_s1,
    input logic table_select_valid_s1,
    input logic [CPC_W-1:0] table_select_cpc_s1,
    input logic [SAMPLE_CNT_W-1:0] table_select_l1_miss_s1,
    input logic [SAMPLE_CNT_W-1:0] table_select_l1_pf_hit_s1,
    input logic [SAMPLE_CNT_W-1:0] table_select_l2_miss_s1,
    input logic [SAMPLE_CNT_W-1:0] table_select_l2_pf_hit_s1,
    input cpf_cand_t [CAND_ENTRIES-1:0] cand_select_entry_s1,
    output logic select_cand_commit_s1,
    output cpf_cand_t [CAND_ENTRIES-1:0] select_cand_entry_s1,
    output logic [CAND_ENTRIES-1:0] select_cand_keep_s1
);

  localparam int unsigned CATEGORIES = 4;
  localparam int unsigned CATEGORY_W = $clog2(CATEGORIES);
  localparam int unsigned LIST_DEPTH = CAND_ENTRIES;
  localparam int unsigned LIST_IDX_W = $clog2(LIST_DEPTH);
  localparam int unsigned MERGE_W = CATEGORY_W + LIST_IDX_W;
  localparam int unsigned POSITION_W = (MERGE_W > SAMPLE_IDX_W) ? MERGE_W : SAMPLE_IDX_W;
  localparam int unsigned BUILD_COUNT_W = CAND_IDX_W + 1;
  localparam int unsigned COVER_W = SAMPLE_CNT_W + 1 + THETA_COV_W;

  // merge order within a rank: category index
  localparam int unsigned CAT_L1_TARGET = 0;
  localparam int unsigned CAT_L1_FRIENDLY = 1;
  localparam int unsigned CAT_L2_TARGET = 2;
  localparam int unsigned CAT_L2_FRIENDLY = 3;

  typedef enum logic [2:0] {
    SELECT_IDLE   = 3'd0,
    SELECT_SCAN   = 3'd1,
    SELECT_DRAIN  = 3'd2,
    SELECT_MERGE  = 3'd3,
    SELECT_COMMIT = 3'd4
  } select_state_e;

  typedef struct packed {
    logic [CPC_W-1:0] cpc;
    logic [SAMPLE_CNT_W-1:0] key;
  } list_item_t;

  typedef struct packed {
    logic [CPC_W-1:0] cpc;
    logic target;
    logic friendly;
    cpf_level_e level;
    logic keep;
    logic [CAND_IDX_W-1:0] keep_slot;
  } build_item_t;

  select_state_e state_q;
  select_state_e state_d;
  logic [POSITION_W-1:0] position_q;
  logic [POSITION_W-1:0] position_d;
  logic scan_last;
  logic merge_last;

  logic snap_valid_q;
  logic snap_entry_valid_q;
  logic [CPC_W-1:0] snap_cpc_q;
  logic [SAMPLE_CNT_W-1:0] snap_l1_miss_q;
  logic [SAMPLE_CNT_W-1:0] snap_l1_pf_hit_q;
  logic [SAMPLE_CNT_W-1:0] snap_l2_miss_q;
  logic [SAMPLE_CNT_W-1:0] snap_l2_pf_hit_q;

  logic [CATEGORIES-1:0] snap_qualify;
  logic [CATEGORIES-1:0][SAMPLE_CNT_W-1:0] snap_key;

  logic [CATEGORIES-1:0][LIST_DEPTH-1:0] list_valid_q;
  logic [CATEGORIES-1:0][LIST_DEPTH-1:0] list_valid_d;
  list_item_t [CATEGORIES-1:0][LIST_DEPTH-1:0] list_q;
  list_item_t [CATEGORIES-1:0][LIST_DEPTH-1:0] list_d;
  logic [CATEGORIES-1:0] list_write;

  logic [CATEGORY_W-1:0] merge_category;
  logic [LIST_IDX_W-1:0] merge_rank;
  list_item_t merge_item;
  logic merge_item_valid;
  logic merge_is_target;
  logic merge_active;
  logic [CAND_ENTRIES-1:0] merge_dup;
  logic [CAND_ENTRIES-1:0] merge_old_match;
  logic [CAND_IDX_W-1:0] merge_old_slot;
  logic merge_append;

  logic [CAND_ENTRIES-1:0] build_valid_q;
  build_item_t [CAND_ENTRIES-1:0] build_q;
  logic [BUILD_COUNT_W-1:0] build_count_q;

  logic [CAND_ENTRIES-1:0] commit_keep_claim;
  logic [CAND_ENTRIES-1:0][BUILD_COUNT_W-1:0] commit_new_rank;
  logic [CAND_ENTRIES-1:0][BUILD_COUNT_W-1:0] commit_free_rank;

  logic unused_cfg_s1;
  logic unused_key_s1;

  function automatic logic coverage_met(input logic [SAMPLE_CNT_W-1:0] hits,
                                        input logic [SAMPLE_CNT_W-1:0] misses,
                                        input logic [THETA_COV_W-1:0] theta);
    logic [COVER_W-1:0] scaled_hits;
    logic [COVER_W-1:0] threshold;
    scaled_hits = COVER_W'({hits, {THETA_COV_W{1'b0}}});
    threshold   = COVER_W'(theta) * (COVER_W'(hits) + COVER_W'(misses));
    return scaled_hits >= threshold;
  endfunction

  // sequencing
  assign scan_last  = position_q == POSITION_W'(SAMPLE_ENTRIES - 1);
  assign merge_last = position_q == POSITION_W'(CATEGORIES * LIST_DEPTH - 1);

  always_comb begin
    state_d = state_q;
    position_d = position_q;
    case (state_q)
      SELECT_IDLE: begin
        if (table_select_start_s1) begin
          state_d = SELECT_SCAN;
          position_d = '0;
        end
      end
      SELECT_SCAN: begin
        position_d = position_q + POSITION_W'(1);
        if (scan_last) begin
          state_d = SELECT_DRAIN;
        end
      end
      SELECT_DRAIN: begin
        state_d = SELECT_MERGE;
        position_d = '0;
      end
      SELECT_MERGE: begin
        position_d = position_q + POSITION_W'(1);
        if (merge_last) begin
          state_d = SELECT_COMMIT;
        end
      end
      SELECT_COMMIT: begin
        state_d = SELECT_IDLE;
      end
      default: begin
        state_d = SELECT_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SELECT_IDLE;
      position_q <= '0;
    end else begin
      state_q <= state_d;
      position_q <= position_d;
    end
  end

  assign select_table_busy_s1 = state_q != SELECT_IDLE;
  assign select_table_scan_valid_s1 = state_q == SELECT_SCAN;
  assign select_table_scan_index_s1 = SAMPLE_IDX_W'(position_q);

  // scan snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid_q <= 1'b0;
    end else begin
      snap_valid_q <= select_table_scan_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (select_table_scan_valid_s1) begin
      snap_entry_valid_q <= table_select_valid_s1;
      snap_cpc_q <= table_select_cpc_s1;
      snap_l1_miss_q <= table_select_l1_miss_s1;
      snap_l1_pf_hit_q <= table_select_l1_pf_hit_s1;
      snap_l2_miss_q <= table_select_l2_miss_s1;
      snap_l2_pf_hit_q <= table_select_l2_pf_hit_s1;
    end
  end

  // qualification
  always_comb begin
    snap_key[CAT_L1_TARGET] = snap_l1_miss_q;
    snap_key[CAT_L1_FRIENDLY] = snap_l1_pf_hit_q;
    snap_key[CAT_L2_TARGET] = snap_l2_miss_q;
    snap_key[CAT_L2_FRIENDLY] = snap_l2_pf_hit_q;
    snap_qualify[CAT_L1_TARGET] = snap_l1_miss_q != '0 &&
        snap_l1_miss_q >= regs_all_cfg.theta_miss_l1;
    snap_qualify[CAT_L2_TARGET] = snap_l2_miss_q != '0 &&
        snap_l2_miss_q >= regs_all_cfg.theta_miss_l2;
    snap_qualify[CAT_L1_FRIENDLY] = snap_l1_pf_hit_q != '0 &&
        coverage_met(snap_l1_pf_hit_q, snap_l1_miss_q, regs_all_cfg.theta_cov);
    snap_qualify[CAT_L2_FRIENDLY] = snap_l2_pf_hit_q != '0 &&
        coverage_met(snap_l2_pf_hit_q, snap_l2_miss_q, regs_all_cfg.theta_cov);
    snap_qualify = snap_qualify & {CATEGORIES{snap_valid_q & snap_entry_valid_q}};
  end

  // sorted insertion, in descending key order with valid items first
  // the items that the new one beats form a suffix, and an equal key keeps the lower index
  always_comb begin
    for (int category = 0; category < CATEGORIES; category++) begin
      logic [LIST_DEPTH-1:0] beaten;
      logic [LIST_DEPTH-1:0] beaten_above;
      list_item_t fresh;
      list_item_t [LIST_DEPTH-1:0] shifted;
      fresh.cpc = snap_cpc_q;
      fresh.key = snap_key[category];
      for (int rank = 0; rank < LIST_DEPTH; rank++) begin
        beaten[rank] = ~list_valid_q[category][rank] |
            (snap_key[category] > list_q[category][rank].key);
      end
      beaten_above = {beaten[LIST_DEPTH-2:0], 1'b0};
      shifted = {list_q[category][LIST_DEPTH-2:0], fresh};
      for (int rank = 0; rank < LIST_DEPTH; rank++) begin
        if (!beaten[rank]) begin
          list_d[category][rank] = list_q[category][rank];
        end else if (beaten_above[rank]) begin
          list_d[category][rank] = shifted[rank];
        end else begin
          list_d[category][rank] = fresh;
        end
      end
      list_valid_d[category] = list_valid_q[category] |
          {list_valid_q[category][LIST_DEPTH-2:0], 1'b1};
      list_write[category] = snap_qualify[category] & beaten[LIST_DEPTH-1];
    end
  end

  for (genvar category = 0; category < CATEGORIES; category++) begin : g_list
    for (genvar rank = 0; rank < LIST_DEPTH; rank++) begin : g_rank
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          list_valid_q[category][rank] <= 1'b0;
        end else if (table_select_start_s1 && state_q == SELECT_IDLE) begin
          list_valid_q[category][rank] <= 1'b0;
        end else if (list_write[category]) begin
          list_valid_q[category][rank] <= list_valid_d[category][rank];
        end
      end

      always_ff @(posedge clk) begin
        if (list_write[category]) begin
          list_q[category][rank] <= list_d[category][rank];
        end
      end
    end
  end

  // merge, one list position a cycle
  always_comb begin
    merge_category = position_q[CATEGORY_W-1:0];
    merge_rank = position_q[CATEGORY_W+:LIST_IDX_W];
    merge_item = list_q[merge_category][merge_rank];
    merge_item_valid = list_valid_q[merge_category][merge_rank];
    merge_is_target = merge_category == CATEGORY_W'(CAT_L1_TARGET) ||
        merge_category == CATEGORY_W'(CAT_L2_TARGET);
    merge_active = state_q == SELECT_MERGE && merge_item_valid;
    for (int b = 0; b < CAND_ENTRIES; b++) begin
      merge_dup[b] = build_valid_q[b] & (build_q[b].cpc == merge_item.cpc);
    end
    merge_old_slot = '0;
    for (int s = 0; s < CAND_ENTRIES; s++) begin
      merge_old_match[s] = cand_select_entry_s1[s].valid &
          (cand_select_entry_s1[s].cpc == merge_item.cpc);
      if (merge_old_match[s]) begin
        merge_old_slot = CAND_IDX_W'(s);
      end
    end
    merge_append = merge_active & ~|merge_dup & (build_count_q < BUILD_COUNT_W'(CAND_ENTRIES));
  end

  for (genvar b = 0; b < CAND_ENTRIES; b++) begin : g_build
    logic build_append;
    assign build_append = merge_append & (build_count_q == BUILD_COUNT_W'(b));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        build_valid_q[b] <= 1'b0;
      end else if (table_select_start_s1 && state_q == SELECT_IDLE) begin
        build_valid_q[b] <= 1'b0;
      end else if (build_append) begin
        build_valid_q[b] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (build_append) begin
        build_q[b].cpc <= merge_item.cpc;
        build_q[b].target <= merge_is_target;
        build_q[b].friendly <= ~merge_is_target;
        build_q[b].level <= (merge_category >= CATEGORY_W'(CAT_L2_TARGET)) ? LEVEL_L2 : LEVEL_L1;
        build_q[b].keep <= |merge_old_match;
        build_q[b].keep_slot <= merge_old_slot;
      end else if (merge_active && merge_dup[b]) begin
        build_q[b].target   <= build_q[b].target | merge_is_target;
        build_q[b].friendly <= build_q[b].friendly | ~merge_is_target;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_count_q <= '0;
    end else if (table_select_start_s1 && state_q == SELECT_IDLE) begin
      build_count_q <= '0;
    end else if (merge_append) begin
      build_count_q <= build_count_q + BUILD_COUNT_W'(1);
    end
  end

  // slot placement
  // a surviving candidate keeps its slot, because the ingest may still forward a tag learned
  // for it
  always_comb begin
    commit_keep_claim = '0;
    for (int b = 0; b < CAND_ENTRIES; b++) begin
      if (build_valid_q[b] && build_q[b].keep) begin
        commit_keep_claim[build_q[b].keep_slot] = 1'b1;
      end
    end
    for (int b = 0; b < CAND_ENTRIES; b++) begin
      commit_new_rank[b] = '0;
      for (int prior = 0; prior < b; prior++) begin
        if (build_valid_q[prior] && !build_q[prior].keep) begin
          commit_new_rank[b] = commit_new_rank[b] + BUILD_COUNT_W'(1);
        end
      end
    end
    for (int s = 0; s < CAND_ENTRIES; s++) begin
      commit_free_rank[s] = '0;
      for (int prior = 0; prior < s; prior++) begin
        if (!commit_keep_claim[prior]) begin
          commit_free_rank[s] = commit_free_rank[s] + BUILD_COUNT_W'(1);
        end
      end
    end

    for (int s = 0; s < CAND_ENTRIES; s++) begin
      select_cand_entry_s1[s] = '0;
      select_cand_entry_s1[s].use_count = regs_all_cfg.use_count;
      for (int b = 0; b < CAND_ENTRIES; b++) begin
        if (build_valid_q[b] &&
            (build_q[b].keep ? build_q[b].keep_slot == CAND_IDX_W'(s) :
             !commit_keep_claim[s] && commit_new_rank[b] == commit_free_rank[s])) begin
          select_cand_entry_s1[s].valid = 1'b1;
          select_cand_entry_s1[s].cpc = build_q[b].cpc;
          select_cand_entry_s1[s].target = build_q[b].target;
          select_cand_entry_s1[s].friendly = build_q[b].friendly;
          select_cand_entry_s1[s].level = build_q[b].level;
        end
      end
    end
  end

  assign unused_cfg_s1 = ^regs_all_cfg;
  assign unused_key_s1 = ^merge_item.key;

  assign select_cand_keep_s1 = commit_keep_claim;
  assign select_cand_commit_s1 = state_q == SELECT_COMMIT;

endmodule
