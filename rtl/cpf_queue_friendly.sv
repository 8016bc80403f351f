module cpf_queue_friendly
  import cpf_pkg::*;
#(
    parameter int unsigned ENTRIES = QUEUE_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic queue_friendly_insert_s9,
    input logic [$clog2(ENTRIES)-1:0] queue_friendly_index_s9,
    // only the engine, level and trigger key of the candidate are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cpf_candidate_t queue_friendly_candidate_s9,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ENTRIES-1:0] queue_friendly_killed_s10,
    output logic friendly_table_valid_s10,
    output cpf_friendly_key_t friendly_table_key_s10,
    input cpf_ct_friendly_result_t table_friendly_result_s10,
    output logic friendly_extractor_valid_s10,
    output cpf_friendly_key_t friendly_extractor_key_s10,
    input logic [WORDS_PER_LINE-1:0] extractor_friendly_word_mask_s10,
    output logic [ENTRIES-1:0] friendly_queue_capture_s10,
    output cpf_track_trigger_t friendly_queue_trigger_s10
);

  localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES);

  logic request_load;
  logic request_valid_q;
  logic [ENTRY_IDX_W-1:0] request_index_q;
  cpf_friendly_key_t request_key_q;
  logic capture;
  cpf_friendly_t capture_value;

  // lookup register, loaded for every new baseline entry with an L1 target
  assign request_load = queue_friendly_insert_s9 &&
      (queue_friendly_candidate_s9.engine != ENGINE_CORR) &&
      (queue_friendly_candidate_s9.level == LEVEL_L1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= request_load;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      request_index_q <= queue_friendly_index_s9;
      request_key_q.cpc <= queue_friendly_candidate_s9.trigger_cpc;
      request_key_q.ctx <= queue_friendly_candidate_s9.ctx;
      request_key_q.priv <= queue_friendly_candidate_s9.priv;
    end
  end

  assign friendly_table_valid_s10 = request_valid_q;
  assign friendly_table_key_s10 = request_key_q;
  assign friendly_extractor_valid_s10 = request_valid_q;
  assign friendly_extractor_key_s10 = request_key_q;

  // capture
  // The answer for a baseline L1 candidate comes back in the cycle after its insertion and is
  // written at the end of that cycle, before the entry can be presented, so no issue misses it.
  assign capture = request_valid_q && table_friendly_result_s10.hit &&
      (extractor_friendly_word_mask_s10 != '0) && !queue_friendly_killed_s10[request_index_q];

  always_comb begin
    friendly_queue_capture_s10 = '0;
    friendly_queue_capture_s10[request_index_q] = capture;
    capture_value.index = table_friendly_result_s10.index;
    capture_value.cpc = request_key_q.cpc;
    capture_value.pctag = table_friendly_result_s10.pctag;
    capture_value.width = table_friendly_result_s10.width;
    capture_value.sign = table_friendly_result_s10.sign;
    capture_value.word_mask = extractor_friendly_word_mask_s10;
    friendly_queue_trigger_s10 = cpf_track_friendly(capture_value);
  end

endmodule
