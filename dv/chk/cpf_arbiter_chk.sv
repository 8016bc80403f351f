module cpf_arbiter_chk
  import cpf_pkg::*;
#(
    parameter int unsigned REQUESTERS = CHAIN_CONTEXTS + 3,
    parameter int unsigned SAMPLE_W   = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [REQUESTERS-1:0] request_valid,
    input logic [REQUESTERS-1:0] request_eligible,
    input logic [REQUESTERS-1:0] request_disabled,
    input logic [REQUESTERS-1:0] request_throttled,
    input logic [REQUESTERS-1:0] request_ready,
    input logic [REQUESTERS-1:0] grant,
    input logic grant_valid,
    input logic arbiter_queue_valid_s9,
    input cpf_engine_e [REQUESTERS-1:0] request_engine,
    input logic [REQUESTERS-1:0] request_sampled,
    input logic [NUM_ENGINES-1:0][SAMPLE_W-1:0] sample_count_q
);

  localparam int unsigned WAIT_W = $clog2(REQUESTERS + 2);

  logic [REQUESTERS-1:0][WAIT_W-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int r = 0; r < REQUESTERS; r++) begin
        if (request_eligible[r] && !grant[r]) begin
          wait_q[r] <= (&wait_q[r]) ? wait_q[r] : wait_q[r] + 1'b1;
        end else begin
          wait_q[r] <= '0;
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
                   (grant & (request_disabled | request_throttled)) == '0);

  assert property (@(posedge clk) disable iff (!rst_n) (request_ready & ~request_valid) == '0);

  assert property (@(posedge clk) disable iff (!rst_n) arbiter_queue_valid_s9 == $past(
      grant_valid
  ));

  // a sampled candidate competes only at count zero
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_sample
    assert property (@(posedge clk) disable iff (!rst_n)
                     (request_eligible[r] && request_sampled[r]) |->
                     (sample_count_q[request_engine[r]] == '0));
  end

  // bounded wait among the top priority class
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_wait
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[r] < WAIT_W'(REQUESTERS));
  end

endmodule

bind cpf_arbiter cpf_arbiter_chk #(
    .SAMPLE_W(SAMPLE_W)
) u_arbiter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .request_valid(request_valid),
    .request_eligible(request_eligible),
    .request_disabled(request_disabled),
    .request_throttled(request_throttled),
    .request_ready(request_ready),
    .grant(grant),
    .grant_valid(grant_valid),
    .arbiter_queue_valid_s9(arbiter_queue_valid_s9),
    .request_engine(request_engine),
    .request_sampled(request_sampled),
    .sample_count_q(sample_count_q)
);
