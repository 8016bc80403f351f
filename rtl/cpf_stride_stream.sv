module cpf_stride_stream
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // only the enables and the baseline fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cpf_cfg_t regs_all_cfg,
    input cpf_control_t ingest_all_control_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] l1_stride_demand_valid_s0,
    input cpf_demand_t [1:0] l1_stride_demand_s0,
    input logic l1_stride_feedback_valid_s0,
    input cpf_feedback_t l1_stride_feedback_s0,
    input logic l2_stride_feedback_valid_s0,
    input cpf_feedback_t l2_stride_feedback_s0,
    input logic queue_stride_issued_valid_s12,
    input cpf_requester_e queue_stride_issued_requester_s12,
    input logic [LOAD_ID_W-1:0] queue_stride_issued_load_id_s12,
    output logic stride_arbiter_valid_s8,
    output cpf_candidate_t stride_arbiter_candidate_s8,
    input logic arbiter_stride_ready_s8,
    output logic stream_arbiter_valid_s8,
    output cpf_candidate_t stream_arbiter_candidate_s8,
    input logic arbiter_stream_ready_s8,
    output cpf_events_t stride_regs_events
);

  localparam int unsigned LANES = 2;
  localparam int unsigned STEP_W = 16;
  localparam int unsigned EVENT_PARTS = 2;

  logic stride_on;
  logic stream_on;

  assign stride_on = regs_all_cfg.enable && regs_all_cfg.engine_enable[ENGINE_STRIDE];
  assign stream_on = regs_all_cfg.enable && regs_all_cfg.engine_enable[ENGINE_STREAM];

  // stride
  logic [LANES-1:0] stride_generator_valid_s4;
  logic [LANES-1:0][VA_W-1:0] stride_generator_addr_s4;
  logic [LANES-1:0][STEP_W-1:0] stride_generator_step_s4;
  logic [LANES-1:0][DEGREE_W-1:0] stride_generator_count_s4;
  logic [LANES-1:0][CPC_W-1:0] stride_generator_cpc_s4;
  logic [LANES-1:0] stride_generator_crossed_s4;
  logic [LANES-1:0] stride_generator_zero_s4;
  logic [LANES-1:0][LOAD_ID_W-1:0] table_usefulness_load_id_s3;
  logic [LANES-1:0] usefulness_table_zero_s3;
  logic [LANES-1:0][LOAD_PROBE_W-1:0] usefulness_table_probe_count_s3;
  logic [LANES-1:0][LOAD_PROBE_W-1:0] stride_generator_probe_count_s4;
  logic [LANES-1:0] generator_usefulness_probe_write_s4;
  logic [LANES-1:0][LOAD_ID_W-1:0] generator_usefulness_load_id_s4;
  logic [LANES-1:0][LOAD_PROBE_W-1:0] generator_usefulness_probe_count_s4;
  cpf_events_t [EVENT_PARTS-1:0] part_events;

  cpf_stride_usefulness #(
      .LANES(LANES)
  ) u_usefulness (
      .clk(clk),
      .rst_n(rst_n),
      .l1_usefulness_feedback_valid_s0(l1_stride_feedback_valid_s0),
      .l1_usefulness_feedback_s0(l1_stride_feedback_s0),
      .l2_usefulness_feedback_valid_s0(l2_stride_feedback_valid_s0),
      .l2_usefulness_feedback_s0(l2_stride_feedback_s0),
      .queue_usefulness_issued_valid_s12(queue_stride_issued_valid_s12),
      .queue_usefulness_issued_requester_s12(queue_stride_issued_requester_s12),
      .queue_usefulness_issued_load_id_s12(queue_stride_issued_load_id_s12),
      .table_usefulness_load_id_s3(table_usefulness_load_id_s3),
      .usefulness_table_zero_s3(usefulness_table_zero_s3),
      .usefulness_table_probe_count_s3(usefulness_table_probe_count_s3),
      .generator_usefulness_probe_write_s4(generator_usefulness_probe_write_s4),
      .generator_usefulness_load_id_s4(generator_usefulness_load_id_s4),
      .generator_usefulness_probe_count_s4(generator_usefulness_probe_count_s4)
  );

  cpf_stride_table #(
      .STRIDE_W(STEP_W),
      .LANES(LANES)
  ) u_stride_table (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_table_enable(stride_on),
      .cfg_table_degree(regs_all_cfg.stride_degree),
      .cfg_table_distance(regs_all_cfg.stride_distance),
      .l1_stride_demand_valid_s0(l1_stride_demand_valid_s0),
      .l1_stride_demand_s0(l1_stride_demand_s0),
      .table_generator_valid_s4(stride_generator_valid_s4),
      .table_generator_addr_s4(stride_generator_addr_s4),
      .table_generator_step_s4(stride_generator_step_s4),
      .table_generator_count_s4(stride_generator_count_s4),
      .table_generator_cpc_s4(stride_generator_cpc_s4),
      .table_generator_crossed_s4(stride_generator_crossed_s4),
      .table_generator_zero_s4(stride_generator_zero_s4),
      .table_generator_probe_count_s4(stride_generator_probe_count_s4),
      .table_usefulness_load_id_s3(table_usefulness_load_id_s3),
      .usefulness_table_zero_s3(usefulness_table_zero_s3),
      .usefulness_table_probe_count_s3(usefulness_table_probe_count_s3)
  );

  cpf_stride_generator #(
      .ENGINE(ENGINE_STRIDE),
      .STEP_W(STEP_W),
      .LANES(LANES),
      .TRIGGER_STAGE(4),
      .LOAD_PROBE(1'b1)
  ) u_stride_generator (
      .clk(clk),
      .rst_n(rst_n),
      .control_generator_flush_s2(ingest_all_control_s2.flush),
      .control_generator_ctx_s2(ingest_all_control_s2.ctx),
      .control_generator_priv_s2(ingest_all_control_s2.priv),
      .trigger_generator_valid_s4(stride_generator_valid_s4),
      .trigger_generator_addr_s4(stride_generator_addr_s4),
      .trigger_generator_step_s4(stride_generator_step_s4),
      .trigger_generator_count_s4(stride_generator_count_s4),
      .trigger_generator_cpc_s4(stride_generator_cpc_s4),
      .trigger_generator_crossed_s4(stride_generator_crossed_s4),
      .trigger_generator_zero_s4(stride_generator_zero_s4),
      .trigger_generator_probe_count_s4(stride_generator_probe_count_s4),
      .generator_usefulness_probe_write_s4(generator_usefulness_probe_write_s4),
      .generator_usefulness_load_id_s4(generator_usefulness_load_id_s4),
      .generator_usefulness_probe_count_s4(generator_usefulness_probe_count_s4),
      .generator_arbiter_valid_s8(stride_arbiter_valid_s8),
      .generator_arbiter_candidate_s8(stride_arbiter_candidate_s8),
      .arbiter_generator_ready_s8(arbiter_stride_ready_s8),
      .generator_parent_events(part_events[0])
  );

  // stream
  logic [LANES-1:0] stream_generator_valid_s3;
  logic [LANES-1:0][VA_W-1:0] stream_generator_addr_s3;
  logic [LANES-1:0][STEP_W-1:0] stream_generator_step_s3;
  logic [LANES-1:0][DEGREE_W-1:0] stream_generator_count_s3;
  logic [LANES-1:0][CPC_W-1:0] stream_generator_cpc_s3;
  // the stream engine judges no loads
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] stream_probe_write_s3;
  logic [LANES-1:0][LOAD_ID_W-1:0] stream_load_id_s3;
  logic [LANES-1:0][LOAD_PROBE_W-1:0] stream_probe_count_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  cpf_stride_stream_table #(
      .STEP_W(STEP_W),
      .LANES (LANES)
  ) u_stream_table (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_table_enable(stream_on),
      .cfg_table_degree(regs_all_cfg.stream_degree),
      .cfg_table_distance(regs_all_cfg.stream_distance),
      .l1_stream_demand_valid_s0(l1_stride_demand_valid_s0),
      .l1_stream_demand_s0(l1_stride_demand_s0),
      .table_generator_valid_s3(stream_generator_valid_s3),
      .table_generator_addr_s3(stream_generator_addr_s3),
      .table_generator_step_s3(stream_generator_step_s3),
      .table_generator_count_s3(stream_generator_count_s3),
      .table_generator_cpc_s3(stream_generator_cpc_s3)
  );

  cpf_stride_generator #(
      .ENGINE(ENGINE_STREAM),
      .STEP_W(STEP_W),
      .LANES(LANES),
      .TRIGGER_STAGE(3)
  ) u_stream_generator (
      .clk(clk),
      .rst_n(rst_n),
      .control_generator_flush_s2(ingest_all_control_s2.flush),
      .control_generator_ctx_s2(ingest_all_control_s2.ctx),
      .control_generator_priv_s2(ingest_all_control_s2.priv),
      .trigger_generator_valid_s4(stream_generator_valid_s3),
      .trigger_generator_addr_s4(stream_generator_addr_s3),
      .trigger_generator_step_s4(stream_generator_step_s3),
      .trigger_generator_count_s4(stream_generator_count_s3),
      .trigger_generator_cpc_s4(stream_generator_cpc_s3),
      .trigger_generator_crossed_s4('0),
      .trigger_generator_zero_s4('0),
      .trigger_generator_probe_count_s4('0),
      .generator_usefulness_probe_write_s4(stream_probe_write_s3),
      .generator_usefulness_load_id_s4(stream_load_id_s3),
      .generator_usefulness_probe_count_s4(stream_probe_count_s3),
      .generator_arbiter_valid_s8(stream_arbiter_valid_s8),
      .generator_arbiter_candidate_s8(stream_arbiter_candidate_s8),
      .arbiter_generator_ready_s8(arbiter_stream_ready_s8),
      .generator_parent_events(part_events[1])
  );

  // event counts, registered
  cpf_events_t events_sum;
  cpf_events_t events_q;

  always_comb begin
    for (int code = 0; code < NUM_EVENTS; code++) begin
      events_sum[code] = '0;
      for (int part = 0; part < EVENT_PARTS; part++) begin
        events_sum[code] = events_sum[code] + part_events[part][code];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= events_sum;
    end
  end

  assign stride_regs_events = events_q;

endmodule
