[tasks]
small
lanes

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
small: read_slang cpf_pkg.sv cpf_detector_fifo.sv cpf_formal_detector_fifo.sv --top cpf_formal_detector_fifo -G DEPTH=8 -G WRITE_WIDTH=4 -G READ_WIDTH=2
lanes: read_slang cpf_pkg.sv cpf_detector_fifo.sv cpf_formal_detector_fifo.sv --top cpf_formal_detector_fifo -G DEPTH=16 -G WRITE_WIDTH=8 -G READ_WIDTH=4
prep -top cpf_formal_detector_fifo

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_detector_fifo.sv
cpf_formal_detector_fifo.sv
