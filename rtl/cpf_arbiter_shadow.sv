module cpf_arbiter_shadow
  import cpf_pkg::*;
#(
    parameter int unsigned USE_STEP_W = $clog2(SHADOW_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [DEMAND_LANES-1:0] l1_shadow_demand_valid_s0,
    input cpf_demand_t [DEMAND_LANES-1:0] l1_shadow_demand_s0,
    input logic arbiter_shadow_insert_valid_s8,
    input logic [LINE_HASH_W-1:0] arbiter_shadow_insert_hash_s8,
    input cpf_requester_e arbiter_shadow_insert_requester_s8,
    input logic [NUM_REQUESTERS-1:0] accuracy_shadow_low,
    output logic [NUM_REQUESTERS-1:0][USE_STEP_W-1:0] shadow_accuracy_uses_s3,
    output logic [EVENT_INC_W-1:0] shadow_arbiter_use_events
);

  localparam int unsigned SHADOW_IDX_W = $clog2(SHADOW_ENTRIES);
  localparam int unsigned PENDING_W = USE_STEP_W + 1;
  localparam int unsigned TICK_W = 4;
  localparam int unsigned MISS_COUNT_W = 3;
  localparam int unsigned AGE_W = 6;
  localparam int unsigned FILL_W = 2;
  localparam int unsigned FILL_TICKS = 2;

  // demand lanes
  logic [DEMAND_LANES-1:0] demand_valid_s1;
  logic [DEMAND_LANES-1:0] demand_miss_s1;
  logic [DEMAND_LANES-1:0][VLINE_W-1:0] demand_line_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demand_valid_s1 <= '0;
      demand_miss_s1  <= '0;
    end else begin
      demand_valid_s1 <= l1_shadow_demand_valid_s0;
      for (int lane = 0; lane < DEMAND_LANES; lane++) begin
        demand_miss_s1[lane] <= l1_shadow_demand_valid_s0[lane] &&
            (l1_shadow_demand_s0[lane].outcome == DEMAND_MISS);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DEMAND_LANES; lane++) begin
      if (l1_shadow_demand_valid_s0[lane]) begin
        demand_line_s1[lane] <= l1_shadow_demand_s0[lane].addr[VA_W-1:LINE_OFF_W];
      end
    end
  end

  // filter entries
  logic [SHADOW_ENTRIES-1:0] valid_q;
  logic [SHADOW_ENTRIES-1:0][LINE_HASH_W-1:0] hash_q;
  cpf_requester_e [SHADOW_ENTRIES-1:0] requester_q;
  logic [SHADOW_ENTRIES-1:0][AGE_W-1:0] age_q;
  logic [SHADOW_ENTRIES-1:0][FILL_W-1:0] fill_q;
  logic [SHADOW_IDX_W-1:0] pointer_q;

  // fill timer, one tick every 16 cycles
  logic [TICK_W-1:0] tick_count_q;
  logic fill_tick;

  assign fill_tick = &tick_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
    end else begin
      tick_count_q <= tick_count_q + 1'b1;
    end
  end

  // age timer, one tick every 8 demand misses
  logic [MISS_COUNT_W-1:0] miss_count_q;
  logic [MISS_COUNT_W:0] miss_sum;
  logic age_tick;

  assign miss_sum = {1'b0, miss_count_q} + (MISS_COUNT_W + 1)'(demand_miss_s1[0]) +
      (MISS_COUNT_W + 1)'(demand_miss_s1[1]);
  assign age_tick = miss_sum[MISS_COUNT_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_count_q <= '0;
    end else begin
      miss_count_q <= miss_sum[MISS_COUNT_W-1:0];
    end
  end

  // match against the entries of this cycle
  logic [DEMAND_LANES-1:0][LINE_HASH_W-1:0] demand_hash_s1;
  logic [SHADOW_ENTRIES-1:0][DEMAND_LANES-1:0] lane_match_s1;
  logic [SHADOW_ENTRIES-1:0] match_s1;
  logic [SHADOW_ENTRIES-1:0] filled_s1;
  logic [SHADOW_ENTRIES-1:0] use_match_s1;
  logic [SHADOW_ENTRIES-1:0] expire;

  always_comb begin
    for (int lane = 0; lane < DEMAND_LANES; lane++) begin
      demand_hash_s1[lane] = cpf_line_hash(demand_line_s1[lane]);
    end
    for (int i = 0; i < SHADOW_ENTRIES; i++) begin
      for (int lane = 0; lane < DEMAND_LANES; lane++) begin
        lane_match_s1[i][lane] = valid_q[i] && demand_valid_s1[lane] &&
            (hash_q[i] == demand_hash_s1[lane]);
      end
      match_s1[i] = |lane_match_s1[i];
      filled_s1[i] = fill_q[i] == FILL_W'(FILL_TICKS);
      use_match_s1[i] = filled_s1[i] && |(lane_match_s1[i] & demand_miss_s1);
      expire[i] = valid_q[i] && age_tick && (&age_q[i]);
    end
  end

  // a matched or expired entry is invalidated, and an insert over it in the same cycle wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= '0;
      age_q     <= '0;
      fill_q    <= '0;
      pointer_q <= '0;
    end else begin
      for (int i = 0; i < SHADOW_ENTRIES; i++) begin
        if (arbiter_shadow_insert_valid_s8 && (pointer_q == SHADOW_IDX_W'(i))) begin
          valid_q[i] <= 1'b1;
          age_q[i]   <= '0;
          fill_q[i]  <= '0;
        end else begin
          if (match_s1[i] || expire[i]) begin
            valid_q[i] <= 1'b0;
          end
          if (valid_q[i] && age_tick) begin
            age_q[i] <= age_q[i] + 1'b1;
          end
          if (valid_q[i] && fill_tick && !filled_s1[i]) begin
            fill_q[i] <= fill_q[i] + 1'b1;
          end
        end
      end
      if (arbiter_shadow_insert_valid_s8) begin
        pointer_q <= pointer_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arbiter_shadow_insert_valid_s8) begin
      hash_q[pointer_q] <= arbiter_shadow_insert_hash_s8;
      requester_q[pointer_q] <= arbiter_shadow_insert_requester_s8;
    end
  end

  // entries matched by a late enough miss, and their requesters
  logic [SHADOW_ENTRIES-1:0] use_match_s2;
  cpf_requester_e [SHADOW_ENTRIES-1:0] use_requester_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_match_s2 <= '0;
    end else begin
      use_match_s2 <= use_match_s1;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SHADOW_ENTRIES; i++) begin
      if (use_match_s1[i]) begin
        use_requester_s2[i] <= requester_q[i];
      end
    end
  end

  // uses of low requesters
  logic [SHADOW_ENTRIES-1:0] use_s2;
  logic [NUM_REQUESTERS-1:0][USE_STEP_W-1:0] uses_s2;
  logic [USE_STEP_W-1:0] use_total_s2;

  always_comb begin
    for (int i = 0; i < SHADOW_ENTRIES; i++) begin
      use_s2[i] = 1'b0;
      for (int r = 0; r < NUM_REQUESTERS; r++) begin
        if (use_match_s2[i] && accuracy_shadow_low[r] &&
            (use_requester_s2[i] == cpf_requester_e'(r))) begin
          use_s2[i] = 1'b1;
        end
      end
    end
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      uses_s2[r] = '0;
      for (int i = 0; i < SHADOW_ENTRIES; i++) begin
        uses_s2[r] = uses_s2[r] + USE_STEP_W'(use_match_s2[i] && accuracy_shadow_low[r] &&
                                              (use_requester_s2[i] == cpf_requester_e'(r)));
      end
    end
    use_total_s2 = USE_STEP_W'($countones(use_s2));
  end

  logic [USE_STEP_W-1:0] use_total_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_accuracy_uses_s3 <= '0;
      use_total_s3 <= '0;
    end else begin
      shadow_accuracy_uses_s3 <= uses_s2;
      use_total_s3 <= use_total_s2;
    end
  end

  // use events, carried past the counter increment
  logic [  PENDING_W-1:0] pending_q;
  logic [  PENDING_W-1:0] pending_total;
  logic [EVENT_INC_W-1:0] use_emit;

  assign pending_total = pending_q + PENDING_W'(use_total_s3);
  assign use_emit = (pending_total > PENDING_W'({EVENT_INC_W{1'b1}})) ? {EVENT_INC_W{1'b1}} :
      pending_total[EVENT_INC_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      shadow_arbiter_use_events <= '0;
    end else begin
      pending_q <= pending_total - PENDING_W'(use_emit);
      shadow_arbiter_use_events <= use_emit;
    end
  end

endmodule
