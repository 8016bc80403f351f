module cpf_data_extractor_formal_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cpf_control_t ingest_all_control_s2,
    input logic l1_extractor_fill_valid_s0,
    input cpf_fill_t l1_extractor_fill_s0,
    input logic [1:0] extractor_table_lookup_valid_s1,
    input cpf_ct_lookup_t [1:0] extractor_table_lookup_s1,
    input cpf_ct_fill_result_t [1:0] table_extractor_result_s1,
    input logic extractor_tracker_lookup_valid_s1,
    input logic [PLINE_W-1:0] extractor_tracker_pline_s1,
    input logic tracker_extractor_hit_s1,
    input cpf_track_t tracker_extractor_entry_s1,
    input logic extractor_executor_start_valid_s2,
    input cpf_start_t extractor_executor_start_s2,
    input logic demand_valid_q,
    input logic [CPC_W-1:0] root_cpc_q,
    input logic [CTX_W-1:0] demand_ctx_q,
    input logic [PRIV_W-1:0] demand_priv_q,
    input logic track_valid_q,
    input cpf_track_t track_q,
    input logic [LINE_BUFFERS-1:0] buffer_valid_q,
    input cpf_start_t [LINE_BUFFERS-1:0] buffer_start_q,
    input logic [LINE_BUFFERS-1:0] buffer_write_s2,
    input logic buffer_any_s2,
    input logic buffer_head_s2,
    input logic start_free_s2
);

  // the beat one cycle after the port
  logic beat_valid_q;
  cpf_fill_t beat_q;
  logic beat_asid_match_q;
  logic [CTX_W-1:0] beat_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_q <= '0;
      beat_asid_match_q <= 1'b0;
      beat_ctx_q <= '0;
    end else begin
      beat_valid_q <= l1_extractor_fill_valid_s0;
      if (l1_extractor_fill_valid_s0) begin
        beat_q <= l1_extractor_fill_s0;
        beat_asid_match_q <= (l1_extractor_fill_s0.asid == ingest_all_control_s2.asid) &&
            (l1_extractor_fill_s0.priv == ingest_all_control_s2.priv);
        beat_ctx_q <= ingest_all_control_s2.ctx;
      end
    end
  end

  // origin of the beat: a live tracker entry, a matching demand root, or none
  typedef enum logic [1:0] {
    ORIGIN_NONE = 2'd0,
    ORIGIN_DEMAND = 2'd1,
    ORIGIN_HOP = 2'd2,
    ORIGIN_FRIENDLY = 2'd3
  } origin_kind_e;

  typedef struct packed {
    origin_kind_e kind;
    logic [CPC_W-1:0] cpc;
    logic [CTX_W-1:0] ctx;
    logic [PRIV_W-1:0] priv;
  } origin_t;

  function automatic logic origin_matches(input origin_t origin, input cpf_start_t start);
    origin_kind_e kind;
    case (start.trigger)
      TRIGGER_DEMAND: kind = ORIGIN_DEMAND;
      TRIGGER_HOP: kind = ORIGIN_HOP;
      TRIGGER_BASELINE: kind = ORIGIN_FRIENDLY;
      default: kind = ORIGIN_NONE;
    endcase
    return (origin.kind != ORIGIN_NONE) && (origin.kind == kind) && (origin.cpc == start.cpc) &&
        (origin.ctx == start.ctx) && (origin.priv == start.priv);
  endfunction

  logic beat_clean_s1;
  logic tracker_live_s1;
  origin_t origin_s1;

  assign beat_clean_s1 = beat_valid_q && !beat_q.poison;
  assign tracker_live_s1 = !ingest_all_control_s2.flush &&
      (tracker_extractor_entry_s1.ctx == ingest_all_control_s2.ctx) &&
      (tracker_extractor_entry_s1.priv == ingest_all_control_s2.priv);

  always_comb begin
    origin_s1 = '0;
    if (beat_clean_s1 && tracker_extractor_hit_s1 && tracker_live_s1) begin
      origin_s1.kind = (tracker_extractor_entry_s1.trigger.kind == TRACK_HOP) ? ORIGIN_HOP :
          ORIGIN_FRIENDLY;
      origin_s1.cpc = tracker_extractor_entry_s1.trigger.cpc;
      origin_s1.ctx = tracker_extractor_entry_s1.ctx;
      origin_s1.priv = tracker_extractor_entry_s1.priv;
    end else if (beat_clean_s1 && !tracker_extractor_hit_s1 && beat_q.demand &&
                 beat_asid_match_q && table_extractor_result_s1[0].hit &&
                 !table_extractor_result_s1[0].multiple) begin
      origin_s1.kind = ORIGIN_DEMAND;
      origin_s1.cpc  = table_extractor_result_s1[0].entry.key.cpc;
      origin_s1.ctx  = beat_ctx_q;
      origin_s1.priv = beat_q.priv;
    end
  end

  // origins follow the job through the second stage, the line buffers and the start register
  origin_t origin_s2_q;
  origin_t job_origin_s2;
  origin_t [LINE_BUFFERS-1:0] buffer_origin_q;
  origin_t start_origin_q;
  logic track_table_ok_s2;

  assign track_table_ok_s2 = table_extractor_result_s1[1].hit &&
      !table_extractor_result_s1[1].entry.alias_mark &&
      ((table_extractor_result_s1[1].entry.conf != '0) || table_extractor_result_s1[1].probation);

  always_comb begin
    job_origin_s2 = origin_s2_q;
    if ((origin_s2_q.kind != ORIGIN_DEMAND) && !track_table_ok_s2) begin
      job_origin_s2.kind = ORIGIN_NONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      origin_s2_q <= '0;
      buffer_origin_q <= '0;
      start_origin_q <= '0;
    end else begin
      if (beat_valid_q) begin
        origin_s2_q <= origin_s1;
      end
      for (int index = 0; index < LINE_BUFFERS; index++) begin
        if (buffer_write_s2[index]) begin
          buffer_origin_q[index] <= job_origin_s2;
        end
      end
      if (start_free_s2) begin
        start_origin_q <= buffer_any_s2 ? buffer_origin_q[buffer_head_s2] : job_origin_s2;
      end
    end
  end

  // the jobs of the second stage against the origin of their beat
  logic demand_explained_s2;
  logic track_explained_s2;

  assign demand_explained_s2 = (origin_s2_q.kind == ORIGIN_DEMAND) &&
      (origin_s2_q.cpc == root_cpc_q) && (origin_s2_q.ctx == demand_ctx_q) &&
      (origin_s2_q.priv == demand_priv_q);
  assign track_explained_s2 = (origin_s2_q.kind == ((track_q.trigger.kind == TRACK_HOP) ?
      ORIGIN_HOP : ORIGIN_FRIENDLY)) && (origin_s2_q.cpc == track_q.trigger.cpc) &&
      (origin_s2_q.ctx == track_q.ctx) && (origin_s2_q.priv == track_q.priv);

  // Each property is one expression under an explicit clock, because the proof binds this
  // checker and SymbiYosys reads neither implications nor a default clocking block.
  start_origin_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !extractor_executor_start_valid_s2 ||
                   origin_matches(
      start_origin_q, extractor_executor_start_s2
  ))
  else $error("extractor start without a live tracker entry or matching demand beat behind it");

  for (genvar index = 0; index < LINE_BUFFERS; index++) begin : g_buffer
    buffer_origin_a :
    assert property (@(posedge clk) disable iff (!rst_n) !buffer_valid_q[index] || origin_matches(
        buffer_origin_q[index], buffer_start_q[index]
    ))
    else $error("extractor line buffer %0d holds a job without an origin", index);
  end

  demand_origin_a :
  assert property (@(posedge clk) disable iff (!rst_n) !demand_valid_q || demand_explained_s2)
  else $error("extractor demand job without a matching clean demand beat");

  track_origin_a :
  assert property (@(posedge clk) disable iff (!rst_n) !track_valid_q || track_explained_s2)
  else $error("extractor tracker job without a clean beat on a live tracker entry");

  single_job_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(demand_valid_q && track_valid_q))
  else $error("extractor holds a demand and a tracker job at once");

  // lookups are made for the beat of the cycle, and no root lookup for a poisoned beat
  root_lookup_clean_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !extractor_table_lookup_valid_s1[0] ||
                   (beat_clean_s1 && beat_q.demand &&
                    (extractor_table_lookup_s1[0].key.cpc == beat_q.cpc) &&
                    (extractor_table_lookup_s1[0].key.ctx == beat_ctx_q) &&
                    (extractor_table_lookup_s1[0].key.priv == beat_q.priv)))
  else $error("extractor looked up a root for a poisoned or foreign beat");

  tracker_lookup_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (extractor_tracker_lookup_valid_s1 == beat_valid_q) &&
                   (!beat_valid_q || (extractor_tracker_pline_s1 == beat_q.pline)))
  else $error("extractor tracker lookup is not the one of the beat");

endmodule

bind cpf_data_extractor cpf_data_extractor_formal_chk u_data_extractor_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingest_all_control_s2(ingest_all_control_s2),
    .l1_extractor_fill_valid_s0(l1_extractor_fill_valid_s0),
    .l1_extractor_fill_s0(l1_extractor_fill_s0),
    .extractor_table_lookup_valid_s1(extractor_table_lookup_valid_s1),
    .extractor_table_lookup_s1(extractor_table_lookup_s1),
    .table_extractor_result_s1(table_extractor_result_s1),
    .extractor_tracker_lookup_valid_s1(extractor_tracker_lookup_valid_s1),
    .extractor_tracker_pline_s1(extractor_tracker_pline_s1),
    .tracker_extractor_hit_s1(tracker_extractor_hit_s1),
    .tracker_extractor_entry_s1(tracker_extractor_entry_s1),
    .extractor_executor_start_valid_s2(extractor_executor_start_valid_s2),
    .extractor_executor_start_s2(extractor_executor_start_s2),
    .demand_valid_q(demand_valid_q),
    .root_cpc_q(root_q.cpc),
    .demand_ctx_q(demand_ctx_q),
    .demand_priv_q(demand_priv_q),
    .track_valid_q(track_valid_q),
    .track_q(track_q),
    .buffer_valid_q(buffer_valid_q),
    .buffer_start_q({buffer_q[1].start, buffer_q[0].start}),
    .buffer_write_s2(buffer_write_s2),
    .buffer_any_s2(buffer_any_s2),
    .buffer_head_s2(buffer_head_s2),
    .start_free_s2(start_free_s2)
);
