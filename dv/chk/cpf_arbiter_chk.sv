module cpf_arbiter_chk
  import cpf_pkg::*;
#(
    parameter int unsigned INPUTS = CHAIN_CONTEXTS + 3
) (
    input logic clk,
    input logic rst_n,
    input logic [INPUTS-1:0] request_valid,
    input logic [INPUTS-1:0] request_eligible,
    input logic [INPUTS-1:0] request_compete,
    input logic [INPUTS-1:0][PRIORITY_W-1:0] request_priority,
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
    input logic [$clog2(INPUTS)-1:0] shadow_pointer_q,
    input logic arbiter_queue_valid_s9,
    input logic [NUM_REQUESTERS-1:0] requester_low,
    input logic [NUM_REQUESTERS-1:0] requester_high,
    input logic [NUM_REQUESTERS-1:0] requester_sample_turn,
    input logic [NUM_REQUESTERS-1:0][SHADOW_SAMPLE_W-1:0] requester_sample_state,
    input logic [NUM_REQUESTERS-1:0] requester_issue_end,
    input logic [NUM_REQUESTERS-1:0] requester_shadow_end
);

  localparam int unsigned WAIT_W = $clog2(INPUTS + 2);
  localparam int unsigned POINTER_W = $clog2(INPUTS);
  localparam logic [SHADOW_SAMPLE_W-1:0] SAMPLE_IDLE = '1;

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

  // the eligible inputs are the competing inputs of the highest priority among them
  logic [PRIORITY_W-1:0] top_priority;
  logic [INPUTS-1:0] top_class;

  always_comb begin
    top_priority = '0;
    for (int i = 0; i < INPUTS; i++) begin
      if (request_compete[i] && (request_priority[i] > top_priority)) begin
        top_priority = request_priority[i];
      end
    end
    for (int i = 0; i < INPUTS; i++) begin
      top_class[i] = request_compete[i] && (request_priority[i] == top_priority);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) request_eligible == top_class);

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

  // sample states and shadow pointer, stepped one candidate at a time
  function automatic logic [SHADOW_SAMPLE_W-1:0] sample_shift(
      input logic [SHADOW_SAMPLE_W-1:0] state);
    return {state[5:0], state[6] ^ state[5]};
  endfunction

  logic [NUM_REQUESTERS-1:0][SHADOW_SAMPLE_W-1:0] model_state_q;
  logic [POINTER_W-1:0] model_pointer_q;
  logic [NUM_REQUESTERS-1:0] model_turn;
  logic [INPUTS-1:0] model_eligible;
  logic [INPUTS-1:0] model_pick;
  logic [POINTER_W-1:0] model_pointer_next;
  logic [NUM_REQUESTERS-1:0][SHADOW_SAMPLE_W-1:0] model_state_next;

  always_comb begin
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      model_turn[r] = model_state_q[r][6:3] == 4'hf;
    end
    for (int i = 0; i < INPUTS; i++) begin
      model_eligible[i] = request_low[i] && model_turn[request_requester[i]];
    end

    model_pick = '0;
    model_pointer_next = model_pointer_q;
    for (int k = INPUTS - 1; k >= 0; k--) begin
      int unsigned index;
      index = (int'(model_pointer_q) + k) % INPUTS;
      if (model_eligible[index]) begin
        model_pick = '0;
        model_pick[index] = 1'b1;
        model_pointer_next = POINTER_W'((index + 1) % INPUTS);
      end
    end

    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      int unsigned candidates;
      int unsigned entered;
      candidates = 0;
      entered = 0;
      for (int i = 0; i < INPUTS; i++) begin
        if (request_low[i] && (request_requester[i] == cpf_requester_e'(r))) begin
          candidates++;
          entered += int'(model_pick[i]);
        end
      end
      model_state_next[r] = model_state_q[r];
      if (!(model_turn[r] && (candidates != 0) && (entered == 0))) begin
        for (int unsigned c = 0; c < candidates; c++) begin
          model_state_next[r] = sample_shift(model_state_next[r]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_state_q   <= {NUM_REQUESTERS{SAMPLE_IDLE}};
      model_pointer_q <= '0;
    end else begin
      model_pointer_q <= model_pointer_next;
      for (int r = 0; r < NUM_REQUESTERS; r++) begin
        if (requester_low[r]) begin
          model_state_q[r] <= model_state_next[r];
        end else begin
          model_state_q[r] <= SAMPLE_IDLE;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) shadow_pick == model_pick);

  assert property (@(posedge clk) disable iff (!rst_n) shadow_pointer_q == model_pointer_q);

  assert property (@(posedge clk) disable iff (!rst_n) shadow_pointer_q < POINTER_W'(INPUTS));

  for (genvar r = 0; r < NUM_REQUESTERS; r++) begin : g_sample
    logic [INPUTS-1:0] requester_input;
    logic eligible_loser;

    always_comb begin
      for (int i = 0; i < INPUTS; i++) begin
        requester_input[i] = request_requester[i] == cpf_requester_e'(r);
      end
    end

    assign eligible_loser = |(request_sample & requester_input) && !(|(shadow_pick & requester_input));

    assert property (@(posedge clk) disable iff (!rst_n)
                     requester_low[r] |-> (requester_sample_state[r] == model_state_q[r]));

    assert property (@(posedge clk) disable iff (!rst_n)
                     !requester_low[r] |-> (requester_sample_state[r] == SAMPLE_IDLE));

    assert property (@(posedge clk) disable iff (!rst_n)
                     requester_sample_turn[r] == (requester_sample_state[r][6:3] == 4'hf));

    // A requester whose eligible candidates all lose keeps its turn. The previous values
    // are registered here because Verilator takes $past of a signal declared in a generate
    // block from the block's first iteration.
    logic eligible_loser_q;
    logic [SHADOW_SAMPLE_W-1:0] sample_state_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eligible_loser_q <= 1'b0;
        sample_state_q   <= SAMPLE_IDLE;
      end else begin
        eligible_loser_q <= eligible_loser;
        sample_state_q   <= requester_sample_state[r];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     (eligible_loser_q && requester_low[r]) |->
                     (requester_sample_state[r] == sample_state_q));
  end

  // an input that keeps an eligible candidate enters within seven cycles
  logic [INPUTS-1:0][WAIT_W-1:0] shadow_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wait_q <= '0;
    end else begin
      for (int i = 0; i < INPUTS; i++) begin
        if (request_sample[i] && !shadow_pick[i]) begin
          shadow_wait_q[i] <= (&shadow_wait_q[i]) ? shadow_wait_q[i] : shadow_wait_q[i] + 1'b1;
        end else begin
          shadow_wait_q[i] <= '0;
        end
      end
    end
  end

  for (genvar i = 0; i < INPUTS; i++) begin : g_shadow_wait
    assert property (@(posedge clk) disable iff (!rst_n) shadow_wait_q[i] < WAIT_W'(INPUTS));
  end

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
    .request_compete(request_compete),
    .request_priority(request_priority),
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
    .shadow_pointer_q(shadow_pointer_q),
    .arbiter_queue_valid_s9(arbiter_queue_valid_s9),
    .requester_low(requester_low),
    .requester_high(requester_high),
    .requester_sample_turn(requester_sample_turn),
    .requester_sample_state(requester_sample_state),
    .requester_issue_end(requester_issue_end),
    .requester_shadow_end(requester_shadow_end)
);
