module cpf_spatial_replay
  import cpf_pkg::*;
#(
    parameter int unsigned LANES = DEMAND_LANES,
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

    output logic replay_arbiter_valid_s8,
    output cpf_candidate_t replay_arbiter_candidate_s8,
    input logic arbiter_replay_ready_s8,

    output cpf_events_t replay_parent_events
);

  typedef struct packed {
    logic [VA_W-REGION_SHIFT-1:0] region;
    logic [SPATIAL_REGION_LINES-1:0] mask;
    logic [CPC_W-1:0] cpc;
  } replay_t;

  localparam int unsigned REPLAY_W = $bits(replay_t);

  replay_t [LANES-1:0] push_entry;
  replay_t work_q;
  replay_t work_next;
  logic work_last;
  // the spatial engine judges no loads, so it never probes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] replay_probe;
  logic [LANES-1:0] replay_probe_write;
  logic [LANES-1:0][LOAD_PROBE_W-1:0] replay_probe_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REGION_OFF_W-1:0] next_line;
  logic [SPATIAL_REGION_LINES-1:0] next_bit;
  logic [VA_W-LINE_OFF_W-1:0] next_region_line;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign push_entry[lane] = '{
            region: table_replay_region_s3[lane],
            mask: table_replay_mask_s3[lane],
            cpc: table_replay_cpc_s3[lane]
        };
  end

  // lowest line first
  always_comb begin
    next_line = REGION_OFF_W'(cpf_lowest_index(PICK_W'(work_q.mask)));
    next_bit = '0;
    next_bit[next_line] = 1'b1;
    work_next = work_q;
    work_next.mask = work_q.mask & ~next_bit;
  end

  assign work_last = (work_next.mask == '0);
  assign next_region_line = {work_q.region, next_line};

  cpf_baseline_issue #(
      .ENGINE(ENGINE_SPATIAL),
      .WORK_W(REPLAY_W),
      .LANES(LANES),
      .TRIGGER_STAGE(3)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .control_issue_flush_s2(control_replay_flush_s2),
      .control_issue_ctx_s2(control_replay_ctx_s2),
      .control_issue_priv_s2(control_replay_priv_s2),
      .trigger_issue_valid(table_replay_valid_s3),
      .trigger_issue_work(push_entry),
      .trigger_issue_zero('0),
      .trigger_issue_load_id('0),
      .trigger_issue_probe_count('0),
      .issue_parent_work(work_q),
      .parent_issue_work_next(work_next),
      .parent_issue_work_last(work_last),
      .parent_issue_work_skip(1'b0),
      .parent_issue_line(next_region_line),
      .parent_issue_cpc(work_q.cpc),
      .parent_issue_page_cross(1'b0),
      .issue_parent_probe(replay_probe),
      .issue_parent_probe_write(replay_probe_write),
      .issue_parent_probe_count(replay_probe_count),
      .issue_arbiter_valid_s8(replay_arbiter_valid_s8),
      .issue_arbiter_candidate_s8(replay_arbiter_candidate_s8),
      .arbiter_issue_ready_s8(arbiter_replay_ready_s8),
      .issue_parent_events(replay_parent_events)
  );

endmodule
