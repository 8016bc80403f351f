module cpf_arbiter
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // the shared configuration and control structs are read only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input cpf_cfg_t regs_all_cfg,
    input cpf_control_t ingest_all_control_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CHAIN_CONTEXTS-1:0] executor_arbiter_valid_s8,
    input cpf_candidate_t [CHAIN_CONTEXTS-1:0] executor_arbiter_candidate_s8,
    output logic [CHAIN_CONTEXTS-1:0] arbiter_executor_ready_s8,
    input logic stride_arbiter_valid_s8,
    input cpf_candidate_t stride_arbiter_candidate_s8,
    output logic arbiter_stride_ready_s8,
    input logic stream_arbiter_valid_s8,
    input cpf_candidate_t stream_arbiter_candidate_s8,
    output logic arbiter_stream_ready_s8,
    input logic spatial_arbiter_valid_s8,
    input cpf_candidate_t spatial_arbiter_candidate_s8,
    output logic arbiter_spatial_ready_s8,
    input logic l1_arbiter_feedback_valid_s0,
    input cpf_feedback_t l1_arbiter_feedback_s0,
    input logic l2_arbiter_feedback_valid_s0,
    input cpf_feedback_t l2_arbiter_feedback_s0,
    input logic [PRESSURE_W-1:0] mem_arbiter_pressure_s0,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [1:0] l1_arbiter_demand_valid_s0,
    input cpf_demand_t [1:0] l1_arbiter_demand_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic queue_arbiter_issued_valid_s12,
    input cpf_requester_e queue_arbiter_issued_requester_s12,
    output logic arbiter_queue_valid_s9,
    output cpf_candidate_t arbiter_queue_candidate_s9,
    output cpf_events_t arbiter_regs_events
);

  localparam int unsigned REQUESTERS = CHAIN_CONTEXTS + 3;
  localparam int unsigned INPUT_W = $clog2(REQUESTERS);
  localparam int unsigned REQUESTER_STRIDE = CHAIN_CONTEXTS;
  localparam int unsigned REQUESTER_STREAM = CHAIN_CONTEXTS + 1;
  localparam int unsigned REQUESTER_SPATIAL = CHAIN_CONTEXTS + 2;
  localparam int unsigned WINDOW_W = 8;
  localparam int unsigned USED_W = WINDOW_W + 1;
  localparam int unsigned PRIORITY_LEVELS = 1 << PRIORITY_W;
  localparam int unsigned SAMPLE_W = 6;
  localparam int unsigned SAMPLE_INC_W = $clog2(REQUESTERS + 1);

  typedef enum logic [1:0] {
    CLASS_LOW  = 2'd0,
    CLASS_MID  = 2'd1,
    CLASS_HIGH = 2'd2
  } accuracy_class_e;

  typedef enum logic [2:0] {
    ACTION_NONE          = 3'd0,
    ACTION_DEMOTE        = 3'd1,
    ACTION_THROTTLE      = 3'd2,
    ACTION_SAMPLE        = 3'd3,
    ACTION_SAMPLE_DEMOTE = 3'd4
  } pressure_action_e;

  // input registers
  logic [PRESSURE_W-1:0] pressure_q;
  logic l1_used_valid_q;
  cpf_engine_e l1_used_engine_q;
  logic l2_used_valid_q;
  cpf_engine_e l2_used_engine_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pressure_q <= '0;
      l1_used_valid_q <= 1'b0;
      l1_used_engine_q <= ENGINE_CORR;
      l2_used_valid_q <= 1'b0;
      l2_used_engine_q <= ENGINE_CORR;
    end else begin
      pressure_q <= mem_arbiter_pressure_s0;
      l1_used_valid_q <= l1_arbiter_feedback_valid_s0 &&
          (l1_arbiter_feedback_s0.kind == FEEDBACK_USED);
      l1_used_engine_q <= cpf_requester_engine(l1_arbiter_feedback_s0.requester);
      l2_used_valid_q <= l2_arbiter_feedback_valid_s0 &&
          (l2_arbiter_feedback_s0.kind == FEEDBACK_USED);
      l2_used_engine_q <= cpf_requester_engine(l2_arbiter_feedback_s0.requester);
    end
  end

  // accuracy windows
  logic [NUM_ENGINES-1:0][WINDOW_W-1:0] issued_count_q;
  logic [NUM_ENGINES-1:0][USED_W-1:0] used_count_q;
  accuracy_class_e [NUM_ENGINES-1:0] class_q;
  logic [NUM_ENGINES-1:0] window_end;
  logic [NUM_ENGINES-1:0][USED_W-1:0] used_total;
  accuracy_class_e [NUM_ENGINES-1:0] class_next;

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      logic [1:0] used_increment;
      logic [USED_W:0] used_sum;
      used_increment = {1'b0, l1_used_valid_q && (l1_used_engine_q == cpf_engine_e'(e))} +
          {1'b0, l2_used_valid_q && (l2_used_engine_q == cpf_engine_e'(e))};
      used_sum = {1'b0, used_count_q[e]} + {{(USED_W - 1) {1'b0}}, used_increment};
      used_total[e] = used_sum[USED_W] ? {USED_W{1'b1}} : used_sum[USED_W-1:0];
      window_end[e] = queue_arbiter_issued_valid_s12 &&
          (cpf_requester_engine(queue_arbiter_issued_requester_s12) == cpf_engine_e'(e)) && (&issued_count_q[e]);

      // the window closes at exactly 256 issued, so used*256 >= threshold*issued
      // reduces to used >= threshold
      if (used_total[e] >= {1'b0, regs_all_cfg.accuracy_high}) begin
        class_next[e] = CLASS_HIGH;
      end else if (used_total[e] < {1'b0, regs_all_cfg.accuracy_low}) begin
        class_next[e] = CLASS_LOW;
      end else begin
        class_next[e] = CLASS_MID;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_count_q <= '0;
      used_count_q   <= '0;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        class_q[e] <= CLASS_HIGH;
      end
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (queue_arbiter_issued_valid_s12 && (cpf_requester_engine(queue_arbiter_issued_requester_s12) == cpf_engine_e'(e)))
        begin
          issued_count_q[e] <= issued_count_q[e] + WINDOW_W'(1);
        end
        if (window_end[e]) begin
          used_count_q[e] <= '0;
          class_q[e] <= class_next[e];
        end else begin
          used_count_q[e] <= used_total[e];
        end
      end
    end
  end

  // pressure actions
  pressure_action_e [NUM_ENGINES-1:0] engine_action;

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      engine_action[e] = ACTION_NONE;
      case (pressure_q)
        2'd0: begin
          if (class_q[e] == CLASS_LOW) engine_action[e] = ACTION_SAMPLE;
        end
        2'd1: begin
          if (class_q[e] == CLASS_LOW) engine_action[e] = ACTION_SAMPLE_DEMOTE;
        end
        2'd2: begin
          if (class_q[e] == CLASS_LOW) engine_action[e] = ACTION_THROTTLE;
          else if (class_q[e] == CLASS_MID) engine_action[e] = ACTION_DEMOTE;
        end
        2'd3: begin
          if (class_q[e] == CLASS_HIGH) engine_action[e] = ACTION_DEMOTE;
          else engine_action[e] = ACTION_THROTTLE;
        end
        default: engine_action[e] = ACTION_NONE;
      endcase
    end
  end

  // requester view
  logic [REQUESTERS-1:0] request_valid;
  cpf_candidate_t [REQUESTERS-1:0] request_candidate;
  cpf_engine_e [REQUESTERS-1:0] request_engine;

  always_comb begin
    for (int r = 0; r < CHAIN_CONTEXTS; r++) begin
      request_valid[r] = executor_arbiter_valid_s8[r];
      request_candidate[r] = executor_arbiter_candidate_s8[r];
      request_engine[r] = ENGINE_CORR;
    end
    request_valid[REQUESTER_STRIDE] = stride_arbiter_valid_s8;
    request_candidate[REQUESTER_STRIDE] = stride_arbiter_candidate_s8;
    request_engine[REQUESTER_STRIDE] = ENGINE_STRIDE;
    request_valid[REQUESTER_STREAM] = stream_arbiter_valid_s8;
    request_candidate[REQUESTER_STREAM] = stream_arbiter_candidate_s8;
    request_engine[REQUESTER_STREAM] = ENGINE_STREAM;
    request_valid[REQUESTER_SPATIAL] = spatial_arbiter_valid_s8;
    request_candidate[REQUESTER_SPATIAL] = spatial_arbiter_candidate_s8;
    request_engine[REQUESTER_SPATIAL] = ENGINE_SPATIAL;
  end

  // low accuracy sampling
  // A LOW engine keeps one candidate in 64 at pressure 0 and 1, so that a garbage stream is
  // held near zero while its window can still close and lift the class again.
  logic [NUM_ENGINES-1:0][SAMPLE_W-1:0] sample_count_q;
  logic [NUM_ENGINES-1:0] engine_sampled;

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      engine_sampled[e] = (engine_action[e] == ACTION_SAMPLE) ||
          (engine_action[e] == ACTION_SAMPLE_DEMOTE);
    end
  end

  // classify candidates
  logic [REQUESTERS-1:0] request_stale;
  logic [REQUESTERS-1:0] request_disabled;
  logic [REQUESTERS-1:0] request_sampled;
  logic [REQUESTERS-1:0] request_throttled;
  logic [REQUESTERS-1:0] request_compete;
  logic [REQUESTERS-1:0][PRIORITY_W-1:0] request_priority;

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      request_stale[r] = ingest_all_control_s2.flush ||
          (request_candidate[r].ctx != ingest_all_control_s2.ctx) ||
          (request_candidate[r].priv != ingest_all_control_s2.priv) ||
          (ingest_all_control_s2.invalidate &&
           (request_candidate[r].ctx == ingest_all_control_s2.invalidate_ctx));
      request_disabled[r] = request_valid[r] && !request_stale[r] &&
          (!regs_all_cfg.enable || !regs_all_cfg.engine_enable[request_engine[r]]);
      request_sampled[r] = engine_sampled[request_engine[r]];
      request_throttled[r] = request_valid[r] && !request_stale[r] && !request_disabled[r] &&
          ((engine_action[request_engine[r]] == ACTION_THROTTLE) ||
           (request_sampled[r] && (sample_count_q[request_engine[r]] != '0)));
      request_compete[r] = request_valid[r] && !request_stale[r] && !request_disabled[r] &&
          !request_throttled[r];
      request_priority[r] = regs_all_cfg.engine_priority[request_engine[r]];
    end
  end

  // top priority class
  logic [PRIORITY_W-1:0] top_priority;
  logic [REQUESTERS-1:0] request_eligible;

  always_comb begin
    top_priority = '0;
    for (int p = 0; p < PRIORITY_LEVELS; p++) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        if (request_compete[r] && (request_priority[r] == PRIORITY_W'(p))) begin
          top_priority = PRIORITY_W'(p);
        end
      end
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      request_eligible[r] = request_compete[r] && (request_priority[r] == top_priority);
    end
  end

  // round robin among the top class
  logic [INPUT_W-1:0] pointer_q;
  logic [REQUESTERS-1:0] upper_eligible;
  logic [REQUESTERS-1:0] grant;
  logic [INPUT_W-1:0] grant_index;
  logic grant_valid;

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      upper_eligible[r] = request_eligible[r] && (INPUT_W'(r) >= pointer_q);
    end
    grant = '0;
    grant_index = '0;
    grant_valid = |request_eligible;
    if (|upper_eligible) begin
      for (int r = REQUESTERS - 1; r >= 0; r--) begin
        if (upper_eligible[r]) grant_index = INPUT_W'(r);
      end
    end else begin
      for (int r = REQUESTERS - 1; r >= 0; r--) begin
        if (request_eligible[r]) grant_index = INPUT_W'(r);
      end
    end
    if (grant_valid) grant[grant_index] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (grant_valid) begin
      pointer_q <= (grant_index == INPUT_W'(REQUESTERS - 1)) ? '0 : grant_index + 1'b1;
    end
  end

  // ready to every engine
  logic [REQUESTERS-1:0] request_ready;

  assign request_ready = grant | request_disabled | request_throttled;

  always_comb begin
    for (int r = 0; r < CHAIN_CONTEXTS; r++) begin
      arbiter_executor_ready_s8[r] = request_ready[r];
    end
  end

  assign arbiter_stride_ready_s8  = request_ready[REQUESTER_STRIDE];
  assign arbiter_stream_ready_s8  = request_ready[REQUESTER_STREAM];
  assign arbiter_spatial_ready_s8 = request_ready[REQUESTER_SPATIAL];

  logic [REQUESTERS-1:0] request_consumed;
  logic [NUM_ENGINES-1:0][SAMPLE_INC_W-1:0] sample_increment;

  assign request_consumed = grant | request_throttled;

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      sample_increment[e] = '0;
      for (int r = 0; r < REQUESTERS; r++) begin
        if (request_consumed[r] && request_sampled[r] && (request_engine[r] == cpf_engine_e'(e)))
        begin
          sample_increment[e] = sample_increment[e] + SAMPLE_INC_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_count_q <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (!engine_sampled[e]) begin
          sample_count_q[e] <= '0;
        end else if (sample_increment[e] != '0) begin
          sample_count_q[e] <= sample_count_q[e] + SAMPLE_W'(sample_increment[e]);
        end
      end
    end
  end

  // demotion of the granted candidate
  cpf_candidate_t grant_candidate;
  logic grant_hop_demoted;

  always_comb begin
    grant_candidate   = request_candidate[grant_index];
    grant_hop_demoted = 1'b0;
    if ((engine_action[request_engine[grant_index]] == ACTION_DEMOTE) ||
        (engine_action[request_engine[grant_index]] == ACTION_SAMPLE_DEMOTE)) begin
      grant_candidate.level = LEVEL_L2;
      grant_hop_demoted = grant_candidate.hop_valid;
      grant_candidate.hop_valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arbiter_queue_valid_s9 <= 1'b0;
    end else begin
      arbiter_queue_valid_s9 <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      arbiter_queue_candidate_s9 <= grant_candidate;
    end
  end

  // events
  cpf_events_t events_next;

  always_comb begin
    events_next = '0;
    events_next[EV_DISABLED] = EVENT_INC_W'($countones(request_disabled));
    events_next[EV_THROTTLED] = EVENT_INC_W'($countones(request_throttled));
    events_next[EV_HOP_DEMOTED] = EVENT_INC_W'(grant_valid && grant_hop_demoted);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arbiter_regs_events <= '0;
    end else begin
      arbiter_regs_events <= events_next;
    end
  end

endmodule
