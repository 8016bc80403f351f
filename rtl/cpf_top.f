rtl/cpf_pkg.sv
rtl/cpf_ct_pkg.sv
rtl/cpf_fifo.sv
rtl/cpf_reset_sync.sv
rtl/cpf_event_carry.sv
rtl/cpf_regs.sv
rtl/cpf_ingest_decode.sv
rtl/cpf_ingest_cand_match.sv
rtl/cpf_ingest_context.sv
rtl/cpf_ingest_regfile.sv
rtl/cpf_commit_ingest.sv
rtl/cpf_sample_select.sv
rtl/cpf_sample_cand.sv
rtl/cpf_sample_table.sv
rtl/cpf_detector_fifo.sv
rtl/cpf_detector_build.sv
rtl/cpf_detector_walk.sv
rtl/cpf_corr_detector.sv
rtl/cpf_ct_lookup.sv
rtl/cpf_ct_fill.sv
rtl/cpf_ct_edge.sv
rtl/cpf_corr_table.sv
rtl/cpf_sp_entry_update.sv
rtl/cpf_source_predictor.sv
rtl/cpf_extractor_word_select.sv
rtl/cpf_extractor_histogram.sv
rtl/cpf_data_extractor.sv
rtl/cpf_executor_alu.sv
rtl/cpf_executor_start_queue.sv
rtl/cpf_executor_context.sv
rtl/cpf_chain_executor.sv
rtl/cpf_baseline_demand.sv
rtl/cpf_baseline_victim.sv
rtl/cpf_baseline_issue.sv
rtl/cpf_stride_usefulness.sv
rtl/cpf_stride_table.sv
rtl/cpf_stride_stream_table.sv
rtl/cpf_stride_generator.sv
rtl/cpf_stride_stream.sv
rtl/cpf_spatial_table.sv
rtl/cpf_spatial_replay.sv
rtl/cpf_spatial.sv
rtl/cpf_queue_age.sv
rtl/cpf_queue_filter.sv
rtl/cpf_queue_demand_filter.sv
rtl/cpf_queue_demanded.sv
rtl/cpf_queue_window_check.sv
rtl/cpf_queue_verdict_fifo.sv
rtl/cpf_queue_probe.sv
rtl/cpf_queue_friendly.sv
rtl/cpf_queue_events.sv
rtl/cpf_queue_insert.sv
rtl/cpf_queue_response.sv
rtl/cpf_queue_port.sv
rtl/cpf_queue_verdicts.sv
rtl/cpf_arbiter_accuracy.sv
rtl/cpf_arbiter_shadow.sv
rtl/cpf_arbiter.sv
rtl/cpf_prefetch_queue.sv
rtl/cpf_pf_tracker.sv
rtl/cpf_top.sv
