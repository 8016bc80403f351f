[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang cpf_pkg.sv cpf_pf_tracker.sv cpf_formal_pf_tracker.sv --top cpf_formal_pf_tracker
prep -top cpf_formal_pf_tracker

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_pf_tracker.sv
cpf_formal_pf_tracker.sv
