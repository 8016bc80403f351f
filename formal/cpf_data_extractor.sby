[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang cpf_pkg.sv cpf_event_carry.sv cpf_extractor_word_select.sv cpf_extractor_histogram.sv cpf_data_extractor.sv cpf_data_extractor_formal_chk.sv cpf_formal_data_extractor.sv --top cpf_formal_data_extractor
prep -top cpf_formal_data_extractor

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_event_carry.sv
../rtl/cpf_extractor_word_select.sv
../rtl/cpf_extractor_histogram.sv
../rtl/cpf_data_extractor.sv
../dv/chk/cpf_data_extractor_formal_chk.sv
cpf_formal_data_extractor.sv
