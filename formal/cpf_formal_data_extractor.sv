module cpf_formal_data_extractor
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = 2
) (
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input logic l1_extractor_fill_valid_s0,
    input cpf_fill_t l1_extractor_fill_s0,
    input cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2,
    input cpf_control_t ingest_all_control_s2,
    input cpf_ct_fill_result_t [1:0] table_extractor_result_s1,
    input logic tracker_extractor_hit_s1,
    input cpf_track_t tracker_extractor_entry_s1,
    input logic executor_extractor_start_ready_s2,
    input logic queue_extractor_friendly_valid_s10,
    input cpf_friendly_key_t queue_extractor_friendly_key_s10
);

  logic [1:0] extractor_table_lookup_valid_s1;
  cpf_ct_lookup_t [1:0] extractor_table_lookup_s1;
  logic extractor_tracker_lookup_valid_s1;
  logic [PLINE_W-1:0] extractor_tracker_pline_s1;
  logic extractor_executor_start_valid_s2;
  cpf_start_t extractor_executor_start_s2;
  logic [WORDS_PER_LINE-1:0] extractor_queue_friendly_word_mask_s10;
  cpf_events_t extractor_regs_events;

  cpf_data_extractor #(
      .COMMIT_WIDTH(COMMIT_WIDTH)
  ) u_extractor (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .l1_extractor_fill_valid_s0(l1_extractor_fill_valid_s0),
      .l1_extractor_fill_s0(l1_extractor_fill_s0),
      .ingest_all_lane_s2(ingest_all_lane_s2),
      .ingest_all_control_s2(ingest_all_control_s2),
      .extractor_table_lookup_valid_s1(extractor_table_lookup_valid_s1),
      .extractor_table_lookup_s1(extractor_table_lookup_s1),
      .table_extractor_result_s1(table_extractor_result_s1),
      .extractor_tracker_lookup_valid_s1(extractor_tracker_lookup_valid_s1),
      .extractor_tracker_pline_s1(extractor_tracker_pline_s1),
      .tracker_extractor_hit_s1(tracker_extractor_hit_s1),
      .tracker_extractor_entry_s1(tracker_extractor_entry_s1),
      .extractor_executor_start_valid_s2(extractor_executor_start_valid_s2),
      .extractor_executor_start_s2(extractor_executor_start_s2),
      .executor_extractor_start_ready_s2(executor_extractor_start_ready_s2),
      .queue_extractor_friendly_valid_s10(queue_extractor_friendly_valid_s10),
      .queue_extractor_friendly_key_s10(queue_extractor_friendly_key_s10),
      .extractor_queue_friendly_word_mask_s10(extractor_queue_friendly_word_mask_s10),
      .extractor_regs_events(extractor_regs_events)
  );

  // the beat one cycle after the port
  logic beat_valid_q;
  cpf_fill_t beat_q;
  logic beat_asid_match_q;
  logic [CTX_W-1:0] beat_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= l1_extractor_fill_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (l1_extractor_fill_valid_s0) begin
      beat_q <= l1_extractor_fill_s0;
      beat_asid_match_q <= (l1_extractor_fill_s0.asid == ingest_all_control_s2.asid) &&
          (l1_extractor_fill_s0.priv == ingest_all_control_s2.priv);
      beat_ctx_q <= ingest_all_control_s2.ctx;
    end
  end

  // origin of the beat: a live tracker entry, a matching demand root, or none
  localparam logic [1:0] ORIGIN_NONE = 2'd0;
  localparam logic [1:0] ORIGIN_DEMAND = 2'd1;
  localparam logic [1:0] ORIGIN_HOP = 2'd2;
  localparam logic [1:0] ORIGIN_FRIENDLY = 2'd3;

  typedef struct packed {
    logic [1:0] kind;
    logic [CPC_W-1:0] cpc;
    logic [CTX_W-1:0] ctx;
    logic [PRIV_W-1:0] priv;
  } origin_t;

  function automatic logic origin_matches(input origin_t origin, input cpf_start_t start);
    logic [1:0] kind;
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

  always_ff @(posedge clk) begin
    if (beat_valid_q) begin
      origin_s2_q <= origin_s1;
    end
  end

  assign track_table_ok_s2 = table_extractor_result_s1[1].hit &&
      !table_extractor_result_s1[1].entry.alias_mark &&
      ((table_extractor_result_s1[1].entry.conf != '0) || table_extractor_result_s1[1].probation);

  always_comb begin
    job_origin_s2 = origin_s2_q;
    if ((origin_s2_q.kind != ORIGIN_DEMAND) && !track_table_ok_s2) begin
      job_origin_s2.kind = ORIGIN_NONE;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < LINE_BUFFERS; index++) begin
      if (u_extractor.buffer_write_s2[index]) begin
        buffer_origin_q[index] <= job_origin_s2;
      end
    end
    if (u_extractor.start_free_s2) begin
      start_origin_q <= u_extractor.buffer_any_s2 ? buffer_origin_q[u_extractor.buffer_head_s2] :
          job_origin_s2;
    end
  end

  // induction strengthening on the stage and buffer flops
  logic beat_copied;
  logic demand_explained;
  logic track_explained;
  logic [LINE_BUFFERS-1:0] buffer_explained;

  assign beat_copied = (u_extractor.beat_valid_q == beat_valid_q) &&
      (!beat_valid_q || ((u_extractor.beat_q == beat_q) &&
                         (u_extractor.beat_asid_match_q == beat_asid_match_q) &&
                         (u_extractor.beat_ctx_q == beat_ctx_q)));
  assign demand_explained = !u_extractor.demand_valid_q ||
      ((origin_s2_q.kind == ORIGIN_DEMAND) && (origin_s2_q.cpc == u_extractor.root_q.cpc) &&
       (origin_s2_q.ctx == u_extractor.demand_ctx_q) &&
       (origin_s2_q.priv == u_extractor.demand_priv_q));
  assign track_explained = !u_extractor.track_valid_q ||
      ((origin_s2_q.kind == ((u_extractor.track_q.trigger.kind == TRACK_HOP) ? ORIGIN_HOP :
                             ORIGIN_FRIENDLY)) &&
       (origin_s2_q.cpc == u_extractor.track_q.trigger.cpc) &&
       (origin_s2_q.ctx == u_extractor.track_q.ctx) &&
       (origin_s2_q.priv == u_extractor.track_q.priv));

  for (genvar index = 0; index < LINE_BUFFERS; index++) begin : g_buffer
    assign buffer_explained[index] = !u_extractor.buffer_valid_q[index] || origin_matches(
        buffer_origin_q[index], u_extractor.buffer_q[index].start
    );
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
      start_origin_a :
      assert (!extractor_executor_start_valid_s2 || origin_matches(
          start_origin_q, extractor_executor_start_s2
      ));
      root_lookup_clean_a :
      assert (!extractor_table_lookup_valid_s1[0] ||
              (beat_clean_s1 && beat_q.demand &&
               (extractor_table_lookup_s1[0].key.cpc == beat_q.cpc) &&
               (extractor_table_lookup_s1[0].key.ctx == beat_ctx_q) &&
               (extractor_table_lookup_s1[0].key.priv == beat_q.priv)));
      tracker_lookup_beat_a :
      assert (extractor_tracker_lookup_valid_s1 == beat_valid_q &&
              (!beat_valid_q || (extractor_tracker_pline_s1 == beat_q.pline)));
      beat_copied_a : assert (beat_copied);
      single_job_a : assert (!(u_extractor.demand_valid_q && u_extractor.track_valid_q));
      demand_explained_a : assert (demand_explained);
      track_explained_a : assert (track_explained);
      buffer_explained_a : assert (&buffer_explained);
    end
  end

endmodule
