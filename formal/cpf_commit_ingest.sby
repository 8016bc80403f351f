[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang cpf_pkg.sv cpf_ingest_decode.sv cpf_ingest_cand_match.sv cpf_ingest_context.sv cpf_ingest_regfile.sv cpf_commit_ingest.sv cpf_commit_ingest_formal_chk.sv cpf_formal_commit_ingest.sv --top cpf_formal_commit_ingest
prep -top cpf_formal_commit_ingest

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_ingest_decode.sv
../rtl/cpf_ingest_cand_match.sv
../rtl/cpf_ingest_context.sv
../rtl/cpf_ingest_regfile.sv
../rtl/cpf_commit_ingest.sv
../dv/chk/cpf_commit_ingest_formal_chk.sv
cpf_formal_commit_ingest.sv
