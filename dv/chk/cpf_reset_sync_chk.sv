module cpf_reset_sync_chk (
    input logic clk,
    input logic rst_n,
    input logic reset_all_rst_n
);

  // A reset held from time zero has no falling edge, so the flops settle only at the
  // first clock edge. Checks start after two edges.
  int unsigned edges = 0;

  always @(posedge clk) begin
    if (edges < 2) begin
      edges <= edges + 1;
    end
  end

  // The history is cleared at the fall of rst_n, as the synchronizer is, because a pulse
  // between two rising edges is never sampled by a clock.
  logic raw_high_one_edge_q;
  logic raw_high_two_edges_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_high_one_edge_q  <= 1'b0;
      raw_high_two_edges_q <= 1'b0;
    end else begin
      raw_high_one_edge_q  <= 1'b1;
      raw_high_two_edges_q <= raw_high_one_edge_q;
    end
  end

  // asserted with the raw reset
  assert property (@(posedge clk) disable iff (edges < 2) !rst_n |-> !reset_all_rst_n)
  else $error("synchronized reset released while rst_n is low");

  // release no earlier than two edges
  assert property (@(posedge clk) disable iff (edges < 2) $rose(
      reset_all_rst_n
  ) |-> raw_high_two_edges_q)
  else $error("synchronized reset released after fewer than two edges");

  // release no later than two edges
  assert property (@(posedge clk) disable iff (edges < 2)
                   rst_n && raw_high_two_edges_q |-> reset_all_rst_n)
  else $error("synchronized reset still asserted after two edges");

endmodule

bind cpf_reset_sync cpf_reset_sync_chk u_reset_sync_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reset_all_rst_n(reset_all_rst_n)
);
