module cpf_spatial_table
  import cpf_pkg::*;
#(
    parameter int unsigned LANES = DEMAND_LANES,
    localparam int unsigned REGION_OFF_W = $clog2(SPATIAL_REGION_LINES),
    localparam int unsigned REGION_SHIFT = LINE_OFF_W + REGION_OFF_W
) (
    input logic clk,
    input logic rst_n,
    input logic cfg_table_enable,
    input logic [LANES-1:0] l1_spatial_demand_valid_s0,
    input cpf_demand_t [LANES-1:0] l1_spatial_demand_s0,

    output logic [LANES-1:0] table_replay_valid_s3,
    output logic [LANES-1:0][VA_W-REGION_SHIFT-1:0] table_replay_region_s3,
    output logic [LANES-1:0][SPATIAL_REGION_LINES-1:0] table_replay_mask_s3,
    output logic [LANES-1:0][CPC_W-1:0] table_replay_cpc_s3
);

  localparam int unsigned GEN_IDX_W = $clog2(SPATIAL_GEN_ENTRIES);
  localparam int unsigned PATTERN_IDX_W = $clog2(SPATIAL_PATTERN_ENTRIES);
  localparam int unsigned TAG_W = 25;
  localparam int unsigned REGION_W = SV48_VA_W - REGION_SHIFT;

  typedef logic [SPATIAL_REGION_LINES-1:0] footprint_t;

  typedef struct packed {
    logic [CPC_W-1:0] cpc;
    logic [REGION_OFF_W-1:0] offset;
  } key_t;

  // region tag folds va[47:11] so that the generation table stays within its budget
  function automatic logic [TAG_W-1:0] region_tag(input logic [REGION_W-1:0] region);
    return region[TAG_W-1:0] ^ TAG_W'(region[REGION_W-1:TAG_W]);
  endfunction

  // generation table
  logic [SPATIAL_GEN_ENTRIES-1:0] gen_valid_q;
  logic [SPATIAL_GEN_ENTRIES-1:0][TAG_W-1:0] gen_tag_q;
  footprint_t [SPATIAL_GEN_ENTRIES-1:0] gen_footprint_q;
  key_t [SPATIAL_GEN_ENTRIES-1:0] gen_key_q;

  // pattern table
  logic [SPATIAL_PATTERN_ENTRIES-1:0] pattern_valid_q;
  key_t [SPATIAL_PATTERN_ENTRIES-1:0] pattern_key_q;
  footprint_t [SPATIAL_PATTERN_ENTRIES-1:0] pattern_footprint_q;
  logic [PATTERN_IDX_W-1:0] pattern_victim_pointer_q;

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
      .l1_demand_valid_s0(l1_spatial_demand_valid_s0),
      .l1_demand_s0(l1_spatial_demand_s0),
      .demand_table_valid_s1(lane_valid_s1),
      .demand_table_miss_s1(lane_miss_s1),
      .demand_table_cpc_s1(lane_cpc_s1),
      .demand_table_addr_s1(lane_addr_s1)
  );

  // s1 generation and pattern match
  logic [LANES-1:0][TAG_W-1:0] tag_s1;
  key_t [LANES-1:0] key_s1;
  logic [LANES-1:0] gen_hit_s1;
  logic [LANES-1:0][GEN_IDX_W-1:0] gen_index_s1;
  logic [LANES-1:0] pattern_hit_s1;
  footprint_t [LANES-1:0] pattern_footprint_s1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      tag_s1[lane] = region_tag(lane_addr_s1[lane][SV48_VA_W-1:REGION_SHIFT]);
      key_s1[lane] = '{
          cpc: lane_cpc_s1[lane],
          offset: lane_addr_s1[lane][REGION_SHIFT-1:LINE_OFF_W]
      };
      gen_hit_s1[lane] = 1'b0;
      gen_index_s1[lane] = '0;
      for (int entry = 0; entry < SPATIAL_GEN_ENTRIES; entry++) begin
        if (gen_valid_q[entry] && (gen_tag_q[entry] == tag_s1[lane])) begin
          gen_hit_s1[lane]   = 1'b1;
          gen_index_s1[lane] = gen_index_s1[lane] | GEN_IDX_W'(entry);
        end
      end
      pattern_hit_s1[lane] = 1'b0;
      pattern_footprint_s1[lane] = '0;
      for (int entry = 0; entry < SPATIAL_PATTERN_ENTRIES; entry++) begin
        if (pattern_valid_q[entry] && (pattern_key_q[entry] == key_s1[lane])) begin
          pattern_hit_s1[lane] = 1'b1;
          pattern_footprint_s1[lane] = pattern_footprint_s1[lane] | pattern_footprint_q[entry];
        end
      end
    end
  end

  logic [LANES-1:0] lane_valid_s2;
  logic [LANES-1:0] lane_miss_s2;
  logic [LANES-1:0][VA_W-REGION_SHIFT-1:0] region_s2;
  logic [LANES-1:0][TAG_W-1:0] tag_s2;
  key_t [LANES-1:0] key_s2;
  logic [LANES-1:0] gen_hit_s2;
  logic [LANES-1:0][GEN_IDX_W-1:0] gen_index_s2;
  logic [LANES-1:0] pattern_hit_s2;
  footprint_t [LANES-1:0] pattern_footprint_s2;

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
        lane_miss_s2[lane] <= lane_miss_s1[lane];
        region_s2[lane] <= lane_addr_s1[lane][VA_W-1:REGION_SHIFT];
        tag_s2[lane] <= tag_s1[lane];
        key_s2[lane] <= key_s1[lane];
        gen_hit_s2[lane] <= gen_hit_s1[lane];
        gen_index_s2[lane] <= gen_index_s1[lane];
        pattern_hit_s2[lane] <= pattern_hit_s1[lane];
        pattern_footprint_s2[lane] <= pattern_footprint_s1[lane];
      end
    end
  end

  // s2 resolve against last cycle's writes
  logic [LANES-1:0] written_valid_q;
  logic [LANES-1:0][GEN_IDX_W-1:0] written_index_q;
  logic [LANES-1:0][TAG_W-1:0] written_tag_q;

  logic [LANES-1:0] resolve_hit_s2;
  logic [LANES-1:0][GEN_IDX_W-1:0] resolve_index_s2;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic evicted;
      evicted = 1'b0;
      resolve_hit_s2[lane] = gen_hit_s2[lane];
      resolve_index_s2[lane] = gen_index_s2[lane];
      for (int older = 0; older < LANES; older++) begin
        if (written_valid_q[older] && (written_index_q[older] == gen_index_s2[lane]) &&
            (written_tag_q[older] != tag_s2[lane])) begin
          evicted = 1'b1;
        end
      end
      if (evicted) begin
        resolve_hit_s2[lane] = 1'b0;
      end
      for (int older = 0; older < LANES; older++) begin
        if (written_valid_q[older] && (written_tag_q[older] == tag_s2[lane])) begin
          resolve_hit_s2[lane]   = 1'b1;
          resolve_index_s2[lane] = written_index_q[older];
        end
      end
    end
  end

  // generation victim
  logic [GEN_IDX_W-1:0] gen_victim_s2;
  logic gen_victim_free_s2;
  logic [LANES-1:0] victim_hit_s2;
  logic allocate_any_s2;

  assign victim_hit_s2 = lane_valid_s2 & resolve_hit_s2;

  cpf_baseline_victim #(
      .ENTRIES(SPATIAL_GEN_ENTRIES),
      .LANES  (LANES)
  ) u_gen_victim (
      .clk(clk),
      .rst_n(rst_n),
      .table_victim_valid(gen_valid_q),
      .table_victim_hit_s2(victim_hit_s2),
      .table_victim_index_s2(resolve_index_s2),
      .table_victim_allocate_s2(allocate_any_s2),
      .victim_table_index_s2(gen_victim_s2),
      .victim_table_free_s2(gen_victim_free_s2)
  );

  // lane 1 joins lane 0 in one region, one allocation a cycle
  logic [LANES-1:0] chained_s2;
  logic [LANES-1:0] allocate_s2;
  logic [LANES-1:0] write_s2;
  logic [LANES-1:0] trigger_s2;
  logic [LANES-1:0][GEN_IDX_W-1:0] index_s2;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    if (lane == 0) begin : g_first
      assign chained_s2[lane] = 1'b0;
      assign allocate_s2[lane] = lane_valid_s2[lane] && !resolve_hit_s2[lane] && lane_miss_s2[lane];
      assign index_s2[lane] = allocate_s2[lane] ? gen_victim_s2 : resolve_index_s2[lane];
    end else begin : g_next
      assign chained_s2[lane] = lane_valid_s2[lane] && write_s2[lane-1] &&
          (tag_s2[lane-1] == tag_s2[lane]);
      assign allocate_s2[lane] = lane_valid_s2[lane] && !resolve_hit_s2[lane] &&
          !chained_s2[lane] && lane_miss_s2[lane] && !(|allocate_s2[lane-1:0]);
      assign index_s2[lane] = chained_s2[lane] ? index_s2[lane-1] :
          allocate_s2[lane] ? gen_victim_s2 : resolve_index_s2[lane];
    end

    assign write_s2[lane] = lane_valid_s2[lane] && (resolve_hit_s2[lane] || chained_s2[lane] ||
                                                    allocate_s2[lane]);
    assign trigger_s2[lane] = lane_valid_s2[lane] && !resolve_hit_s2[lane] && !chained_s2[lane] &&
        lane_miss_s2[lane];
  end

  assign allocate_any_s2 = |allocate_s2;

  // footprint and allocation writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_valid_q <= '0;
      written_valid_q <= '0;
    end else begin
      written_valid_q <= write_s2;
      for (int lane = 0; lane < LANES; lane++) begin
        if (allocate_s2[lane]) begin
          gen_valid_q[index_s2[lane]] <= 1'b1;
        end
      end
    end
  end

  footprint_t [LANES-1:0] lane_bit_s2;
  footprint_t [SPATIAL_GEN_ENTRIES-1:0] set_bits_s2;
  logic [SPATIAL_GEN_ENTRIES-1:0] allocated_s2;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_bit_s2[lane] = '0;
      lane_bit_s2[lane][key_s2[lane].offset] = 1'b1;
    end
    for (int entry = 0; entry < SPATIAL_GEN_ENTRIES; entry++) begin
      allocated_s2[entry] = 1'b0;
      set_bits_s2[entry]  = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (write_s2[lane] && (index_s2[lane] == GEN_IDX_W'(entry))) begin
          set_bits_s2[entry]  = set_bits_s2[entry] | lane_bit_s2[lane];
          allocated_s2[entry] = allocated_s2[entry] | allocate_s2[lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SPATIAL_GEN_ENTRIES; entry++) begin
      if (allocated_s2[entry]) begin
        gen_footprint_q[entry] <= set_bits_s2[entry];
      end else if (set_bits_s2[entry] != '0) begin
        gen_footprint_q[entry] <= gen_footprint_q[entry] | set_bits_s2[entry];
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (allocate_s2[lane]) begin
        gen_tag_q[index_s2[lane]] <= tag_s2[lane];
        gen_key_q[index_s2[lane]] <= key_s2[lane];
      end
      if (write_s2[lane]) begin
        written_index_q[lane] <= index_s2[lane];
        written_tag_q[lane]   <= tag_s2[lane];
      end
    end
  end

  // generation end on eviction
  logic evict_valid_s3;
  key_t evict_key_s3;
  footprint_t evict_footprint_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_valid_s3 <= 1'b0;
    end else begin
      evict_valid_s3 <= allocate_any_s2 && !gen_victim_free_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (allocate_any_s2 && !gen_victim_free_s2) begin
      evict_key_s3 <= gen_key_q[gen_victim_s2];
      evict_footprint_s3 <= gen_footprint_q[gen_victim_s2];
    end
  end

  // s3 pattern store: same key first, then a free entry, then round robin
  logic [SPATIAL_PATTERN_ENTRIES-1:0] pattern_match_s3;
  logic pattern_found_s3;
  logic [PATTERN_IDX_W-1:0] pattern_index_s3;
  logic pattern_free_s3;
  logic [PATTERN_IDX_W-1:0] pattern_free_index_s3;
  logic evict_useful_s3;
  logic pattern_write_s3;
  logic [PATTERN_IDX_W-1:0] pattern_write_index_s3;
  footprint_t evict_trigger_bit_s3;

  always_comb begin
    pattern_found_s3 = 1'b0;
    pattern_index_s3 = '0;
    pattern_free_s3 = 1'b0;
    pattern_free_index_s3 = pattern_victim_pointer_q;
    for (int entry = 0; entry < SPATIAL_PATTERN_ENTRIES; entry++) begin
      pattern_match_s3[entry] = pattern_valid_q[entry] && (pattern_key_q[entry] == evict_key_s3);
      if (pattern_match_s3[entry]) begin
        pattern_found_s3 = 1'b1;
        pattern_index_s3 = pattern_index_s3 | PATTERN_IDX_W'(entry);
      end
    end
    if (!(&pattern_valid_q)) begin
      pattern_free_s3 = 1'b1;
      pattern_free_index_s3 = PATTERN_IDX_W'(cpf_lowest_index(PICK_W'(~pattern_valid_q)));
    end
    evict_trigger_bit_s3 = '0;
    evict_trigger_bit_s3[evict_key_s3.offset] = 1'b1;
    evict_useful_s3 = (evict_footprint_s3 & ~evict_trigger_bit_s3) != '0;
  end

  // a footprint of the trigger line alone refreshes its key but never takes a new entry
  assign pattern_write_s3 = evict_valid_s3 && (pattern_found_s3 || evict_useful_s3);
  assign pattern_write_index_s3 = pattern_found_s3 ? pattern_index_s3 : pattern_free_index_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_valid_q <= '0;
      pattern_victim_pointer_q <= '0;
    end else if (pattern_write_s3) begin
      pattern_valid_q[pattern_write_index_s3] <= 1'b1;
      if (!pattern_found_s3 && !pattern_free_s3) begin
        pattern_victim_pointer_q <= pattern_victim_pointer_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pattern_write_s3) begin
      pattern_key_q[pattern_write_index_s3] <= evict_key_s3;
      pattern_footprint_q[pattern_write_index_s3] <= evict_footprint_s3;
    end
  end

  // s3 replay request
  logic [LANES-1:0] replay_valid_s3;
  logic [LANES-1:0][VA_W-REGION_SHIFT-1:0] replay_region_s3;
  footprint_t [LANES-1:0] replay_mask_s3;
  logic [LANES-1:0][CPC_W-1:0] replay_cpc_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_s3 <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        replay_valid_s3[lane] <= trigger_s2[lane] && pattern_hit_s2[lane] && cfg_table_enable &&
            ((pattern_footprint_s2[lane] & ~lane_bit_s2[lane]) != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (trigger_s2[lane]) begin
        replay_region_s3[lane] <= region_s2[lane];
        replay_mask_s3[lane] <= pattern_footprint_s2[lane] & ~lane_bit_s2[lane];
        replay_cpc_s3[lane] <= key_s2[lane].cpc;
      end
    end
  end

  assign table_replay_valid_s3 = replay_valid_s3;
  assign table_replay_region_s3 = replay_region_s3;
  assign table_replay_mask_s3 = replay_mask_s3;
  assign table_replay_cpc_s3 = replay_cpc_s3;

endmodule
