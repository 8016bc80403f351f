module cpf_arbiter
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // the shared configuration and control structs are read only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input logic regs_arbiter_cfg_write,
    input cpf_cfg_t regs_arbiter_cfg_written,
    input cpf_control_t ingest_arbiter_control_s1,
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
    // the load ID of a feedback event is read by the stride engine only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic l1_arbiter_feedback_valid_s0,
    input cpf_feedback_t l1_arbiter_feedback_s0,
    input logic l2_arbiter_feedback_valid_s0,
    input cpf_feedback_t l2_arbiter_feedback_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [PRESSURE_W-1:0] mem_arbiter_pressure_s0,
    input logic [DEMAND_LANES-1:0] l1_arbiter_demand_valid_s0,
    input cpf_demand_t [DEMAND_LANES-1:0] l1_arbiter_demand_s0,
    input logic queue_arbiter_issued_valid_s12,
    input cpf_requester_e queue_arbiter_issued_requester_s12,
    output logic arbiter_queue_valid_s9,
    output cpf_candidate_t arbiter_queue_candidate_s9,
    output cpf_events_t arbiter_regs_events
);

  localparam int unsigned INPUTS = CHAIN_CONTEXTS + 3;
  localparam int unsigned INPUT_W = $clog2(INPUTS);
  localparam int unsigned INPUT_STRIDE = CHAIN_CONTEXTS;
  localparam int unsigned INPUT_STREAM = CHAIN_CONTEXTS + 1;
  localparam int unsigned INPUT_SPATIAL = CHAIN_CONTEXTS + 2;
  localparam int unsigned SAMPLE_STEP_W = $clog2(CHAIN_CONTEXTS + 1);
  localparam int unsigned USE_STEP_W = $clog2(SHADOW_ENTRIES + 1);
  localparam int unsigned FEEDBACK_PORTS = 2;
  localparam int unsigned USED_STEP_W = $clog2(FEEDBACK_PORTS + 1);

  typedef enum logic [1:0] {
    ACTION_ISSUE  = 2'd0,
    ACTION_DEMOTE = 2'd1,
    ACTION_DROP   = 2'd2,
    ACTION_SHADOW = 2'd3
  } pressure_action_e;

  localparam logic [PRESSURE_W-1:0] PRESSURE_HIGH = 2'd2;
  localparam logic [PRESSURE_W-1:0] PRESSURE_SATURATED = 2'd3;

  // input registers
  logic [PRESSURE_W-1:0] pressure_q;
  logic l1_used_valid_q;
  cpf_requester_e l1_used_requester_q;
  logic l2_used_valid_q;
  cpf_requester_e l2_used_requester_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pressure_q <= '0;
      l1_used_valid_q <= 1'b0;
      l1_used_requester_q <= REQ_CORR_DEMAND;
      l2_used_valid_q <= 1'b0;
      l2_used_requester_q <= REQ_CORR_DEMAND;
    end else begin
      pressure_q <= mem_arbiter_pressure_s0;
      l1_used_valid_q <= l1_arbiter_feedback_valid_s0 &&
          (l1_arbiter_feedback_s0.kind == FEEDBACK_USED);
      l1_used_requester_q <= l1_arbiter_feedback_s0.requester;
      l2_used_valid_q <= l2_arbiter_feedback_valid_s0 &&
          (l2_arbiter_feedback_s0.kind == FEEDBACK_USED);
      l2_used_requester_q <= l2_arbiter_feedback_s0.requester;
    end
  end

  // own copy of the control broadcast, read only in its stale fields
  /* verilator lint_off UNUSEDSIGNAL */
  cpf_control_t control_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_s2 <= CONTROL_RESET;
    end else begin
      control_s2 <= ingest_arbiter_control_s1;
    end
  end

  // own copy of the configuration, loaded with the registers
  // The broadcast configuration drives every unit, and its load is too slow for the grant and
  // the ready outputs, so the copy is taken from the completing write and the engine enables
  // are combined ahead.
  localparam cpf_cfg_t CFG_RESET = cpf_cfg_reset();

  logic [NUM_ENGINES-1:0] engine_on_q;
  logic [NUM_ENGINES-1:0][PRIORITY_W-1:0] engine_priority_q;
  logic [ACCURACY_W-1:0] accuracy_high_q;
  logic [ACCURACY_W-1:0] accuracy_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_on_q <= CFG_RESET.enable ? CFG_RESET.engine_enable : '0;
      engine_priority_q <= CFG_RESET.engine_priority;
      accuracy_high_q <= CFG_RESET.accuracy_high;
      accuracy_low_q <= CFG_RESET.accuracy_low;
    end else if (regs_arbiter_cfg_write) begin
      engine_on_q <= regs_arbiter_cfg_written.enable ? regs_arbiter_cfg_written.engine_enable : '0;
      engine_priority_q <= regs_arbiter_cfg_written.engine_priority;
      accuracy_high_q <= regs_arbiter_cfg_written.accuracy_high;
      accuracy_low_q <= regs_arbiter_cfg_written.accuracy_low;
    end
  end

  // input view
  logic [INPUTS-1:0] request_valid;
  cpf_candidate_t [INPUTS-1:0] request_candidate;
  cpf_engine_e [INPUTS-1:0] request_engine;
  cpf_requester_e [INPUTS-1:0] request_requester;

  always_comb begin
    for (int i = 0; i < CHAIN_CONTEXTS; i++) begin
      request_valid[i] = executor_arbiter_valid_s8[i];
      request_candidate[i] = executor_arbiter_candidate_s8[i];
      request_engine[i] = ENGINE_CORR;
      request_requester[i] =
          cpf_candidate_requester(ENGINE_CORR, executor_arbiter_candidate_s8[i].trigger);
    end
    request_valid[INPUT_STRIDE] = stride_arbiter_valid_s8;
    request_candidate[INPUT_STRIDE] = stride_arbiter_candidate_s8;
    request_engine[INPUT_STRIDE] = ENGINE_STRIDE;
    request_requester[INPUT_STRIDE] = REQ_STRIDE;
    request_valid[INPUT_STREAM] = stream_arbiter_valid_s8;
    request_candidate[INPUT_STREAM] = stream_arbiter_candidate_s8;
    request_engine[INPUT_STREAM] = ENGINE_STREAM;
    request_requester[INPUT_STREAM] = REQ_STREAM;
    request_valid[INPUT_SPATIAL] = spatial_arbiter_valid_s8;
    request_candidate[INPUT_SPATIAL] = spatial_arbiter_candidate_s8;
    request_engine[INPUT_SPATIAL] = ENGINE_SPATIAL;
    request_requester[INPUT_SPATIAL] = REQ_SPATIAL;
  end

  // accuracy per requester
  logic [NUM_REQUESTERS-1:0] requester_issued;
  logic [NUM_REQUESTERS-1:0][USED_STEP_W-1:0] requester_used;
  logic [NUM_REQUESTERS-1:0] requester_insert;
  logic [NUM_REQUESTERS-1:0][SAMPLE_STEP_W-1:0] requester_sample_step;
  logic [NUM_REQUESTERS-1:0] requester_sample_hold;
  logic [NUM_REQUESTERS-1:0][USE_STEP_W-1:0] requester_uses_s3;
  logic [NUM_REQUESTERS-1:0] requester_low;
  logic [NUM_REQUESTERS-1:0] requester_high;
  logic [NUM_REQUESTERS-1:0] requester_sample_turn;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker only
  logic [NUM_REQUESTERS-1:0] requester_issue_end;
  logic [NUM_REQUESTERS-1:0] requester_shadow_end;
  logic [NUM_REQUESTERS-1:0][SHADOW_SAMPLE_W-1:0] requester_sample_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic shadow_valid;
  cpf_requester_e shadow_requester;

  always_comb begin
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      requester_issued[r] = queue_arbiter_issued_valid_s12 &&
          (queue_arbiter_issued_requester_s12 == cpf_requester_e'(r));
      requester_used[r] =
          USED_STEP_W'(l1_used_valid_q && (l1_used_requester_q == cpf_requester_e'(r))) +
          USED_STEP_W'(l2_used_valid_q && (l2_used_requester_q == cpf_requester_e'(r)));
      requester_insert[r] = shadow_valid && (shadow_requester == cpf_requester_e'(r));
    end
  end

  for (genvar r = 0; r < NUM_REQUESTERS; r++) begin : g_accuracy
    cpf_arbiter_accuracy #(
        .SAMPLE_STEP_W(SAMPLE_STEP_W),
        .USE_STEP_W(USE_STEP_W),
        .USED_STEP_W(USED_STEP_W)
    ) u_accuracy (
        .clk(clk),
        .rst_n(rst_n),
        .regs_accuracy_high(accuracy_high_q),
        .regs_accuracy_low(accuracy_low_q),
        .queue_accuracy_issued_s12(requester_issued[r]),
        .feedback_accuracy_used_s1(requester_used[r]),
        .arbiter_accuracy_shadow_insert_s8(requester_insert[r]),
        .arbiter_accuracy_sample_step_s8(requester_sample_step[r]),
        .arbiter_accuracy_sample_hold_s8(requester_sample_hold[r]),
        .shadow_accuracy_uses_s3(requester_uses_s3[r]),
        .accuracy_arbiter_low(requester_low[r]),
        .accuracy_arbiter_high(requester_high[r]),
        .accuracy_arbiter_sample_turn(requester_sample_turn[r]),
        .accuracy_arbiter_sample_state(requester_sample_state[r]),
        .accuracy_arbiter_issue_end(requester_issue_end[r]),
        .accuracy_arbiter_shadow_end(requester_shadow_end[r])
    );
  end

  // pressure actions
  pressure_action_e [NUM_REQUESTERS-1:0] requester_action;

  always_comb begin
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      if (requester_low[r]) begin
        requester_action[r] = ACTION_SHADOW;
      end else begin
        case (pressure_q)
          PRESSURE_HIGH: requester_action[r] = requester_high[r] ? ACTION_ISSUE : ACTION_DEMOTE;
          PRESSURE_SATURATED: requester_action[r] = requester_high[r] ? ACTION_DEMOTE : ACTION_DROP;
          default: requester_action[r] = ACTION_ISSUE;
        endcase
      end
    end
  end

  // classify candidates
  logic [INPUTS-1:0] request_stale;
  logic [INPUTS-1:0] request_disabled;
  logic [INPUTS-1:0] request_live;
  pressure_action_e [INPUTS-1:0] request_action;
  logic [INPUTS-1:0] request_low;
  logic [INPUTS-1:0] request_sample;
  logic [INPUTS-1:0] request_compete;
  logic [INPUTS-1:0][PRIORITY_W-1:0] request_priority;

  always_comb begin
    for (int i = 0; i < INPUTS; i++) begin
      request_stale[i] = control_s2.flush ||
          (request_candidate[i].ctx != control_s2.ctx) ||
          (request_candidate[i].priv != control_s2.priv) ||
          (control_s2.invalidate && (request_candidate[i].ctx == control_s2.invalidate_ctx));
      request_disabled[i] = request_valid[i] && !request_stale[i] &&
          !engine_on_q[request_engine[i]];
      request_live[i] = request_valid[i] && !request_stale[i] && !request_disabled[i];
      request_action[i] = requester_action[request_requester[i]];
      request_low[i] = request_live[i] && (request_action[i] == ACTION_SHADOW);
      request_sample[i] = request_low[i] && requester_sample_turn[request_requester[i]];
      request_compete[i] = request_live[i] &&
          ((request_action[i] == ACTION_ISSUE) || (request_action[i] == ACTION_DEMOTE));
      request_priority[i] = engine_priority_q[request_engine[i]];
    end
  end

  // shadow pick, round robin from the shadow pointer
  logic [INPUT_W-1:0] shadow_pointer_q;
  logic [INPUTS-1:0][INPUTS-1:0] shadow_ahead;
  logic [INPUTS-1:0] shadow_pick;
  logic [INPUT_W-1:0] shadow_index;

  // The inputs ahead of each input in the order from the pointer are decoded from the pointer
  // flop alone, so the pick is one priority level deep, as a fixed order would be.
  always_comb begin
    for (int i = 0; i < INPUTS; i++) begin
      for (int j = 0; j < INPUTS; j++) begin
        if (INPUT_W'(i) >= shadow_pointer_q) begin
          shadow_ahead[i][j] = (INPUT_W'(j) >= shadow_pointer_q) && (j < i);
        end else begin
          shadow_ahead[i][j] = (INPUT_W'(j) >= shadow_pointer_q) || (j < i);
        end
      end
    end
  end

  always_comb begin
    shadow_index = '0;
    for (int i = 0; i < INPUTS; i++) begin
      shadow_pick[i] = request_sample[i] && !(|(request_sample & shadow_ahead[i]));
      shadow_index   = shadow_index | (INPUT_W'(i) & {INPUT_W{shadow_pick[i]}});
    end
    shadow_valid = |request_sample;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_pointer_q <= '0;
    end else if (shadow_valid) begin
      shadow_pointer_q <= (shadow_index == INPUT_W'(INPUTS - 1)) ? '0 : shadow_index + 1'b1;
    end
  end

  // shadow insert and throttled candidates
  logic [INPUTS-1:0] request_throttled;
  logic [INPUTS-1:0][LINE_HASH_W-1:0] request_hash;
  logic [LINE_HASH_W-1:0] shadow_hash;
  logic [REQUESTER_W-1:0] shadow_requester_bits;

  always_comb begin
    shadow_hash = '0;
    shadow_requester_bits = '0;
    for (int i = 0; i < INPUTS; i++) begin
      request_hash[i] = cpf_line_hash(request_candidate[i].addr[VA_W-1:LINE_OFF_W]);
      shadow_hash = shadow_hash | (request_hash[i] & {LINE_HASH_W{shadow_pick[i]}});
      shadow_requester_bits = shadow_requester_bits |
          (REQUESTER_W'(request_requester[i]) & {REQUESTER_W{shadow_pick[i]}});
      request_throttled[i] = (request_live[i] && (request_action[i] == ACTION_DROP)) ||
          (request_low[i] && !shadow_pick[i]);
    end
    shadow_requester = cpf_requester_e'(shadow_requester_bits);
  end

  // sample state steps, held while every eligible candidate of the requester lost
  always_comb begin
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      logic sampled;
      logic entered;
      requester_sample_step[r] = '0;
      sampled = 1'b0;
      entered = 1'b0;
      for (int i = 0; i < INPUTS; i++) begin
        if (request_requester[i] == cpf_requester_e'(r)) begin
          requester_sample_step[r] = requester_sample_step[r] + SAMPLE_STEP_W'(request_low[i]);
          sampled = sampled | request_sample[i];
          entered = entered | shadow_pick[i];
        end
      end
      requester_sample_hold[r] = sampled && !entered;
    end
  end

  logic [EVENT_INC_W-1:0] shadow_use_events;

  cpf_arbiter_shadow #(
      .USE_STEP_W(USE_STEP_W)
  ) u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .l1_shadow_demand_valid_s0(l1_arbiter_demand_valid_s0),
      .l1_shadow_demand_s0(l1_arbiter_demand_s0),
      .arbiter_shadow_insert_valid_s8(shadow_valid),
      .arbiter_shadow_insert_hash_s8(shadow_hash),
      .arbiter_shadow_insert_requester_s8(shadow_requester),
      .accuracy_shadow_low(requester_low),
      .shadow_accuracy_uses_s3(requester_uses_s3),
      .shadow_arbiter_use_events(shadow_use_events)
  );

  // top priority class
  // An input is eligible when no competing input has a higher priority. The priorities come from
  // flops, so the masks of higher inputs are ready before the candidates are classified, and no
  // maximum is searched after them.
  logic [INPUTS-1:0][INPUTS-1:0] request_above;
  logic [INPUTS-1:0] request_eligible;

  always_comb begin
    for (int i = 0; i < INPUTS; i++) begin
      for (int j = 0; j < INPUTS; j++) begin
        request_above[i][j] = request_priority[j] > request_priority[i];
      end
      request_eligible[i] = request_compete[i] && !(|(request_compete & request_above[i]));
    end
  end

  // round robin among the top class
  logic [INPUT_W-1:0] pointer_q;
  logic [INPUTS-1:0] upper_eligible;
  logic [INPUTS-1:0] grant;
  logic [INPUT_W-1:0] grant_index;
  logic grant_valid;

  // the grant is picked one-hot, and its index is encoded beside it for the pointer and the
  // candidate select, to keep the encode off the ready outputs
  always_comb begin
    for (int i = 0; i < INPUTS; i++) begin
      upper_eligible[i] = request_eligible[i] && (INPUT_W'(i) >= pointer_q);
    end
    grant_valid = |request_eligible;
    if (|upper_eligible) begin
      grant = INPUTS'(cpf_lowest_onehot(PICK_W'(upper_eligible)));
    end else begin
      grant = INPUTS'(cpf_lowest_onehot(PICK_W'(request_eligible)));
    end
    grant_index = '0;
    for (int i = 0; i < INPUTS; i++) begin
      if (grant[i]) begin
        grant_index = grant_index | INPUT_W'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (grant_valid) begin
      pointer_q <= (grant_index == INPUT_W'(INPUTS - 1)) ? '0 : grant_index + 1'b1;
    end
  end

  // ready to every engine
  logic [INPUTS-1:0] request_ready;

  assign request_ready = grant | request_disabled | request_throttled | shadow_pick;

  always_comb begin
    for (int i = 0; i < CHAIN_CONTEXTS; i++) begin
      arbiter_executor_ready_s8[i] = request_ready[i];
    end
  end

  assign arbiter_stride_ready_s8  = request_ready[INPUT_STRIDE];
  assign arbiter_stream_ready_s8  = request_ready[INPUT_STREAM];
  assign arbiter_spatial_ready_s8 = request_ready[INPUT_SPATIAL];

  // demotion of the granted candidate
  cpf_candidate_t grant_candidate;
  logic grant_hop_demoted;

  always_comb begin
    grant_candidate   = request_candidate[grant_index];
    grant_hop_demoted = 1'b0;
    if (request_action[grant_index] == ACTION_DEMOTE) begin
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
  cpf_events_t events_q;

  always_comb begin
    events_next = '0;
    events_next[EV_DISABLED] = EVENT_INC_W'($countones(request_disabled));
    events_next[EV_THROTTLED] = EVENT_INC_W'($countones(request_throttled));
    events_next[EV_HOP_DEMOTED] = EVENT_INC_W'(grant_valid && grant_hop_demoted);
    events_next[EV_SHADOW] = EVENT_INC_W'(shadow_valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= events_next;
    end
  end

  // shadow uses come registered from the filter
  always_comb begin
    arbiter_regs_events = events_q;
    arbiter_regs_events[EV_SHADOW_USE] = shadow_use_events;
  end

endmodule
