module cpf_spatial
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // only the enables are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cpf_cfg_t regs_all_cfg,
    input cpf_control_t ingest_all_control_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [DEMAND_LANES-1:0] l1_spatial_demand_valid_s0,
    input cpf_demand_t [DEMAND_LANES-1:0] l1_spatial_demand_s0,
    output logic spatial_arbiter_valid_s8,
    output cpf_candidate_t spatial_arbiter_candidate_s8,
    input logic arbiter_spatial_ready_s8,
    output cpf_events_t spatial_regs_events
);

  localparam int unsigned REGION_SHIFT = LINE_OFF_W + $clog2(SPATIAL_REGION_LINES);

  logic spatial_on;
  logic [DEMAND_LANES-1:0] table_replay_valid_s3;
  logic [DEMAND_LANES-1:0][VA_W-REGION_SHIFT-1:0] table_replay_region_s3;
  logic [DEMAND_LANES-1:0][SPATIAL_REGION_LINES-1:0] table_replay_mask_s3;
  logic [DEMAND_LANES-1:0][CPC_W-1:0] table_replay_cpc_s3;
  cpf_events_t replay_events;
  cpf_events_t events_q;

  assign spatial_on = regs_all_cfg.enable && regs_all_cfg.engine_enable[ENGINE_SPATIAL];

  cpf_spatial_table #(
      .LANES(DEMAND_LANES)
  ) u_spatial_table (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_table_enable(spatial_on),
      .l1_spatial_demand_valid_s0(l1_spatial_demand_valid_s0),
      .l1_spatial_demand_s0(l1_spatial_demand_s0),
      .table_replay_valid_s3(table_replay_valid_s3),
      .table_replay_region_s3(table_replay_region_s3),
      .table_replay_mask_s3(table_replay_mask_s3),
      .table_replay_cpc_s3(table_replay_cpc_s3)
  );

  cpf_spatial_replay #(
      .LANES(DEMAND_LANES)
  ) u_spatial_replay (
      .clk(clk),
      .rst_n(rst_n),
      .control_replay_flush_s2(ingest_all_control_s2.flush),
      .control_replay_ctx_s2(ingest_all_control_s2.ctx),
      .control_replay_priv_s2(ingest_all_control_s2.priv),
      .table_replay_valid_s3(table_replay_valid_s3),
      .table_replay_region_s3(table_replay_region_s3),
      .table_replay_mask_s3(table_replay_mask_s3),
      .table_replay_cpc_s3(table_replay_cpc_s3),
      .replay_arbiter_valid_s8(spatial_arbiter_valid_s8),
      .replay_arbiter_candidate_s8(spatial_arbiter_candidate_s8),
      .arbiter_replay_ready_s8(arbiter_spatial_ready_s8),
      .replay_parent_events(replay_events)
  );

  // event counts, registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= replay_events;
    end
  end

  assign spatial_regs_events = events_q;

endmodule
