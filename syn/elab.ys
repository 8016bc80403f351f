read_slang -f rtl/cpf_top.f --top cpf_top
hierarchy -check -top cpf_top
proc
flatten
opt_clean
tee -o build/elab/check.txt check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
tee -o build/elab/stat.txt stat
