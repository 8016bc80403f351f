module cpf_executor_start_queue
  import cpf_pkg::*;
#(
    parameter int unsigned DATA_W = 8,
    parameter int unsigned PUSH_PORTS = 1,
    parameter int unsigned RESERVE = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [PUSH_PORTS-1:0] executor_queue_push_s3,
    input logic [PUSH_PORTS-1:0][DATA_W-1:0] executor_queue_data_s3,
    output logic [PUSH_PORTS-1:0] queue_executor_taken_s3,
    input logic executor_queue_pop_s3,
    input logic executor_queue_clear_s3,
    output logic queue_executor_valid_s3,
    output logic [DATA_W-1:0] queue_executor_head_s3,
    output logic [$clog2(START_QUEUE_ENTRIES+1)-1:0] queue_executor_count_s3,
    output logic queue_executor_room_s3
);

  localparam int unsigned ENTRIES = START_QUEUE_ENTRIES;
  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);

  logic [ENTRIES-1:0][DATA_W-1:0] data_q;
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic room_q;
  logic [DATA_W-1:0] head_data_q;

  logic pop_s3;
  logic [COUNT_W-1:0] kept_s3;
  logic [COUNT_W-1:0] free_s3;
  logic [PUSH_PORTS-1:0][COUNT_W-1:0] rank_s3;
  logic [COUNT_W-1:0] push_count_s3;
  logic [COUNT_W-1:0] count_next_s3;
  logic [DATA_W-1:0] push_first_s3;
  logic refill_s3;

  // a clear drops only the stored entries, and pushes of that cycle are written as if the queue
  // were empty, because the executor pushes nothing of the cleared context
  assign pop_s3  = executor_queue_pop_s3 && (count_q != '0) && !executor_queue_clear_s3;
  assign kept_s3 = executor_queue_clear_s3 ? '0 : count_q;
  assign free_s3 = COUNT_W'(ENTRIES) - kept_s3;

  // pushes take consecutive slots in port order, refused once full
  always_comb begin
    push_count_s3 = '0;
    for (int port = 0; port < PUSH_PORTS; port++) begin
      rank_s3[port] = push_count_s3;
      queue_executor_taken_s3[port] = executor_queue_push_s3[port] && (push_count_s3 < free_s3);
      push_count_s3 = push_count_s3 + COUNT_W'(queue_executor_taken_s3[port]);
    end
  end

  assign count_next_s3 = kept_s3 + push_count_s3 - COUNT_W'(pop_s3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      room_q  <= 1'b0;
    end else begin
      head_q  <= executor_queue_clear_s3 ? tail_q : head_q + PTR_W'(pop_s3);
      tail_q  <= tail_q + PTR_W'(push_count_s3);
      count_q <= count_next_s3;
      room_q  <= (COUNT_W'(ENTRIES) - count_next_s3) >= COUNT_W'(RESERVE);
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < PUSH_PORTS; port++) begin
      if (queue_executor_taken_s3[port]) begin
        data_q[tail_q+PTR_W'(rank_s3[port])] <= executor_queue_data_s3[port];
      end
    end
  end

  // head register
  // the head entry is held in its own register, to keep the pointer read off the intake and the
  // table lookup, so a queue that holds no older entry after this cycle takes the first push
  always_comb begin
    push_first_s3 = executor_queue_data_s3[PUSH_PORTS-1];
    for (int port = PUSH_PORTS - 1; port >= 0; port--) begin
      if (executor_queue_push_s3[port]) begin
        push_first_s3 = executor_queue_data_s3[port];
      end
    end
  end

  assign refill_s3 = executor_queue_clear_s3 || (count_q == '0) ||
      (pop_s3 && (count_q == COUNT_W'(1)));

  always_ff @(posedge clk) begin
    if (refill_s3) begin
      head_data_q <= push_first_s3;
    end else if (pop_s3) begin
      head_data_q <= data_q[head_q+PTR_W'(1)];
    end
  end

  assign queue_executor_valid_s3 = (count_q != '0);
  assign queue_executor_head_s3  = head_data_q;
  assign queue_executor_count_s3 = count_q;
  assign queue_executor_room_s3  = room_q;

endmodule
