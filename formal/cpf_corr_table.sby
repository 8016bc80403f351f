[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang cpf_pkg.sv cpf_ct_pkg.sv cpf_ct_lookup.sv cpf_ct_fill.sv cpf_ct_edge.sv cpf_corr_table.sv cpf_corr_table_formal_chk.sv cpf_formal_corr_table.sv --top cpf_formal_corr_table
prep -top cpf_formal_corr_table

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_ct_pkg.sv
../rtl/cpf_ct_lookup.sv
../rtl/cpf_ct_fill.sv
../rtl/cpf_ct_edge.sv
../rtl/cpf_corr_table.sv
../dv/chk/cpf_corr_table_formal_chk.sv
cpf_formal_corr_table.sv
