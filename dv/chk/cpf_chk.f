dv/chk/cpf_arbiter_chk.sv
dv/chk/cpf_arbiter_shadow_chk.sv
dv/chk/cpf_chain_executor_chk.sv
dv/chk/cpf_commit_ingest_chk.sv
dv/chk/cpf_corr_detector_chk.sv
dv/chk/cpf_corr_table_chk.sv
dv/chk/cpf_data_extractor_chk.sv
dv/chk/cpf_fifo_chk.sv
dv/chk/cpf_pf_tracker_chk.sv
dv/chk/cpf_prefetch_queue_chk.sv
dv/chk/cpf_queue_verdict_fifo_chk.sv
dv/chk/cpf_regs_chk.sv
dv/chk/cpf_reset_sync_chk.sv
dv/chk/cpf_reset_port_chk.sv
dv/chk/cpf_sample_table_chk.sv
dv/chk/cpf_source_predictor_chk.sv
dv/chk/cpf_baseline_candidate_chk.sv
dv/chk/cpf_top_chk.sv
dv/chk/cpf_cover.sv
dv/chk/cpf_commit_ingest_formal_chk.sv
dv/chk/cpf_corr_table_formal_chk.sv
dv/chk/cpf_data_extractor_formal_chk.sv
dv/chk/cpf_baseline_ledger_chk.sv
dv/chk/cpf_stride_stream_chk.sv
