module cpf_regs
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,
    input logic apb_regs_psel_s0,
    // the response starts from PSEL alone, so an access whose setup phase fell in reset still
    // completes
    /* verilator lint_off UNUSEDSIGNAL */
    input logic apb_regs_penable_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic apb_regs_pwrite_s0,
    input logic [APB_ADDR_W-1:0] apb_regs_paddr_s0,
    input logic [APB_DATA_W-1:0] apb_regs_pwdata_s0,
    output logic [APB_DATA_W-1:0] regs_apb_prdata_s0,
    output logic regs_apb_pready_s0,
    output logic regs_apb_pslverr_s0,
    output cpf_cfg_t regs_all_cfg,
    output logic regs_arbiter_cfg_write,
    output cpf_cfg_t regs_arbiter_cfg_written,
    output logic regs_queue_hold_req,
    input logic queue_regs_hold_ack,
    output logic regs_queue_cfg_changed,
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

  // offset decode
  localparam int unsigned WORD_OFFSET_W = 2;
  localparam int unsigned WINDOW_WORD_W = 2;
  localparam int unsigned WINDOW_IDX_W = 2;
  localparam int unsigned WINDOW_IDX_SHIFT = WORD_OFFSET_W + WINDOW_WORD_W;
  localparam int unsigned EVENT_IDX_W = $clog2(NUM_EVENTS);

  // register offsets
  localparam logic [APB_ADDR_W-1:0] OFFSET_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] OFFSET_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] OFFSET_THETA = 12'h008;
  localparam logic [APB_ADDR_W-1:0] OFFSET_EPOCH = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] OFFSET_EXTRACT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] OFFSET_CONF = 12'h014;
  localparam logic [APB_ADDR_W-1:0] OFFSET_TRACKER = 12'h018;
  localparam logic [APB_ADDR_W-1:0] OFFSET_ARBITER = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] OFFSET_BASELINE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] OFFSET_COUNTER_CLEAR = 12'h024;
  localparam logic [APB_ADDR_W-1:0] OFFSET_WINDOW = 12'h040;
  localparam logic [APB_ADDR_W-1:0] OFFSET_WINDOW_END =
      OFFSET_WINDOW + APB_ADDR_W'(NUM_WINDOWS << WINDOW_IDX_SHIFT);
  localparam logic [APB_ADDR_W-1:0] OFFSET_EVENT = 12'h100;
  localparam logic [APB_ADDR_W-1:0] OFFSET_EVENT_END =
      OFFSET_EVENT + APB_ADDR_W'(NUM_EVENTS << WORD_OFFSET_W);

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4350_4601;

  // field positions
  localparam int unsigned CTRL_ENABLE_SHIFT = 0;
  localparam int unsigned CTRL_ENGINE_ENABLE_SHIFT = 1;
  localparam int unsigned CTRL_PAGE_CROSS_ALLOW_SHIFT = 8;
  localparam int unsigned THETA_MISS_L1_SHIFT = 0;
  localparam int unsigned THETA_MISS_L2_SHIFT = 8;
  localparam int unsigned THETA_COV_SHIFT = 16;
  localparam int unsigned EPOCH_LENGTH_SHIFT = 0;
  localparam int unsigned EPOCH_USE_COUNT_SHIFT = 16;
  localparam int unsigned EXTRACT_OFFSET_DIV_SHIFT = 0;
  localparam int unsigned CONF_INIT_SHIFT = 0;
  localparam int unsigned CONF_PROBATION_PERIOD_SHIFT = 4;
  localparam int unsigned TRACKER_AGE_SHIFT = 0;
  localparam int unsigned ARBITER_PRIORITY_SHIFT = 0;
  localparam int unsigned ARBITER_ACCURACY_HIGH_SHIFT = 8;
  localparam int unsigned ARBITER_ACCURACY_LOW_SHIFT = 16;
  localparam int unsigned BASELINE_STRIDE_DEGREE_SHIFT = 0;
  localparam int unsigned BASELINE_STRIDE_DISTANCE_SHIFT = 4;
  localparam int unsigned BASELINE_STREAM_DEGREE_SHIFT = 8;
  localparam int unsigned BASELINE_STREAM_DISTANCE_SHIFT = 12;
  localparam int unsigned COUNTER_CLEAR_SHIFT = 0;
  localparam int unsigned WIN_ENABLE_SHIFT = 31;

  // field widths not taken from the configuration
  localparam int unsigned ARBITER_PRIORITY_W = NUM_ENGINES * PRIORITY_W;
  localparam int unsigned WIN_LOW_W = APB_DATA_W;
  localparam int unsigned WIN_HIGH_W = PPN_W - WIN_LOW_W;

  localparam int unsigned EVENT_SUM_W = 8;
  localparam int unsigned EVENT_SOURCES = 9;

  typedef enum logic [WINDOW_WORD_W-1:0] {
    WINDOW_BASE_LO  = 2'd0,
    WINDOW_BASE_HI  = 2'd1,
    WINDOW_LIMIT_LO = 2'd2,
    WINDOW_LIMIT_HI = 2'd3
  } window_word_e;

  typedef enum logic [3:0] {
    SELECT_NONE,
    SELECT_ID,
    SELECT_CTRL,
    SELECT_THETA,
    SELECT_EPOCH,
    SELECT_EXTRACT,
    SELECT_CONF,
    SELECT_TRACKER,
    SELECT_ARBITER,
    SELECT_BASELINE,
    SELECT_COUNTER_CLEAR,
    SELECT_WINDOW,
    SELECT_EVENT
  } select_e;

  typedef struct packed {
    select_e select;
    logic [WINDOW_IDX_W-1:0] window;
    window_word_e window_word;
    logic [EVENT_IDX_W-1:0] event_index;
  } decode_t;

  typedef logic [COUNTER_W-1:0] counter_t;

  function automatic decode_t decode_offset(input logic [APB_ADDR_W-1:0] offset);
    decode_t result;
    result = '0;
    result.window = offset[WINDOW_IDX_SHIFT+:WINDOW_IDX_W];
    result.window_word = window_word_e'(offset[WORD_OFFSET_W+:WINDOW_WORD_W]);
    result.event_index = offset[WORD_OFFSET_W+:EVENT_IDX_W];
    if (offset[WORD_OFFSET_W-1:0] != '0) begin
      result.select = SELECT_NONE;
    end else if (offset >= OFFSET_EVENT && offset < OFFSET_EVENT_END) begin
      result.select = SELECT_EVENT;
    end else if (offset >= OFFSET_WINDOW && offset < OFFSET_WINDOW_END) begin
      result.select = SELECT_WINDOW;
    end else begin
      case (offset)
        OFFSET_ID: result.select = SELECT_ID;
        OFFSET_CTRL: result.select = SELECT_CTRL;
        OFFSET_THETA: result.select = SELECT_THETA;
        OFFSET_EPOCH: result.select = SELECT_EPOCH;
        OFFSET_EXTRACT: result.select = SELECT_EXTRACT;
        OFFSET_CONF: result.select = SELECT_CONF;
        OFFSET_TRACKER: result.select = SELECT_TRACKER;
        OFFSET_ARBITER: result.select = SELECT_ARBITER;
        OFFSET_BASELINE: result.select = SELECT_BASELINE;
        OFFSET_COUNTER_CLEAR: result.select = SELECT_COUNTER_CLEAR;
        default: result.select = SELECT_NONE;
      endcase
    end
    return result;
  endfunction

  cpf_cfg_t cfg_q;
  cpf_cfg_t cfg_written;
  logic response_valid_q;
  logic response_error_q;
  logic response_write_q;
  logic hold_q;
  logic cfg_changed_q;
  select_e access_select_q;
  logic [WINDOW_IDX_W-1:0] access_window_q;
  window_word_e access_window_word_q;
  logic [APB_DATA_W-1:0] read_data_q;
  counter_t [NUM_EVENTS-1:0] counter_q;

  decode_t setup_decode;
  logic setup_valid;
  logic setup_read_only;
  logic setup_error;
  logic setup_held;
  logic [APB_DATA_W-1:0] setup_read_data;
  logic hold_complete;
  logic write_fire;
  logic counter_clear;
  cpf_window_t setup_window;

  // apb setup decode
  assign setup_valid = apb_regs_psel_s0 && !response_valid_q && !hold_q;
  assign setup_decode = decode_offset(apb_regs_paddr_s0);
  assign setup_window = cfg_q.window[setup_decode.window];
  assign setup_read_only = (setup_decode.select == SELECT_ID) ||
      (setup_decode.select == SELECT_EVENT);
  assign setup_error = (setup_decode.select == SELECT_NONE) ||
      (apb_regs_pwrite_s0 && setup_read_only);
  assign setup_held = apb_regs_pwrite_s0 && !setup_error &&
      ((setup_decode.select == SELECT_CTRL) || (setup_decode.select == SELECT_WINDOW));

  // read data
  always_comb begin
    setup_read_data = '0;
    case (setup_decode.select)
      SELECT_ID: setup_read_data = ID_VALUE;
      SELECT_CTRL: begin
        setup_read_data[CTRL_ENABLE_SHIFT] = cfg_q.enable;
        setup_read_data[CTRL_ENGINE_ENABLE_SHIFT+:NUM_ENGINES] = cfg_q.engine_enable;
        setup_read_data[CTRL_PAGE_CROSS_ALLOW_SHIFT] = cfg_q.page_cross_allow;
      end
      SELECT_THETA: begin
        setup_read_data[THETA_MISS_L1_SHIFT+:SAMPLE_CNT_W] = cfg_q.theta_miss_l1;
        setup_read_data[THETA_MISS_L2_SHIFT+:SAMPLE_CNT_W] = cfg_q.theta_miss_l2;
        setup_read_data[THETA_COV_SHIFT+:THETA_COV_W] = cfg_q.theta_cov;
      end
      SELECT_EPOCH: begin
        setup_read_data[EPOCH_LENGTH_SHIFT+:EPOCH_W] = cfg_q.epoch_length;
        setup_read_data[EPOCH_USE_COUNT_SHIFT+:USE_CNT_W] = cfg_q.use_count;
      end
      SELECT_EXTRACT: setup_read_data[EXTRACT_OFFSET_DIV_SHIFT+:OFFSET_DIV_W] = cfg_q.offset_div;
      SELECT_CONF: begin
        setup_read_data[CONF_INIT_SHIFT+:CONF_W] = cfg_q.conf_init;
        setup_read_data[CONF_PROBATION_PERIOD_SHIFT+:PROBATION_W] = cfg_q.probation_period;
      end
      SELECT_TRACKER: setup_read_data[TRACKER_AGE_SHIFT+:TRACKER_AGE_W] = cfg_q.tracker_age;
      SELECT_ARBITER: begin
        setup_read_data[ARBITER_PRIORITY_SHIFT+:ARBITER_PRIORITY_W] = cfg_q.engine_priority;
        setup_read_data[ARBITER_ACCURACY_HIGH_SHIFT+:ACCURACY_W] = cfg_q.accuracy_high;
        setup_read_data[ARBITER_ACCURACY_LOW_SHIFT+:ACCURACY_W] = cfg_q.accuracy_low;
      end
      SELECT_BASELINE: begin
        setup_read_data[BASELINE_STRIDE_DEGREE_SHIFT+:DEGREE_W] = cfg_q.stride_degree;
        setup_read_data[BASELINE_STRIDE_DISTANCE_SHIFT+:DISTANCE_W] = cfg_q.stride_distance;
        setup_read_data[BASELINE_STREAM_DEGREE_SHIFT+:DEGREE_W] = cfg_q.stream_degree;
        setup_read_data[BASELINE_STREAM_DISTANCE_SHIFT+:DISTANCE_W] = cfg_q.stream_distance;
      end
      SELECT_WINDOW: begin
        unique case (setup_decode.window_word)
          WINDOW_BASE_LO:  setup_read_data = setup_window.base[WIN_LOW_W-1:0];
          WINDOW_BASE_HI:  setup_read_data[WIN_HIGH_W-1:0] = setup_window.base[PPN_W-1:WIN_LOW_W];
          WINDOW_LIMIT_LO: setup_read_data = setup_window.limit[WIN_LOW_W-1:0];
          WINDOW_LIMIT_HI: begin
            setup_read_data[WIN_HIGH_W-1:0]   = setup_window.limit[PPN_W-1:WIN_LOW_W];
            setup_read_data[WIN_ENABLE_SHIFT] = setup_window.enable;
          end
        endcase
      end
      SELECT_EVENT: setup_read_data = counter_q[setup_decode.event_index];
      default: setup_read_data = '0;
    endcase
  end

  // response, registered so that the access phase sees flops only
  // These flops drive PREADY, PSLVERR and PRDATA, so they take the reset that is asserted at a
  // clock edge and the APB master never samples them changing.
  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      response_valid_q <= 1'b0;
      response_error_q <= 1'b0;
      response_write_q <= 1'b0;
      hold_q <= 1'b0;
      read_data_q <= '0;
      access_select_q <= SELECT_NONE;
      access_window_q <= '0;
      access_window_word_q <= WINDOW_BASE_LO;
    end else begin
      if (setup_valid) begin
        response_valid_q <= !setup_held;
        response_error_q <= setup_error;
        response_write_q <= apb_regs_pwrite_s0;
        hold_q <= setup_held;
        read_data_q <= (apb_regs_pwrite_s0 || setup_error) ? '0 : setup_read_data;
        access_select_q <= setup_decode.select;
        access_window_q <= setup_decode.window;
        access_window_word_q <= setup_decode.window_word;
      end else begin
        if (response_valid_q) begin
          response_valid_q <= 1'b0;
        end
        if (hold_complete) begin
          hold_q <= 1'b0;
        end
      end
    end
  end

  assign hold_complete = hold_q && queue_regs_hold_ack;

  assign regs_apb_pready_s0 = response_valid_q || hold_complete;
  assign regs_apb_pslverr_s0 = response_valid_q && response_error_q;
  assign regs_apb_prdata_s0 = read_data_q;
  assign regs_queue_hold_req = hold_q;

  // register write at access completion
  assign write_fire = (response_valid_q && response_write_q && !response_error_q) || hold_complete;
  assign counter_clear = write_fire && (access_select_q == SELECT_COUNTER_CLEAR) &&
      apb_regs_pwdata_s0[COUNTER_CLEAR_SHIFT];

  // the configuration as the completing write leaves it
  always_comb begin
    cfg_written = cfg_q;
    case (access_select_q)
      SELECT_CTRL: begin
        cfg_written.enable = apb_regs_pwdata_s0[CTRL_ENABLE_SHIFT];
        cfg_written.engine_enable = apb_regs_pwdata_s0[CTRL_ENGINE_ENABLE_SHIFT+:NUM_ENGINES];
        cfg_written.page_cross_allow = apb_regs_pwdata_s0[CTRL_PAGE_CROSS_ALLOW_SHIFT];
      end
      SELECT_THETA: begin
        cfg_written.theta_miss_l1 = apb_regs_pwdata_s0[THETA_MISS_L1_SHIFT+:SAMPLE_CNT_W];
        cfg_written.theta_miss_l2 = apb_regs_pwdata_s0[THETA_MISS_L2_SHIFT+:SAMPLE_CNT_W];
        cfg_written.theta_cov = apb_regs_pwdata_s0[THETA_COV_SHIFT+:THETA_COV_W];
      end
      SELECT_EPOCH: begin
        cfg_written.epoch_length = apb_regs_pwdata_s0[EPOCH_LENGTH_SHIFT+:EPOCH_W];
        cfg_written.use_count = apb_regs_pwdata_s0[EPOCH_USE_COUNT_SHIFT+:USE_CNT_W];
      end
      SELECT_EXTRACT:
      cfg_written.offset_div = apb_regs_pwdata_s0[EXTRACT_OFFSET_DIV_SHIFT+:OFFSET_DIV_W];
      SELECT_CONF: begin
        cfg_written.conf_init = apb_regs_pwdata_s0[CONF_INIT_SHIFT+:CONF_W];
        cfg_written.probation_period = apb_regs_pwdata_s0[CONF_PROBATION_PERIOD_SHIFT+:PROBATION_W];
      end
      SELECT_TRACKER:
      cfg_written.tracker_age = apb_regs_pwdata_s0[TRACKER_AGE_SHIFT+:TRACKER_AGE_W];
      SELECT_ARBITER: begin
        cfg_written.engine_priority = apb_regs_pwdata_s0[ARBITER_PRIORITY_SHIFT+:ARBITER_PRIORITY_W];
        cfg_written.accuracy_high = apb_regs_pwdata_s0[ARBITER_ACCURACY_HIGH_SHIFT+:ACCURACY_W];
        cfg_written.accuracy_low = apb_regs_pwdata_s0[ARBITER_ACCURACY_LOW_SHIFT+:ACCURACY_W];
      end
      SELECT_BASELINE: begin
        cfg_written.stride_degree = apb_regs_pwdata_s0[BASELINE_STRIDE_DEGREE_SHIFT+:DEGREE_W];
        cfg_written.stride_distance = apb_regs_pwdata_s0[BASELINE_STRIDE_DISTANCE_SHIFT+:DISTANCE_W];
        cfg_written.stream_degree = apb_regs_pwdata_s0[BASELINE_STREAM_DEGREE_SHIFT+:DEGREE_W];
        cfg_written.stream_distance = apb_regs_pwdata_s0[BASELINE_STREAM_DISTANCE_SHIFT+:DISTANCE_W];
      end
      SELECT_WINDOW: begin
        unique case (access_window_word_q)
          WINDOW_BASE_LO:
          cfg_written.window[access_window_q].base[WIN_LOW_W-1:0] = apb_regs_pwdata_s0;
          WINDOW_BASE_HI:
          cfg_written.window[access_window_q].base[PPN_W-1:WIN_LOW_W] =
              apb_regs_pwdata_s0[WIN_HIGH_W-1:0];
          WINDOW_LIMIT_LO:
          cfg_written.window[access_window_q].limit[WIN_LOW_W-1:0] = apb_regs_pwdata_s0;
          WINDOW_LIMIT_HI: begin
            cfg_written.window[access_window_q].limit[PPN_W-1:WIN_LOW_W] =
                apb_regs_pwdata_s0[WIN_HIGH_W-1:0];
            cfg_written.window[access_window_q].enable = apb_regs_pwdata_s0[WIN_ENABLE_SHIFT];
          end
        endcase
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= cpf_cfg_reset();
    end else if (write_fire) begin
      cfg_q <= cfg_written;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_changed_q <= 1'b0;
    end else begin
      cfg_changed_q <= hold_complete;
    end
  end

  assign regs_all_cfg = cfg_q;
  assign regs_arbiter_cfg_write = write_fire;
  assign regs_arbiter_cfg_written = cfg_written;
  assign regs_queue_cfg_changed = cfg_changed_q;

  // event counters
  cpf_events_t [EVENT_SOURCES-1:0] event_source;

  assign event_source[0] = detector_regs_events;
  assign event_source[1] = table_regs_events;
  assign event_source[2] = extractor_regs_events;
  assign event_source[3] = executor_regs_events;
  assign event_source[4] = arbiter_regs_events;
  assign event_source[5] = queue_regs_events;
  assign event_source[6] = tracker_regs_events;
  assign event_source[7] = stride_regs_events;
  assign event_source[8] = spatial_regs_events;

  for (genvar code = 0; code < NUM_EVENTS; code++) begin : g_counter
    logic [EVENT_SUM_W-1:0] increment;
    logic [EVENT_SUM_W:0] low_sum;
    logic [COUNTER_W-EVENT_SUM_W-1:0] high_next;

    always_comb begin
      increment = '0;
      for (int source = 0; source < EVENT_SOURCES; source++) begin
        increment = increment + EVENT_SUM_W'(event_source[source][code]);
      end
    end

    // carry select on the upper bits keeps the increment within one stage
    assign low_sum = {1'b0, counter_q[code][EVENT_SUM_W-1:0]} + {1'b0, increment};
    assign high_next = low_sum[EVENT_SUM_W] ? counter_q[code][COUNTER_W-1:EVENT_SUM_W] + 1'b1 :
        counter_q[code][COUNTER_W-1:EVENT_SUM_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[code] <= '0;
      end else if (counter_clear) begin
        counter_q[code] <= '0;
      end else if (increment != '0) begin
        counter_q[code] <= {high_next, low_sum[EVENT_SUM_W-1:0]};
      end
    end
  end

endmodule
