package cpf_tb_pkg;
  import cpf_pkg::*;

  `include "cpf_tb_regs.svh"
  `include "cpf_tb_rng.svh"
  `include "cpf_tb_trace.svh"
  `include "cpf_tb_dtlb.svh"
  `include "cpf_tb_cache.svh"
  `include "cpf_tb_hier.svh"
  `include "cpf_tb_core.svh"
endpackage
