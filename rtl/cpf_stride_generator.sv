module cpf_stride_generator
  import cpf_pkg::*;
#(
    parameter cpf_engine_e ENGINE = ENGINE_STRIDE,
    parameter int unsigned STEP_W = 16,
    parameter int unsigned LANES = 2,
    parameter int unsigned TRIGGER_STAGE = 4,
    parameter bit LOAD_PROBE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic control_generator_flush_s2,
    input logic [CTX_W-1:0] control_generator_ctx_s2,
    input logic [PRIV_W-1:0] control_generator_priv_s2,

    input logic [LANES-1:0] trigger_generator_valid_s4,
    input logic [LANES-1:0][VA_W-1:0] trigger_generator_addr_s4,
    input logic [LANES-1:0][STEP_W-1:0] trigger_generator_step_s4,
    input logic [LANES-1:0][DEGREE_W-1:0] trigger_generator_count_s4,
    input logic [LANES-1:0][CPC_W-1:0] trigger_generator_cpc_s4,
    input logic [LANES-1:0] trigger_generator_crossed_s4,
    input logic [LANES-1:0] trigger_generator_zero_s4,
    input logic [LANES-1:0][LOAD_PROBE_W-1:0] trigger_generator_probe_count_s4,

    output logic [LANES-1:0] generator_usefulness_probe_write_s4,
    output logic [LANES-1:0][LOAD_ID_W-1:0] generator_usefulness_load_id_s4,
    output logic [LANES-1:0][LOAD_PROBE_W-1:0] generator_usefulness_probe_count_s4,

    output logic generator_arbiter_valid_s8,
    output cpf_candidate_t generator_arbiter_candidate_s8,
    input logic arbiter_generator_ready_s8,

    output cpf_events_t generator_parent_events
);

  typedef struct packed {
    logic [VA_W-1:0] addr;
    logic [STEP_W-1:0] step;
    logic [DEGREE_W-1:0] count;
    logic [CPC_W-1:0] cpc;
    logic crossed;
    logic probe;
  } work_t;

  localparam int unsigned WORK_W = $bits(work_t);

  work_t [LANES-1:0] push_entry;
  work_t work_q;
  work_t work_next;
  logic work_last;
  // only the carry into the page number is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAGE_OFF_W+STEP_W-1:0] next_page_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  // A probe samples its load with its last candidate only, the one furthest ahead, because
  // at stride_distance 0 the first candidate is the line that the access itself demanded.
  logic [LANES-1:0] issue_probe;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign generator_usefulness_load_id_s4[lane] = trigger_generator_cpc_s4[lane][LOAD_ID_W-1:0];
    assign push_entry[lane] = '{
            addr: trigger_generator_addr_s4[lane],
            step: trigger_generator_step_s4[lane],
            count: trigger_generator_count_s4[lane],
            cpc: trigger_generator_cpc_s4[lane],
            crossed: trigger_generator_crossed_s4[lane],
            probe: issue_probe[lane]
        };
  end

  // steps keep one sign, so a candidate past the trigger page means every later one is too
  always_comb begin
    next_page_offset = {{STEP_W{1'b0}}, work_q.addr[PAGE_OFF_W-1:0]} +
        {{PAGE_OFF_W{work_q.step[STEP_W-1]}}, work_q.step};
    work_next = work_q;
    work_next.addr = work_q.addr + {{(VA_W - STEP_W) {work_q.step[STEP_W-1]}}, work_q.step};
    work_next.count = work_q.count - 1'b1;
    work_next.crossed = work_q.crossed || (next_page_offset[PAGE_OFF_W+STEP_W-1:PAGE_OFF_W] != '0);
  end

  assign work_last = (work_q.count == DEGREE_W'(1));

  cpf_baseline_issue #(
      .ENGINE(ENGINE),
      .WORK_W(WORK_W),
      .LANES(LANES),
      .TRIGGER_STAGE(TRIGGER_STAGE),
      .LOAD_PROBE(LOAD_PROBE)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .control_issue_flush_s2(control_generator_flush_s2),
      .control_issue_ctx_s2(control_generator_ctx_s2),
      .control_issue_priv_s2(control_generator_priv_s2),
      .trigger_issue_valid(trigger_generator_valid_s4),
      .trigger_issue_work(push_entry),
      .trigger_issue_zero(trigger_generator_zero_s4),
      .trigger_issue_load_id(generator_usefulness_load_id_s4),
      .trigger_issue_probe_count(trigger_generator_probe_count_s4),
      .issue_parent_work(work_q),
      .parent_issue_work_next(work_next),
      .parent_issue_work_last(work_last),
      .parent_issue_work_skip(work_q.probe && !work_last),
      .parent_issue_line(work_q.addr[VA_W-1:LINE_OFF_W]),
      .parent_issue_cpc(work_q.cpc),
      .parent_issue_page_cross(work_q.crossed),
      .issue_parent_probe(issue_probe),
      .issue_parent_probe_write(generator_usefulness_probe_write_s4),
      .issue_parent_probe_count(generator_usefulness_probe_count_s4),
      .issue_arbiter_valid_s8(generator_arbiter_valid_s8),
      .issue_arbiter_candidate_s8(generator_arbiter_candidate_s8),
      .arbiter_issue_ready_s8(arbiter_generator_ready_s8),
      .issue_parent_events(generator_parent_events)
  );

endmodule
