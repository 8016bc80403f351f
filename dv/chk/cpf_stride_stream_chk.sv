module cpf_stride_stream_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // only flush, ctx and priv are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input cpf_control_t ingest_all_control_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic stride_arbiter_valid_s8,
    input cpf_candidate_t stride_arbiter_candidate_s8,
    input logic arbiter_stride_ready_s8,
    input logic stream_arbiter_valid_s8,
    input cpf_candidate_t stream_arbiter_candidate_s8,
    input logic arbiter_stream_ready_s8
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
                   stride_arbiter_valid_s8 && !arbiter_stride_ready_s8 && !context_drop |=>
                   stride_arbiter_valid_s8 && $stable(
      stride_arbiter_candidate_s8
  ))
  else $error("stride candidate withdrawn or changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
                   stream_arbiter_valid_s8 && !arbiter_stream_ready_s8 && !context_drop |=>
                   stream_arbiter_valid_s8 && $stable(
      stream_arbiter_candidate_s8
  ))
  else $error("stream candidate withdrawn or changed before it was accepted");

  // withdrawn after a context event
  assert property (@(posedge clk) disable iff (!rst_n)
                   stride_arbiter_valid_s8 && !arbiter_stride_ready_s8 && context_drop |=>
                   !stride_arbiter_valid_s8)
  else $error("stride candidate kept after a context event");

  assert property (@(posedge clk) disable iff (!rst_n)
                   stream_arbiter_valid_s8 && !arbiter_stream_ready_s8 && context_drop |=>
                   !stream_arbiter_valid_s8)
  else $error("stream candidate kept after a context event");

  // candidate fields
  assert property (@(posedge clk) disable iff (!rst_n)
                   stride_arbiter_valid_s8 |->
                   stride_arbiter_candidate_s8.engine == ENGINE_STRIDE &&
                   stride_arbiter_candidate_s8.level == LEVEL_L1 &&
                   stride_arbiter_candidate_s8.addr[LINE_OFF_W-1:0] == '0 &&
                   !stride_arbiter_candidate_s8.hop_valid &&
                   !stride_arbiter_candidate_s8.root_valid &&
                   stride_arbiter_candidate_s8.ctx == last_ctx_q &&
                   stride_arbiter_candidate_s8.priv == last_priv_q)
  else $error("stride candidate fields wrong");

  assert property (@(posedge clk) disable iff (!rst_n)
                   stream_arbiter_valid_s8 |->
                   stream_arbiter_candidate_s8.engine == ENGINE_STREAM &&
                   stream_arbiter_candidate_s8.level == LEVEL_L1 &&
                   stream_arbiter_candidate_s8.addr[LINE_OFF_W-1:0] == '0 &&
                   !stream_arbiter_candidate_s8.hop_valid &&
                   !stream_arbiter_candidate_s8.root_valid &&
                   stream_arbiter_candidate_s8.ctx == last_ctx_q &&
                   stream_arbiter_candidate_s8.priv == last_priv_q)
  else $error("stream candidate fields wrong");

endmodule

bind cpf_stride_stream cpf_stride_stream_chk u_stride_stream_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingest_all_control_s2(ingest_all_control_s2),
    .stride_arbiter_valid_s8(stride_arbiter_valid_s8),
    .stride_arbiter_candidate_s8(stride_arbiter_candidate_s8),
    .arbiter_stride_ready_s8(arbiter_stride_ready_s8),
    .stream_arbiter_valid_s8(stream_arbiter_valid_s8),
    .stream_arbiter_candidate_s8(stream_arbiter_candidate_s8),
    .arbiter_stream_ready_s8(arbiter_stream_ready_s8)
);
