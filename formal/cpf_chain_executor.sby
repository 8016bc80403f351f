[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang cpf_pkg.sv cpf_event_carry.sv cpf_executor_alu.sv cpf_executor_start_queue.sv cpf_executor_context.sv cpf_chain_executor.sv cpf_formal_chain_executor.sv --top cpf_formal_chain_executor
prep -top cpf_formal_chain_executor
cutpoint w:*u_context.result_s3
opt_clean

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_event_carry.sv
../rtl/cpf_executor_alu.sv
../rtl/cpf_executor_start_queue.sv
../rtl/cpf_executor_context.sv
../rtl/cpf_chain_executor.sv
cpf_formal_chain_executor.sv
