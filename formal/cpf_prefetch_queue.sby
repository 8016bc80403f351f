[tasks]
port
issue
probe
lines
age
report
entry
leave
count
lanes
sum

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
port: read_slang -G GROUP=1 cpf_pkg.sv cpf_queue_age.sv cpf_queue_filter.sv cpf_queue_demand_filter.sv cpf_queue_demanded.sv cpf_queue_probe.sv cpf_queue_verdict_fifo.sv cpf_queue_window_check.sv cpf_queue_friendly.sv cpf_queue_events.sv cpf_queue_insert.sv cpf_queue_response.sv cpf_queue_port.sv cpf_queue_verdicts.sv cpf_prefetch_queue.sv cpf_formal_prefetch_queue.sv --top cpf_formal_prefetch_queue
issue: read_slang -G GROUP=2 cpf_pkg.sv cpf_queue_age.sv cpf_queue_filter.sv cpf_queue_demand_filter.sv cpf_queue_demanded.sv cpf_queue_probe.sv cpf_queue_verdict_fifo.sv cpf_queue_window_check.sv cpf_queue_friendly.sv cpf_queue_events.sv cpf_queue_insert.sv cpf_queue_response.sv cpf_queue_port.sv cpf_queue_verdicts.sv cpf_prefetch_queue.sv cpf_formal_prefetch_queue.sv --top cpf_formal_prefetch_queue
probe: read_slang -G GROUP=3 cpf_pkg.sv cpf_queue_age.sv cpf_queue_filter.sv cpf_queue_demand_filter.sv cpf_queue_demanded.sv cpf_queue_probe.sv cpf_queue_verdict_fifo.sv cpf_queue_window_check.sv cpf_queue_friendly.sv cpf_queue_events.sv cpf_queue_insert.sv cpf_queue_response.sv cpf_queue_port.sv cpf_queue_verdicts.sv cpf_prefetch_queue.sv cpf_formal_prefetch_queue.sv --top cpf_formal_prefetch_queue
lines: read_slang -G GROUP=4 cpf_pkg.sv cpf_queue_age.sv cpf_queue_filter.sv cpf_queue_demand_filter.sv cpf_queue_demanded.sv cpf_queue_probe.sv cpf_queue_verdict_fifo.sv cpf_queue_window_check.sv cpf_queue_friendly.sv cpf_queue_events.sv cpf_queue_insert.sv cpf_queue_response.sv cpf_queue_port.sv cpf_queue_verdicts.sv cpf_prefetch_queue.sv cpf_formal_prefetch_queue.sv --top cpf_formal_prefetch_queue
age: read_slang -G GROUP=5 cpf_pkg.sv cpf_queue_age.sv cpf_queue_filter.sv cpf_queue_demand_filter.sv cpf_queue_demanded.sv cpf_queue_probe.sv cpf_queue_verdict_fifo.sv cpf_queue_window_check.sv cpf_queue_friendly.sv cpf_queue_events.sv cpf_queue_insert.sv cpf_queue_response.sv cpf_queue_port.sv cpf_queue_verdicts.sv cpf_prefetch_queue.sv cpf_formal_prefetch_queue.sv --top cpf_formal_prefetch_queue
report: read_slang -G GROUP=6 cpf_pkg.sv cpf_queue_age.sv cpf_queue_filter.sv cpf_queue_demand_filter.sv cpf_queue_demanded.sv cpf_queue_probe.sv cpf_queue_verdict_fifo.sv cpf_queue_window_check.sv cpf_queue_friendly.sv cpf_queue_events.sv cpf_queue_insert.sv cpf_queue_response.sv cpf_queue_port.sv cpf_queue_verdicts.sv cpf_prefetch_queue.sv cpf_formal_prefetch_queue.sv --top cpf_formal_prefetch_queue
entry: read_slang -G GROUP=7 cpf_pkg.sv cpf_queue_age.sv cpf_queue_filter.sv cpf_queue_demand_filter.sv cpf_queue_demanded.sv cpf_queue_probe.sv cpf_queue_verdict_fifo.sv cpf_queue_window_check.sv cpf_queue_friendly.sv cpf_queue_events.sv cpf_queue_insert.sv cpf_queue_response.sv cpf_queue_port.sv cpf_queue_verdicts.sv cpf_prefetch_queue.sv cpf_formal_prefetch_queue.sv --top cpf_formal_prefetch_queue
leave: read_slang -G GROUP=8 cpf_pkg.sv cpf_queue_age.sv cpf_queue_filter.sv cpf_queue_demand_filter.sv cpf_queue_demanded.sv cpf_queue_probe.sv cpf_queue_verdict_fifo.sv cpf_queue_window_check.sv cpf_queue_friendly.sv cpf_queue_events.sv cpf_queue_insert.sv cpf_queue_response.sv cpf_queue_port.sv cpf_queue_verdicts.sv cpf_prefetch_queue.sv cpf_formal_prefetch_queue.sv --top cpf_formal_prefetch_queue
count: read_slang -G GROUP=9 cpf_pkg.sv cpf_queue_age.sv cpf_queue_filter.sv cpf_queue_demand_filter.sv cpf_queue_demanded.sv cpf_queue_probe.sv cpf_queue_verdict_fifo.sv cpf_queue_window_check.sv cpf_queue_friendly.sv cpf_queue_events.sv cpf_queue_insert.sv cpf_queue_response.sv cpf_queue_port.sv cpf_queue_verdicts.sv cpf_prefetch_queue.sv cpf_formal_prefetch_queue.sv --top cpf_formal_prefetch_queue
lanes: read_slang -G GROUP=10 cpf_pkg.sv cpf_queue_age.sv cpf_queue_filter.sv cpf_queue_demand_filter.sv cpf_queue_demanded.sv cpf_queue_probe.sv cpf_queue_verdict_fifo.sv cpf_queue_window_check.sv cpf_queue_friendly.sv cpf_queue_events.sv cpf_queue_insert.sv cpf_queue_response.sv cpf_queue_port.sv cpf_queue_verdicts.sv cpf_prefetch_queue.sv cpf_formal_prefetch_queue.sv --top cpf_formal_prefetch_queue
sum: read_slang -G GROUP=11 cpf_pkg.sv cpf_queue_age.sv cpf_queue_filter.sv cpf_queue_demand_filter.sv cpf_queue_demanded.sv cpf_queue_probe.sv cpf_queue_verdict_fifo.sv cpf_queue_window_check.sv cpf_queue_friendly.sv cpf_queue_events.sv cpf_queue_insert.sv cpf_queue_response.sv cpf_queue_port.sv cpf_queue_verdicts.sv cpf_prefetch_queue.sv cpf_formal_prefetch_queue.sv --top cpf_formal_prefetch_queue
prep -top cpf_formal_prefetch_queue
cutpoint w:*u_queue.recent_hit w:*u_queue.demand_hit w:*u_queue.u_demanded.match_s2
report: cutpoint w:*u_queue.u_insert.line_match w:*u_queue.u_insert.hash_match w:*u_queue.u_response.response_line_match w:*u_queue.u_response.alloc_line_match w:*u_queue.u_response.tracker_line_match w:*u_queue.u_response.response_enabled w:*u_queue.u_response.response_inside w:*u_queue.recheck_enabled w:*u_queue.recheck_inside
leave: cutpoint w:*u_queue.u_insert.line_match w:*u_queue.u_insert.hash_match w:*u_queue.u_response.response_line_match w:*u_queue.u_response.alloc_line_match w:*u_queue.u_response.tracker_line_match w:*u_queue.u_response.response_enabled w:*u_queue.u_response.response_inside w:*u_queue.recheck_enabled w:*u_queue.recheck_inside
count: cutpoint w:*u_queue.u_insert.line_match w:*u_queue.u_insert.hash_match w:*u_queue.u_response.response_line_match w:*u_queue.u_response.alloc_line_match w:*u_queue.u_response.tracker_line_match w:*u_queue.u_response.response_enabled w:*u_queue.u_response.response_inside w:*u_queue.recheck_enabled w:*u_queue.recheck_inside
lanes: cutpoint w:*u_queue.u_insert.line_match w:*u_queue.u_insert.hash_match w:*u_queue.u_response.response_line_match w:*u_queue.u_response.alloc_line_match w:*u_queue.u_response.tracker_line_match w:*u_queue.u_response.response_enabled w:*u_queue.u_response.response_inside w:*u_queue.recheck_enabled w:*u_queue.recheck_inside
sum: cutpoint w:*u_queue.u_insert.line_match w:*u_queue.u_insert.hash_match w:*u_queue.u_response.response_line_match w:*u_queue.u_response.alloc_line_match w:*u_queue.u_response.tracker_line_match w:*u_queue.u_response.response_enabled w:*u_queue.u_response.response_inside w:*u_queue.recheck_enabled w:*u_queue.recheck_inside
opt_clean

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
