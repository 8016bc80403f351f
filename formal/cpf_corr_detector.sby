[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang cpf_pkg.sv cpf_detector_fifo.sv cpf_detector_build.sv cpf_detector_walk.sv cpf_corr_detector.sv cpf_formal_corr_detector.sv --top cpf_formal_corr_detector
prep -top cpf_formal_corr_detector
cutpoint w:u_detector.fifo_count w:u_detector.fifo_build_count w:u_detector.fifo_head_slot w:u_detector.write_accept_s3
opt_clean

[files]
../rtl/cpf_pkg.sv
../rtl/cpf_detector_fifo.sv
../rtl/cpf_detector_build.sv
../rtl/cpf_detector_walk.sv
../rtl/cpf_corr_detector.sv
cpf_formal_corr_detector.sv
