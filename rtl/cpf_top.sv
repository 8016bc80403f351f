module cpf_top
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT,
    parameter int unsigned CT_ENTRIES   = CT_ENTRIES_DEFAULT,
    parameter int unsigned NODE_ENTRIES = NODE_ENTRIES_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // commit
    input logic [COMMIT_WIDTH-1:0] core_cpf_commit_valid_s0,
    input cpf_commit_t [COMMIT_WIDTH-1:0] core_cpf_commit_s0,

    // demand
    input logic [DEMAND_LANES-1:0] l1_cpf_demand_valid_s0,
    input cpf_demand_t [DEMAND_LANES-1:0] l1_cpf_demand_s0,

    // fill snoop
    input logic l1_cpf_fill_valid_s0,
    input cpf_fill_t l1_cpf_fill_s0,

    // dtlb probe
    output logic cpf_dtlb_req_valid_s10,
    input logic dtlb_cpf_req_ready_s10,
    output cpf_tlb_req_t cpf_dtlb_req_s10,
    input logic dtlb_cpf_rsp_valid_s11,
    input cpf_tlb_rsp_t dtlb_cpf_rsp_s11,

    // prefetch request
    output logic cpf_l1_req_valid_s12,
    input logic l1_cpf_req_ready_s12,
    output cpf_request_t cpf_l1_req_s12,
    output logic cpf_l1_req_cancel_s12,

    // feedback
    input logic l1_cpf_feedback_valid_s0,
    input cpf_feedback_t l1_cpf_feedback_s0,
    input logic l2_cpf_feedback_valid_s0,
    input cpf_feedback_t l2_cpf_feedback_s0,
    input logic [PRESSURE_W-1:0] mem_cpf_pressure_s0,

    // apb3 slave
    input logic apb_cpf_psel_s0,
    input logic apb_cpf_penable_s0,
    input logic apb_cpf_pwrite_s0,
    input logic [APB_ADDR_W-1:0] apb_cpf_paddr_s0,
    input logic [APB_DATA_W-1:0] apb_cpf_pwdata_s0,
    output logic [APB_DATA_W-1:0] cpf_apb_prdata_s0,
    output logic cpf_apb_pready_s0,
    output logic cpf_apb_pslverr_s0
);

  logic reset_all_rst_n;
  logic reset_port_rst_n;

  // configuration and events
  cpf_cfg_t regs_all_cfg;
  logic regs_arbiter_cfg_write;
  cpf_cfg_t regs_arbiter_cfg_written;
  logic regs_queue_hold_req;
  logic regs_queue_cfg_changed;
  logic queue_regs_hold_ack;
  cpf_events_t detector_regs_events;
  cpf_events_t table_regs_events;
  cpf_events_t extractor_regs_events;
  cpf_events_t executor_regs_events;
  cpf_events_t arbiter_regs_events;
  cpf_events_t queue_regs_events;
  cpf_events_t tracker_regs_events;
  cpf_events_t stride_regs_events;
  cpf_events_t spatial_regs_events;

  // commit side
  logic [COMMIT_WIDTH-1:0] ingest_sp_insn_s1;
  cpf_sp_consumer_t [COMMIT_WIDTH-1:0] ingest_sp_consumer_s1;
  cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2;
  cpf_control_t ingest_arbiter_control_s1;
  cpf_control_t ingest_queue_control_s1;
  cpf_control_t ingest_all_control_s2;
  logic [NUM_REGS-1:1][XLEN-1:0] ingest_sp_regfile_s2;
  logic [CAND_ENTRIES-1:0] ingest_sample_tag_learn_s2;
  logic [CAND_ENTRIES-1:0][PCTAG_W-1:0] ingest_sample_tag_s2;
  logic [CAND_ENTRIES-1:0] ingest_sample_alias_s2;
  cpf_cand_t [CAND_ENTRIES-1:0] sample_ingest_cand_s1;
  logic sample_table_alias_valid_s1;
  logic [CPC_W-1:0] sample_table_alias_cpc_s1;
  logic sample_table_epoch_end_s1;
  logic detector_sample_use_valid_s3;
  logic [CAND_IDX_W-1:0] detector_sample_use_index_s3;
  logic detector_table_edge_valid_s4;
  cpf_edge_t detector_table_edge_s4;
  logic [SP_IDX_W-1:0] detector_table_sp_index_s4;
  cpf_sp_key_t detector_sp_lookup_key_s3;
  logic detector_sp_alloc_valid_s4;
  cpf_sp_key_t detector_sp_alloc_key_s4;
  logic [SP_IDX_W-1:0] sp_detector_alloc_index_s4;

  // fill path
  logic [FILL_PORTS-1:0] extractor_table_lookup_valid_s1;
  cpf_ct_lookup_t [FILL_PORTS-1:0] extractor_table_lookup_s1;
  cpf_ct_fill_result_t [FILL_PORTS-1:0] table_extractor_result_s1;
  logic extractor_table_friendly_s1;
  logic extractor_tracker_lookup_valid_s1;
  logic [PLINE_W-1:0] extractor_tracker_pline_s1;
  logic tracker_extractor_hit_s1;
  cpf_track_t tracker_extractor_entry_s1;
  logic extractor_executor_start_valid_s2;
  cpf_start_t extractor_executor_start_s2;
  cpf_ct_lookup_t extractor_executor_start_lookup_s2;
  logic executor_extractor_start_ready_s2;
  logic [CT_LOOKUP_PORTS-1:0] executor_table_lookup_valid_s3;
  cpf_ct_lookup_t [CT_LOOKUP_PORTS-1:0] executor_table_lookup_s3;
  cpf_ct_result_t [CT_LOOKUP_PORTS-1:0] table_executor_result_s3;
  logic [SP_ENTRIES-1:0] sp_executor_confident_s3;
  cpf_sp_consumer_t [SP_ENTRIES-1:0] sp_executor_owner_s3;
  logic [SP_ENTRIES-1:0][XLEN-1:0] sp_executor_prediction_s3;

  // candidates and arbitration
  logic [CHAIN_CONTEXTS-1:0] executor_arbiter_valid_s8;
  cpf_candidate_t [CHAIN_CONTEXTS-1:0] executor_arbiter_candidate_s8;
  logic [CHAIN_CONTEXTS-1:0] arbiter_executor_ready_s8;
  logic stride_arbiter_valid_s8;
  cpf_candidate_t stride_arbiter_candidate_s8;
  logic arbiter_stride_ready_s8;
  logic stream_arbiter_valid_s8;
  cpf_candidate_t stream_arbiter_candidate_s8;
  logic arbiter_stream_ready_s8;
  logic spatial_arbiter_valid_s8;
  cpf_candidate_t spatial_arbiter_candidate_s8;
  logic arbiter_spatial_ready_s8;
  logic arbiter_queue_valid_s9;
  cpf_candidate_t arbiter_queue_candidate_s9;
  logic queue_arbiter_issued_valid_s12;
  cpf_requester_e queue_arbiter_issued_requester_s12;
  logic [LOAD_ID_W-1:0] queue_stride_issued_load_id_s12;

  // queue side
  logic [TRACKER_ENTRIES-1:0] tracker_queue_valid_s11;
  logic [TRACKER_ENTRIES-1:0][PLINE_W-1:0] tracker_queue_pline_s11;
  logic queue_tracker_alloc_valid_s12;
  cpf_track_t queue_tracker_alloc_s12;
  logic tracker_queue_alloc_ready_s12;
  logic queue_table_verdict_valid_s12;
  cpf_verdict_t queue_table_verdict_s12;
  logic queue_table_late_valid_s12;
  cpf_late_verdict_t queue_table_late_s12;
  logic queue_table_friendly_valid_s10;
  cpf_friendly_key_t queue_table_friendly_key_s10;
  cpf_ct_friendly_result_t table_queue_friendly_result_s10;
  logic queue_extractor_friendly_valid_s10;
  cpf_friendly_key_t queue_extractor_friendly_key_s10;
  logic [WORDS_PER_LINE-1:0] extractor_queue_friendly_word_mask_s10;

  cpf_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .reset_all_rst_n(reset_all_rst_n),
      .reset_port_rst_n(reset_port_rst_n)
  );

  cpf_regs u_regs (
      .clk(clk),
      .rst_n(reset_all_rst_n),
      .port_rst_n(reset_port_rst_n),
      .apb_regs_psel_s0(apb_cpf_psel_s0),
      .apb_regs_penable_s0(apb_cpf_penable_s0),
      .apb_regs_pwrite_s0(apb_cpf_pwrite_s0),
      .apb_regs_paddr_s0(apb_cpf_paddr_s0),
      .apb_regs_pwdata_s0(apb_cpf_pwdata_s0),
      .regs_apb_prdata_s0(cpf_apb_prdata_s0),
      .regs_apb_pready_s0(cpf_apb_pready_s0),
      .regs_apb_pslverr_s0(cpf_apb_pslverr_s0),
      .regs_all_cfg(regs_all_cfg),
      .regs_arbiter_cfg_write(regs_arbiter_cfg_write),
      .regs_arbiter_cfg_written(regs_arbiter_cfg_written),
      .regs_queue_hold_req(regs_queue_hold_req),
      .queue_regs_hold_ack(queue_regs_hold_ack),
      .regs_queue_cfg_changed(regs_queue_cfg_changed),
      .detector_regs_events(detector_regs_events),
      .table_regs_events(table_regs_events),
      .extractor_regs_events(extractor_regs_events),
      .executor_regs_events(executor_regs_events),
      .arbiter_regs_events(arbiter_regs_events),
      .queue_regs_events(queue_regs_events),
      .tracker_regs_events(tracker_regs_events),
      .stride_regs_events(stride_regs_events),
      .spatial_regs_events(spatial_regs_events)
  );

  cpf_commit_ingest #(
      .COMMIT_WIDTH(COMMIT_WIDTH)
  ) u_commit_ingest (
      .clk(clk),
      .rst_n(reset_all_rst_n),
      .port_rst_n(reset_port_rst_n),
      .regs_all_cfg(regs_all_cfg),
      .core_ingest_valid_s0(core_cpf_commit_valid_s0),
      .core_ingest_commit_s0(core_cpf_commit_s0),
      .sample_ingest_cand_s1(sample_ingest_cand_s1),
      .ingest_sp_insn_s1(ingest_sp_insn_s1),
      .ingest_sp_consumer_s1(ingest_sp_consumer_s1),
      .ingest_all_lane_s2(ingest_all_lane_s2),
      .ingest_arbiter_control_s1(ingest_arbiter_control_s1),
      .ingest_queue_control_s1(ingest_queue_control_s1),
      .ingest_all_control_s2(ingest_all_control_s2),
      .ingest_sp_regfile_s2(ingest_sp_regfile_s2),
      .ingest_sample_tag_learn_s2(ingest_sample_tag_learn_s2),
      .ingest_sample_tag_s2(ingest_sample_tag_s2),
      .ingest_sample_alias_s2(ingest_sample_alias_s2)
  );

  cpf_sample_table u_sample_table (
      .clk(clk),
      .rst_n(reset_all_rst_n),
      .regs_all_cfg(regs_all_cfg),
      .l1_sample_demand_valid_s0(l1_cpf_demand_valid_s0),
      .l1_sample_demand_s0(l1_cpf_demand_s0),
      .l1_sample_fill_valid_s0(l1_cpf_fill_valid_s0),
      .l1_sample_fill_s0(l1_cpf_fill_s0),
      .ingest_sample_tag_learn_s2(ingest_sample_tag_learn_s2),
      .ingest_sample_tag_s2(ingest_sample_tag_s2),
      .ingest_sample_alias_s2(ingest_sample_alias_s2),
      .detector_sample_use_valid_s3(detector_sample_use_valid_s3),
      .detector_sample_use_index_s3(detector_sample_use_index_s3),
      .sample_ingest_cand_s1(sample_ingest_cand_s1),
      .sample_table_alias_valid_s1(sample_table_alias_valid_s1),
      .sample_table_alias_cpc_s1(sample_table_alias_cpc_s1),
      .sample_table_epoch_end_s1(sample_table_epoch_end_s1)
  );

  cpf_corr_detector #(
      .COMMIT_WIDTH(COMMIT_WIDTH),
      .NODE_ENTRIES(NODE_ENTRIES)
  ) u_corr_detector (
      .clk(clk),
      .rst_n(reset_all_rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingest_all_lane_s2(ingest_all_lane_s2),
      .ingest_all_control_s2(ingest_all_control_s2),
      .detector_sample_use_valid_s3(detector_sample_use_valid_s3),
      .detector_sample_use_index_s3(detector_sample_use_index_s3),
      .detector_table_edge_valid_s4(detector_table_edge_valid_s4),
      .detector_table_edge_s4(detector_table_edge_s4),
      .detector_table_sp_index_s4(detector_table_sp_index_s4),
      .detector_sp_lookup_key_s3(detector_sp_lookup_key_s3),
      .detector_sp_alloc_valid_s4(detector_sp_alloc_valid_s4),
      .detector_sp_alloc_key_s4(detector_sp_alloc_key_s4),
      .sp_detector_alloc_index_s4(sp_detector_alloc_index_s4),
      .detector_regs_events(detector_regs_events)
  );

  cpf_corr_table #(
      .CT_ENTRIES(CT_ENTRIES)
  ) u_corr_table (
      .clk(clk),
      .rst_n(reset_all_rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingest_all_control_s2(ingest_all_control_s2),
      .sample_table_alias_valid_s1(sample_table_alias_valid_s1),
      .sample_table_alias_cpc_s1(sample_table_alias_cpc_s1),
      .sample_table_epoch_end_s1(sample_table_epoch_end_s1),
      .detector_table_edge_valid_s4(detector_table_edge_valid_s4),
      .detector_table_edge_s4(detector_table_edge_s4),
      .detector_table_sp_index_s4(detector_table_sp_index_s4),
      .extractor_table_lookup_valid_s1(extractor_table_lookup_valid_s1),
      .extractor_table_lookup_s1(extractor_table_lookup_s1),
      .table_extractor_result_s1(table_extractor_result_s1),
      .tracker_table_hit_s1(tracker_extractor_hit_s1),
      .extractor_table_friendly_s1(extractor_table_friendly_s1),
      .executor_table_lookup_valid_s3(executor_table_lookup_valid_s3),
      .executor_table_lookup_s3(executor_table_lookup_s3),
      .table_executor_result_s3(table_executor_result_s3),
      .queue_table_friendly_valid_s10(queue_table_friendly_valid_s10),
      .queue_table_friendly_key_s10(queue_table_friendly_key_s10),
      .table_queue_friendly_result_s10(table_queue_friendly_result_s10),
      .queue_table_verdict_valid_s12(queue_table_verdict_valid_s12),
      .queue_table_verdict_s12(queue_table_verdict_s12),
      .queue_table_late_valid_s12(queue_table_late_valid_s12),
      .queue_table_late_s12(queue_table_late_s12),
      .l1_table_feedback_valid_s0(l1_cpf_feedback_valid_s0),
      .l1_table_feedback_s0(l1_cpf_feedback_s0),
      .table_regs_events(table_regs_events)
  );

  cpf_source_predictor #(
      .COMMIT_WIDTH(COMMIT_WIDTH)
  ) u_source_predictor (
      .clk(clk),
      .rst_n(reset_all_rst_n),
      .ingest_sp_insn_s1(ingest_sp_insn_s1),
      .ingest_sp_consumer_s1(ingest_sp_consumer_s1),
      .ingest_all_lane_s2(ingest_all_lane_s2),
      .ingest_all_control_s2(ingest_all_control_s2),
      .ingest_sp_regfile_s2(ingest_sp_regfile_s2),
      .detector_sp_lookup_key_s3(detector_sp_lookup_key_s3),
      .detector_sp_alloc_valid_s4(detector_sp_alloc_valid_s4),
      .detector_sp_alloc_key_s4(detector_sp_alloc_key_s4),
      .sp_detector_alloc_index_s4(sp_detector_alloc_index_s4),
      .sp_executor_confident_s3(sp_executor_confident_s3),
      .sp_executor_owner_s3(sp_executor_owner_s3),
      .sp_executor_prediction_s3(sp_executor_prediction_s3)
  );

  cpf_data_extractor #(
      .COMMIT_WIDTH(COMMIT_WIDTH)
  ) u_data_extractor (
      .clk(clk),
      .rst_n(reset_all_rst_n),
      .regs_all_cfg(regs_all_cfg),
      .l1_extractor_fill_valid_s0(l1_cpf_fill_valid_s0),
      .l1_extractor_fill_s0(l1_cpf_fill_s0),
      .ingest_all_lane_s2(ingest_all_lane_s2),
      .ingest_all_control_s2(ingest_all_control_s2),
      .extractor_table_lookup_valid_s1(extractor_table_lookup_valid_s1),
      .extractor_table_lookup_s1(extractor_table_lookup_s1),
      .table_extractor_result_s1(table_extractor_result_s1),
      .extractor_table_friendly_s1(extractor_table_friendly_s1),
      .extractor_tracker_lookup_valid_s1(extractor_tracker_lookup_valid_s1),
      .extractor_tracker_pline_s1(extractor_tracker_pline_s1),
      .tracker_extractor_hit_s1(tracker_extractor_hit_s1),
      .tracker_extractor_entry_s1(tracker_extractor_entry_s1),
      .extractor_executor_start_valid_s2(extractor_executor_start_valid_s2),
      .extractor_executor_start_s2(extractor_executor_start_s2),
      .extractor_executor_start_lookup_s2(extractor_executor_start_lookup_s2),
      .executor_extractor_start_ready_s2(executor_extractor_start_ready_s2),
      .queue_extractor_friendly_valid_s10(queue_extractor_friendly_valid_s10),
      .queue_extractor_friendly_key_s10(queue_extractor_friendly_key_s10),
      .extractor_queue_friendly_word_mask_s10(extractor_queue_friendly_word_mask_s10),
      .extractor_regs_events(extractor_regs_events)
  );

  cpf_chain_executor u_chain_executor (
      .clk(clk),
      .rst_n(reset_all_rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingest_all_control_s2(ingest_all_control_s2),
      .extractor_executor_start_valid_s2(extractor_executor_start_valid_s2),
      .extractor_executor_start_s2(extractor_executor_start_s2),
      .extractor_executor_start_lookup_s2(extractor_executor_start_lookup_s2),
      .executor_extractor_start_ready_s2(executor_extractor_start_ready_s2),
      .executor_table_lookup_valid_s3(executor_table_lookup_valid_s3),
      .executor_table_lookup_s3(executor_table_lookup_s3),
      .table_executor_result_s3(table_executor_result_s3),
      .sp_executor_confident_s3(sp_executor_confident_s3),
      .sp_executor_owner_s3(sp_executor_owner_s3),
      .sp_executor_prediction_s3(sp_executor_prediction_s3),
      .executor_arbiter_valid_s8(executor_arbiter_valid_s8),
      .executor_arbiter_candidate_s8(executor_arbiter_candidate_s8),
      .arbiter_executor_ready_s8(arbiter_executor_ready_s8),
      .executor_regs_events(executor_regs_events)
  );

  cpf_stride_stream u_stride_stream (
      .clk(clk),
      .rst_n(reset_all_rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingest_all_control_s2(ingest_all_control_s2),
      .l1_stride_demand_valid_s0(l1_cpf_demand_valid_s0),
      .l1_stride_demand_s0(l1_cpf_demand_s0),
      .l1_stride_feedback_valid_s0(l1_cpf_feedback_valid_s0),
      .l1_stride_feedback_s0(l1_cpf_feedback_s0),
      .l2_stride_feedback_valid_s0(l2_cpf_feedback_valid_s0),
      .l2_stride_feedback_s0(l2_cpf_feedback_s0),
      .queue_stride_issued_valid_s12(queue_arbiter_issued_valid_s12),
      .queue_stride_issued_requester_s12(queue_arbiter_issued_requester_s12),
      .queue_stride_issued_load_id_s12(queue_stride_issued_load_id_s12),
      .stride_arbiter_valid_s8(stride_arbiter_valid_s8),
      .stride_arbiter_candidate_s8(stride_arbiter_candidate_s8),
      .arbiter_stride_ready_s8(arbiter_stride_ready_s8),
      .stream_arbiter_valid_s8(stream_arbiter_valid_s8),
      .stream_arbiter_candidate_s8(stream_arbiter_candidate_s8),
      .arbiter_stream_ready_s8(arbiter_stream_ready_s8),
      .stride_regs_events(stride_regs_events)
  );

  cpf_spatial u_spatial (
      .clk(clk),
      .rst_n(reset_all_rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingest_all_control_s2(ingest_all_control_s2),
      .l1_spatial_demand_valid_s0(l1_cpf_demand_valid_s0),
      .l1_spatial_demand_s0(l1_cpf_demand_s0),
      .spatial_arbiter_valid_s8(spatial_arbiter_valid_s8),
      .spatial_arbiter_candidate_s8(spatial_arbiter_candidate_s8),
      .arbiter_spatial_ready_s8(arbiter_spatial_ready_s8),
      .spatial_regs_events(spatial_regs_events)
  );

  cpf_arbiter u_arbiter (
      .clk(clk),
      .rst_n(reset_all_rst_n),
      .regs_arbiter_cfg_write(regs_arbiter_cfg_write),
      .regs_arbiter_cfg_written(regs_arbiter_cfg_written),
      .ingest_arbiter_control_s1(ingest_arbiter_control_s1),
      .executor_arbiter_valid_s8(executor_arbiter_valid_s8),
      .executor_arbiter_candidate_s8(executor_arbiter_candidate_s8),
      .arbiter_executor_ready_s8(arbiter_executor_ready_s8),
      .stride_arbiter_valid_s8(stride_arbiter_valid_s8),
      .stride_arbiter_candidate_s8(stride_arbiter_candidate_s8),
      .arbiter_stride_ready_s8(arbiter_stride_ready_s8),
      .stream_arbiter_valid_s8(stream_arbiter_valid_s8),
      .stream_arbiter_candidate_s8(stream_arbiter_candidate_s8),
      .arbiter_stream_ready_s8(arbiter_stream_ready_s8),
      .spatial_arbiter_valid_s8(spatial_arbiter_valid_s8),
      .spatial_arbiter_candidate_s8(spatial_arbiter_candidate_s8),
      .arbiter_spatial_ready_s8(arbiter_spatial_ready_s8),
      .l1_arbiter_feedback_valid_s0(l1_cpf_feedback_valid_s0),
      .l1_arbiter_feedback_s0(l1_cpf_feedback_s0),
      .l2_arbiter_feedback_valid_s0(l2_cpf_feedback_valid_s0),
      .l2_arbiter_feedback_s0(l2_cpf_feedback_s0),
      .mem_arbiter_pressure_s0(mem_cpf_pressure_s0),
      .l1_arbiter_demand_valid_s0(l1_cpf_demand_valid_s0),
      .l1_arbiter_demand_s0(l1_cpf_demand_s0),
      .queue_arbiter_issued_valid_s12(queue_arbiter_issued_valid_s12),
      .queue_arbiter_issued_requester_s12(queue_arbiter_issued_requester_s12),
      .arbiter_queue_valid_s9(arbiter_queue_valid_s9),
      .arbiter_queue_candidate_s9(arbiter_queue_candidate_s9),
      .arbiter_regs_events(arbiter_regs_events)
  );

  cpf_prefetch_queue u_prefetch_queue (
      .clk(clk),
      .rst_n(reset_all_rst_n),
      .port_rst_n(reset_port_rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingest_queue_control_s1(ingest_queue_control_s1),
      .arbiter_queue_valid_s9(arbiter_queue_valid_s9),
      .arbiter_queue_candidate_s9(arbiter_queue_candidate_s9),
      .l1_queue_demand_valid_s0(l1_cpf_demand_valid_s0),
      .l1_queue_demand_s0(l1_cpf_demand_s0),
      .queue_dtlb_req_valid_s10(cpf_dtlb_req_valid_s10),
      .dtlb_queue_req_ready_s10(dtlb_cpf_req_ready_s10),
      .queue_dtlb_req_s10(cpf_dtlb_req_s10),
      .dtlb_queue_rsp_valid_s11(dtlb_cpf_rsp_valid_s11),
      .dtlb_queue_rsp_s11(dtlb_cpf_rsp_s11),
      .queue_l1_req_valid_s12(cpf_l1_req_valid_s12),
      .l1_queue_req_ready_s12(l1_cpf_req_ready_s12),
      .queue_l1_req_s12(cpf_l1_req_s12),
      .queue_l1_req_cancel_s12(cpf_l1_req_cancel_s12),
      .tracker_queue_valid_s11(tracker_queue_valid_s11),
      .tracker_queue_pline_s11(tracker_queue_pline_s11),
      .queue_tracker_alloc_valid_s12(queue_tracker_alloc_valid_s12),
      .queue_tracker_alloc_s12(queue_tracker_alloc_s12),
      .tracker_queue_alloc_ready_s12(tracker_queue_alloc_ready_s12),
      .queue_table_verdict_valid_s12(queue_table_verdict_valid_s12),
      .queue_table_verdict_s12(queue_table_verdict_s12),
      .queue_table_late_valid_s12(queue_table_late_valid_s12),
      .queue_table_late_s12(queue_table_late_s12),
      .queue_table_friendly_valid_s10(queue_table_friendly_valid_s10),
      .queue_table_friendly_key_s10(queue_table_friendly_key_s10),
      .table_queue_friendly_result_s10(table_queue_friendly_result_s10),
      .queue_extractor_friendly_valid_s10(queue_extractor_friendly_valid_s10),
      .queue_extractor_friendly_key_s10(queue_extractor_friendly_key_s10),
      .extractor_queue_friendly_word_mask_s10(extractor_queue_friendly_word_mask_s10),
      .queue_arbiter_issued_valid_s12(queue_arbiter_issued_valid_s12),
      .queue_arbiter_issued_requester_s12(queue_arbiter_issued_requester_s12),
      .queue_stride_issued_load_id_s12(queue_stride_issued_load_id_s12),
      .regs_queue_hold_req(regs_queue_hold_req),
      .queue_regs_hold_ack(queue_regs_hold_ack),
      .regs_queue_cfg_changed(regs_queue_cfg_changed),
      .queue_regs_events(queue_regs_events)
  );

  cpf_pf_tracker u_pf_tracker (
      .clk(clk),
      .rst_n(reset_all_rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingest_all_control_s2(ingest_all_control_s2),
      .extractor_tracker_lookup_valid_s1(extractor_tracker_lookup_valid_s1),
      .extractor_tracker_pline_s1(extractor_tracker_pline_s1),
      .tracker_extractor_hit_s1(tracker_extractor_hit_s1),
      .tracker_extractor_entry_s1(tracker_extractor_entry_s1),
      .tracker_queue_valid_s11(tracker_queue_valid_s11),
      .tracker_queue_pline_s11(tracker_queue_pline_s11),
      .queue_tracker_alloc_valid_s12(queue_tracker_alloc_valid_s12),
      .queue_tracker_alloc_s12(queue_tracker_alloc_s12),
      .tracker_queue_alloc_ready_s12(tracker_queue_alloc_ready_s12),
      .tracker_regs_events(tracker_regs_events)
  );

endmodule
