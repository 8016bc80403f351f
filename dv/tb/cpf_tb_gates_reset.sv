// Drives the synthesized netlist directly, because Icarus does not read the
// design package. Payload inputs are tied to X, and the handshake inputs stay
// at X until they are driven idle at the release of rst_n.
module cpf_tb_gates_reset;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 16;
  localparam int unsigned CONTROL_OUTPUTS = 5;
  localparam int unsigned COMMIT_WIDTH = 8;
  localparam int unsigned DEMAND_PORTS = 2;
  localparam int unsigned PRESSURE_W = 2;

  logic clk;
  logic rst_n;
  logic inputs_idle;
  logic [COMMIT_WIDTH-1:0] commit_valid;
  logic [DEMAND_PORTS-1:0] demand_valid;
  logic [PRESSURE_W-1:0] pressure;
  logic handshake_low;
  logic handshake_high;
  wire cpf_dtlb_req_valid_s10;
  wire cpf_l1_req_valid_s12;
  wire cpf_l1_req_cancel_s12;
  wire cpf_apb_pready_s0;
  wire cpf_apb_pslverr_s0;
  wire [CONTROL_OUTPUTS-1:0] control;
  logic [CONTROL_OUTPUTS-1:0] unknown_in_reset;
  logic [CONTROL_OUTPUTS-1:0] unknown_after_reset;
  string control_names[CONTROL_OUTPUTS];

  assign control = {
    cpf_apb_pslverr_s0,
    cpf_apb_pready_s0,
    cpf_l1_req_cancel_s12,
    cpf_l1_req_valid_s12,
    cpf_dtlb_req_valid_s10
  };

  assign commit_valid = inputs_idle ? '0 : 'x;
  assign demand_valid = inputs_idle ? '0 : 'x;
  assign pressure = inputs_idle ? '0 : 'x;
  assign handshake_low = inputs_idle ? 1'b0 : 1'bx;
  assign handshake_high = inputs_idle ? 1'b1 : 1'bx;

  cpf_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .core_cpf_commit_valid_s0(commit_valid),
      .core_cpf_commit_s0('x),
      .l1_cpf_demand_valid_s0(demand_valid),
      .l1_cpf_demand_s0('x),
      .l1_cpf_fill_valid_s0(handshake_low),
      .l1_cpf_fill_s0('x),
      .cpf_dtlb_req_valid_s10(cpf_dtlb_req_valid_s10),
      .dtlb_cpf_req_ready_s10(handshake_high),
      .cpf_dtlb_req_s10(),
      .dtlb_cpf_rsp_valid_s11(handshake_low),
      .dtlb_cpf_rsp_s11('x),
      .cpf_l1_req_valid_s12(cpf_l1_req_valid_s12),
      .l1_cpf_req_ready_s12(handshake_high),
      .cpf_l1_req_s12(),
      .cpf_l1_req_cancel_s12(cpf_l1_req_cancel_s12),
      .l1_cpf_feedback_valid_s0(handshake_low),
      .l1_cpf_feedback_s0('x),
      .l2_cpf_feedback_valid_s0(handshake_low),
      .l2_cpf_feedback_s0('x),
      .mem_cpf_pressure_s0(pressure),
      .apb_cpf_psel_s0(handshake_low),
      .apb_cpf_penable_s0(handshake_low),
      .apb_cpf_pwrite_s0('x),
      .apb_cpf_paddr_s0('x),
      .apb_cpf_pwdata_s0('x),
      .cpf_apb_prdata_s0(),
      .cpf_apb_pready_s0(cpf_apb_pready_s0),
      .cpf_apb_pslverr_s0(cpf_apb_pslverr_s0)
  );

  // clock, 2 ns period after 1 ns at X
  initial begin
    #1 clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic logic [CONTROL_OUTPUTS-1:0] unknown_controls();
    logic [CONTROL_OUTPUTS-1:0] unknown;
    for (int index = 0; index < CONTROL_OUTPUTS; index++) begin
      unknown[index] = $isunknown(control[index]);
    end
    return unknown;
  endfunction

  initial begin
    control_names[0] = "cpf_dtlb_req_valid_s10";
    control_names[1] = "cpf_l1_req_valid_s12";
    control_names[2] = "cpf_l1_req_cancel_s12";
    control_names[3] = "cpf_apb_pready_s0";
    control_names[4] = "cpf_apb_pslverr_s0";
    inputs_idle = 1'b0;
    unknown_in_reset = '0;
    unknown_after_reset = '0;

    #1.5 rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      unknown_in_reset = unknown_in_reset | unknown_controls();
    end
    inputs_idle = 1'b1;
    rst_n = 1'b1;

    // the logic leaves reset at the second rising edge
    repeat (2) @(posedge clk);
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      unknown_after_reset = unknown_after_reset | unknown_controls();
    end

    for (int index = 0; index < CONTROL_OUTPUTS; index++) begin
      $display("gates_reset: %0s %0s in reset, %0s after reset, %b at the end",
               control_names[index], unknown_in_reset[index] ? "unknown" : "known",
               unknown_after_reset[index] ? "unknown" : "known", control[index]);
    end
    if ((unknown_in_reset != '0) || (unknown_after_reset != '0)) begin
      $display("gates_reset: FAIL a control output is unknown");
      $fatal(1);
    end
    $display("gates_reset: PASS");
    $finish;
  end

endmodule
