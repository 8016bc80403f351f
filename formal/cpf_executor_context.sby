[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang cpf_pkg.sv cpf_executor_alu.sv cpf_executor_context.sv cpf_formal_executor_context.sv --top cpf_formal_executor_context
prep -top cpf_formal_executor_context
cutpoint w:*u_context.result_s3
opt_clean

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_executor_alu.sv
../rtl/cpf_executor_context.sv
cpf_formal_executor_context.sv
