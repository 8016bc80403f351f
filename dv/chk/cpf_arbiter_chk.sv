module cpf_arbiter_chk
  import cpf_pkg::*;
#(
    parameter int unsigned INPUTS = CHAIN_CONTEXTS + 3
) (
    input logic clk,
    input logic rst_n,
    input logic [INPUTS-1:0] request_valid,
    input logic [INPUTS-1:0] request_eligible,
    input logic [INPUTS-1:0] request_disabled,
    input logic [INPUTS-1:0] request_throttled,
    input logic [INPUTS-1:0] request_ready,
    input logic [INPUTS-1:0] request_low,
    input logic [INPUTS-1:0] request_sample,
    input cpf_requester_e [INPUTS-1:0] request_requester,
    input logic [INPUTS-1:0] grant,
    input logic grant_valid,
    input logic [INPUTS-1:0] shadow_pick,
    input logic shadow_valid,
    input logic arbiter_queue_valid_s9,
    input logic [NUM_REQUESTERS-1:0] requester_low,
    input logic [NUM_REQUESTERS-1:0] requester_high,
    input logic [NUM_REQUESTERS-1:0] requester_sample_turn,
    input logic [NUM_REQUESTERS-1:0] requester_issue_end,
    input logic [NUM_REQUESTERS-1:0] requester_shadow_end
);

  localparam int unsigned WAIT_W = $clog2(INPUTS + 2);

  logic [INPUTS-1:0][WAIT_W-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int i = 0; i < INPUTS; i++) begin
        if (request_eligible[i] && !grant[i]) begin
          wait_q[i] <= (&wait_q[i]) ? wait_q[i] : wait_q[i] + 1'b1;
        end else begin
          wait_q[i] <= '0;
        end
      end
    end
  end

  // one grant a cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (|grant));

  assert property (@(posedge clk) disable iff (!rst_n) (|request_eligible) |-> grant_valid);

  // grants only to eligible requesters
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request_eligible) == '0);

  // dropped candidates never reach the queue
  assert property (@(posedge clk) disable iff (!rst_n)
                   (grant & (request_disabled | request_throttled | shadow_pick)) == '0);

  assert property (@(posedge clk) disable iff (!rst_n) (request_ready & ~request_valid) == '0);

  assert property (@(posedge clk) disable iff (!rst_n) arbiter_queue_valid_s9 == $past(
      grant_valid
  ));

  // a low requester is never granted, and every low candidate is taken in its cycle
  for (genvar i = 0; i < INPUTS; i++) begin : g_low
    assert property (@(posedge clk) disable iff (!rst_n)
                     grant[i] |-> !requester_low[request_requester[i]]);

    assert property (@(posedge clk) disable iff (!rst_n) request_low[i] |-> request_ready[i]);

    assert property (@(posedge clk) disable iff (!rst_n)
                     shadow_pick[i] |->
                     (request_sample[i] && request_low[i] &&
                      requester_sample_turn[request_requester[i]]));
  end

  // one shadow insert a cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(shadow_pick));

  assert property (@(posedge clk) disable iff (!rst_n) shadow_valid == (|shadow_pick));

  assert property (@(posedge clk) disable iff (!rst_n) (|request_sample) |-> shadow_valid);

  // classes change only at window ends, and a shadow window only lifts low to mid
  logic [NUM_REQUESTERS-1:0] low_q;
  logic [NUM_REQUESTERS-1:0] high_q;
  logic [NUM_REQUESTERS-1:0] window_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q <= '0;
      high_q <= '1;
      window_end_q <= '0;
    end else begin
      low_q <= requester_low;
      high_q <= requester_high;
      window_end_q <= requester_issue_end | requester_shadow_end;
    end
  end

  for (genvar r = 0; r < NUM_REQUESTERS; r++) begin : g_class
    assert property (@(posedge clk) disable iff (!rst_n) !(requester_low[r] && requester_high[r]));

    assert property (@(posedge clk) disable iff (!rst_n)
                     !(requester_issue_end[r] && requester_shadow_end[r]));

    assert property (@(posedge clk) disable iff (!rst_n)
                     !window_end_q[r] |->
                     ((requester_low[r] == low_q[r]) && (requester_high[r] == high_q[r])));

    assert property (@(posedge clk) disable iff (!rst_n)
                     requester_shadow_end[r] |=> !requester_high[r]);

    assert property (@(posedge clk) disable iff (!rst_n)
                     requester_shadow_end[r] |-> requester_low[r]);

    assert property (@(posedge clk) disable iff (!rst_n)
                     requester_issue_end[r] |-> !requester_low[r]);
  end

  // bounded wait among the top priority class
  for (genvar i = 0; i < INPUTS; i++) begin : g_wait
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[i] < WAIT_W'(INPUTS));
  end

endmodule

bind cpf_arbiter cpf_arbiter_chk u_arbiter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .request_valid(request_valid),
    .request_eligible(request_eligible),
    .request_disabled(request_disabled),
    .request_throttled(request_throttled),
    .request_ready(request_ready),
    .request_low(request_low),
    .request_sample(request_sample),
    .request_requester(request_requester),
    .grant(grant),
    .grant_valid(grant_valid),
    .shadow_pick(shadow_pick),
    .shadow_valid(shadow_valid),
    .arbiter_queue_valid_s9(arbiter_queue_valid_s9),
    .requester_low(requester_low),
    .requester_high(requester_high),
    .requester_sample_turn(requester_sample_turn),
    .requester_issue_end(requester_issue_end),
    .requester_shadow_end(requester_shadow_end)
);
