# symbiyosys proofs at reduced sizes

FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS ?= 4

# name:file[:task], in rough order of run time so the long ones start first
FORMAL_PROOFS := \
  chain_executor:cpf_chain_executor.sby \
  detector_fifo_lanes:cpf_detector_fifo.sby:lanes \
  prefetch_queue_entry:cpf_prefetch_queue.sby:entry \
  prefetch_queue_sum:cpf_prefetch_queue.sby:sum \
  prefetch_queue_issue:cpf_prefetch_queue.sby:issue \
  prefetch_queue_lines:cpf_prefetch_queue.sby:lines \
  prefetch_queue_probe:cpf_prefetch_queue.sby:probe \
  prefetch_queue_leave:cpf_prefetch_queue.sby:leave \
  prefetch_queue_port:cpf_prefetch_queue.sby:port \
  prefetch_queue_report:cpf_prefetch_queue.sby:report \
  prefetch_queue_count:cpf_prefetch_queue.sby:count \
  prefetch_queue_age:cpf_prefetch_queue.sby:age \
  prefetch_queue_lanes:cpf_prefetch_queue.sby:lanes \
  corr_detector:cpf_corr_detector.sby \
  executor_start_queue:cpf_executor_start_queue.sby \
  pf_tracker:cpf_pf_tracker.sby \
  regs:cpf_regs.sby \
  source_predictor:cpf_source_predictor.sby \
  arbiter:cpf_arbiter.sby \
  executor_context:cpf_executor_context.sby \
  detector_fifo_small:cpf_detector_fifo.sby:small \
  fifo_depth3:cpf_fifo.sby:depth3 \
  fifo_depth4:cpf_fifo.sby:depth4 \
  reset_sync:cpf_reset_sync.sby \
  corr_table:cpf_corr_table.sby \
  data_extractor:cpf_data_extractor.sby \
  sample_table:cpf_sample_table.sby \
  commit_ingest:cpf_commit_ingest.sby \
  stride_generator:cpf_stride_generator.sby \
  spatial_replay:cpf_spatial_replay.sby

.PHONY: formal-run

formal-run:
	@formal/run_formal.sh $(FORMAL_JOBS) $(FORMAL_BUILD) $(FORMAL_PROOFS)
