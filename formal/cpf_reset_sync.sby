[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang cpf_pkg.sv cpf_reset_sync.sv cpf_formal_reset_sync.sv --top cpf_formal_reset_sync
prep -top cpf_formal_reset_sync

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_reset_sync.sv
cpf_formal_reset_sync.sv
