module cpf_stride_table
  import cpf_pkg::*;
#(
    parameter int unsigned STRIDE_W = 16,
    parameter int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic cfg_table_enable,
    input logic [DEGREE_W-1:0] cfg_table_degree,
    input logic [DISTANCE_W-1:0] cfg_table_distance,
    input logic [LANES-1:0] l1_stride_demand_valid_s0,
    input cpf_demand_t [LANES-1:0] l1_stride_demand_s0,

    output logic [LANES-1:0] table_generator_valid_s4,
    output logic [LANES-1:0][VA_W-1:0] table_generator_addr_s4,
    output logic [LANES-1:0][STRIDE_W-1:0] table_generator_step_s4,
    output logic [LANES-1:0][DEGREE_W-1:0] table_generator_count_s4,
    output logic [LANES-1:0][CPC_W-1:0] table_generator_cpc_s4,
    output logic [LANES-1:0] table_generator_crossed_s4,
    output logic [LANES-1:0] table_generator_zero_s4,
    output logic [LANES-1:0][LOAD_PROBE_W-1:0] table_generator_probe_count_s4,

    output logic [LANES-1:0][LOAD_ID_W-1:0] table_usefulness_load_id_s3,
    input logic [LANES-1:0] usefulness_table_zero_s3,
    input logic [LANES-1:0][LOAD_PROBE_W-1:0] usefulness_table_probe_count_s3
);

  localparam int unsigned IDX_W = $clog2(STRIDE_ENTRIES);
  localparam int unsigned LAST_W = SV48_VA_W;
  localparam int unsigned OFFSET_W = STRIDE_W + DISTANCE_W;
  localparam logic [CONF_W-1:0] CONF_MAX = '1;
  localparam logic [CONF_W-1:0] CONF_TRIGGER = CONF_W'(2);
  localparam logic signed [STRIDE_W-1:0] LINE_STEP = STRIDE_W'(LINE_BYTES);

  // table
  logic [STRIDE_ENTRIES-1:0] entry_valid_q;
  logic [STRIDE_ENTRIES-1:0][CPC_W-1:0] entry_cpc_q;
  logic [STRIDE_ENTRIES-1:0][LAST_W-1:0] entry_last_q;
  logic [STRIDE_ENTRIES-1:0][STRIDE_W-1:0] entry_stride_q;
  logic [STRIDE_ENTRIES-1:0][CONF_W-1:0] entry_conf_q;

  // s1 registered demand
  logic [LANES-1:0] lane_valid_s1;
  logic [LANES-1:0] lane_miss_s1;
  logic [LANES-1:0][CPC_W-1:0] lane_cpc_s1;
  logic [LANES-1:0][VA_W-1:0] lane_addr_s1;

  cpf_baseline_demand #(
      .LANES(LANES)
  ) u_demand (
      .clk(clk),
      .rst_n(rst_n),
      .l1_demand_valid_s0(l1_stride_demand_valid_s0),
      .l1_demand_s0(l1_stride_demand_s0),
      .demand_table_valid_s1(lane_valid_s1),
      .demand_table_miss_s1(lane_miss_s1),
      .demand_table_cpc_s1(lane_cpc_s1),
      .demand_table_addr_s1(lane_addr_s1)
  );

  // s1 match
  logic [LANES-1:0] table_hit_s1;
  logic [LANES-1:0][IDX_W-1:0] table_index_s1;
  logic [LANES-1:0][LAST_W-1:0] table_last_s1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      table_hit_s1[lane]   = 1'b0;
      table_index_s1[lane] = '0;
      table_last_s1[lane]  = '0;
      for (int entry = 0; entry < STRIDE_ENTRIES; entry++) begin
        if (entry_valid_q[entry] && (entry_cpc_q[entry] == lane_cpc_s1[lane])) begin
          table_hit_s1[lane]   = 1'b1;
          table_index_s1[lane] = table_index_s1[lane] | IDX_W'(entry);
          table_last_s1[lane]  = table_last_s1[lane] | entry_last_q[entry];
        end
      end
    end
  end

  logic [LANES-1:0] lane_valid_s2;
  logic [LANES-1:0] lane_miss_s2;
  logic [LANES-1:0][CPC_W-1:0] lane_cpc_s2;
  logic [LANES-1:0][VA_W-1:0] lane_addr_s2;
  logic [LANES-1:0] table_hit_s2;
  logic [LANES-1:0][IDX_W-1:0] table_index_s2;
  logic [LANES-1:0][LAST_W-1:0] table_last_s2;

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
        lane_miss_s2[lane]   <= lane_miss_s1[lane];
        lane_cpc_s2[lane]    <= lane_cpc_s1[lane];
        lane_addr_s2[lane]   <= lane_addr_s1[lane];
        table_hit_s2[lane]   <= table_hit_s1[lane];
        table_index_s2[lane] <= table_index_s1[lane];
        table_last_s2[lane]  <= table_last_s1[lane];
      end
    end
  end

  // s2 resolve against last cycle's writes, allocate, write the address
  logic [LANES-1:0] written_valid_q;
  logic [LANES-1:0][IDX_W-1:0] written_index_q;
  logic [LANES-1:0][CPC_W-1:0] written_cpc_q;
  logic [LANES-1:0][LAST_W-1:0] written_last_q;

  logic [LANES-1:0] resolve_hit_s2;
  logic [LANES-1:0][IDX_W-1:0] resolve_index_s2;
  logic [LANES-1:0][LAST_W-1:0] resolve_last_s2;
  logic [LANES-1:0] chained_s2;
  logic [LANES-1:0] allocate_s2;
  logic [LANES-1:0] write_s2;
  logic [LANES-1:0][LAST_W-1:0] delta_base_s2;
  logic [LANES-1:0][LAST_W-1:0] delta_s2;
  logic [LANES-1:0] delta_near_s2;
  logic [IDX_W-1:0] victim_s2;
  logic [LANES-1:0][IDX_W-1:0] index_s2;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic evicted;
      evicted = 1'b0;
      resolve_hit_s2[lane] = table_hit_s2[lane];
      resolve_index_s2[lane] = table_index_s2[lane];
      resolve_last_s2[lane] = table_last_s2[lane];
      for (int older = 0; older < LANES; older++) begin
        if (written_valid_q[older] && (written_index_q[older] == table_index_s2[lane]) &&
            (written_cpc_q[older] != lane_cpc_s2[lane])) begin
          evicted = 1'b1;
        end
      end
      if (evicted) begin
        resolve_hit_s2[lane] = 1'b0;
      end
      for (int older = 0; older < LANES; older++) begin
        if (written_valid_q[older] && (written_cpc_q[older] == lane_cpc_s2[lane])) begin
          resolve_hit_s2[lane]   = 1'b1;
          resolve_index_s2[lane] = written_index_q[older];
          resolve_last_s2[lane]  = written_last_q[older];
        end
      end
    end
  end

  // victim
  // only the spatial engine reads the free flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic victim_free_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0] victim_hit_s2;
  logic allocate_any_s2;

  assign victim_hit_s2   = lane_valid_s2 & resolve_hit_s2;
  assign allocate_any_s2 = |allocate_s2;

  cpf_baseline_victim #(
      .ENTRIES(STRIDE_ENTRIES),
      .LANES  (LANES)
  ) u_victim (
      .clk(clk),
      .rst_n(rst_n),
      .table_victim_valid(entry_valid_q),
      .table_victim_hit_s2(victim_hit_s2),
      .table_victim_index_s2(resolve_index_s2),
      .table_victim_allocate_s2(allocate_any_s2),
      .victim_table_index_s2(victim_s2),
      .victim_table_free_s2(victim_free_s2)
  );

  // lane 1 follows lane 0 when both carry one cpc
  always_comb begin
    chained_s2 = '0;
    allocate_s2 = '0;
    index_s2 = resolve_index_s2;
    delta_base_s2 = resolve_last_s2;
    allocate_s2[0] = lane_valid_s2[0] && !resolve_hit_s2[0] && lane_miss_s2[0];
    if (allocate_s2[0]) begin
      index_s2[0] = victim_s2;
    end
    for (int lane = 1; lane < LANES; lane++) begin
      if (lane_valid_s2[lane - 1] && (resolve_hit_s2[lane - 1] || allocate_s2[lane - 1]) &&
          (lane_cpc_s2[lane - 1] == lane_cpc_s2[lane])) begin
        chained_s2[lane] = 1'b1;
        index_s2[lane] = index_s2[lane-1];
        delta_base_s2[lane] = lane_addr_s2[lane-1][LAST_W-1:0];
      end else if (lane_valid_s2[lane] && !resolve_hit_s2[lane] && lane_miss_s2[lane] &&
                   !(|allocate_s2)) begin
        allocate_s2[lane] = 1'b1;
        index_s2[lane] = victim_s2;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      write_s2[lane] = lane_valid_s2[lane] && (resolve_hit_s2[lane] || chained_s2[lane] ||
                                               allocate_s2[lane]);
      delta_s2[lane] = lane_addr_s2[lane][LAST_W-1:0] - delta_base_s2[lane];
      delta_near_s2[lane] = (delta_s2[lane][LAST_W-1:STRIDE_W-1] == '0) ||
          (delta_s2[lane][LAST_W-1:STRIDE_W-1] == '1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q   <= '0;
      written_valid_q <= '0;
    end else begin
      written_valid_q <= write_s2;
      for (int lane = 0; lane < LANES; lane++) begin
        if (write_s2[lane]) begin
          entry_valid_q[index_s2[lane]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (write_s2[lane]) begin
        entry_cpc_q[index_s2[lane]] <= lane_cpc_s2[lane];
        entry_last_q[index_s2[lane]] <= lane_addr_s2[lane][LAST_W-1:0];
        written_index_q[lane] <= index_s2[lane];
        written_cpc_q[lane] <= lane_cpc_s2[lane];
        written_last_q[lane] <= lane_addr_s2[lane][LAST_W-1:0];
      end
    end
  end

  // s3 stride and confidence
  logic [LANES-1:0] train_s3;
  // lane 0 is never chained
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] chained_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0] miss_s3;
  logic [LANES-1:0][IDX_W-1:0] index_s3;
  logic [LANES-1:0][STRIDE_W-1:0] delta_s3;
  logic [LANES-1:0] delta_near_s3;
  logic [LANES-1:0][CPC_W-1:0] cpc_s3;
  logic [LANES-1:0][VA_W-1:0] addr_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_s3 <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        train_s3[lane] <= write_s2[lane] && !allocate_s2[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (write_s2[lane]) begin
        chained_s3[lane] <= chained_s2[lane];
        miss_s3[lane] <= lane_miss_s2[lane];
        index_s3[lane] <= index_s2[lane];
        delta_s3[lane] <= delta_s2[lane][STRIDE_W-1:0];
        delta_near_s3[lane] <= delta_near_s2[lane];
        cpc_s3[lane] <= lane_cpc_s2[lane];
        addr_s3[lane] <= lane_addr_s2[lane];
      end
    end
  end

  typedef struct packed {
    logic match;
    logic [STRIDE_W-1:0] stride;
    logic [CONF_W-1:0] conf;
  } train_t;

  function automatic train_t train_entry(input logic in_range, input logic [STRIDE_W-1:0] delta,
                                         input logic [STRIDE_W-1:0] stride,
                                         input logic [CONF_W-1:0] conf);
    train_t result;
    result.match  = in_range && (delta == stride);
    result.stride = stride;
    result.conf   = conf;
    if (result.match) begin
      result.conf = (conf == CONF_MAX) ? CONF_MAX : conf + 1'b1;
    end else if (conf == '0) begin
      result.stride = in_range ? delta : '0;
    end else begin
      result.conf = conf - 1'b1;
    end
    return result;
  endfunction

  // strides under a line step whole lines so that each candidate is a new line
  function automatic logic [STRIDE_W-1:0] line_step(input logic [STRIDE_W-1:0] stride);
    logic [STRIDE_W-1:0] step;
    if (($signed(stride) >= $signed(LINE_STEP)) || ($signed(stride) <= -$signed(LINE_STEP))) begin
      step = stride;
    end else if (stride[STRIDE_W-1]) begin
      step = -LINE_STEP;
    end else begin
      step = LINE_STEP;
    end
    return step;
  endfunction

  logic [LANES-1:0][STRIDE_W-1:0] stride_old_s3;
  logic [LANES-1:0][CONF_W-1:0] conf_old_s3;
  train_t [LANES-1:0] train_result_s3;
  logic [LANES-1:0] trigger_s3;
  logic [LANES-1:0][STRIDE_W-1:0] step_s3;
  logic [LANES-1:0][OFFSET_W-1:0] offset_s3;
  logic engine_on;

  assign engine_on = cfg_table_enable && (cfg_table_degree != '0);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_train
    if (lane == 0) begin : g_first
      assign stride_old_s3[lane] = entry_stride_q[index_s3[lane]];
      assign conf_old_s3[lane]   = entry_conf_q[index_s3[lane]];
    end else begin : g_next
      assign stride_old_s3[lane] = chained_s3[lane] ? train_result_s3[lane-1].stride :
          entry_stride_q[index_s3[lane]];
      assign conf_old_s3[lane] = chained_s3[lane] ? train_result_s3[lane-1].conf :
          entry_conf_q[index_s3[lane]];
    end

    assign train_result_s3[lane] = train_entry(
        delta_near_s3[lane], delta_s3[lane], stride_old_s3[lane], conf_old_s3[lane]
    );
    assign trigger_s3[lane] = train_s3[lane] && train_result_s3[lane].match && miss_s3[lane] &&
        (train_result_s3[lane].conf >= CONF_TRIGGER) && (stride_old_s3[lane] != '0) && engine_on;
    assign step_s3[lane] = line_step(stride_old_s3[lane]);
    assign offset_s3[lane] = OFFSET_W'($signed(
        step_s3[lane]
    ) * $signed(
        {1'b0, cfg_table_distance}
    ));
  end

  // usefulness read of each lane's load
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      table_usefulness_load_id_s3[lane] = cpc_s3[lane][LOAD_ID_W-1:0];
    end
  end

  // allocation in s2 owns the entry over a late update in s3
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (train_s3[lane]) begin
        entry_stride_q[index_s3[lane]] <= train_result_s3[lane].stride;
        entry_conf_q[index_s3[lane]]   <= train_result_s3[lane].conf;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (allocate_s2[lane]) begin
        entry_stride_q[index_s2[lane]] <= '0;
        entry_conf_q[index_s2[lane]]   <= '0;
      end
    end
  end

  // s4 first candidate address
  logic [LANES-1:0] trigger_s4;
  logic [LANES-1:0][VA_W-1:0] addr_s4;
  logic [LANES-1:0][OFFSET_W-1:0] offset_s4;
  logic [LANES-1:0][STRIDE_W-1:0] step_s4;
  logic [LANES-1:0][CPC_W-1:0] cpc_s4;
  logic [LANES-1:0][DEGREE_W-1:0] degree_s4;
  logic [LANES-1:0] zero_s4;
  logic [LANES-1:0][LOAD_PROBE_W-1:0] probe_count_s4;
  logic [LANES-1:0] crossed_s4;
  // only the carry into the page number is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0][PAGE_OFF_W+OFFSET_W-1:0] page_offset_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_s4 <= '0;
    end else begin
      trigger_s4 <= trigger_s3;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (trigger_s3[lane]) begin
        addr_s4[lane] <= addr_s3[lane];
        offset_s4[lane] <= offset_s3[lane];
        step_s4[lane] <= step_s3[lane];
        cpc_s4[lane] <= cpc_s3[lane];
        degree_s4[lane] <= cfg_table_degree;
        zero_s4[lane] <= usefulness_table_zero_s3[lane];
        probe_count_s4[lane] <= usefulness_table_probe_count_s3[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      page_offset_s4[lane] = {{OFFSET_W{1'b0}}, addr_s4[lane][PAGE_OFF_W-1:0]} +
          {{PAGE_OFF_W{offset_s4[lane][OFFSET_W-1]}}, offset_s4[lane]};
      crossed_s4[lane] = (page_offset_s4[lane][PAGE_OFF_W+OFFSET_W-1:PAGE_OFF_W] != '0);
      table_generator_valid_s4[lane] = trigger_s4[lane];
      table_generator_addr_s4[lane] = addr_s4[lane] +
          {{(VA_W - OFFSET_W) {offset_s4[lane][OFFSET_W-1]}}, offset_s4[lane]};
      table_generator_step_s4[lane] = step_s4[lane];
      table_generator_count_s4[lane] = degree_s4[lane];
      table_generator_cpc_s4[lane] = cpc_s4[lane];
      table_generator_crossed_s4[lane] = crossed_s4[lane];
      table_generator_zero_s4[lane] = zero_s4[lane];
      table_generator_probe_count_s4[lane] = probe_count_s4[lane];
    end
  end

endmodule
