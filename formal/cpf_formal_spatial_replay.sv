module cpf_formal_spatial_replay
  import cpf_pkg::*;
#(
    parameter int unsigned LANES = 2,
    localparam int unsigned REGION_OFF_W = $clog2(SPATIAL_REGION_LINES),
    localparam int unsigned REGION_SHIFT = LINE_OFF_W + REGION_OFF_W
) (
    input logic clk,
    input logic rst_n,
    input logic control_replay_flush_s2,
    input logic [CTX_W-1:0] control_replay_ctx_s2,
    input logic [PRIV_W-1:0] control_replay_priv_s2,
    input logic [LANES-1:0] table_replay_valid_s3,
    input logic [LANES-1:0][VA_W-REGION_SHIFT-1:0] table_replay_region_s3,
    input logic [LANES-1:0][SPATIAL_REGION_LINES-1:0] table_replay_mask_s3,
    input logic [LANES-1:0][CPC_W-1:0] table_replay_cpc_s3,
    input logic arbiter_replay_ready_s8
);

  logic replay_arbiter_valid_s8;
  cpf_candidate_t replay_arbiter_candidate_s8;
  cpf_events_t replay_parent_events;

  cpf_spatial_replay #(
      .LANES(LANES)
  ) u_replay (
      .clk(clk),
      .rst_n(rst_n),
      .control_replay_flush_s2(control_replay_flush_s2),
      .control_replay_ctx_s2(control_replay_ctx_s2),
      .control_replay_priv_s2(control_replay_priv_s2),
      .table_replay_valid_s3(table_replay_valid_s3),
      .table_replay_region_s3(table_replay_region_s3),
      .table_replay_mask_s3(table_replay_mask_s3),
      .table_replay_cpc_s3(table_replay_cpc_s3),
      .replay_arbiter_valid_s8(replay_arbiter_valid_s8),
      .replay_arbiter_candidate_s8(replay_arbiter_candidate_s8),
      .arbiter_replay_ready_s8(arbiter_replay_ready_s8),
      .replay_parent_events(replay_parent_events)
  );

  function automatic logic single_line(input logic [SPATIAL_REGION_LINES-1:0] mask);
    return (mask != '0) && ((mask & (mask - 1'b1)) == '0);
  endfunction

  // The candidate ledger is bound into the issue stage from its own file, so this harness adds
  // only the strengthening that depends on the engine.

  // induction strengthening, every stored footprint has one line left
  // the mask sits above the cpc in a buffered replay
  localparam int unsigned MASK_LSB = CPC_W;

  logic stored_single;
  logic [LANES-1:0] pointers_home;

  always_comb begin
    stored_single = !u_replay.u_issue.work_valid_q || single_line(u_replay.work_q.mask);
    for (int lane = 0; lane < LANES; lane++) begin
      stored_single = stored_single &&
          (!u_replay.u_issue.pop_valid[lane] ||
           single_line(u_replay.u_issue.pop_entry[lane][MASK_LSB+:SPATIAL_REGION_LINES]));
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_pointer
    assign pointers_home[lane] = (u_replay.u_issue.g_lane[lane].u_trigger_fifo.read_ptr_q == '0) &&
        (u_replay.u_issue.g_lane[lane].u_trigger_fifo.write_ptr_q == '0);
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // one line a footprint, so the ledger counts footprints and candidates alike
  logic offered_single;

  always_comb begin
    offered_single = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      offered_single = offered_single && single_line(table_replay_mask_s3[lane]);
    end
  end

  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
    single_line_m : assume (offered_single);
  end

  always_comb begin
    if (rst_n) begin
      stored_single_a : assert (stored_single);
      pointers_home_a : assert (&pointers_home);
    end
  end

endmodule
