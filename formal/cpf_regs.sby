[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang cpf_pkg.sv cpf_regs.sv cpf_formal_regs.sv --top cpf_formal_regs
prep -top cpf_formal_regs

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_regs.sv
cpf_formal_regs.sv
