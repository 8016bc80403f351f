module cpf_baseline_ledger_chk
  import cpf_pkg::*;
#(
    parameter int unsigned LANES = 2,
    parameter int unsigned OFFER_W = DEGREE_W,
    parameter bit OFFER_IS_MASK = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic control_engine_flush,
    input logic [CTX_W-1:0] control_engine_ctx,
    input logic [PRIV_W-1:0] control_engine_priv,
    input logic [LANES-1:0] trigger_engine_valid,
    input logic [LANES-1:0][OFFER_W-1:0] trigger_engine_offer,
    input logic engine_arbiter_valid_s8,
    input logic arbiter_engine_ready_s8,
    input cpf_events_t engine_parent_events
);

  localparam int unsigned LEDGER_W = 40;

  // context of the previous cycle, seen at the ports
  logic [CTX_W-1:0] ctx_q;
  logic [PRIV_W-1:0] priv_q;
  logic context_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q  <= '0;
      priv_q <= '0;
    end else begin
      ctx_q  <= control_engine_ctx;
      priv_q <= control_engine_priv;
    end
  end

  assign context_drop = control_engine_flush || (control_engine_ctx != ctx_q) ||
      (control_engine_priv != priv_q);

  // candidates offered against candidates granted
  logic [LEDGER_W-1:0] offered_q;
  logic [LEDGER_W-1:0] granted_q;
  logic [LEDGER_W-1:0] offered_now;
  logic [LEDGER_W-1:0] triggers_now;

  always_comb begin
    offered_now  = '0;
    triggers_now = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (trigger_engine_valid[lane]) begin
        // a spatial footprint offers one candidate for every set bit of its mask
        if (OFFER_IS_MASK) begin
          offered_now += LEDGER_W'($countones(trigger_engine_offer[lane]));
        end else begin
          offered_now += LEDGER_W'(trigger_engine_offer[lane]);
        end
        triggers_now += LEDGER_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= '0;
      granted_q <= '0;
    end else begin
      offered_q <= offered_q + offered_now;
      granted_q <= granted_q + LEDGER_W'(engine_arbiter_valid_s8 && arbiter_engine_ready_s8);
    end
  end

  no_extra_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) granted_q <= offered_q)
  else $error("engine granted more candidates than its triggers offered");

  flushed_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   context_drop |->
                   LEDGER_W'(engine_parent_events[EV_FLUSHED]) +
                   LEDGER_W'(engine_parent_events[EV_LOAD_SILENCED]) >= triggers_now)
  else $error("engine dropped a trigger at a context event without counting it");

endmodule

bind cpf_stride_generator cpf_baseline_ledger_chk #(
    .LANES(LANES)
) u_stride_generator_ledger_chk (
    .clk(clk),
    .rst_n(rst_n),
    .control_engine_flush(control_generator_flush_s2),
    .control_engine_ctx(control_generator_ctx_s2),
    .control_engine_priv(control_generator_priv_s2),
    .trigger_engine_valid(trigger_generator_valid_s4),
    .trigger_engine_offer(trigger_generator_count_s4),
    .engine_arbiter_valid_s8(generator_arbiter_valid_s8),
    .arbiter_engine_ready_s8(arbiter_generator_ready_s8),
    .engine_parent_events(generator_parent_events)
);

bind cpf_spatial_replay cpf_baseline_ledger_chk #(
    .LANES(LANES),
    .OFFER_W(SPATIAL_REGION_LINES),
    .OFFER_IS_MASK(1'b1)
) u_spatial_replay_ledger_chk (
    .clk(clk),
    .rst_n(rst_n),
    .control_engine_flush(control_replay_flush_s2),
    .control_engine_ctx(control_replay_ctx_s2),
    .control_engine_priv(control_replay_priv_s2),
    .trigger_engine_valid(table_replay_valid_s3),
    .trigger_engine_offer(table_replay_mask_s3),
    .engine_arbiter_valid_s8(replay_arbiter_valid_s8),
    .arbiter_engine_ready_s8(arbiter_replay_ready_s8),
    .engine_parent_events(replay_parent_events)
);
