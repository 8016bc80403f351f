module cpf_formal_executor_start_queue
  import cpf_pkg::*;
#(
    parameter int unsigned PUSH_PORTS = 1 + CHAIN_CONTEXTS,
    parameter int unsigned RESERVE = 1 + CT_LOOKUP_PORTS
) (
    input logic clk,
    input logic rst_n,
    input logic [PUSH_PORTS-1:0] executor_queue_push_s3,
    input logic executor_queue_pop_s3,
    input logic executor_queue_clear_s3
);

  localparam int unsigned ENTRIES = START_QUEUE_ENTRIES;
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned PORT_COUNT_W = $clog2(PUSH_PORTS + 1);
  localparam int unsigned PTR_W = $clog2(ENTRIES);

  // the queue never looks at its data, so a running sequence number stands for any payload
  localparam int unsigned DATA_W = $clog2(ENTRIES) + 2;

  logic [PUSH_PORTS-1:0][DATA_W-1:0] executor_queue_data_s3;
  logic [PUSH_PORTS-1:0] queue_executor_taken_s3;
  logic queue_executor_valid_s3;
  logic [DATA_W-1:0] queue_executor_head_s3;
  logic [COUNT_W-1:0] queue_executor_count_s3;
  logic queue_executor_room_s3;

  cpf_executor_start_queue #(
      .DATA_W(DATA_W),
      .PUSH_PORTS(PUSH_PORTS),
      .RESERVE(RESERVE)
  ) u_start_queue (
      .clk(clk),
      .rst_n(rst_n),
      .executor_queue_push_s3(executor_queue_push_s3),
      .executor_queue_data_s3(executor_queue_data_s3),
      .queue_executor_taken_s3(queue_executor_taken_s3),
      .executor_queue_pop_s3(executor_queue_pop_s3),
      .executor_queue_clear_s3(executor_queue_clear_s3),
      .queue_executor_valid_s3(queue_executor_valid_s3),
      .queue_executor_head_s3(queue_executor_head_s3),
      .queue_executor_count_s3(queue_executor_count_s3),
      .queue_executor_room_s3(queue_executor_room_s3)
  );

  logic [DATA_W-1:0] push_sequence_q;
  logic [DATA_W-1:0] pop_sequence_q;
  logic [PORT_COUNT_W-1:0] requested;
  logic [PORT_COUNT_W-1:0] taken;
  logic [COUNT_W-1:0] free;
  logic [PORT_COUNT_W-1:0] expected_taken;
  logic clear_q;
  logic [PORT_COUNT_W-1:0] clear_taken_q;

  // requesting ports number their payloads in port order
  always_comb begin
    requested = '0;
    taken = '0;
    for (int port = 0; port < PUSH_PORTS; port++) begin
      executor_queue_data_s3[port] = push_sequence_q + DATA_W'(requested);
      requested = requested + PORT_COUNT_W'(executor_queue_push_s3[port]);
      taken = taken + PORT_COUNT_W'(queue_executor_taken_s3[port]);
    end
  end

  // a clear drops what is stored and keeps the pushes of its own cycle
  assign free = executor_queue_clear_s3 ? COUNT_W'(ENTRIES) :
      COUNT_W'(ENTRIES) - queue_executor_count_s3;
  assign expected_taken = (32'(requested) < 32'(free)) ? requested : PORT_COUNT_W'(free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_sequence_q <= '0;
      pop_sequence_q <= '0;
      clear_q <= 1'b0;
      clear_taken_q <= '0;
    end else begin
      clear_q <= executor_queue_clear_s3;
      clear_taken_q <= taken;
      if (executor_queue_clear_s3) begin
        push_sequence_q <= push_sequence_q + DATA_W'(taken);
        pop_sequence_q  <= push_sequence_q;
      end else begin
        push_sequence_q <= push_sequence_q + DATA_W'(taken);
        if (executor_queue_pop_s3 && queue_executor_valid_s3) begin
          pop_sequence_q <= pop_sequence_q + 1'b1;
        end
      end
    end
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      order_a : assert (!queue_executor_valid_s3 || queue_executor_head_s3 == pop_sequence_q);
      count_a : assert (DATA_W'(queue_executor_count_s3) == push_sequence_q - pop_sequence_q);
      bound_a : assert (queue_executor_count_s3 <= COUNT_W'(ENTRIES));
      valid_a : assert (queue_executor_valid_s3 == (queue_executor_count_s3 != '0));
      taken_prefix_a : assert (taken == expected_taken);
      taken_needs_push_a : assert ((queue_executor_taken_s3 & ~executor_queue_push_s3) == '0);
      room_reserve_a : assert (!queue_executor_room_s3 || (32'(free) >= RESERVE));
      clear_keeps_a : assert (!clear_q || 32'(queue_executor_count_s3) == 32'(clear_taken_q));
      pointers_a :
      assert (u_start_queue.tail_q == u_start_queue.head_q + PTR_W'(queue_executor_count_s3));
    end
  end

  // stored payloads, the induction invariant behind order_a

  for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_slot
    always_comb begin
      if (rst_n) begin
        stored_a :
        assert (32'(queue_executor_count_s3) <= slot ||
                u_start_queue.data_q[u_start_queue.head_q + PTR_W'(slot)] ==
                pop_sequence_q + DATA_W'(slot));
      end
    end
  end

endmodule
