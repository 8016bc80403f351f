[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang cpf_pkg.sv cpf_fifo.sv cpf_baseline_issue.sv cpf_stride_generator.sv cpf_formal_issue_ledger.sv cpf_formal_stride_generator.sv --top cpf_formal_stride_generator
prep -top cpf_formal_stride_generator

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_fifo.sv
../rtl/cpf_baseline_issue.sv
../rtl/cpf_stride_generator.sv
cpf_formal_issue_ledger.sv
cpf_formal_stride_generator.sv
