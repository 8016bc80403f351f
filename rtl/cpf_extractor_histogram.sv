module cpf_extractor_histogram
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2,
    input cpf_control_t ingest_all_control_s2,
    input logic extractor_histogram_lookup_valid_s10,
    input logic [CPC_W-1:0] extractor_histogram_lookup_cpc_s10,
    input logic [CTX_W-1:0] extractor_histogram_lookup_ctx_s10,
    output logic [WORDS_PER_LINE-1:0] histogram_extractor_word_mask_s10
);

  localparam int unsigned TOTAL_W = HIST_CNT_W + WORD_IDX_W;
  localparam int unsigned INC_W = HIST_CNT_W;
  localparam int unsigned ENTRY_IDX_W = $clog2(HIST_ENTRIES);
  localparam int unsigned LANE_IDX_W = $clog2(COMMIT_WIDTH);
  localparam int unsigned PRODUCT_W = HIST_CNT_W + OFFSET_DIV_W;
  localparam int unsigned RANK_W = TOTAL_W + 1;
  localparam logic [HIST_CNT_W-1:0] COUNT_MAX = '1;

  typedef struct packed {
    logic [CPC_W-1:0] cpc;
    logic [CTX_W-1:0] ctx;
    logic [WORDS_PER_LINE-1:0][HIST_CNT_W-1:0] count;
  } entry_t;

  logic [HIST_ENTRIES-1:0] valid_q;
  logic [HIST_ENTRIES-1:0] valid_d;
  entry_t [HIST_ENTRIES-1:0] entry_q;
  entry_t [HIST_ENTRIES-1:0] entry_d;

  // only the offset divisor and the invalidate fields are read here
  logic unused_inputs;
  assign unused_inputs = ^{regs_all_cfg, ingest_all_control_s2};
  logic [HIST_ENTRIES-1:0][WORDS_PER_LINE-1:0] mask_q;

  logic [COMMIT_WIDTH-1:0] lane_sample_s2;
  logic [COMMIT_WIDTH-1:0][HIST_ENTRIES-1:0] lane_match_s2;
  logic [COMMIT_WIDTH-1:0] lane_miss_s2;
  logic [COMMIT_WIDTH-1:0] lane_pending_s2;
  logic [WORDS_PER_LINE-1:0][INC_W-1:0] pending_increment_s2;
  logic pending_valid_q;
  entry_t pending_q;
  logic pending_commit_s2;
  entry_t pending_entry_s2;
  logic [HIST_ENTRIES-1:0][WORDS_PER_LINE-1:0][INC_W-1:0] increment_s2;
  logic [HIST_ENTRIES-1:0][TOTAL_W-1:0] total_s2;
  logic allocate_s2;
  logic [LANE_IDX_W-1:0] allocate_lane_s2;
  logic [ENTRY_IDX_W-1:0] victim_s2;
  logic [ENTRY_IDX_W-1:0] victim_q;
  logic [WORDS_PER_LINE-1:0][INC_W-1:0] allocate_count_s2;

  // committed loads of friendly producer candidates
  // The lane's producer flag is not required, because it drops once the candidate's use count
  // reaches zero and the histogram has to keep learning after that.
  always_comb begin
    for (int lane = 0; lane < COMMIT_WIDTH; lane++) begin
      lane_sample_s2[lane] = ingest_all_lane_s2[lane].valid &&
          (ingest_all_lane_s2[lane].kind == REC_INSN) && (ingest_all_lane_s2[lane].op == OP_LOAD) &&
          ingest_all_lane_s2[lane].cand_hit && ingest_all_lane_s2[lane].friendly;
      for (int index = 0; index < HIST_ENTRIES; index++) begin
        lane_match_s2[lane][index] = lane_sample_s2[lane] && valid_q[index] &&
            (entry_q[index].cpc == ingest_all_lane_s2[lane].cpc) &&
            (entry_q[index].ctx == ingest_all_lane_s2[lane].ctx);
      end
      lane_pending_s2[lane] = lane_sample_s2[lane] && pending_valid_q &&
          (pending_q.cpc == ingest_all_lane_s2[lane].cpc) &&
          (pending_q.ctx == ingest_all_lane_s2[lane].ctx);
      lane_miss_s2[lane] = lane_sample_s2[lane] && !(|lane_match_s2[lane]) &&
          !lane_pending_s2[lane];
    end
  end

  always_comb begin
    increment_s2 = '0;
    for (int index = 0; index < HIST_ENTRIES; index++) begin
      for (int lane = 0; lane < COMMIT_WIDTH; lane++) begin
        increment_s2[index][ingest_all_lane_s2[lane].addr_offset[LINE_OFF_W-1:LINE_OFF_W-WORD_IDX_W]] +=
            INC_W'(lane_match_s2[lane][index]);
      end
    end
  end

  // word totals, shared by the threshold and the victim choice
  always_comb begin
    for (int index = 0; index < HIST_ENTRIES; index++) begin
      total_s2[index] = '0;
      for (int word = 0; word < WORDS_PER_LINE; word++) begin
        total_s2[index] += TOTAL_W'(entry_q[index].count[word]);
      end
    end
  end

  // New entries take two cycles. The first missing lane and the lanes that share its key are
  // gathered into the pending entry, and it is written into its victim in the next cycle.
  // Lanes of that next cycle with the pending key count into it, so no key is allocated twice.
  always_comb begin
    allocate_s2 = 1'b0;
    allocate_lane_s2 = '0;
    for (int lane = COMMIT_WIDTH - 1; lane >= 0; lane--) begin
      if (lane_miss_s2[lane]) begin
        allocate_s2 = 1'b1;
        allocate_lane_s2 = LANE_IDX_W'(lane);
      end
    end
    if (ingest_all_control_s2.invalidate &&
        (ingest_all_lane_s2[allocate_lane_s2].ctx == ingest_all_control_s2.invalidate_ctx)) begin
      allocate_s2 = 1'b0;
    end
    allocate_count_s2 = '0;
    for (int lane = 0; lane < COMMIT_WIDTH; lane++) begin
      if (lane_miss_s2[lane] &&
          (ingest_all_lane_s2[lane].cpc == ingest_all_lane_s2[allocate_lane_s2].cpc) &&
          (ingest_all_lane_s2[lane].ctx == ingest_all_lane_s2[allocate_lane_s2].ctx)) begin
        allocate_count_s2[ingest_all_lane_s2[lane].addr_offset[LINE_OFF_W-1:LINE_OFF_W-WORD_IDX_W]] +=
            INC_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else begin
      pending_valid_q <= allocate_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (allocate_s2) begin
      victim_q <= victim_s2;
      pending_q.cpc <= ingest_all_lane_s2[allocate_lane_s2].cpc;
      pending_q.ctx <= ingest_all_lane_s2[allocate_lane_s2].ctx;
      pending_q.count <= allocate_count_s2;
    end
  end

  // pending entry write
  always_comb begin
    logic overflow;
    pending_increment_s2 = '0;
    for (int lane = 0; lane < COMMIT_WIDTH; lane++) begin
      pending_increment_s2[ingest_all_lane_s2[lane].addr_offset[LINE_OFF_W-1:LINE_OFF_W-WORD_IDX_W]] +=
          INC_W'(lane_pending_s2[lane]);
    end
    overflow = 1'b0;
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      if ({1'b0, pending_q.count[word]} + (HIST_CNT_W + 1)'(pending_increment_s2[word]) >
          {1'b0, COUNT_MAX}) begin
        overflow = 1'b1;
      end
    end
    pending_entry_s2 = pending_q;
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      pending_entry_s2.count[word] = (overflow ? (pending_q.count[word] >> 1) :
          pending_q.count[word]) + pending_increment_s2[word];
    end
    pending_commit_s2 = pending_valid_q && !(ingest_all_control_s2.invalidate &&
        (pending_q.ctx == ingest_all_control_s2.invalidate_ctx));
  end

  // victim: an invalid entry, else the lowest total
  // The victim is chosen with the key, from the table as it stands then, so the search runs from
  // the flops. It skips the entry that the previous pending key is written into in that cycle.
  // A tree of pairwise minimums keeps the lower index on a tie, and an invalid entry ranks
  // below every valid one.
  always_comb begin
    logic [HIST_ENTRIES-1:0][RANK_W-1:0] rank;
    logic [HIST_ENTRIES-1:0][ENTRY_IDX_W-1:0] rank_index;
    for (int index = 0; index < HIST_ENTRIES; index++) begin
      rank[index] = valid_q[index] ? {1'b1, total_s2[index]} : '0;
      if (pending_valid_q && (victim_q == ENTRY_IDX_W'(index))) begin
        rank[index] = '1;
      end
      rank_index[index] = ENTRY_IDX_W'(index);
    end
    for (int width = HIST_ENTRIES / 2; width > 0; width = width / 2) begin
      for (int pair = 0; pair < width; pair++) begin
        if (rank[2*pair+1] < rank[2*pair]) begin
          rank[pair] = rank[2*pair+1];
          rank_index[pair] = rank_index[2*pair+1];
        end else begin
          rank[pair] = rank[2*pair];
          rank_index[pair] = rank_index[2*pair];
        end
      end
    end
    victim_s2 = rank_index[0];
  end

  // counts halve together before one would overflow
  always_comb begin
    for (int index = 0; index < HIST_ENTRIES; index++) begin
      logic overflow;
      overflow = 1'b0;
      for (int word = 0; word < WORDS_PER_LINE; word++) begin
        if ({1'b0, entry_q[index].count[word]} + (HIST_CNT_W + 1)'(increment_s2[index][word]) >
            {1'b0, COUNT_MAX}) begin
          overflow = 1'b1;
        end
      end
      entry_d[index] = entry_q[index];
      valid_d[index] = valid_q[index];
      for (int word = 0; word < WORDS_PER_LINE; word++) begin
        entry_d[index].count[word] = (overflow ? (entry_q[index].count[word] >> 1) :
            entry_q[index].count[word]) + increment_s2[index][word];
      end
      if (pending_commit_s2 && (victim_q == ENTRY_IDX_W'(index))) begin
        valid_d[index] = 1'b1;
        entry_d[index] = pending_entry_s2;
      end
      if (ingest_all_control_s2.invalidate &&
          (entry_q[index].ctx == ingest_all_control_s2.invalidate_ctx)) begin
        valid_d[index] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // key and counts are not read until the valid bit is set
  always_ff @(posedge clk) begin
    for (int index = 0; index < HIST_ENTRIES; index++) begin
      if (valid_d[index]) begin
        entry_q[index] <= entry_d[index];
      end
    end
  end

  // The mask of a reallocated entry is cleared for the one cycle in which it still follows the
  // counts of the old key, so a lookup never pairs the new key with the old words.
  logic [HIST_ENTRIES-1:0] allocate_onehot_s2;

  always_comb begin
    for (int index = 0; index < HIST_ENTRIES; index++) begin
      allocate_onehot_s2[index] = pending_commit_s2 && (victim_q == ENTRY_IDX_W'(index));
    end
  end

  // a word qualifies when count * offset_div > total, so the default 10 means above 0.1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else begin
      for (int index = 0; index < HIST_ENTRIES; index++) begin
        for (int word = 0; word < WORDS_PER_LINE; word++) begin
          mask_q[index][word] <= valid_q[index] && !allocate_onehot_s2[index] &&
              ((PRODUCT_W'(entry_q[index].count[word]) *
              PRODUCT_W'(regs_all_cfg.offset_div)) > PRODUCT_W'(total_s2[index]));
        end
      end
    end
  end

  // word mask lookup for a queued baseline candidate
  always_comb begin
    histogram_extractor_word_mask_s10 = '0;
    for (int index = 0; index < HIST_ENTRIES; index++) begin
      if (extractor_histogram_lookup_valid_s10 && valid_q[index] &&
          (entry_q[index].cpc == extractor_histogram_lookup_cpc_s10) &&
          (entry_q[index].ctx == extractor_histogram_lookup_ctx_s10)) begin
        histogram_extractor_word_mask_s10 = histogram_extractor_word_mask_s10 | mask_q[index];
      end
    end
  end

endmodule
