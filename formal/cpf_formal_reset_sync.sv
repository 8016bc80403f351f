module cpf_formal_reset_sync (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned EDGES = 2;
  localparam int unsigned EDGE_COUNT_W = 2;

  logic reset_all_rst_n;
  logic reset_port_rst_n;
  logic [EDGE_COUNT_W-1:0] high_edges_q;

  cpf_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .reset_all_rst_n(reset_all_rst_n),
      .reset_port_rst_n(reset_port_rst_n)
  );

  // rising edges seen with rst_n high, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_edges_q <= '0;
    end else if (high_edges_q != EDGE_COUNT_W'(EDGES)) begin
      high_edges_q <= high_edges_q + 1'b1;
    end
  end

  logic started_q = 1'b0;

  logic raw_low_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    raw_low_q <= !rst_n;
  end

  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
  end

  always_comb begin
    assert_with_raw_a : assert (rst_n || !reset_all_rst_n);
    release_second_edge_a : assert (reset_all_rst_n == (high_edges_q == EDGE_COUNT_W'(EDGES)));
  end

  // output reset: asserted at the edge after rst_n is low, released with the synchronized reset
  always_comb begin
    if (started_q) begin
      port_after_raw_a : assert (!raw_low_q || !reset_port_rst_n);
      port_with_all_a : assert (!reset_all_rst_n || reset_port_rst_n);
      port_release_a : assert (!rst_n || (reset_port_rst_n == reset_all_rst_n));
    end
  end

endmodule
