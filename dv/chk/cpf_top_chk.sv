module cpf_top_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic reset_all_rst_n,
    input cpf_control_t ingest_all_control_s2,
    input cpf_control_t arbiter_control_s2
);

  // the arbiter's copy of the control word never differs from the broadcast
  assert property (@(posedge clk) disable iff (!reset_all_rst_n)
                   arbiter_control_s2 == ingest_all_control_s2)
  else $error("arbiter control copy differs from the ingest broadcast");

endmodule

bind cpf_top cpf_top_chk u_cpf_top_chk (
    .clk(clk),
    .reset_all_rst_n(reset_all_rst_n),
    .ingest_all_control_s2(ingest_all_control_s2),
    .arbiter_control_s2(u_arbiter.control_s2)
);
