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
  logic [LANES-1:0] push_accept;
  logic [LANES-1:0][PTR_W-1:0] push_slot;
  logic [PTR_W-1:0] tail_next;
  logic [COUNT_W-1:0] count_after_pop;
  logic [COUNT_W-1:0] count_next;

  assign pop = count_q != '0;
  assign count_after_pop = count_q - COUNT_W'(pop);

  // pack the pushes of this cycle behind the tail
  always_comb begin
    logic [  PTR_W-1:0] offset;
    logic [COUNT_W-1:0] space;
    offset = '0;
    space = COUNT_W'(DEPTH) - count_after_pop;
    count_next = count_after_pop;
    fifo_queue_overflow = 1'b0;
    for (int k = 0; k < LANES; k++) begin
      push_slot[k]   = wrap_add(tail_q, offset);
      push_accept[k] = 1'b0;
      if (queue_fifo_push_valid[k]) begin
        if (int'(offset) < int'(space)) begin
          push_accept[k] = 1'b1;
          offset = offset + 1'b1;
          count_next = count_next + 1'b1;
        end else begin
          fifo_queue_overflow = 1'b1;
        end
      end
    end
    tail_next = wrap_add(tail_q, offset);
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
    for (int k = 0; k < LANES; k++) begin
      if (push_accept[k]) begin
        storage_q[push_slot[k]] <= queue_fifo_push_verdict[k];
      end
    end
    if (pop) begin
      fifo_table_verdict <= storage_q[head_q];
    end
  end

endmodule
