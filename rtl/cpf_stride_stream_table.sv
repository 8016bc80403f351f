module cpf_stride_stream_table
  import cpf_pkg::*;
#(
    parameter int unsigned STEP_W = 16,
    parameter int unsigned LANES  = DEMAND_LANES
) (
    input logic clk,
    input logic rst_n,
    input logic cfg_table_enable,
    input logic [DEGREE_W-1:0] cfg_table_degree,
    input logic [DISTANCE_W-1:0] cfg_table_distance,
    input logic [LANES-1:0] l1_stream_demand_valid_s0,
    input cpf_demand_t [LANES-1:0] l1_stream_demand_s0,

    output logic [LANES-1:0] table_generator_valid_s3,
    output logic [LANES-1:0][VA_W-1:0] table_generator_addr_s3,
    output logic [LANES-1:0][STEP_W-1:0] table_generator_step_s3,
    output logic [LANES-1:0][DEGREE_W-1:0] table_generator_count_s3,
    output logic [LANES-1:0][CPC_W-1:0] table_generator_cpc_s3
);

  localparam int unsigned IDX_W = $clog2(STREAM_TRACKERS);
  localparam int unsigned PAGE_W = SV48_VA_W - PAGE_OFF_W;
  localparam int unsigned LINE_IDX_W = PAGE_OFF_W - LINE_OFF_W;
  localparam int unsigned LINES_PER_PAGE = 1 << LINE_IDX_W;
  localparam int unsigned START_W = LINE_IDX_W + 2;
  localparam logic [CONF_W-1:0] CONF_MAX = '1;
  localparam logic [CONF_W-1:0] CONF_TRIGGER = CONF_W'(2);
  localparam logic [STEP_W-1:0] LINE_STEP = STEP_W'(LINE_BYTES);

  typedef enum logic {
    DIRECTION_UP   = 1'b0,
    DIRECTION_DOWN = 1'b1
  } direction_e;

  typedef struct packed {
    logic [LINE_IDX_W-1:0] last;
    direction_e direction;
    logic [CONF_W-1:0] conf;
  } train_state_t;

  typedef struct packed {
    logic [PAGE_W-1:0] page;
    train_state_t state;
  } tracker_t;

  // trackers
  logic [STREAM_TRACKERS-1:0] tracker_valid_q;
  tracker_t [STREAM_TRACKERS-1:0] tracker_q;

  // s1 registered misses and prefetch hits
  logic [LANES-1:0] lane_valid_s1;
  logic [LANES-1:0][CPC_W-1:0] lane_cpc_s1;
  logic [LANES-1:0][VA_W-1:0] lane_addr_s1;

  logic [LANES-1:0] demand_valid_s1;
  logic [LANES-1:0] demand_miss_s1;

  cpf_baseline_demand #(
      .LANES(LANES)
  ) u_demand (
      .clk(clk),
      .rst_n(rst_n),
      .l1_demand_valid_s0(l1_stream_demand_valid_s0),
      .l1_demand_s0(l1_stream_demand_s0),
      .demand_table_valid_s1(demand_valid_s1),
      .demand_table_miss_s1(demand_miss_s1),
      .demand_table_cpc_s1(lane_cpc_s1),
      .demand_table_addr_s1(lane_addr_s1)
  );

  assign lane_valid_s1 = demand_valid_s1 & demand_miss_s1;

  // s1 match on the page
  // A tracker that is hit holds the lane's own page, so only its state is read and carried.
  logic [LANES-1:0] table_hit_s1;
  logic [LANES-1:0][IDX_W-1:0] table_index_s1;
  train_state_t [LANES-1:0] table_state_s1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      table_hit_s1[lane]   = 1'b0;
      table_index_s1[lane] = '0;
      table_state_s1[lane] = '0;
      for (int entry = 0; entry < STREAM_TRACKERS; entry++) begin
        if (tracker_valid_q[entry] &&
            (tracker_q[entry].page == lane_addr_s1[lane][SV48_VA_W-1:PAGE_OFF_W])) begin
          table_hit_s1[lane]   = 1'b1;
          table_index_s1[lane] = table_index_s1[lane] | IDX_W'(entry);
          table_state_s1[lane] = table_state_s1[lane] | tracker_q[entry].state;
        end
      end
    end
  end

  logic [LANES-1:0] lane_valid_s2;
  logic [LANES-1:0][CPC_W-1:0] lane_cpc_s2;
  logic [LANES-1:0][VA_W-1:0] lane_addr_s2;
  logic [LANES-1:0] table_hit_s2;
  logic [LANES-1:0][IDX_W-1:0] table_index_s2;
  train_state_t [LANES-1:0] table_state_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_s2 <= '0;
    end else begin
      lane_valid_s2 <= lane_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_valid_s1[lane]) begin
        lane_cpc_s2[lane] <= lane_cpc_s1[lane];
        lane_addr_s2[lane] <= lane_addr_s1[lane];
        table_hit_s2[lane] <= table_hit_s1[lane];
        table_index_s2[lane] <= table_index_s1[lane];
        table_state_s2[lane] <= table_state_s1[lane];
      end
    end
  end

  // s2 resolve against last cycle's writes, train, allocate
  logic [LANES-1:0] written_valid_q;
  logic [LANES-1:0][IDX_W-1:0] written_index_q;
  tracker_t [LANES-1:0] written_entry_q;

  logic [LANES-1:0] resolve_hit_s2;
  logic [LANES-1:0][IDX_W-1:0] resolve_index_s2;
  train_state_t [LANES-1:0] resolve_state_s2;
  logic [LANES-1:0][PAGE_W-1:0] page_s2;
  logic [LANES-1:0][LINE_IDX_W-1:0] line_s2;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic evicted;
      page_s2[lane] = lane_addr_s2[lane][SV48_VA_W-1:PAGE_OFF_W];
      line_s2[lane] = lane_addr_s2[lane][PAGE_OFF_W-1:LINE_OFF_W];
      evicted = 1'b0;
      resolve_hit_s2[lane] = table_hit_s2[lane];
      resolve_index_s2[lane] = table_index_s2[lane];
      resolve_state_s2[lane] = table_state_s2[lane];
      for (int older = 0; older < LANES; older++) begin
        if (written_valid_q[older] && (written_index_q[older] == table_index_s2[lane]) &&
            (written_entry_q[older].page != page_s2[lane])) begin
          evicted = 1'b1;
        end
      end
      if (evicted) begin
        resolve_hit_s2[lane] = 1'b0;
      end
      for (int older = 0; older < LANES; older++) begin
        if (written_valid_q[older] && (written_entry_q[older].page == page_s2[lane])) begin
          resolve_hit_s2[lane]   = 1'b1;
          resolve_index_s2[lane] = written_index_q[older];
          resolve_state_s2[lane] = written_entry_q[older].state;
        end
      end
    end
  end

  // victim
  // only the spatial engine reads the free flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic victim_free_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IDX_W-1:0] victim_s2;
  logic [LANES-1:0] victim_hit_s2;
  logic allocate_any_s2;

  assign victim_hit_s2 = lane_valid_s2 & resolve_hit_s2;

  cpf_baseline_victim #(
      .ENTRIES(STREAM_TRACKERS),
      .LANES  (LANES)
  ) u_victim (
      .clk(clk),
      .rst_n(rst_n),
      .table_victim_valid(tracker_valid_q),
      .table_victim_hit_s2(victim_hit_s2),
      .table_victim_index_s2(resolve_index_s2),
      .table_victim_allocate_s2(allocate_any_s2),
      .victim_table_index_s2(victim_s2),
      .victim_table_free_s2(victim_free_s2)
  );

  typedef struct packed {
    logic advance;
    train_state_t entry;
  } train_t;

  function automatic train_t train_tracker(input train_state_t entry,
                                           input logic [LINE_IDX_W-1:0] line);
    train_t result;
    logic   up;
    logic   down;
    up = (line > entry.last);
    down = (line < entry.last);
    result.entry = entry;
    result.entry.last = line;
    result.advance = 1'b0;
    if ((up && (entry.direction == DIRECTION_UP)) || (down && (entry.direction == DIRECTION_DOWN)))
    begin
      result.advance = 1'b1;
      result.entry.conf = (entry.conf == CONF_MAX) ? CONF_MAX : entry.conf + 1'b1;
    end else if (up || down) begin
      if (entry.conf == '0) begin
        result.entry.direction = up ? DIRECTION_UP : DIRECTION_DOWN;
        result.entry.conf = CONF_W'(1);
      end else begin
        result.entry.conf = entry.conf - 1'b1;
      end
    end
    return result;
  endfunction

  logic [LANES-1:0] chained_s2;
  logic [LANES-1:0] allocate_s2;
  logic [LANES-1:0] write_s2;
  logic [LANES-1:0][IDX_W-1:0] index_s2;
  train_state_t [LANES-1:0] entry_in_s2;
  train_t [LANES-1:0] train_result_s2;
  tracker_t [LANES-1:0] entry_out_s2;
  logic [LANES-1:0] trigger_s2;
  logic engine_on;

  assign engine_on = cfg_table_enable && (cfg_table_degree != '0);
  assign allocate_any_s2 = |allocate_s2;

  // lane 1 follows lane 0 on one page
  for (genvar lane = 0; lane < LANES; lane++) begin : g_train
    if (lane == 0) begin : g_first
      assign chained_s2[lane] = 1'b0;
      assign allocate_s2[lane] = lane_valid_s2[lane] && !resolve_hit_s2[lane];
      assign index_s2[lane] = allocate_s2[lane] ? victim_s2 : resolve_index_s2[lane];
      assign entry_in_s2[lane] = resolve_state_s2[lane];
    end else begin : g_next
      assign chained_s2[lane] = lane_valid_s2[lane-1] && lane_valid_s2[lane] &&
          (page_s2[lane-1] == page_s2[lane]);
      assign allocate_s2[lane] = lane_valid_s2[lane] && !resolve_hit_s2[lane] &&
          !chained_s2[lane] && !(|allocate_s2[lane-1:0]);
      assign index_s2[lane] = chained_s2[lane] ? index_s2[lane-1] :
          allocate_s2[lane] ? victim_s2 : resolve_index_s2[lane];
      assign entry_in_s2[lane] = chained_s2[lane] ? entry_out_s2[lane-1].state :
          resolve_state_s2[lane];
    end

    assign train_result_s2[lane] = train_tracker(entry_in_s2[lane], line_s2[lane]);
    assign write_s2[lane] = lane_valid_s2[lane] && (resolve_hit_s2[lane] || chained_s2[lane] ||
                                                    allocate_s2[lane]);
    assign entry_out_s2[lane].page = page_s2[lane];
    assign entry_out_s2[lane].state = allocate_s2[lane] ?
        '{last: line_s2[lane], direction: DIRECTION_UP, conf: '0}
        : train_result_s2[lane].entry;
    assign trigger_s2[lane] = write_s2[lane] && !allocate_s2[lane] &&
        train_result_s2[lane].advance && (train_result_s2[lane].entry.conf >= CONF_TRIGGER) &&
        engine_on;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_valid_q <= '0;
      written_valid_q <= '0;
    end else begin
      written_valid_q <= write_s2;
      for (int lane = 0; lane < LANES; lane++) begin
        if (write_s2[lane]) begin
          tracker_valid_q[index_s2[lane]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (write_s2[lane]) begin
        tracker_q[index_s2[lane]] <= entry_out_s2[lane];
        written_index_q[lane] <= index_s2[lane];
        written_entry_q[lane] <= entry_out_s2[lane];
      end
    end
  end

  // s3 first line and the count left in the page
  logic [LANES-1:0] trigger_s3;
  logic [LANES-1:0][VA_W-1:0] addr_s3;
  logic [LANES-1:0][CPC_W-1:0] cpc_s3;
  direction_e [LANES-1:0] direction_s3;
  logic [LANES-1:0][DEGREE_W-1:0] degree_s3;
  logic [LANES-1:0][DISTANCE_W-1:0] distance_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_s3 <= '0;
    end else begin
      trigger_s3 <= trigger_s2;
    end
  end

  // the degree and distance are taken with the trigger, because a degree written to 0
  // between s2 and s3 would otherwise leave a trigger with a count of 0.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (trigger_s2[lane]) begin
        addr_s3[lane] <= lane_addr_s2[lane];
        cpc_s3[lane] <= lane_cpc_s2[lane];
        direction_s3[lane] <= train_result_s2[lane].entry.direction;
        degree_s3[lane] <= cfg_table_degree;
        distance_s3[lane] <= cfg_table_distance;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [START_W-1:0] start;
      logic signed [START_W-1:0] room;
      logic signed [START_W-1:0] degree;
      if (direction_s3[lane] == DIRECTION_UP) begin
        start = $signed({2'b00, addr_s3[lane][PAGE_OFF_W-1:LINE_OFF_W]}) +
            $signed(START_W'(distance_s3[lane]));
        room = $signed(START_W'(LINES_PER_PAGE)) - start;
        table_generator_step_s3[lane] = LINE_STEP;
      end else begin
        start = $signed({2'b00, addr_s3[lane][PAGE_OFF_W-1:LINE_OFF_W]}) -
            $signed(START_W'(distance_s3[lane]));
        room = start + $signed(START_W'(1));
        table_generator_step_s3[lane] = -LINE_STEP;
      end
      degree = $signed(START_W'(degree_s3[lane]));
      table_generator_valid_s3[lane] = trigger_s3[lane] && (room > 0);
      table_generator_count_s3[lane] = (room < degree) ? DEGREE_W'(room) : degree_s3[lane];
      table_generator_addr_s3[lane] = {
        addr_s3[lane][VA_W-1:PAGE_OFF_W], start[LINE_IDX_W-1:0], {LINE_OFF_W{1'b0}}
      };
      table_generator_cpc_s3[lane] = cpc_s3[lane];
    end
  end

endmodule
