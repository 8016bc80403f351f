module cpf_spatial_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // only flush, ctx and priv are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input cpf_control_t ingest_all_control_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic spatial_arbiter_valid_s8,
    input cpf_candidate_t spatial_arbiter_candidate_s8,
    input logic arbiter_spatial_ready_s8
);

  logic context_drop;
  logic [CTX_W-1:0] last_ctx_q;
  logic [PRIV_W-1:0] last_priv_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ctx_q  <= '0;
      last_priv_q <= '0;
    end else begin
      last_ctx_q  <= ingest_all_control_s2.ctx;
      last_priv_q <= ingest_all_control_s2.priv;
    end
  end

  assign context_drop = ingest_all_control_s2.flush || (ingest_all_control_s2.ctx != last_ctx_q) ||
      (ingest_all_control_s2.priv != last_priv_q);

  // held until accepted unless dropped by a context event
  assert property (@(posedge clk) disable iff (!rst_n)
                   spatial_arbiter_valid_s8 && !arbiter_spatial_ready_s8 && !context_drop |=>
                   spatial_arbiter_valid_s8 && $stable(
      spatial_arbiter_candidate_s8
  ))
  else $error("spatial candidate withdrawn or changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
                   spatial_arbiter_valid_s8 && !arbiter_spatial_ready_s8 && context_drop |=>
                   !spatial_arbiter_valid_s8)
  else $error("spatial candidate kept after a context event");

  // candidate fields
  assert property (@(posedge clk) disable iff (!rst_n)
                   spatial_arbiter_valid_s8 |->
                   spatial_arbiter_candidate_s8.engine == ENGINE_SPATIAL &&
                   spatial_arbiter_candidate_s8.level == LEVEL_L1 &&
                   spatial_arbiter_candidate_s8.addr[LINE_OFF_W-1:0] == '0 &&
                   !spatial_arbiter_candidate_s8.hop_valid &&
                   !spatial_arbiter_candidate_s8.root_valid &&
                   spatial_arbiter_candidate_s8.ctx == last_ctx_q &&
                   spatial_arbiter_candidate_s8.priv == last_priv_q)
  else $error("spatial candidate fields wrong");

endmodule

bind cpf_spatial cpf_spatial_chk u_spatial_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingest_all_control_s2(ingest_all_control_s2),
    .spatial_arbiter_valid_s8(spatial_arbiter_valid_s8),
    .spatial_arbiter_candidate_s8(spatial_arbiter_candidate_s8),
    .arbiter_spatial_ready_s8(arbiter_spatial_ready_s8)
);
