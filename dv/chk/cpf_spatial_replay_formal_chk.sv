module cpf_spatial_replay_formal_chk
  import cpf_pkg::*;
#(
    parameter int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic control_replay_flush_s2,
    input logic [CTX_W-1:0] control_replay_ctx_s2,
    input logic [PRIV_W-1:0] control_replay_priv_s2,
    input logic [LANES-1:0] table_replay_valid_s3,
    input logic [LANES-1:0][SPATIAL_REGION_LINES-1:0] table_replay_mask_s3,
    input logic replay_arbiter_valid_s8,
    input logic arbiter_replay_ready_s8,
    input cpf_events_t replay_parent_events
);

  localparam int unsigned LEDGER_W = 40;

  // context of the previous cycle, seen at the ports
  logic [CTX_W-1:0] ctx_q;
  logic [PRIV_W-1:0] priv_q;
  logic context_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= '0;
      priv_q <= '0;
    end else begin
      ctx_q <= control_replay_ctx_s2;
      priv_q <= control_replay_priv_s2;
    end
  end

  assign context_drop = control_replay_flush_s2 || (control_replay_ctx_s2 != ctx_q) ||
      (control_replay_priv_s2 != priv_q);

  // candidates offered against candidates granted
  logic [LEDGER_W-1:0] offered_q;
  logic [LEDGER_W-1:0] granted_q;
  logic [LEDGER_W-1:0] offered_now;
  logic [LEDGER_W-1:0] footprints_now;

  always_comb begin
    offered_now = '0;
    footprints_now = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (table_replay_valid_s3[lane]) begin
        offered_now += LEDGER_W'($countones(table_replay_mask_s3[lane]));
        footprints_now += LEDGER_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= '0;
      granted_q <= '0;
    end else begin
      offered_q <= offered_q + offered_now;
      granted_q <= granted_q + LEDGER_W'(replay_arbiter_valid_s8 && arbiter_replay_ready_s8);
    end
  end

  no_extra_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) granted_q <= offered_q)
  else $error("spatial replay granted more candidates than its footprints hold");

  flushed_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   context_drop |->
                   LEDGER_W'(replay_parent_events[EV_FLUSHED]) >= footprints_now)
  else $error("spatial replay dropped a footprint at a context event without counting it");

endmodule

bind cpf_spatial_replay cpf_spatial_replay_formal_chk #(
    .LANES(LANES)
) u_spatial_replay_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .control_replay_flush_s2(control_replay_flush_s2),
    .control_replay_ctx_s2(control_replay_ctx_s2),
    .control_replay_priv_s2(control_replay_priv_s2),
    .table_replay_valid_s3(table_replay_valid_s3),
    .table_replay_mask_s3(table_replay_mask_s3),
    .replay_arbiter_valid_s8(replay_arbiter_valid_s8),
    .arbiter_replay_ready_s8(arbiter_replay_ready_s8),
    .replay_parent_events(replay_parent_events)
);
