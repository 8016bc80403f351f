module cpf_formal_regs
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic apb_regs_psel_s0,
    input logic apb_regs_penable_s0,
    input logic apb_regs_pwrite_s0,
    input logic [APB_ADDR_W-1:0] apb_regs_paddr_s0,
    input logic [APB_DATA_W-1:0] apb_regs_pwdata_s0,
    input logic queue_regs_hold_ack,
    input cpf_events_t detector_regs_events,
    input cpf_events_t table_regs_events,
    input cpf_events_t extractor_regs_events,
    input cpf_events_t executor_regs_events,
    input cpf_events_t arbiter_regs_events,
    input cpf_events_t queue_regs_events,
    input cpf_events_t tracker_regs_events,
    input cpf_events_t stride_regs_events,
    input cpf_events_t spatial_regs_events
);

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4350_4601;
  localparam int unsigned EVENT_SUM_W = 8;

  logic [APB_DATA_W-1:0] regs_apb_prdata_s0;
  logic regs_apb_pready_s0;
  logic regs_apb_pslverr_s0;
  cpf_cfg_t regs_all_cfg;
  logic regs_queue_hold_req;
  logic regs_arbiter_cfg_write;
  cpf_cfg_t regs_arbiter_cfg_written;
  logic regs_queue_cfg_changed;

  cpf_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      // both flop groups are reset together here, the lag of the output reset is a top-level matter
      .port_rst_n(rst_n),
      .apb_regs_psel_s0(apb_regs_psel_s0),
      .apb_regs_penable_s0(apb_regs_penable_s0),
      .apb_regs_pwrite_s0(apb_regs_pwrite_s0),
      .apb_regs_paddr_s0(apb_regs_paddr_s0),
      .apb_regs_pwdata_s0(apb_regs_pwdata_s0),
      .regs_apb_prdata_s0(regs_apb_prdata_s0),
      .regs_apb_pready_s0(regs_apb_pready_s0),
      .regs_apb_pslverr_s0(regs_apb_pslverr_s0),
      .regs_all_cfg(regs_all_cfg),
      .regs_arbiter_cfg_write(regs_arbiter_cfg_write),
      .regs_arbiter_cfg_written(regs_arbiter_cfg_written),
      .regs_queue_hold_req(regs_queue_hold_req),
      .queue_regs_hold_ack(queue_regs_hold_ack),
      .regs_queue_cfg_changed(regs_queue_cfg_changed),
      .detector_regs_events(detector_regs_events),
      .table_regs_events(table_regs_events),
      .extractor_regs_events(extractor_regs_events),
      .executor_regs_events(executor_regs_events),
      .arbiter_regs_events(arbiter_regs_events),
      .queue_regs_events(queue_regs_events),
      .tracker_regs_events(tracker_regs_events),
      .stride_regs_events(stride_regs_events),
      .spatial_regs_events(spatial_regs_events)
  );

  // register map, written from the register table
  logic map_plain;
  logic map_window;
  logic map_event;
  logic map_read_only;
  logic expect_error;
  logic held_write;

  assign map_plain = (apb_regs_paddr_s0 <= 12'h024) && (apb_regs_paddr_s0[1:0] == 2'b00);
  assign map_window = (apb_regs_paddr_s0 >= 12'h040) && (apb_regs_paddr_s0 <= 12'h07C) &&
      (apb_regs_paddr_s0[1:0] == 2'b00);
  assign map_event = (apb_regs_paddr_s0 >= 12'h100) &&
      (apb_regs_paddr_s0 <= 12'h100 + 12'(4 * (NUM_EVENTS - 1))) &&
      (apb_regs_paddr_s0[1:0] == 2'b00);
  assign map_read_only = (apb_regs_paddr_s0 == 12'h000) || map_event;
  assign expect_error = !(map_plain || map_window || map_event) ||
      (apb_regs_pwrite_s0 && map_read_only);
  assign held_write = apb_regs_pwrite_s0 && !expect_error &&
      ((apb_regs_paddr_s0 == 12'h004) || map_window);

  // apb3 master rules
  logic setup_phase;
  logic access_phase;
  logic transfer_open_q;
  logic setup_seen_q;
  logic started_q = 1'b0;

  assign setup_phase  = apb_regs_psel_s0 && !apb_regs_penable_s0;
  assign access_phase = apb_regs_psel_s0 && apb_regs_penable_s0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // the master is outside the reset, so it keeps an access open across one
  always_ff @(posedge clk) begin
    if (!started_q) begin
      transfer_open_q <= 1'b0;
      setup_seen_q <= 1'b0;
    end else begin
      transfer_open_q <= setup_phase || (access_phase && !regs_apb_pready_s0);
      setup_seen_q <= setup_phase && rst_n;
    end
  end

  logic [APB_ADDR_W-1:0] paddr_q;
  logic pwrite_q;
  logic [APB_DATA_W-1:0] pwdata_q;

  always_ff @(posedge clk) begin
    paddr_q  <= apb_regs_paddr_s0;
    pwrite_q <= apb_regs_pwrite_s0;
    pwdata_q <= apb_regs_pwdata_s0;
  end

  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
    enable_after_setup_m : assume (!apb_regs_penable_s0 || (apb_regs_psel_s0 && transfer_open_q));
    access_follows_m : assume (!transfer_open_q || access_phase);
    stable_paddr_m : assume (!transfer_open_q || apb_regs_paddr_s0 == paddr_q);
    stable_pwrite_m : assume (!transfer_open_q || apb_regs_pwrite_s0 == pwrite_q);
    stable_pwdata_m : assume (!transfer_open_q || apb_regs_pwdata_s0 == pwdata_q);
  end

  // history of completions
  logic write_done_q;
  logic ctrl_done_q;
  logic clear_done_q;
  logic hold_done_q;
  logic reset_seen_q;
  cpf_cfg_t cfg_q;
  logic [NUM_EVENTS-1:0][COUNTER_W-1:0] counter_q;
  logic [NUM_EVENTS-1:0][EVENT_SUM_W-1:0] increment;
  logic [NUM_EVENTS-1:0][COUNTER_W-1:0] counter_expected;

  always_comb begin
    for (int code = 0; code < NUM_EVENTS; code++) begin
      increment[code] = EVENT_SUM_W'(detector_regs_events[code]) +
          EVENT_SUM_W'(table_regs_events[code]) + EVENT_SUM_W'(extractor_regs_events[code]) +
          EVENT_SUM_W'(executor_regs_events[code]) + EVENT_SUM_W'(arbiter_regs_events[code]) +
          EVENT_SUM_W'(queue_regs_events[code]) + EVENT_SUM_W'(tracker_regs_events[code]) +
          EVENT_SUM_W'(stride_regs_events[code]) + EVENT_SUM_W'(spatial_regs_events[code]);
    end
  end

  logic write_done;

  assign write_done = rst_n && access_phase && regs_apb_pready_s0 && apb_regs_pwrite_s0 &&
      !regs_apb_pslverr_s0;

  always_ff @(posedge clk) begin
    write_done_q <= write_done;
    ctrl_done_q <= write_done && (apb_regs_paddr_s0 == 12'h004);
    clear_done_q <= write_done && (apb_regs_paddr_s0 == 12'h024) && apb_regs_pwdata_s0[0];
    hold_done_q <= rst_n && regs_queue_hold_req && queue_regs_hold_ack;
    reset_seen_q <= !rst_n || !started_q;
    cfg_q <= regs_all_cfg;
    for (int code = 0; code < NUM_EVENTS; code++) begin
      counter_q[code] <= u_regs.counter_q[code];
      counter_expected[code] <= u_regs.counter_q[code] + COUNTER_W'(increment[code]);
    end
  end

  // apb slave
  always_comb begin
    if (rst_n) begin
      ready_in_access_a : assert (!regs_apb_pready_s0 || access_phase);
      error_with_ready_a : assert (!regs_apb_pslverr_s0 || regs_apb_pready_s0);
      zero_wait_a : assert (!(access_phase && setup_seen_q && !held_write) || regs_apb_pready_s0);
      error_decode_a : assert (!regs_apb_pready_s0 || regs_apb_pslverr_s0 == expect_error);
      write_data_zero_a :
      assert (!(regs_apb_pready_s0 && (apb_regs_pwrite_s0 || regs_apb_pslverr_s0)) ||
              regs_apb_prdata_s0 == '0);
      id_read_a :
      assert (!(regs_apb_pready_s0 && !apb_regs_pwrite_s0 && apb_regs_paddr_s0 == 12'h000) ||
              regs_apb_prdata_s0 == ID_VALUE);
    end else begin
      idle_in_reset_a : assert (!regs_apb_pready_s0 && !regs_apb_pslverr_s0 &&
                                regs_apb_prdata_s0 == '0 && !regs_queue_hold_req);
    end
  end

  // write hold
  always_comb begin
    if (rst_n) begin
      hold_only_held_write_a : assert (!regs_queue_hold_req || (access_phase && held_write));
      hold_waits_a : assert (!(regs_queue_hold_req && !queue_regs_hold_ack) || !regs_apb_pready_s0);
      hold_completes_a :
      assert (!(regs_queue_hold_req && queue_regs_hold_ack) ||
              (regs_apb_pready_s0 && !regs_apb_pslverr_s0));
      held_write_waits_a :
      assert (!(access_phase && held_write && !regs_queue_hold_req) || !regs_apb_pready_s0 ||
              !setup_seen_q);
      cfg_changed_a : assert (regs_queue_cfg_changed == hold_done_q);
      hold_decode_a :
      assert (!u_regs.hold_q || (u_regs.access_select_q == u_regs.setup_decode.select &&
                                 u_regs.access_window_q == u_regs.setup_decode.window &&
                                 u_regs.access_window_word_q == u_regs.setup_decode.window_word &&
                                 u_regs.read_data_q == '0));
    end
  end

  // configuration and counters
  always_comb begin
    if (rst_n && !reset_seen_q) begin
      cfg_only_on_write_a : assert (write_done_q || regs_all_cfg == cfg_q);
      ctrl_written_a :
      assert (!ctrl_done_q || (regs_all_cfg.enable == pwdata_q[0] &&
                               regs_all_cfg.engine_enable == pwdata_q[4:1] &&
                               regs_all_cfg.page_cross_allow == pwdata_q[8]));
      clear_wins_a : assert (!clear_done_q || u_regs.counter_q == '0);
      counter_adds_a : assert (clear_done_q || u_regs.counter_q == counter_expected);
    end
  end

endmodule
