[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang cpf_pkg.sv cpf_arbiter_accuracy.sv cpf_arbiter_shadow.sv cpf_arbiter.sv cpf_formal_arbiter.sv --top cpf_formal_arbiter
prep -top cpf_formal_arbiter

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_arbiter_accuracy.sv
../rtl/cpf_arbiter_shadow.sv
../rtl/cpf_arbiter.sv
cpf_formal_arbiter.sv
