module cpf_top_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic reset_all_rst_n,
    input cpf_cfg_t regs_all_cfg,
    input cpf_control_t ingest_all_control_s2,
    input cpf_control_t arbiter_control_s2,
    input cpf_control_t queue_control_s2,
    input logic [NUM_ENGINES-1:0] arbiter_engine_on,
    input logic [NUM_ENGINES-1:0][PRIORITY_W-1:0] arbiter_engine_priority,
    input logic [ACCURACY_W-1:0] arbiter_accuracy_high,
    input logic [ACCURACY_W-1:0] arbiter_accuracy_low
);

  // the arbiter's and the queue's copies of the control word never differ from the broadcast
  assert property (@(posedge clk) disable iff (!reset_all_rst_n)
                   arbiter_control_s2 == ingest_all_control_s2)
  else $error("arbiter control copy differs from the ingest broadcast");

  assert property (@(posedge clk) disable iff (!reset_all_rst_n)
                   queue_control_s2 == ingest_all_control_s2)
  else $error("queue control copy differs from the ingest broadcast");

  // the arbiter's copy of its configuration never differs from the registers
  assert property (@(posedge clk) disable iff (!reset_all_rst_n)
                   arbiter_engine_on == (regs_all_cfg.enable ? regs_all_cfg.engine_enable : '0) &&
                   arbiter_engine_priority == regs_all_cfg.engine_priority &&
                   arbiter_accuracy_high == regs_all_cfg.accuracy_high &&
                   arbiter_accuracy_low == regs_all_cfg.accuracy_low)
  else $error("arbiter configuration copy differs from the registers");

endmodule

bind cpf_top cpf_top_chk u_cpf_top_chk (
    .clk(clk),
    .reset_all_rst_n(reset_all_rst_n),
    .regs_all_cfg(regs_all_cfg),
    .ingest_all_control_s2(ingest_all_control_s2),
    .arbiter_control_s2(u_arbiter.control_s2),
    .queue_control_s2(u_prefetch_queue.control),
    .arbiter_engine_on(u_arbiter.engine_on_q),
    .arbiter_engine_priority(u_arbiter.engine_priority_q),
    .arbiter_accuracy_high(u_arbiter.accuracy_high_q),
    .arbiter_accuracy_low(u_arbiter.accuracy_low_q)
);
