`verilator_config
// the package serves every unit and every sweep size, so no single build reads all of it
lint_off -rule UNUSEDPARAM -file "*/cpf_pkg.sv"
// hash and check functions take whole addresses and use only the bits they fold
lint_off -rule UNUSEDSIGNAL -file "*/cpf_pkg.sv"
