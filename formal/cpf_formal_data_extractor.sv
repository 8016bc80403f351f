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
  logic beat_poison_q;
  logic beat_demand_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= l1_extractor_fill_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (l1_extractor_fill_valid_s0) begin
      beat_poison_q <= l1_extractor_fill_s0.poison;
      beat_demand_q <= l1_extractor_fill_s0.demand;
    end
  end

  // origins seen since reset
  logic tracker_origin;
  logic demand_origin;
  logic tracker_seen_q;
  logic demand_seen_q;

  assign tracker_origin = beat_valid_q && !beat_poison_q && tracker_extractor_hit_s1;
  assign demand_origin = beat_valid_q && !beat_poison_q && beat_demand_q &&
      table_extractor_result_s1[0].hit && !table_extractor_result_s1[0].multiple;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_seen_q <= 1'b0;
      demand_seen_q <= 1'b0;
    end else begin
      tracker_seen_q <= tracker_seen_q || tracker_origin;
      demand_seen_q <= demand_seen_q || demand_origin;
    end
  end

  logic start_demand;
  assign start_demand = extractor_executor_start_s2.trigger == TRIGGER_DEMAND;

  // induction strengthening on the stage and buffer flops
  logic stages_explained;

  always_comb begin
    stages_explained = (u_extractor.beat_valid_q == beat_valid_q) &&
        (!beat_valid_q || (u_extractor.beat_q.poison == beat_poison_q &&
                           u_extractor.beat_q.demand == beat_demand_q)) &&
        (!u_extractor.track_valid_q || tracker_seen_q);
    for (int index = 0; index < LINE_BUFFERS; index++) begin
      if (u_extractor.buffer_valid_q[index]) begin
        if (u_extractor.buffer_q[index].start.trigger == TRIGGER_DEMAND) begin
          stages_explained = stages_explained && demand_seen_q;
        end else begin
          stages_explained = stages_explained && tracker_seen_q;
        end
      end
    end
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
      demand_start_origin_a :
      assert (!extractor_executor_start_valid_s2 || !start_demand || demand_seen_q);
      tracker_start_origin_a :
      assert (!extractor_executor_start_valid_s2 || start_demand || tracker_seen_q);
      poison_no_root_lookup_a :
      assert (!extractor_table_lookup_valid_s1[0] || (beat_valid_q && !beat_poison_q));
      stages_explained_a : assert (stages_explained);
    end
  end

endmodule
