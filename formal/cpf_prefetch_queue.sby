[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang cpf_pkg.sv cpf_queue_age.sv cpf_queue_filter.sv cpf_queue_demand_filter.sv cpf_queue_demanded.sv cpf_queue_probe.sv cpf_queue_verdict_fifo.sv cpf_queue_window_check.sv cpf_queue_friendly.sv cpf_queue_events.sv cpf_queue_insert.sv cpf_queue_response.sv cpf_queue_port.sv cpf_queue_verdicts.sv cpf_prefetch_queue.sv cpf_formal_prefetch_queue.sv --top cpf_formal_prefetch_queue
prep -top cpf_formal_prefetch_queue

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_queue_age.sv
../rtl/cpf_queue_filter.sv
../rtl/cpf_queue_demand_filter.sv
../rtl/cpf_queue_demanded.sv
../rtl/cpf_queue_probe.sv
../rtl/cpf_queue_verdict_fifo.sv
../rtl/cpf_queue_window_check.sv
../rtl/cpf_queue_friendly.sv
../rtl/cpf_queue_events.sv
../rtl/cpf_queue_insert.sv
../rtl/cpf_queue_response.sv
../rtl/cpf_queue_port.sv
../rtl/cpf_queue_verdicts.sv
../rtl/cpf_prefetch_queue.sv
cpf_formal_prefetch_queue.sv
