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
  localparam int unsigned PRODUCT_W = HIST_CNT_W + OFFSET_DIV_W;
  localparam int unsigned RANK_W = TOTAL_W + 1;
  localparam int unsigned LEARN_LANES = 2;
  localparam int unsigned LEARN_PICK_W = $clog2(LEARN_LANES + 1);
  localparam logic [HIST_CNT_W-1:0] COUNT_MAX = '1;

  typedef struct packed {
    logic [CPC_W-1:0] cpc;
    logic [CTX_W-1:0] ctx;
    logic [WORDS_PER_LINE-1:0][HIST_CNT_W-1:0] count;
  } entry_t;

  // one committed load picked for learning
  typedef struct packed {
    logic valid;
    logic [CPC_W-1:0] cpc;
    logic [CTX_W-1:0] ctx;
    logic [WORD_IDX_W-1:0] word;
  } sample_t;

  logic [HIST_ENTRIES-1:0] valid_q;
  logic [HIST_ENTRIES-1:0] valid_d;
  entry_t [HIST_ENTRIES-1:0] entry_q;
  entry_t [HIST_ENTRIES-1:0] entry_d;

  // only the offset divisor and the invalidate fields are read here
  logic unused_inputs;
  assign unused_inputs = ^{regs_all_cfg, ingest_all_control_s2};
  logic [HIST_ENTRIES-1:0][WORDS_PER_LINE-1:0] mask_q;

  sample_t [LEARN_LANES-1:0] sample_d;
  sample_t [LEARN_LANES-1:0] sample_q;
  logic [LEARN_LANES-1:0][HIST_ENTRIES-1:0] sample_match_s3;
  logic [LEARN_LANES-1:0] sample_miss_s3;
  logic [LEARN_LANES-1:0] sample_pending_s3;
  logic [WORDS_PER_LINE-1:0][INC_W-1:0] pending_increment_s3;
  logic pending_valid_q;
  entry_t pending_q;
  logic pending_commit_s3;
  entry_t pending_entry_s3;
  logic [HIST_ENTRIES-1:0][WORDS_PER_LINE-1:0][INC_W-1:0] increment_s3;
  logic [HIST_ENTRIES-1:0][TOTAL_W-1:0] total_s3;
  logic allocate_s3;
  logic allocate_sample_s3;
  logic [ENTRY_IDX_W-1:0] victim_s3;
  logic [ENTRY_IDX_W-1:0] victim_q;
  logic [WORDS_PER_LINE-1:0][INC_W-1:0] allocate_count_s3;

  // learning samples, from the two lowest lanes loading from a friendly producer candidate
  // the producer flag is not required, because it drops once the use count reaches zero and the
  // histogram has to keep learning after that
  always_comb begin
    logic [LEARN_PICK_W-1:0] picked;
    sample_d = '0;
    picked   = '0;
    for (int lane = 0; lane < COMMIT_WIDTH; lane++) begin
      if (ingest_all_lane_s2[lane].valid && (ingest_all_lane_s2[lane].kind == REC_INSN) &&
          (ingest_all_lane_s2[lane].op == OP_LOAD) && ingest_all_lane_s2[lane].cand_hit &&
          ingest_all_lane_s2[lane].friendly && (picked < LEARN_PICK_W'(LEARN_LANES)) &&
          !(ingest_all_control_s2.invalidate &&
            (ingest_all_lane_s2[lane].ctx == ingest_all_control_s2.invalidate_ctx))) begin
        sample_d[picked[0]].valid = 1'b1;
        sample_d[picked[0]].cpc = ingest_all_lane_s2[lane].cpc;
        sample_d[picked[0]].ctx = ingest_all_lane_s2[lane].ctx;
        sample_d[picked[0]].word =
            ingest_all_lane_s2[lane].addr_offset[LINE_OFF_W-1:LINE_OFF_W-WORD_IDX_W];
        picked = picked + LEARN_PICK_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= '0;
    end else begin
      sample_q <= sample_d;
    end
  end

  // match against the table and the pending entry
  always_comb begin
    for (int lane = 0; lane < LEARN_LANES; lane++) begin
      for (int index = 0; index < HIST_ENTRIES; index++) begin
        sample_match_s3[lane][index] = sample_q[lane].valid && valid_q[index] &&
            (entry_q[index].cpc == sample_q[lane].cpc) &&
            (entry_q[index].ctx == sample_q[lane].ctx);
      end
      sample_pending_s3[lane] = sample_q[lane].valid && pending_valid_q &&
          (pending_q.cpc == sample_q[lane].cpc) && (pending_q.ctx == sample_q[lane].ctx);
      sample_miss_s3[lane] = sample_q[lane].valid && !(|sample_match_s3[lane]) &&
          !sample_pending_s3[lane];
    end
  end

  always_comb begin
    increment_s3 = '0;
    for (int index = 0; index < HIST_ENTRIES; index++) begin
      for (int lane = 0; lane < LEARN_LANES; lane++) begin
        increment_s3[index][sample_q[lane].word] += INC_W'(sample_match_s3[lane][index]);
      end
    end
  end

  // word totals, shared by the threshold and the victim choice
  always_comb begin
    for (int index = 0; index < HIST_ENTRIES; index++) begin
      total_s3[index] = '0;
      for (int word = 0; word < WORDS_PER_LINE; word++) begin
        total_s3[index] += TOTAL_W'(entry_q[index].count[word]);
      end
    end
  end

  // allocation over two cycles, through the pending entry
  // samples of the second cycle with the pending key count into it, so no key is allocated twice
  always_comb begin
    allocate_sample_s3 = !sample_miss_s3[0];
    allocate_s3 = |sample_miss_s3;
    if (ingest_all_control_s2.invalidate &&
        (sample_q[allocate_sample_s3].ctx == ingest_all_control_s2.invalidate_ctx)) begin
      allocate_s3 = 1'b0;
    end
    allocate_count_s3 = '0;
    for (int lane = 0; lane < LEARN_LANES; lane++) begin
      if (sample_miss_s3[lane] && (sample_q[lane].cpc == sample_q[allocate_sample_s3].cpc) &&
          (sample_q[lane].ctx == sample_q[allocate_sample_s3].ctx)) begin
        allocate_count_s3[sample_q[lane].word] += INC_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else begin
      pending_valid_q <= allocate_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (allocate_s3) begin
      victim_q <= victim_s3;
      pending_q.cpc <= sample_q[allocate_sample_s3].cpc;
      pending_q.ctx <= sample_q[allocate_sample_s3].ctx;
      pending_q.count <= allocate_count_s3;
    end
  end

  // pending entry write
  always_comb begin
    logic overflow;
    pending_increment_s3 = '0;
    for (int lane = 0; lane < LEARN_LANES; lane++) begin
      pending_increment_s3[sample_q[lane].word] += INC_W'(sample_pending_s3[lane]);
    end
    overflow = 1'b0;
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      if ({1'b0, pending_q.count[word]} + (HIST_CNT_W + 1)'(pending_increment_s3[word]) >
          {1'b0, COUNT_MAX}) begin
        overflow = 1'b1;
      end
    end
    pending_entry_s3 = pending_q;
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      pending_entry_s3.count[word] = (overflow ? (pending_q.count[word] >> 1) :
          pending_q.count[word]) + pending_increment_s3[word];
    end
    pending_commit_s3 = pending_valid_q && !(ingest_all_control_s2.invalidate &&
        (pending_q.ctx == ingest_all_control_s2.invalidate_ctx));
  end

  // victim: an invalid entry, else the lowest total, the lower index on a tie
  // the search runs from the flops and skips the entry that the previous pending key is written
  // into in that cycle
  always_comb begin
    logic [HIST_ENTRIES-1:0][RANK_W-1:0] rank;
    logic [HIST_ENTRIES-1:0][ENTRY_IDX_W-1:0] rank_index;
    for (int index = 0; index < HIST_ENTRIES; index++) begin
      rank[index] = valid_q[index] ? {1'b1, total_s3[index]} : '0;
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
    victim_s3 = rank_index[0];
  end

  // counts halve together before one would overflow
  always_comb begin
    for (int index = 0; index < HIST_ENTRIES; index++) begin
      logic overflow;
      overflow = 1'b0;
      for (int word = 0; word < WORDS_PER_LINE; word++) begin
        if ({1'b0, entry_q[index].count[word]} + (HIST_CNT_W + 1)'(increment_s3[index][word]) >
            {1'b0, COUNT_MAX}) begin
          overflow = 1'b1;
        end
      end
      entry_d[index] = entry_q[index];
      valid_d[index] = valid_q[index];
      for (int word = 0; word < WORDS_PER_LINE; word++) begin
        entry_d[index].count[word] = (overflow ? (entry_q[index].count[word] >> 1) :
            entry_q[index].count[word]) + increment_s3[index][word];
      end
      if (pending_commit_s3 && (victim_q == ENTRY_IDX_W'(index))) begin
        valid_d[index] = 1'b1;
        entry_d[index] = pending_entry_s3;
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

  // the mask of a reallocated entry is cleared for the one cycle in which it still follows the
  // old counts, so a lookup never pairs the new key with the old words
  logic [HIST_ENTRIES-1:0] allocate_onehot_s3;

  always_comb begin
    for (int index = 0; index < HIST_ENTRIES; index++) begin
      allocate_onehot_s3[index] = pending_commit_s3 && (victim_q == ENTRY_IDX_W'(index));
    end
  end

  // a word qualifies when count * offset_div > total, so the default 10 means above 0.1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else begin
      for (int index = 0; index < HIST_ENTRIES; index++) begin
        for (int word = 0; word < WORDS_PER_LINE; word++) begin
          mask_q[index][word] <= valid_q[index] && !allocate_onehot_s3[index] &&
              ((PRODUCT_W'(entry_q[index].count[word]) *
              PRODUCT_W'(regs_all_cfg.offset_div)) > PRODUCT_W'(total_s3[index]));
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
