module cpf_regs_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic apb_regs_psel_s0,
    input logic apb_regs_penable_s0,
    input logic apb_regs_pwrite_s0,
    input logic [APB_ADDR_W-1:0] apb_regs_paddr_s0,
    input logic [APB_DATA_W-1:0] apb_regs_pwdata_s0,
    input logic [APB_DATA_W-1:0] regs_apb_prdata_s0,
    input logic regs_apb_pready_s0,
    input logic regs_apb_pslverr_s0,
    input logic regs_queue_hold_req,
    input logic queue_regs_hold_ack,
    input logic regs_queue_cfg_changed
);

  logic access_phase;
  logic setup_phase;

  // A reset held from time zero has no falling edge, so the synchronizer and this block
  // settle only at the first clock edges. Checks start after two edges.
  int unsigned edges = 0;
  logic hold_done_q;

  always @(posedge clk) begin
    if (edges < 2) begin
      edges <= edges + 1;
    end
  end

  assign setup_phase  = apb_regs_psel_s0 && !apb_regs_penable_s0;
  assign access_phase = apb_regs_psel_s0 && apb_regs_penable_s0;

  // master side of apb3
  assert property (@(posedge clk) disable iff (!rst_n || edges < 2) setup_phase |=> access_phase)
  else $error("PENABLE did not follow the setup phase");

  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   access_phase && !regs_apb_pready_s0 |=> access_phase &&
                   $stable(
      apb_regs_paddr_s0
  ) && $stable(
      apb_regs_pwrite_s0
  ) && $stable(
      apb_regs_pwdata_s0
  ))
  else $error("APB request changed during wait states");

  // slave side of apb3
  assert property (@(posedge clk) disable iff (edges < 2) regs_apb_pready_s0 |-> access_phase)
  else $error("PREADY outside the access phase");

  assert property (@(posedge clk) disable iff (edges < 2)
                   regs_apb_pslverr_s0 |-> regs_apb_pready_s0)
  else $error("PSLVERR without PREADY");

  assert property (@(posedge clk) disable iff (edges < 2) !rst_n |-> !regs_apb_pready_s0)
  else $error("PREADY during reset");

  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   regs_apb_pready_s0 && apb_regs_pwrite_s0 |-> regs_apb_prdata_s0 == '0)
  else $error("PRDATA not zero on a write");

  // hold handshake
  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   regs_queue_hold_req |-> access_phase && apb_regs_pwrite_s0)
  else $error("hold request outside a write access");

  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   regs_queue_hold_req && queue_regs_hold_ack |-> regs_apb_pready_s0 &&
                   !regs_apb_pslverr_s0)
  else $error("held write did not complete with the acknowledge");

  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   regs_queue_hold_req && queue_regs_hold_ack |=> !regs_queue_hold_req)
  else $error("hold request stayed after completion");

  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   regs_queue_hold_req && !queue_regs_hold_ack |-> !regs_apb_pready_s0)
  else $error("held write completed without the acknowledge");

  always @(posedge clk) begin
    hold_done_q <= regs_queue_hold_req && queue_regs_hold_ack;
  end

  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   regs_queue_cfg_changed |-> hold_done_q)
  else $error("cfg_changed without a completed held write");

endmodule

bind cpf_regs cpf_regs_chk u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_regs_psel_s0(apb_regs_psel_s0),
    .apb_regs_penable_s0(apb_regs_penable_s0),
    .apb_regs_pwrite_s0(apb_regs_pwrite_s0),
    .apb_regs_paddr_s0(apb_regs_paddr_s0),
    .apb_regs_pwdata_s0(apb_regs_pwdata_s0),
    .regs_apb_prdata_s0(regs_apb_prdata_s0),
    .regs_apb_pready_s0(regs_apb_pready_s0),
    .regs_apb_pslverr_s0(regs_apb_pslverr_s0),
    .regs_queue_hold_req(regs_queue_hold_req),
    .queue_regs_hold_ack(queue_regs_hold_ack),
    .regs_queue_cfg_changed(regs_queue_cfg_changed)
);
