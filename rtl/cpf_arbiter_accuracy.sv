module cpf_arbiter_accuracy
  import cpf_pkg::*;
#(
    parameter int unsigned SAMPLE_STEP_W = $clog2(CHAIN_CONTEXTS + 1),
    parameter int unsigned USE_STEP_W = $clog2(SHADOW_ENTRIES + 1),
    parameter int unsigned USED_STEP_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [ACCURACY_W-1:0] regs_accuracy_high,
    input logic [ACCURACY_W-1:0] regs_accuracy_low,
    input logic queue_accuracy_issued_s12,
    input logic [USED_STEP_W-1:0] feedback_accuracy_used_s1,
    input logic arbiter_accuracy_shadow_insert_s8,
    input logic [SAMPLE_STEP_W-1:0] arbiter_accuracy_sample_step_s8,
    input logic arbiter_accuracy_sample_hold_s8,
    input logic [USE_STEP_W-1:0] shadow_accuracy_uses_s3,
    output logic accuracy_arbiter_low,
    output logic accuracy_arbiter_high,
    output logic accuracy_arbiter_sample_turn,
    output logic [SHADOW_SAMPLE_W-1:0] accuracy_arbiter_sample_state,
    output logic accuracy_arbiter_issue_end,
    output logic accuracy_arbiter_shadow_end
);

  localparam int unsigned WINDOW_W = 8;
  localparam int unsigned USED_W = WINDOW_W + 1;
  localparam int unsigned SHADOW_WINDOW_W = 4;
  localparam int unsigned USES_W = USE_STEP_W;
  localparam int unsigned SAMPLE_STEPS = CHAIN_CONTEXTS;
  localparam int unsigned SAMPLE_TURN_W = 4;
  localparam logic [SHADOW_SAMPLE_W-1:0] SAMPLE_IDLE = '1;

  typedef enum logic [1:0] {
    CLASS_LOW  = 2'd0,
    CLASS_MID  = 2'd1,
    CLASS_HIGH = 2'd2
  } accuracy_class_e;

  accuracy_class_e class_q;
  logic [WINDOW_W-1:0] issued_q;
  logic [USED_W-1:0] used_q;
  logic [SHADOW_SAMPLE_W-1:0] sample_q;
  logic [SHADOW_WINDOW_W-1:0] insert_q;
  logic [USES_W-1:0] uses_q;
  logic class_low;

  assign class_low = class_q == CLASS_LOW;

  // issue window
  logic [USED_W:0] used_sum;
  logic [USED_W-1:0] used_total;
  logic issue_end;
  accuracy_class_e issue_class;

  assign used_sum   = {1'b0, used_q} + (USED_W + 1)'(feedback_accuracy_used_s1);
  assign used_total = used_sum[USED_W] ? {USED_W{1'b1}} : used_sum[USED_W-1:0];
  assign issue_end  = !class_low && queue_accuracy_issued_s12 && (&issued_q);

  // the window closes at exactly 256 issued, so used*256 >= threshold*issued
  // reduces to used >= threshold
  always_comb begin
    if (used_total >= USED_W'(regs_accuracy_high)) begin
      issue_class = CLASS_HIGH;
    end else if (used_total < USED_W'(regs_accuracy_low)) begin
      issue_class = CLASS_LOW;
    end else begin
      issue_class = CLASS_MID;
    end
  end

  // shadow window
  logic [USES_W:0] uses_sum;
  logic [USES_W-1:0] uses_total;
  logic shadow_end;
  logic shadow_rise;

  assign uses_sum = {1'b0, uses_q} + {1'b0, shadow_accuracy_uses_s3};
  assign uses_total = uses_sum[USES_W] ? {USES_W{1'b1}} : uses_sum[USES_W-1:0];
  assign shadow_end = class_low && arbiter_accuracy_shadow_insert_s8 && (&insert_q);

  // 16 inserts close the window, so uses*256/16 >= threshold is a shift
  // the rise takes the high threshold, because random chains into live data still collect a
  // few uses
  assign shadow_rise = {uses_total, SHADOW_WINDOW_W'(0)} >=
      (USES_W + SHADOW_WINDOW_W)'(regs_accuracy_high);

  // class
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_q <= CLASS_HIGH;
    end else if (issue_end) begin
      class_q <= issue_class;
    end else if (shadow_end && shadow_rise) begin
      class_q <= CLASS_MID;
    end
  end

  // issued and used counts, held at zero while low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      used_q   <= '0;
    end else if (class_low) begin
      issued_q <= '0;
      used_q   <= '0;
    end else begin
      if (queue_accuracy_issued_s12) begin
        issued_q <= issued_q + WINDOW_W'(1);
      end
      used_q <= issue_end ? '0 : used_total;
    end
  end

  // sample state, one shift of x^7 + x^6 + 1 per shadow candidate
  function automatic logic [SHADOW_SAMPLE_W-1:0] sample_advance(
      input logic [SHADOW_SAMPLE_W-1:0] state, input int unsigned steps);
    logic [SHADOW_SAMPLE_W-1:0] shifted;
    shifted = state;
    for (int unsigned k = 0; k < steps; k++) begin
      shifted = {
        shifted[SHADOW_SAMPLE_W-2:0], shifted[SHADOW_SAMPLE_W-1] ^ shifted[SHADOW_SAMPLE_W-2]
      };
    end
    return shifted;
  endfunction

  logic [SAMPLE_STEPS:1][SHADOW_SAMPLE_W-1:0] sample_shift;
  logic sample_load;
  logic [SHADOW_SAMPLE_W-1:0] sample_next;

  always_comb begin
    for (int unsigned k = 1; k <= SAMPLE_STEPS; k++) begin
      sample_shift[k] = sample_advance(sample_q, k);
    end
  end

  // the state is all ones from the cycle after a rise, as in every other cycle outside LOW
  always_comb begin
    if (!class_low || (shadow_end && shadow_rise)) begin
      sample_load = 1'b1;
      sample_next = SAMPLE_IDLE;
    end else begin
      sample_load = !arbiter_accuracy_sample_hold_s8 && (arbiter_accuracy_sample_step_s8 != '0);
      sample_next = sample_q;
      for (int k = 1; k <= SAMPLE_STEPS; k++) begin
        if (arbiter_accuracy_sample_step_s8 == SAMPLE_STEP_W'(k)) begin
          sample_next = sample_shift[k];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= SAMPLE_IDLE;
    end else if (sample_load) begin
      sample_q <= sample_next;
    end
  end

  // insert and use counts, held at zero unless low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_q <= '0;
      uses_q   <= '0;
    end else if (!class_low) begin
      insert_q <= '0;
      uses_q   <= '0;
    end else begin
      if (arbiter_accuracy_shadow_insert_s8) begin
        insert_q <= insert_q + SHADOW_WINDOW_W'(1);
      end
      uses_q <= shadow_end ? '0 : uses_total;
    end
  end

  assign accuracy_arbiter_low = class_low;
  assign accuracy_arbiter_high = class_q == CLASS_HIGH;
  assign accuracy_arbiter_sample_turn = &sample_q[SHADOW_SAMPLE_W-1-:SAMPLE_TURN_W];
  assign accuracy_arbiter_sample_state = sample_q;
  assign accuracy_arbiter_issue_end = issue_end;
  assign accuracy_arbiter_shadow_end = shadow_end;

endmodule
