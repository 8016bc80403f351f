[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang cpf_pkg.sv cpf_executor_start_queue.sv cpf_formal_executor_start_queue.sv --top cpf_formal_executor_start_queue
prep -top cpf_formal_executor_start_queue

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_executor_start_queue.sv
cpf_formal_executor_start_queue.sv
