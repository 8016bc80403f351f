module cpf_formal_arbiter
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic regs_arbiter_cfg_write,
    input cpf_cfg_t regs_arbiter_cfg_written,
    input cpf_control_t ingest_arbiter_control_s1,
    input logic [CHAIN_CONTEXTS-1:0] executor_arbiter_valid_s8,
    input cpf_candidate_t [CHAIN_CONTEXTS-1:0] executor_arbiter_candidate_s8,
    input logic stride_arbiter_valid_s8,
    input cpf_candidate_t stride_arbiter_candidate_s8,
    input logic stream_arbiter_valid_s8,
    input cpf_candidate_t stream_arbiter_candidate_s8,
    input logic spatial_arbiter_valid_s8,
    input cpf_candidate_t spatial_arbiter_candidate_s8,
    input logic l1_arbiter_feedback_valid_s0,
    input cpf_feedback_t l1_arbiter_feedback_s0,
    input logic l2_arbiter_feedback_valid_s0,
    input cpf_feedback_t l2_arbiter_feedback_s0,
    input logic [PRESSURE_W-1:0] mem_arbiter_pressure_s0,
    input logic [1:0] l1_arbiter_demand_valid_s0,
    input cpf_demand_t [1:0] l1_arbiter_demand_s0,
    input logic queue_arbiter_issued_valid_s12,
    input cpf_requester_e queue_arbiter_issued_requester_s12
);

  localparam int unsigned REQUESTERS = CHAIN_CONTEXTS + 3;
  localparam int unsigned WAIT_W = $clog2(REQUESTERS + 1);
  localparam int unsigned POINTER_W = $clog2(REQUESTERS);
  localparam int unsigned STEP_W = $clog2(CHAIN_CONTEXTS + 1);
  localparam logic [SHADOW_SAMPLE_W-1:0] SAMPLE_IDLE = '1;

  logic [CHAIN_CONTEXTS-1:0] arbiter_executor_ready_s8;
  logic arbiter_stride_ready_s8;
  logic arbiter_stream_ready_s8;
  logic arbiter_spatial_ready_s8;
  logic arbiter_queue_valid_s9;
  cpf_candidate_t arbiter_queue_candidate_s9;
  cpf_events_t arbiter_regs_events;

  cpf_arbiter u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .regs_arbiter_cfg_write(regs_arbiter_cfg_write),
      .regs_arbiter_cfg_written(regs_arbiter_cfg_written),
      .ingest_arbiter_control_s1(ingest_arbiter_control_s1),
      .executor_arbiter_valid_s8(executor_arbiter_valid_s8),
      .executor_arbiter_candidate_s8(executor_arbiter_candidate_s8),
      .arbiter_executor_ready_s8(arbiter_executor_ready_s8),
      .stride_arbiter_valid_s8(stride_arbiter_valid_s8),
      .stride_arbiter_candidate_s8(stride_arbiter_candidate_s8),
      .arbiter_stride_ready_s8(arbiter_stride_ready_s8),
      .stream_arbiter_valid_s8(stream_arbiter_valid_s8),
      .stream_arbiter_candidate_s8(stream_arbiter_candidate_s8),
      .arbiter_stream_ready_s8(arbiter_stream_ready_s8),
      .spatial_arbiter_valid_s8(spatial_arbiter_valid_s8),
      .spatial_arbiter_candidate_s8(spatial_arbiter_candidate_s8),
      .arbiter_spatial_ready_s8(arbiter_spatial_ready_s8),
      .l1_arbiter_feedback_valid_s0(l1_arbiter_feedback_valid_s0),
      .l1_arbiter_feedback_s0(l1_arbiter_feedback_s0),
      .l2_arbiter_feedback_valid_s0(l2_arbiter_feedback_valid_s0),
      .l2_arbiter_feedback_s0(l2_arbiter_feedback_s0),
      .mem_arbiter_pressure_s0(mem_arbiter_pressure_s0),
      .l1_arbiter_demand_valid_s0(l1_arbiter_demand_valid_s0),
      .l1_arbiter_demand_s0(l1_arbiter_demand_s0),
      .queue_arbiter_issued_valid_s12(queue_arbiter_issued_valid_s12),
      .queue_arbiter_issued_requester_s12(queue_arbiter_issued_requester_s12),
      .arbiter_queue_valid_s9(arbiter_queue_valid_s9),
      .arbiter_queue_candidate_s9(arbiter_queue_candidate_s9),
      .arbiter_regs_events(arbiter_regs_events)
  );

  logic [REQUESTERS-1:0] valid;
  logic [REQUESTERS-1:0] ready;
  logic [REQUESTERS-1:0] eligible;
  logic [REQUESTERS-1:0] grant;
  logic [REQUESTERS-1:0][WAIT_W-1:0] wait_q;
  logic grant_any_q;
  logic [REQUESTERS-1:0] shadow_pick;
  cpf_requester_e [REQUESTERS-1:0] requester;
  logic [NUM_REQUESTERS-1:0] low;
  logic [NUM_REQUESTERS-1:0] high;
  logic [NUM_REQUESTERS-1:0] window_end;
  logic [NUM_REQUESTERS-1:0] low_q;
  logic [NUM_REQUESTERS-1:0] high_q;
  logic [NUM_REQUESTERS-1:0] window_end_q;
  logic [REQUESTERS-1:0] shadow_low;
  logic [REQUESTERS-1:0] shadow_eligible;
  logic [POINTER_W-1:0] shadow_pointer;
  logic [REQUESTERS-1:0] shadow_first;
  logic [REQUESTERS-1:0][WAIT_W-1:0] shadow_wait_q;
  logic [NUM_REQUESTERS-1:0][SHADOW_SAMPLE_W-1:0] sample_state;
  logic [NUM_REQUESTERS-1:0][SHADOW_SAMPLE_W-1:0] sample_state_q;
  logic [NUM_REQUESTERS-1:0][STEP_W-1:0] sample_candidates;
  logic [NUM_REQUESTERS-1:0][STEP_W-1:0] sample_candidates_q;
  logic [NUM_REQUESTERS-1:0] sample_turn;
  logic [NUM_REQUESTERS-1:0] sample_loser;
  logic [NUM_REQUESTERS-1:0] sample_loser_q;

  assign valid = {
    spatial_arbiter_valid_s8,
    stream_arbiter_valid_s8,
    stride_arbiter_valid_s8,
    executor_arbiter_valid_s8
  };
  assign ready = {
    arbiter_spatial_ready_s8,
    arbiter_stream_ready_s8,
    arbiter_stride_ready_s8,
    arbiter_executor_ready_s8
  };
  assign eligible = u_arbiter.request_eligible;
  assign grant = u_arbiter.grant;
  assign shadow_pick = u_arbiter.shadow_pick;
  assign requester = u_arbiter.request_requester;
  assign low = u_arbiter.requester_low;
  assign high = u_arbiter.requester_high;
  assign window_end = u_arbiter.requester_issue_end | u_arbiter.requester_shadow_end;
  assign shadow_low = u_arbiter.request_low;
  assign shadow_pointer = u_arbiter.shadow_pointer_q;
  assign sample_state = u_arbiter.requester_sample_state;

  function automatic logic [SHADOW_SAMPLE_W-1:0] sample_shift(
      input logic [SHADOW_SAMPLE_W-1:0] state, input logic [STEP_W-1:0] steps);
    logic [SHADOW_SAMPLE_W-1:0] shifted;
    shifted = state;
    for (int step = 0; step < CHAIN_CONTEXTS; step++) begin
      if (STEP_W'(step) < steps) begin
        shifted = {shifted[5:0], shifted[6] ^ shifted[5]};
      end
    end
    return shifted;
  endfunction

  // eligible shadow candidates, the first of them from the pointer, and each requester's losers
  always_comb begin
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      sample_turn[r] = sample_state[r][6:3] == 4'hf;
    end
    for (int index = 0; index < REQUESTERS; index++) begin
      shadow_eligible[index] = shadow_low[index] && sample_turn[requester[index]];
    end
    shadow_first = '0;
    for (int offset = REQUESTERS - 1; offset >= 0; offset--) begin
      if (shadow_eligible[(32'(shadow_pointer)+offset)%REQUESTERS]) begin
        shadow_first = '0;
        shadow_first[(32'(shadow_pointer)+offset)%REQUESTERS] = 1'b1;
      end
    end
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      logic sampled;
      logic entered;
      sample_candidates[r] = '0;
      sampled = 1'b0;
      entered = 1'b0;
      for (int index = 0; index < REQUESTERS; index++) begin
        if (shadow_low[index] && (requester[index] == cpf_requester_e'(r))) begin
          sample_candidates[r] = sample_candidates[r] + 1'b1;
          sampled = sampled | shadow_eligible[index];
          entered = entered | shadow_first[index];
        end
      end
      sample_loser[r] = sampled && !entered;
    end
  end

  // cycles each requester has stayed in the top class without a grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      grant_any_q <= 1'b0;
      low_q <= '0;
      high_q <= '1;
      window_end_q <= '0;
      shadow_wait_q <= '0;
      sample_state_q <= '0;
      sample_candidates_q <= '0;
      sample_loser_q <= '0;
    end else begin
      sample_state_q <= sample_state;
      sample_candidates_q <= sample_candidates;
      sample_loser_q <= sample_loser;
      for (int index = 0; index < REQUESTERS; index++) begin
        if (shadow_eligible[index] && !shadow_pick[index]) begin
          shadow_wait_q[index] <= (shadow_wait_q[index] == '1) ? shadow_wait_q[index] :
              shadow_wait_q[index] + 1'b1;
        end else begin
          shadow_wait_q[index] <= '0;
        end
      end
      grant_any_q <= grant != '0;
      low_q <= low;
      high_q <= high;
      window_end_q <= window_end;
      for (int index = 0; index < REQUESTERS; index++) begin
        if (eligible[index] && !grant[index]) begin
          wait_q[index] <= (wait_q[index] == '1) ? wait_q[index] : wait_q[index] + 1'b1;
        end else begin
          wait_q[index] <= '0;
        end
      end
    end
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      grant_single_a : assert ($countones(grant) <= 1);
      grant_eligible_a : assert ((grant & ~eligible) == '0);
      grant_ready_a : assert ((grant & ~ready) == '0);
      ready_valid_a : assert ((ready & ~valid) == '0);
      grant_progress_a : assert ((eligible == '0) || (grant != '0));
      queue_valid_a : assert (arbiter_queue_valid_s9 == grant_any_q);
      shadow_single_a : assert ($countones(shadow_pick) <= 1);
      shadow_ready_a : assert ((shadow_pick & ~ready) == '0);
      shadow_grant_a : assert ((shadow_pick & grant) == '0);
      shadow_pointer_a : assert (shadow_pointer < POINTER_W'(REQUESTERS));
      shadow_first_a : assert (shadow_pick == shadow_first);
    end
  end

  // no grant to a low requester
  for (genvar index = 0; index < REQUESTERS; index++) begin : g_low
    always_comb begin
      if (rst_n && grant[index]) begin
        grant_low_a : assert (!low[requester[index]]);
      end
    end
  end

  // classes move only at window ends
  for (genvar r = 0; r < NUM_REQUESTERS; r++) begin : g_class
    always_comb begin
      if (rst_n) begin
        class_single_a : assert (!(low[r] && high[r]));
        if (!window_end_q[r]) begin
          class_stable_a : assert ((low[r] == low_q[r]) && (high[r] == high_q[r]));
        end
      end
    end
  end

  for (genvar index = 0; index < REQUESTERS; index++) begin : g_wait
    always_comb begin
      if (rst_n) begin
        wait_bound_a : assert (wait_q[index] < WAIT_W'(REQUESTERS));
        shadow_wait_a : assert (shadow_wait_q[index] < WAIT_W'(REQUESTERS));
      end
    end
  end

  // sample states: all ones outside LOW, held for an eligible loser, else one step a candidate
  for (genvar r = 0; r < NUM_REQUESTERS; r++) begin : g_sample
    always_comb begin
      if (rst_n) begin
        sample_idle_a : assert (low[r] || (sample_state[r] == SAMPLE_IDLE));
        if (low[r] && !low_q[r]) begin
          sample_enter_a : assert (sample_state[r] == SAMPLE_IDLE);
        end
        if (low[r] && low_q[r] && sample_loser_q[r]) begin
          sample_hold_a : assert (sample_state[r] == sample_state_q[r]);
        end
        if (low[r] && low_q[r] && !sample_loser_q[r]) begin
          sample_step_a :
          assert (sample_state[r] == sample_shift(sample_state_q[r], sample_candidates_q[r]));
        end
      end
    end
  end

endmodule
