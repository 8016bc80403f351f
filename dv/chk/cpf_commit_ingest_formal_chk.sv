module cpf_commit_ingest_formal_chk
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic [COMMIT_WIDTH-1:0] core_ingest_valid_s0,
    input cpf_commit_t [COMMIT_WIDTH-1:0] core_ingest_commit_s0,
    input cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2,
    input cpf_control_t ingest_all_control_s2
);

  // records two cycles back
  logic [1:0] settled_q;
  logic [COMMIT_WIDTH-1:0] valid_s1_q;
  logic [COMMIT_WIDTH-1:0] valid_s2_q;
  cpf_commit_t [COMMIT_WIDTH-1:0] commit_s1_q;
  cpf_commit_t [COMMIT_WIDTH-1:0] commit_s2_q;
  logic [CTX_W-1:0] ctx_before_q;
  logic [ASID_W-1:0] asid_before_q;
  logic [PRIV_W-1:0] priv_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
      valid_s1_q <= '0;
      valid_s2_q <= '0;
      ctx_before_q <= '0;
      asid_before_q <= '0;
      priv_before_q <= '0;
    end else begin
      settled_q <= settled_q + 2'(settled_q != 2'd3);
      valid_s1_q <= core_ingest_valid_s0;
      valid_s2_q <= valid_s1_q;
      ctx_before_q <= ingest_all_control_s2.ctx;
      asid_before_q <= ingest_all_control_s2.asid;
      priv_before_q <= ingest_all_control_s2.priv;
    end
  end

  always_ff @(posedge clk) begin
    commit_s1_q <= core_ingest_commit_s0;
    commit_s2_q <= commit_s1_q;
  end

  // expected control after the records of two cycles back, in lane order
  logic any_valid;
  logic any_switch;
  logic [ASID_W-1:0] last_asid;
  logic [PRIV_W-1:0] last_priv;
  logic [COMMIT_WIDTH-1:0] lane_kept;
  logic [COMMIT_WIDTH-1:0] ctx_before_first;
  logic [COMMIT_WIDTH-1:0] ctx_follows;
  logic [COMMIT_WIDTH-1:0] ctx_after_last;

  always_comb begin
    any_valid  = |valid_s2_q;
    any_switch = 1'b0;
    last_asid  = '0;
    last_priv  = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      lane_kept[k] = (ingest_all_lane_s2[k].valid == valid_s2_q[k]) &&
          (!valid_s2_q[k] ||
           ((ingest_all_lane_s2[k].kind == commit_s2_q[k].kind) &&
            (ingest_all_lane_s2[k].value == commit_s2_q[k].value) &&
            (ingest_all_lane_s2[k].rd == commit_s2_q[k].rd) &&
            (ingest_all_lane_s2[k].priv == commit_s2_q[k].priv)));
      // lanes up to the first switch carry the old context
      ctx_before_first[k] = any_switch || !valid_s2_q[k] ||
          (commit_s2_q[k].kind == REC_CONTEXT_SWITCH) ||
          (ingest_all_lane_s2[k].ctx == ctx_before_q);
      // a lane without a switch keeps the context of the lane before it
      ctx_follows[k] = (k == 0) || !valid_s2_q[k] || !valid_s2_q[(k == 0) ? 0 : k - 1] ||
          (commit_s2_q[k].kind == REC_CONTEXT_SWITCH) ||
          (ingest_all_lane_s2[k].ctx == ingest_all_lane_s2[(k == 0) ? 0 : k - 1].ctx);
      if (valid_s2_q[k]) begin
        last_priv = commit_s2_q[k].priv;
        if (commit_s2_q[k].kind == REC_CONTEXT_SWITCH) begin
          any_switch = 1'b1;
          last_asid  = commit_s2_q[k].asid;
        end
      end
    end
    // the context after the cycle is the one of its last valid lane
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      ctx_after_last[k] = !valid_s2_q[k] || (|(valid_s2_q >> (k + 1))) ||
          (ingest_all_lane_s2[k].ctx == ingest_all_control_s2.ctx);
    end
  end

  // Each property is one expression under an explicit clock, because the proof binds this
  // checker and SymbiYosys reads no implications.
  logic settled_s2;

  assign settled_s2 = settled_q >= 2'd2;

  records_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) !settled_s2 || (&lane_kept))
  else $error("ingest lost, moved or changed a commit record");

  asid_last_switch_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !settled_s2 ||
                   (ingest_all_control_s2.asid == (any_switch ? last_asid : asid_before_q)))
  else $error("ingest asid is not the one of the last context switch in lane order");

  priv_last_lane_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !settled_s2 ||
                   (ingest_all_control_s2.priv == (any_valid ? last_priv : priv_before_q)))
  else $error("ingest privilege is not the one of the last lane");

  switch_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !settled_s2 || (ingest_all_control_s2.context_switch == any_switch))
  else $error("ingest context switch flag disagrees with the records");

  ctx_before_switch_a :
  assert property (@(posedge clk) disable iff (!rst_n) !settled_s2 || (&ctx_before_first))
  else $error("ingest lane ahead of a context switch carries the new context");

  ctx_lane_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) !settled_s2 || (&ctx_follows))
  else $error("ingest context changed between lanes without a switch");

  ctx_final_a :
  assert property (@(posedge clk) disable iff (!rst_n) !settled_s2 || (&ctx_after_last))
  else $error("ingest context after the cycle is not the one of its last lane");

endmodule

bind cpf_commit_ingest cpf_commit_ingest_formal_chk #(
    .COMMIT_WIDTH(COMMIT_WIDTH)
) u_commit_ingest_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .core_ingest_valid_s0(core_ingest_valid_s0),
    .core_ingest_commit_s0(core_ingest_commit_s0),
    .ingest_all_lane_s2(ingest_all_lane_s2),
    .ingest_all_control_s2(ingest_all_control_s2)
);
