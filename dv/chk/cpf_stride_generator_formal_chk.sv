module cpf_stride_generator_formal_chk
  import cpf_pkg::*;
#(
    parameter int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic control_generator_flush_s2,
    input logic [CTX_W-1:0] control_generator_ctx_s2,
    input logic [PRIV_W-1:0] control_generator_priv_s2,
    input logic [LANES-1:0] trigger_generator_valid_s4,
    input logic [LANES-1:0][DEGREE_W-1:0] trigger_generator_count_s4,
    input logic generator_arbiter_valid_s8,
    input logic arbiter_generator_ready_s8,
    input cpf_events_t generator_parent_events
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
      ctx_q <= control_generator_ctx_s2;
      priv_q <= control_generator_priv_s2;
    end
  end

  assign context_drop = control_generator_flush_s2 || (control_generator_ctx_s2 != ctx_q) ||
      (control_generator_priv_s2 != priv_q);

  // candidates offered against candidates granted
  logic [LEDGER_W-1:0] offered_q;
  logic [LEDGER_W-1:0] granted_q;
  logic [LEDGER_W-1:0] offered_now;
  logic [LEDGER_W-1:0] triggers_now;

  always_comb begin
    offered_now = '0;
    triggers_now = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (trigger_generator_valid_s4[lane]) begin
        offered_now += LEDGER_W'(trigger_generator_count_s4[lane]);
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
      granted_q <= granted_q + LEDGER_W'(generator_arbiter_valid_s8 && arbiter_generator_ready_s8);
    end
  end

  no_extra_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) granted_q <= offered_q)
  else $error("generator granted more candidates than its triggers asked for");

  flushed_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   context_drop |->
                   LEDGER_W'(generator_parent_events[EV_FLUSHED]) >= triggers_now)
  else $error("generator dropped a trigger at a context event without counting it");

endmodule

bind cpf_stride_generator cpf_stride_generator_formal_chk #(
    .LANES(LANES)
) u_stride_generator_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .control_generator_flush_s2(control_generator_flush_s2),
    .control_generator_ctx_s2(control_generator_ctx_s2),
    .control_generator_priv_s2(control_generator_priv_s2),
    .trigger_generator_valid_s4(trigger_generator_valid_s4),
    .trigger_generator_count_s4(trigger_generator_count_s4),
    .generator_arbiter_valid_s8(generator_arbiter_valid_s8),
    .arbiter_generator_ready_s8(arbiter_generator_ready_s8),
    .generator_parent_events(generator_parent_events)
);
