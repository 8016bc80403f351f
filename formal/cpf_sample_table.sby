[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang cpf_pkg.sv cpf_sample_select.sv cpf_sample_cand.sv cpf_sample_table.sv cpf_formal_sample_table.sv --top cpf_formal_sample_table
prep -top cpf_formal_sample_table

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_sample_select.sv
../rtl/cpf_sample_cand.sv
../rtl/cpf_sample_table.sv
cpf_formal_sample_table.sv
