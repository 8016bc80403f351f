module cpf_formal_fifo #(
    parameter  int unsigned DEPTH   = 3,
    localparam int unsigned WIDTH   = $clog2(DEPTH) + 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic push_valid,
    input logic pop_ready
);

  logic push_ready;
  logic pop_valid;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic [WIDTH-1:0] push_sequence_q;
  logic [WIDTH-1:0] pop_sequence_q;
  logic clear_q;

  // the fifo never looks at its data, so a running sequence number stands for any payload
  cpf_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data(push_sequence_q),
      .pop_valid(pop_valid),
      .pop_ready(pop_ready),
      .pop_data(pop_data),
      .count(count)
  );

  // the only initial value in the harness, it starts every trace in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_sequence_q <= '0;
      pop_sequence_q <= '0;
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
      if (clear) begin
        pop_sequence_q <= push_sequence_q;
      end else begin
        if (push_valid && push_ready) begin
          push_sequence_q <= push_sequence_q + 1'b1;
        end
        if (pop_valid && pop_ready) begin
          pop_sequence_q <= pop_sequence_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      order_a : assert (!pop_valid || pop_data == pop_sequence_q);
      count_a : assert (WIDTH'(count) == push_sequence_q - pop_sequence_q);
      bound_a : assert (count <= COUNT_W'(DEPTH));
      clear_a : assert (!clear_q || count == '0);
    end
  end

endmodule
