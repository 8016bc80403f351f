module cpf_reset_port_chk (
    input logic clk,
    input logic rst_n,
    input logic reset_all_rst_n,
    input logic reset_port_rst_n
);

  // A reset held from time zero has no falling edge, so the flops settle only at the
  // first clock edge. Checks start after two edges.
  int unsigned edges = 0;
  realtime edge_time = 0;

  always @(posedge clk) begin
    if (edges < 2) begin
      edges <= edges + 1;
    end
    edge_time = $realtime;
  end

  // changes only at a rising edge
  always @(reset_port_rst_n) begin
    if (edges >= 2 && $realtime != edge_time) begin
      $error("output reset changed at %0t, between clock edges", $realtime);
    end
  end

  // never asserted while the logic runs
  assert property (@(posedge clk) disable iff (edges < 2) reset_all_rst_n |-> reset_port_rst_n)
  else $error("output reset asserted while the synchronized reset is released");

  // still released at the edge that first sees the reset, asserted right after it
  assert property (@(posedge clk) disable iff (edges < 2) $fell(
      reset_all_rst_n
  ) |-> reset_port_rst_n)
  else $error("output reset asserted before the first edge after rst_n fell");

  assert property (@(posedge clk) disable iff (edges < 2) $fell(
      reset_all_rst_n
  ) |=> !reset_port_rst_n)
  else $error("output reset not asserted at the first edge after rst_n fell");

  assert property (@(posedge clk) disable iff (edges < 2) !rst_n |=> !reset_port_rst_n)
  else $error("output reset not asserted after an edge that sampled rst_n low");

  // released with the synchronized reset
  assert property (@(posedge clk) disable iff (edges < 2) $rose(
      reset_all_rst_n
  ) |-> $rose(
      reset_port_rst_n
  ))
  else $error("output reset not released with the synchronized reset");

endmodule

bind cpf_reset_sync cpf_reset_port_chk u_reset_port_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reset_all_rst_n(reset_all_rst_n),
    .reset_port_rst_n(reset_port_rst_n)
);
