module cpf_queue_filter
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [FILTER_HASH_W-1:0] queue_filter_check_hash_s10,
    output logic filter_queue_check_hit_s10,
    input logic queue_filter_insert_valid_s12,
    input logic [FILTER_HASH_W-1:0] queue_filter_insert_hash_s12
);

  localparam int unsigned FILTER_IDX_W = $clog2(FILTER_ENTRIES);

  logic wrapped_q;
  logic [FILTER_ENTRIES-1:0] valid;
  logic [FILTER_ENTRIES-1:0][FILTER_HASH_W-1:0] hash_q;
  logic [FILTER_IDX_W-1:0] pointer_q;

  // The filter is written in order from entry 0 and never cleared, so an entry is valid once
  // the pointer has passed it.
  always_comb begin
    for (int i = 0; i < FILTER_ENTRIES; i++) begin
      valid[i] = wrapped_q || (FILTER_IDX_W'(i) < pointer_q);
    end
  end

  // lookup
  always_comb begin
    filter_queue_check_hit_s10 = 1'b0;
    for (int i = 0; i < FILTER_ENTRIES; i++) begin
      filter_queue_check_hit_s10 = filter_queue_check_hit_s10 |
          (valid[i] && (hash_q[i] == queue_filter_check_hash_s10));
    end
  end

  // fifo replacement
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrapped_q <= 1'b0;
      pointer_q <= '0;
    end else if (queue_filter_insert_valid_s12) begin
      wrapped_q <= wrapped_q || (&pointer_q);
      pointer_q <= pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_filter_insert_valid_s12) begin
      hash_q[pointer_q] <= queue_filter_insert_hash_s12;
    end
  end

endmodule
