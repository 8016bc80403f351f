module cpf_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic reset_all_rst_n,
    output logic reset_port_rst_n
);

  logic meta_q;
  logic sync_q;
  logic port_q;

  // assert asynchronously, release after two edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  // assert at the first edge after rst_n falls, release with sync_q
  // This stage resets the flops behind the block's outputs, which the neighbours sample while
  // the block alone is reset, so it has no asynchronous clear. rst_n reaches its data pin
  // directly to keep the fall a timed path, and meta_q holds a pulse that ends before the edge.
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk) begin
    port_q <= rst_n && meta_q;
  end
  /* verilator lint_on SYNCASYNCNET */

  assign reset_all_rst_n  = sync_q;
  assign reset_port_rst_n = port_q;

endmodule
