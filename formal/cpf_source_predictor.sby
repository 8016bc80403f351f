[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang cpf_pkg.sv cpf_sp_entry_update.sv cpf_source_predictor.sv cpf_formal_source_predictor.sv --top cpf_formal_source_predictor
prep -top cpf_formal_source_predictor

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_sp_entry_update.sv
../rtl/cpf_source_predictor.sv
cpf_formal_source_predictor.sv
