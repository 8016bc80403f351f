module cpf_queue_demand_filter
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [DEMAND_LANES-1:0] l1_filter_demand_valid_s0,
    // only the address of each access is read
    /* verilator lint_off UNUSEDSIGNAL */
    input cpf_demand_t [DEMAND_LANES-1:0] l1_filter_demand_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [LINE_HASH_W-1:0] queue_filter_check_hash_s10,
    output logic filter_queue_check_hit_s10,
    output logic [DEMAND_LANES-1:0] filter_demanded_valid_s1,
    output logic [DEMAND_LANES-1:0][VLINE_W-1:0] filter_demanded_vline_s1
);

  localparam int unsigned FILTER_IDX_W = $clog2(DEMAND_FILTER_ENTRIES);

  logic [DEMAND_LANES-1:0] lane_valid_q;
  logic [DEMAND_LANES-1:0][VLINE_W-1:0] lane_vline_q;
  logic [DEMAND_LANES-1:0][LINE_HASH_W-1:0] lane_hash;
  logic wrapped_q;
  logic [DEMAND_FILTER_ENTRIES-1:0] valid;
  logic [DEMAND_FILTER_ENTRIES-1:0][LINE_HASH_W-1:0] hash_q;
  logic [FILTER_IDX_W-1:0] pointer_q;

  // demand port register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= l1_filter_demand_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DEMAND_LANES; lane++) begin
      if (l1_filter_demand_valid_s0[lane]) begin
        lane_vline_q[lane] <= l1_filter_demand_s0[lane].addr[VA_W-1:LINE_OFF_W];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < DEMAND_LANES; lane++) begin
      lane_hash[lane] = cpf_line_hash(lane_vline_q[lane]);
    end
  end

  assign filter_demanded_valid_s1 = lane_valid_q;
  assign filter_demanded_vline_s1 = lane_vline_q;

  // The filter is written in order from entry 0 and never cleared, so an entry is valid once
  // the pointer has passed it.
  always_comb begin
    for (int i = 0; i < DEMAND_FILTER_ENTRIES; i++) begin
      valid[i] = wrapped_q || (FILTER_IDX_W'(i) < pointer_q);
    end
  end

  // lookup
  always_comb begin
    filter_queue_check_hit_s10 = 1'b0;
    for (int i = 0; i < DEMAND_FILTER_ENTRIES; i++) begin
      filter_queue_check_hit_s10 = filter_queue_check_hit_s10 |
          (valid[i] && (hash_q[i] == queue_filter_check_hash_s10));
    end
  end

  // fifo replacement, lane 0 first
  logic [DEMAND_LANES-1:0][FILTER_IDX_W-1:0] write_slot;
  logic [FILTER_IDX_W-1:0] pointer_next;

  always_comb begin
    pointer_next = pointer_q;
    for (int lane = 0; lane < DEMAND_LANES; lane++) begin
      write_slot[lane] = pointer_next;
      pointer_next = pointer_next + FILTER_IDX_W'(lane_valid_q[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrapped_q <= 1'b0;
      pointer_q <= '0;
    end else begin
      wrapped_q <= wrapped_q || (pointer_next < pointer_q);
      pointer_q <= pointer_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DEMAND_LANES; lane++) begin
      if (lane_valid_q[lane]) begin
        hash_q[write_slot[lane]] <= lane_hash[lane];
      end
    end
  end

endmodule
