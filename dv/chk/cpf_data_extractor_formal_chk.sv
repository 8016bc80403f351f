module cpf_data_extractor_formal_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic l1_extractor_fill_valid_s0,
    input cpf_fill_t l1_extractor_fill_s0,
    input logic [1:0] extractor_table_lookup_valid_s1,
    input cpf_ct_fill_result_t [1:0] table_extractor_result_s1,
    input logic tracker_extractor_hit_s1,
    input logic extractor_executor_start_valid_s2,
    input cpf_start_t extractor_executor_start_s2
);

  // the beat one cycle after the port
  logic beat_valid_q;
  logic beat_poison_q;
  logic beat_demand_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_poison_q <= 1'b0;
      beat_demand_q <= 1'b0;
    end else begin
      beat_valid_q <= l1_extractor_fill_valid_s0;
      if (l1_extractor_fill_valid_s0) begin
        beat_poison_q <= l1_extractor_fill_s0.poison;
        beat_demand_q <= l1_extractor_fill_s0.demand;
      end
    end
  end

  // origins seen since reset
  logic tracker_seen_q;
  logic demand_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_seen_q <= 1'b0;
      demand_seen_q <= 1'b0;
    end else begin
      tracker_seen_q <= tracker_seen_q ||
          (beat_valid_q && !beat_poison_q && tracker_extractor_hit_s1);
      demand_seen_q <= demand_seen_q ||
          (beat_valid_q && !beat_poison_q && beat_demand_q &&
           table_extractor_result_s1[0].hit && !table_extractor_result_s1[0].multiple);
    end
  end

  demand_start_origin_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   extractor_executor_start_valid_s2 &&
                   extractor_executor_start_s2.trigger == TRIGGER_DEMAND |-> demand_seen_q)
  else $error("extractor started a demand chain without a matching clean demand beat");

  tracker_start_origin_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   extractor_executor_start_valid_s2 &&
                   extractor_executor_start_s2.trigger != TRIGGER_DEMAND |-> tracker_seen_q)
  else $error("extractor started a tracked chain without a clean beat hitting the tracker");

  poison_no_root_lookup_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   extractor_table_lookup_valid_s1[0] |-> beat_valid_q && !beat_poison_q)
  else $error("extractor looked up a root for a poisoned beat");

endmodule

bind cpf_data_extractor cpf_data_extractor_formal_chk u_data_extractor_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .l1_extractor_fill_valid_s0(l1_extractor_fill_valid_s0),
    .l1_extractor_fill_s0(l1_extractor_fill_s0),
    .extractor_table_lookup_valid_s1(extractor_table_lookup_valid_s1),
    .table_extractor_result_s1(table_extractor_result_s1),
    .tracker_extractor_hit_s1(tracker_extractor_hit_s1),
    .extractor_executor_start_valid_s2(extractor_executor_start_valid_s2),
    .extractor_executor_start_s2(extractor_executor_start_s2)
);
