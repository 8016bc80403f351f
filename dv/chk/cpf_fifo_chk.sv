module cpf_fifo_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic push_valid,
    input logic push_ready,
    input logic [WIDTH-1:0] push_data,
    input logic pop_valid,
    input logic pop_ready,
    input logic [WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count
);

  logic [WIDTH-1:0] expected[$];

  // occupancy, constant for a depth of one less than a power of two
  /* verilator lint_off CMPCONST */
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("fifo occupancy above depth");
  /* verilator lint_on CMPCONST */

  assert property (@(posedge clk) disable iff (!rst_n)
                   push_valid && push_ready |-> count < COUNT_W'(DEPTH))
  else $error("fifo push while full");

  assert property (@(posedge clk) disable iff (!rst_n)
                   pop_valid && pop_ready && !clear |-> count != '0)
  else $error("fifo pop while empty");

  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0))
  else $error("fifo pop_valid disagrees with occupancy");

  assert property (@(posedge clk) disable iff (!rst_n) clear |-> ##1 count == '0)
  else $error("fifo not empty after clear");

  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == expected.size())
  else $error("fifo occupancy disagrees with the reference queue");

  // order against a reference queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else if (clear) begin
      expected.delete();
    end else begin
      if (pop_valid && pop_ready) begin
        assert (expected.size() != 0 && pop_data == expected[0])
        else $error("fifo popped data out of order");
        if (expected.size() != 0) begin
          void'(expected.pop_front());
        end
      end
      if (push_valid && push_ready) begin
        expected.push_back(push_data);
      end
    end
  end

endmodule

bind cpf_fifo cpf_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data(push_data),
    .pop_valid(pop_valid),
    .pop_ready(pop_ready),
    .pop_data(pop_data),
    .count(count)
);
