module cpf_baseline_candidate_chk
  import cpf_pkg::*;
#(
    parameter cpf_engine_e ENGINE = ENGINE_STRIDE
) (
    input logic clk,
    input logic rst_n,
    // only flush, ctx and priv are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input cpf_control_t ingest_all_control_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic engine_arbiter_valid_s8,
    input cpf_candidate_t engine_arbiter_candidate_s8,
    input logic arbiter_engine_ready_s8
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
                   engine_arbiter_valid_s8 && !arbiter_engine_ready_s8 && !context_drop |=>
                   engine_arbiter_valid_s8 && $stable(
      engine_arbiter_candidate_s8
  ))
  else $error("engine candidate withdrawn or changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
                   engine_arbiter_valid_s8 && !arbiter_engine_ready_s8 && context_drop |=>
                   !engine_arbiter_valid_s8)
  else $error("engine candidate kept after a context event");

  // candidate fields
  assert property (@(posedge clk) disable iff (!rst_n)
                   engine_arbiter_valid_s8 |->
                   engine_arbiter_candidate_s8.engine == ENGINE &&
                   engine_arbiter_candidate_s8.level == LEVEL_L1 &&
                   engine_arbiter_candidate_s8.addr[LINE_OFF_W-1:0] == '0 &&
                   !engine_arbiter_candidate_s8.hop_valid &&
                   !engine_arbiter_candidate_s8.root_valid &&
                   engine_arbiter_candidate_s8.ctx == last_ctx_q &&
                   engine_arbiter_candidate_s8.priv == last_priv_q)
  else $error("engine candidate fields wrong");

endmodule

bind cpf_spatial cpf_baseline_candidate_chk #(
    .ENGINE(ENGINE_SPATIAL)
) u_spatial_candidate_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingest_all_control_s2(ingest_all_control_s2),
    .engine_arbiter_valid_s8(spatial_arbiter_valid_s8),
    .engine_arbiter_candidate_s8(spatial_arbiter_candidate_s8),
    .arbiter_engine_ready_s8(arbiter_spatial_ready_s8)
);

bind cpf_stride_stream cpf_baseline_candidate_chk #(
    .ENGINE(ENGINE_STRIDE)
) u_stride_candidate_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingest_all_control_s2(ingest_all_control_s2),
    .engine_arbiter_valid_s8(stride_arbiter_valid_s8),
    .engine_arbiter_candidate_s8(stride_arbiter_candidate_s8),
    .arbiter_engine_ready_s8(arbiter_stride_ready_s8)
);

bind cpf_stride_stream cpf_baseline_candidate_chk #(
    .ENGINE(ENGINE_STREAM)
) u_stream_candidate_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingest_all_control_s2(ingest_all_control_s2),
    .engine_arbiter_valid_s8(stream_arbiter_valid_s8),
    .engine_arbiter_candidate_s8(stream_arbiter_candidate_s8),
    .arbiter_engine_ready_s8(arbiter_stream_ready_s8)
);
