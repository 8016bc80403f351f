[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang cpf_pkg.sv cpf_fifo.sv cpf_formal_fifo.sv --top cpf_formal_fifo -G DEPTH=3
depth4: read_slang cpf_pkg.sv cpf_fifo.sv cpf_formal_fifo.sv --top cpf_formal_fifo -G DEPTH=4
prep -top cpf_formal_fifo

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_fifo.sv
cpf_formal_fifo.sv
