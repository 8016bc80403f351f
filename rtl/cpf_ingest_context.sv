module cpf_ingest_context
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,
    input logic [COMMIT_WIDTH-1:0] ingest_context_valid_s1,
    input cpf_rec_kind_e [COMMIT_WIDTH-1:0] ingest_context_kind_s1,
    input logic [COMMIT_WIDTH-1:0][PRIV_W-1:0] ingest_context_priv_s1,
    input logic [COMMIT_WIDTH-1:0][ASID_W-1:0] ingest_context_asid_s1,
    output logic [COMMIT_WIDTH-1:0][CTX_W-1:0] context_ingest_ctx_s1,
    output cpf_control_t context_arbiter_control_s1,
    output cpf_control_t context_queue_control_s1,
    output cpf_control_t ingest_all_control_s2
);

  // asid map with a pairwise age matrix, older[i][j] set when i was used before j
  logic [ASID_MAP_ENTRIES-1:0] map_valid_q;
  logic [ASID_MAP_ENTRIES-1:0][ASID_W-1:0] map_asid_q;
  logic [ASID_MAP_ENTRIES-1:0][ASID_MAP_ENTRIES-1:0] map_older_q;

  logic [CTX_W-1:0] current_ctx;
  logic [ASID_W-1:0] current_asid;
  logic [PRIV_W-1:0] current_priv;

  // context-switch lookup
  logic [COMMIT_WIDTH-1:0] switch_s1;
  logic [COMMIT_WIDTH-1:0][ASID_MAP_ENTRIES-1:0] switch_hit_s1;
  logic [COMMIT_WIDTH-1:0] switch_miss_s1;
  logic [COMMIT_WIDTH-1:0][CTX_W-1:0] switch_tag_s1;
  logic [ASID_MAP_ENTRIES-1:0] hit_entries_s1;
  logic any_switch_s1;
  logic any_miss_s1;
  logic [ASID_W-1:0] miss_asid_s1;

  // victim choice
  logic [ASID_MAP_ENTRIES-1:0] current_onehot;
  logic [ASID_MAP_ENTRIES-1:0] victim_pool_s1;
  logic [ASID_MAP_ENTRIES-1:0] victim_fallback_pool_s1;
  logic [ASID_MAP_ENTRIES-1:0] victim_lru_s1;
  logic [ASID_MAP_ENTRIES-1:0] victim_fallback_lru_s1;
  logic any_invalid_s1;
  logic [CTX_W-1:0] first_invalid_s1;
  logic [CTX_W-1:0] lru_index_s1;
  logic [CTX_W-1:0] fallback_index_s1;
  logic [CTX_W-1:0] victim_s1;

  // results after the last lane
  logic [CTX_W-1:0] final_ctx_s1;
  logic [ASID_W-1:0] final_asid_s1;
  logic [PRIV_W-1:0] final_priv_s1;
  logic [COMMIT_WIDTH-1:0] priv_step_s1;
  logic flush_s1;
  logic trap_s1;

  logic [ASID_MAP_ENTRIES-1:0][ASID_MAP_ENTRIES-1:0] older_next;

  assign current_ctx  = ingest_all_control_s2.ctx;
  assign current_asid = ingest_all_control_s2.asid;
  assign current_priv = ingest_all_control_s2.priv;

  // lookup against the map as it stood at the start of the cycle
  always_comb begin
    hit_entries_s1 = '0;
    any_miss_s1 = 1'b0;
    miss_asid_s1 = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      switch_s1[k] = ingest_context_valid_s1[k] &&
          (ingest_context_kind_s1[k] == REC_CONTEXT_SWITCH);
      for (int e = 0; e < ASID_MAP_ENTRIES; e++) begin
        switch_hit_s1[k][e] = switch_s1[k] && map_valid_q[e] &&
            (map_asid_q[e] == ingest_context_asid_s1[k]);
      end
      switch_miss_s1[k] = switch_s1[k] && (switch_hit_s1[k] == '0);
      hit_entries_s1 = hit_entries_s1 | switch_hit_s1[k];
      if (switch_miss_s1[k]) begin
        any_miss_s1  = 1'b1;
        miss_asid_s1 = ingest_context_asid_s1[k];
      end
    end
    any_switch_s1 = |switch_s1;
  end

  // invalid entry first, then the least recently used one not named this cycle
  always_comb begin
    current_onehot = '0;
    current_onehot[current_ctx] = 1'b1;
    victim_pool_s1 = map_valid_q & ~current_onehot & ~hit_entries_s1;
    victim_fallback_pool_s1 = map_valid_q & ~current_onehot;
    for (int e = 0; e < ASID_MAP_ENTRIES; e++) begin
      victim_lru_s1[e] = victim_pool_s1[e];
      victim_fallback_lru_s1[e] = victim_fallback_pool_s1[e];
      for (int j = 0; j < ASID_MAP_ENTRIES; j++) begin
        if (j != e) begin
          victim_lru_s1[e] = victim_lru_s1[e] & (map_older_q[e][j] | ~victim_pool_s1[j]);
          victim_fallback_lru_s1[e] = victim_fallback_lru_s1[e] &
              (map_older_q[e][j] | ~victim_fallback_pool_s1[j]);
        end
      end
    end

    any_invalid_s1 = ~&map_valid_q;
    first_invalid_s1 = CTX_W'(cpf_lowest_index(PICK_W'(~map_valid_q)));

    lru_index_s1 = '0;
    fallback_index_s1 = '0;
    for (int e = 0; e < ASID_MAP_ENTRIES; e++) begin
      if (victim_lru_s1[e]) begin
        lru_index_s1 = CTX_W'(e);
      end
      if (victim_fallback_lru_s1[e]) begin
        fallback_index_s1 = CTX_W'(e);
      end
    end

    if (any_invalid_s1) begin
      victim_s1 = first_invalid_s1;
    end else if (victim_pool_s1 != '0) begin
      victim_s1 = lru_index_s1;
    end else begin
      victim_s1 = fallback_index_s1;
    end
  end

  // context tag of every lane, in lane order
  always_comb begin
    final_ctx_s1  = current_ctx;
    final_asid_s1 = current_asid;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      switch_tag_s1[k] = victim_s1;
      for (int e = 0; e < ASID_MAP_ENTRIES; e++) begin
        if (switch_hit_s1[k][e]) begin
          switch_tag_s1[k] = CTX_W'(e);
        end
      end
      if (switch_s1[k]) begin
        final_ctx_s1  = switch_tag_s1[k];
        final_asid_s1 = ingest_context_asid_s1[k];
      end
      context_ingest_ctx_s1[k] = final_ctx_s1;
    end
  end

  // privilege steps against the previous record, also across cycles
  always_comb begin
    final_priv_s1 = current_priv;
    flush_s1 = 1'b0;
    trap_s1 = 1'b0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      priv_step_s1[k] = ingest_context_valid_s1[k] && (ingest_context_priv_s1[k] != final_priv_s1);
      if (ingest_context_valid_s1[k]) begin
        final_priv_s1 = ingest_context_priv_s1[k];
        flush_s1 = flush_s1 | (ingest_context_kind_s1[k] == REC_FLUSH);
        trap_s1 = trap_s1 | (ingest_context_kind_s1[k] == REC_TRAP);
      end
    end
  end

  // the new entry is touched before the final context, so the final one ends youngest
  always_comb begin
    older_next = map_older_q;
    if (any_miss_s1) begin
      for (int j = 0; j < ASID_MAP_ENTRIES; j++) begin
        if (j != int'(victim_s1)) begin
          older_next[victim_s1][j] = 1'b0;
          older_next[j][victim_s1] = 1'b1;
        end
      end
    end
    for (int j = 0; j < ASID_MAP_ENTRIES; j++) begin
      if (j != int'(final_ctx_s1)) begin
        older_next[final_ctx_s1][j] = 1'b0;
        older_next[j][final_ctx_s1] = 1'b1;
      end
    end
  end

  // map state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_q <= ASID_MAP_ENTRIES'(1);
      map_asid_q  <= '0;
      for (int i = 0; i < ASID_MAP_ENTRIES; i++) begin
        for (int j = 0; j < ASID_MAP_ENTRIES; j++) begin
          map_older_q[i][j] <= (i > j);
        end
      end
    end else begin
      if (any_miss_s1) begin
        map_valid_q[victim_s1] <= 1'b1;
        map_asid_q[victim_s1]  <= miss_asid_s1;
      end
      if (any_switch_s1) begin
        map_older_q <= older_next;
      end
    end
  end

  // control word of the next cycle
  cpf_control_t control_s1;

  always_comb begin
    control_s1 = ingest_all_control_s2;
    control_s1.flush = flush_s1;
    control_s1.trap = trap_s1;
    control_s1.context_switch = any_switch_s1;
    control_s1.priv_change = |priv_step_s1;
    control_s1.invalidate = any_miss_s1;
    if (any_miss_s1) begin
      control_s1.invalidate_ctx = victim_s1;
    end
    control_s1.ctx  = final_ctx_s1;
    control_s1.asid = final_asid_s1;
    control_s1.priv = final_priv_s1;
  end

  // the arbiter and the prefetch queue register their own copies of the word, because the
  // broadcast flops fan out to every unit and their load is too slow for the stale compare and
  // the context kill
  assign context_arbiter_control_s1 = control_s1;
  assign context_queue_control_s1   = control_s1;

  // control broadcast
  // The request cancel is decoded from the broadcast, so it takes the reset of the output flops.
  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      ingest_all_control_s2 <= CONTROL_RESET;
    end else begin
      ingest_all_control_s2 <= control_s1;
    end
  end

endmodule
