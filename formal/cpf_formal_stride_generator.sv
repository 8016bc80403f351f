module cpf_formal_stride_generator
  import cpf_pkg::*;
#(
    parameter int unsigned STEP_W = 16,
    parameter int unsigned LANES  = 2
) (
    input logic clk,
    input logic rst_n,
    input logic control_generator_flush_s2,
    input logic [CTX_W-1:0] control_generator_ctx_s2,
    input logic [PRIV_W-1:0] control_generator_priv_s2,
    input logic [LANES-1:0] trigger_generator_valid_s4,
    input logic [LANES-1:0][VA_W-1:0] trigger_generator_addr_s4,
    input logic [LANES-1:0][STEP_W-1:0] trigger_generator_step_s4,
    input logic [LANES-1:0][CPC_W-1:0] trigger_generator_cpc_s4,
    input logic [LANES-1:0] trigger_generator_crossed_s4,
    input logic [LANES-1:0] trigger_generator_zero_s4,
    input logic [LANES-1:0][LOAD_PROBE_W-1:0] trigger_generator_probe_count_s4,
    input logic arbiter_generator_ready_s8
);

  logic generator_arbiter_valid_s8;
  cpf_candidate_t generator_arbiter_candidate_s8;
  cpf_events_t generator_parent_events;
  logic [LANES-1:0] generator_usefulness_probe_write_s4;
  logic [LANES-1:0][LOAD_ID_W-1:0] generator_usefulness_load_id_s4;
  logic [LANES-1:0][LOAD_PROBE_W-1:0] generator_usefulness_probe_count_s4;
  logic [LANES-1:0][DEGREE_W-1:0] trigger_generator_count_s4;

  // one candidate a trigger, so the ledger counts triggers and candidates alike
  assign trigger_generator_count_s4 = {LANES{DEGREE_W'(1)}};

  cpf_stride_generator #(
      .ENGINE(ENGINE_STRIDE),
      .STEP_W(STEP_W),
      .LANES(LANES),
      .LOAD_PROBE(1'b1)
  ) u_generator (
      .clk(clk),
      .rst_n(rst_n),
      .control_generator_flush_s2(control_generator_flush_s2),
      .control_generator_ctx_s2(control_generator_ctx_s2),
      .control_generator_priv_s2(control_generator_priv_s2),
      .trigger_generator_valid_s4(trigger_generator_valid_s4),
      .trigger_generator_addr_s4(trigger_generator_addr_s4),
      .trigger_generator_step_s4(trigger_generator_step_s4),
      .trigger_generator_count_s4(trigger_generator_count_s4),
      .trigger_generator_cpc_s4(trigger_generator_cpc_s4),
      .trigger_generator_crossed_s4(trigger_generator_crossed_s4),
      .trigger_generator_zero_s4(trigger_generator_zero_s4),
      .trigger_generator_probe_count_s4(trigger_generator_probe_count_s4),
      .generator_usefulness_probe_write_s4(generator_usefulness_probe_write_s4),
      .generator_usefulness_load_id_s4(generator_usefulness_load_id_s4),
      .generator_usefulness_probe_count_s4(generator_usefulness_probe_count_s4),
      .generator_arbiter_valid_s8(generator_arbiter_valid_s8),
      .generator_arbiter_candidate_s8(generator_arbiter_candidate_s8),
      .arbiter_generator_ready_s8(arbiter_generator_ready_s8),
      .generator_parent_events(generator_parent_events)
  );

  // The candidate ledger is bound into the issue stage from its own file, so this harness adds
  // only the strengthening that depends on the engine.

  // induction strengthening, every stored trigger has one candidate left
  // the count sits above the cpc, the crossed bit and the probe bit in a buffered trigger
  localparam int unsigned COUNT_LSB = CPC_W + 2;

  logic stored_single;

  always_comb begin
    stored_single = !u_generator.u_issue.work_valid_q || (u_generator.work_q.count == DEGREE_W'(1));
    for (int lane = 0; lane < LANES; lane++) begin
      stored_single = stored_single && (!u_generator.u_issue.pop_valid[lane] ||
                                        (u_generator.u_issue.pop_entry[lane][COUNT_LSB+:DEGREE_W] == DEGREE_W'(1)));
    end
  end

  // depth-one buffers keep both pointers at zero
  logic [LANES-1:0] pointers_home;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_pointer
    assign pointers_home[lane] = (u_generator.u_issue.g_lane[lane].u_trigger_fifo.read_ptr_q == '0) &&
        (u_generator.u_issue.g_lane[lane].u_trigger_fifo.write_ptr_q == '0);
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
      stored_single_a : assert (stored_single);
      pointers_home_a : assert (&pointers_home);
    end
  end

endmodule
