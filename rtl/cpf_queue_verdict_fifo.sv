module cpf_queue_verdict_fifo
  import cpf_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_ENTRIES + 4,
    parameter int unsigned LANES = 3,
    parameter int unsigned WIDTH = $bits(cpf_verdict_t)
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] queue_fifo_push_valid,
    input logic [LANES-1:0][WIDTH-1:0] queue_fifo_push_verdict,
    output logic fifo_queue_overflow,
    output logic fifo_table_verdict_valid,
    output logic [WIDTH-1:0] fifo_table_verdict
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned RANKS = LANES + 1;

  function automatic logic [PTR_W-1:0] wrap_add(input logic [PTR_W-1:0] base,
                                                input logic [PTR_W-1:0] offset);
    logic [PTR_W:0] sum;
    sum = {1'b0, base} + {1'b0, offset};
    if (sum >= (PTR_W + 1)'(DEPTH)) begin
      sum = sum - (PTR_W + 1)'(DEPTH);
    end
    return sum[PTR_W-1:0];
  endfunction

  logic [DEPTH-1:0][WIDTH-1:0] storage_q;
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic pop;
  logic [COUNT_W-1:0] count_after_pop;
  logic [COUNT_W-1:0] space;
  logic [RANKS-1:0] rank_room;
  logic [RANKS-1:0][PTR_W-1:0] rank_tail;
  logic [RANKS-1:0][COUNT_W-1:0] rank_count;
  logic [RANKS-1:0][DEPTH-1:0] rank_row;
  logic [LANES:0][RANKS-1:0] lane_rank;
  logic [LANES-1:0] push_accept;
  logic [DEPTH-1:0][LANES-1:0] row_write;
  logic [DEPTH-1:0][WIDTH-1:0] row_verdict;
  logic [PTR_W-1:0] tail_next;
  logic [COUNT_W-1:0] count_next;

  assign pop = count_q != '0;
  assign count_after_pop = count_q - COUNT_W'(pop);
  assign space = COUNT_W'(DEPTH) - count_after_pop;

  // slot, count and room of each rank, from the flops
  always_comb begin
    for (int j = 0; j < RANKS; j++) begin
      rank_room[j]  = j < int'(space);
      rank_tail[j]  = wrap_add(tail_q, PTR_W'(j));
      rank_count[j] = count_after_pop + COUNT_W'(j);
      for (int r = 0; r < DEPTH; r++) begin
        rank_row[j][r] = rank_tail[j] == PTR_W'(r);
      end
    end
  end

  // pack the pushes of this cycle behind the tail
  // Each lane's rank among the accepted pushes is kept one-hot and moves up by one mux a lane,
  // so a late push valid reaches the storage enables through muxes rather than an adder chain.
  always_comb begin
    logic [RANKS-1:0] rank;
    logic [RANKS-1:0] rank_next;
    rank = RANKS'(1);
    fifo_queue_overflow = 1'b0;
    for (int k = 0; k < LANES; k++) begin
      lane_rank[k] = rank;
      push_accept[k] = queue_fifo_push_valid[k] && (|(rank & rank_room));
      fifo_queue_overflow = fifo_queue_overflow ||
          (queue_fifo_push_valid[k] && !(|(rank & rank_room)));
      for (int j = 0; j < RANKS; j++) begin
        rank_next[j] = rank[j] && !(queue_fifo_push_valid[k] && rank_room[j]);
        if (j > 0) begin
          rank_next[j] = rank_next[j] || (queue_fifo_push_valid[k] && rank[j-1] && rank_room[j-1]);
        end
      end
      rank = rank_next;
    end
    lane_rank[LANES] = rank;
  end

  // the ranks of one cycle are distinct, so at most one lane writes a row
  always_comb begin
    for (int r = 0; r < DEPTH; r++) begin
      row_verdict[r] = '0;
      for (int k = 0; k < LANES; k++) begin
        row_write[r][k] = 1'b0;
        for (int j = 0; j < RANKS; j++) begin
          row_write[r][k] = row_write[r][k] || (lane_rank[k][j] && rank_row[j][r]);
        end
        row_write[r][k] = row_write[r][k] && push_accept[k];
        row_verdict[r]  = row_verdict[r] | (row_write[r][k] ? queue_fifo_push_verdict[k] : '0);
      end
    end

    tail_next  = '0;
    count_next = '0;
    for (int j = 0; j < RANKS; j++) begin
      tail_next  = tail_next | (lane_rank[LANES][j] ? rank_tail[j] : '0);
      count_next = count_next | (lane_rank[LANES][j] ? rank_count[j] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      fifo_table_verdict_valid <= 1'b0;
    end else begin
      if (pop) begin
        head_q <= wrap_add(head_q, PTR_W'(1));
      end
      tail_q <= tail_next;
      count_q <= count_next;
      fifo_table_verdict_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < DEPTH; r++) begin
      if (|row_write[r]) begin
        storage_q[r] <= row_verdict[r];
      end
    end
    if (pop) begin
      fifo_table_verdict <= storage_q[head_q];
    end
  end

endmodule
