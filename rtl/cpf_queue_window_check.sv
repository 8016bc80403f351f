module cpf_queue_window_check
  import cpf_pkg::*;
(
    // only the enables and the windows are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cpf_cfg_t regs_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [PPN_W-1:0] queue_window_ppn,
    input cpf_engine_e queue_window_engine,
    output logic window_queue_enabled,
    output logic window_queue_inside
);

  assign window_queue_enabled = regs_all_cfg.enable &&
      regs_all_cfg.engine_enable[queue_window_engine];

  always_comb begin
    window_queue_inside = 1'b0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      window_queue_inside = window_queue_inside | (regs_all_cfg.window[w].enable &&
          (queue_window_ppn >= regs_all_cfg.window[w].base) &&
          (queue_window_ppn <= regs_all_cfg.window[w].limit));
    end
  end

endmodule
