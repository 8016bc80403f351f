module cpf_formal_issue_ledger
  import cpf_pkg::*;
#(
    parameter int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] trigger_issue_valid,
    input logic work_valid_q,
    input logic [LANES-1:0] fifo_count,
    input logic issue_arbiter_valid_s8,
    input logic arbiter_issue_ready_s8,
    input cpf_events_t issue_parent_events
);

  localparam int unsigned LEDGER_W = 6;

  // candidates offered, granted and counted as dropped
  logic [LEDGER_W-1:0] offered;
  logic [LEDGER_W-1:0] counted;
  logic granted;
  logic [LEDGER_W-1:0] outstanding_q;
  logic [LEDGER_W-1:0] held;

  always_comb begin
    offered = '0;
    held = LEDGER_W'(work_valid_q) + LEDGER_W'(issue_arbiter_valid_s8);
    for (int lane = 0; lane < LANES; lane++) begin
      offered += LEDGER_W'(trigger_issue_valid[lane]);
      held += LEDGER_W'(fifo_count[lane]);
    end
    counted = LEDGER_W'(issue_parent_events[EV_ENGINE_FULL]) +
        LEDGER_W'(issue_parent_events[EV_FLUSHED]) +
        LEDGER_W'(issue_parent_events[EV_LOAD_SILENCED]);
    granted = issue_arbiter_valid_s8 && arbiter_issue_ready_s8;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + offered - counted - LEDGER_W'(granted);
    end
  end

  always_comb begin
    if (rst_n) begin
      granted_or_counted_a : assert (outstanding_q == held);
      no_extra_grant_a : assert (outstanding_q + offered >= counted + LEDGER_W'(granted));
      capacity_a : assert (outstanding_q <= LEDGER_W'(LANES + 2));
    end
  end

endmodule

bind cpf_baseline_issue cpf_formal_issue_ledger #(
    .LANES(LANES)
) u_ledger (
    .clk(clk),
    .rst_n(rst_n),
    .trigger_issue_valid(trigger_issue_valid),
    .work_valid_q(work_valid_q),
    .fifo_count(fifo_count),
    .issue_arbiter_valid_s8(issue_arbiter_valid_s8),
    .arbiter_issue_ready_s8(arbiter_issue_ready_s8),
    .issue_parent_events(issue_parent_events)
);
