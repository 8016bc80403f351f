module cpf_regs_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,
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
    input logic regs_queue_cfg_changed,
    input cpf_cfg_t regs_all_cfg,
    input logic [NUM_EVENTS-1:0][COUNTER_W-1:0] counter_q,
    input cpf_events_t [8:0] event_source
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

  // the response flops are cleared by the port reset, at the first edge after rst_n falls
  assert property (@(posedge clk) disable iff (edges < 2) !port_rst_n |-> !regs_apb_pready_s0)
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

  // register map decode for the checks below
  localparam int unsigned EVENT_SUM_W = 8;

  logic map_known;
  logic map_read_only;
  logic map_error;
  logic map_held;
  logic write_done;
  logic [NUM_EVENTS-1:0][COUNTER_W-1:0] counter_next;

  assign map_known = (apb_regs_paddr_s0[1:0] == 2'b00) && ((apb_regs_paddr_s0 <= 12'h024) ||
      ((apb_regs_paddr_s0 >= 12'h040) && (apb_regs_paddr_s0 <= 12'h07C)) ||
      ((apb_regs_paddr_s0 >= 12'h100) && (apb_regs_paddr_s0 < 12'(12'h100 + 4 * NUM_EVENTS))));
  assign map_read_only = (apb_regs_paddr_s0 == 12'h000) || (apb_regs_paddr_s0 >= 12'h100);
  assign map_error = !map_known || (apb_regs_pwrite_s0 && map_read_only);
  assign map_held = apb_regs_pwrite_s0 && !map_error && ((apb_regs_paddr_s0 == 12'h004) ||
      ((apb_regs_paddr_s0 >= 12'h040) && (apb_regs_paddr_s0 <= 12'h07C)));
  assign write_done = access_phase && regs_apb_pready_s0 && apb_regs_pwrite_s0 &&
      !regs_apb_pslverr_s0;

  always_comb begin
    for (int code = 0; code < NUM_EVENTS; code++) begin
      logic [EVENT_SUM_W-1:0] increment;
      increment = '0;
      for (int source = 0; source < 9; source++) begin
        increment = increment + EVENT_SUM_W'(event_source[source][code]);
      end
      counter_next[code] = counter_q[code] + COUNTER_W'(increment);
    end
  end

  // access timing and response
  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   setup_phase && !map_held |=> regs_apb_pready_s0)
  else $error("access outside the write hold took a wait state");

  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   regs_apb_pready_s0 |-> regs_apb_pslverr_s0 == map_error)
  else $error("PSLVERR disagrees with the register map");

  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   regs_apb_pready_s0 && !apb_regs_pwrite_s0 && apb_regs_paddr_s0 == 12'h000 |->
                   regs_apb_prdata_s0 == 32'h4350_4601)
  else $error("ID register read wrong");

  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   regs_queue_hold_req |-> map_held)
  else $error("hold request for a register that is not held");

  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   regs_queue_hold_req && queue_regs_hold_ack |=> regs_queue_cfg_changed)
  else $error("cfg_changed missing after a held write");

  // configuration changes only at a completed write
  assert property (@(posedge clk) disable iff (!rst_n || edges < 2) !write_done |=> $stable(
      regs_all_cfg
  ))
  else $error("configuration changed without a completed write");

  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   write_done && apb_regs_paddr_s0 == 12'h004 |=>
                   regs_all_cfg.enable == $past(apb_regs_pwdata_s0[0]) &&
                   regs_all_cfg.engine_enable == $past(apb_regs_pwdata_s0[4:1]) &&
                   regs_all_cfg.page_cross_allow == $past(apb_regs_pwdata_s0[8]))
  else $error("CTRL write not applied");

  // event counters
  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   write_done && apb_regs_paddr_s0 == 12'h024 && apb_regs_pwdata_s0[0] |=>
                   counter_q == '0)
  else $error("counter clear lost to an increment");

  assert property (@(posedge clk) disable iff (!rst_n || edges < 2)
                   !(write_done && apb_regs_paddr_s0 == 12'h024 && apb_regs_pwdata_s0[0]) |=>
                   counter_q == $past(
      counter_next
  ))
  else $error("event counter lost an increment");

endmodule

bind cpf_regs cpf_regs_chk u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_rst_n(port_rst_n),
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
    .regs_queue_cfg_changed(regs_queue_cfg_changed),
    .regs_all_cfg(regs_all_cfg),
    .counter_q(counter_q),
    .event_source(event_source)
);
