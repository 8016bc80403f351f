module cpf_queue_verdict_fifo_chk #(
    parameter  int unsigned DEPTH   = 17,
    parameter  int unsigned LANES   = 5,
    parameter  int unsigned WIDTH   = 10,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] push_valid,
    input logic [LANES-1:0][WIDTH-1:0] push_verdict,
    input logic overflow,
    input logic out_valid,
    input logic [WIDTH-1:0] out_verdict,
    input logic [COUNT_W-1:0] count
);

  // reference queue, pushes in lane order while there is room
  logic [WIDTH-1:0] expected[$];
  logic [WIDTH-1:0] popped;
  int space;

  assign space = int'(DEPTH) - int'(count) + ((count != '0) ? 1 : 0);

  always @(posedge clk or negedge rst_n) begin
    int taken;
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (out_valid) begin
        assert (out_verdict == popped)
        else $error("verdict fifo popped out of order");
      end
      if (count != '0 && expected.size() != 0) begin
        popped = expected.pop_front();
      end
      taken = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (push_valid[lane] && taken < space) begin
          expected.push_back(push_verdict[lane]);
          taken++;
        end
      end
    end
  end

  verdict_fifo_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == expected.size())
  else $error("verdict fifo occupancy disagrees with the reference queue");

  /* verilator lint_off CMPCONST */
  verdict_fifo_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("verdict fifo occupancy above depth");
  /* verilator lint_on CMPCONST */

  verdict_fifo_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n) (count != '0) |=> out_valid)
  else $error("verdict fifo held a verdict back");

  verdict_fifo_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |=> !out_valid)
  else $error("verdict fifo presented a verdict while empty");

  verdict_fifo_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) overflow == ($countones(push_valid) > space))
  else $error("verdict fifo overflow flag disagrees with its room");

endmodule

bind cpf_queue_verdict_fifo cpf_queue_verdict_fifo_chk #(
    .DEPTH(DEPTH),
    .LANES(LANES),
    .WIDTH(WIDTH)
) u_verdict_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(queue_fifo_push_valid),
    .push_verdict(queue_fifo_push_verdict),
    .overflow(fifo_queue_overflow),
    .out_valid(fifo_table_verdict_valid),
    .out_verdict(fifo_table_verdict),
    .count(count_q)
);
