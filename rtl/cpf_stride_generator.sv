module cpf_stride_generator
  import cpf_pkg::*;
#(
    parameter cpf_engine_e ENGINE = ENGINE_STRIDE,
    parameter int unsigned STEP_W = 16,
    parameter int unsigned LANES  = 2
) (
    input logic clk,
    input logic rst_n,
    input logic control_generator_flush_s2,
    input logic [CTX_W-1:0] control_generator_ctx_s2,
    input logic [PRIV_W-1:0] control_generator_priv_s2,

    input logic [LANES-1:0] trigger_generator_valid_s4,
    input logic [LANES-1:0][VA_W-1:0] trigger_generator_addr_s4,
    input logic [LANES-1:0][STEP_W-1:0] trigger_generator_step_s4,
    input logic [LANES-1:0][DEGREE_W-1:0] trigger_generator_count_s4,
    input logic [LANES-1:0][CPC_W-1:0] trigger_generator_cpc_s4,
    input logic [LANES-1:0] trigger_generator_crossed_s4,

    output logic generator_arbiter_valid_s8,
    output cpf_candidate_t generator_arbiter_candidate_s8,
    input logic arbiter_generator_ready_s8,

    output cpf_events_t generator_parent_events
);

  typedef struct packed {
    logic [VA_W-1:0] addr;
    logic [STEP_W-1:0] step;
    logic [DEGREE_W-1:0] count;
    logic [CPC_W-1:0] cpc;
    logic crossed;
  } work_t;

  localparam int unsigned WORK_W = $bits(work_t);
  localparam int unsigned LANE_IDX_W = (LANES > 1) ? $clog2(LANES) : 1;

  logic [CTX_W-1:0] last_ctx_q;
  logic [PRIV_W-1:0] last_priv_q;
  logic context_drop;

  work_t [LANES-1:0] push_entry;
  logic [LANES-1:0] push_ready;
  logic [LANES-1:0] pop_valid;
  logic [LANES-1:0] pop_ready;
  work_t [LANES-1:0] pop_entry;
  logic [LANES-1:0] fifo_count;

  logic work_valid_q;
  work_t work_q;
  logic [LANE_IDX_W-1:0] lane_pointer_q;
  logic output_valid_q;
  cpf_candidate_t output_candidate_q;

  logic output_free;
  logic work_emit;
  logic work_done;
  logic work_load;
  logic [LANE_IDX_W-1:0] load_lane;
  logic load_found;
  // only the carry into the page number is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAGE_OFF_W+STEP_W-1:0] next_page_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic next_crossed;

  // context and privilege of every buffered trigger
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ctx_q  <= '0;
      last_priv_q <= '0;
    end else begin
      last_ctx_q  <= control_generator_ctx_s2;
      last_priv_q <= control_generator_priv_s2;
    end
  end

  // Every buffered trigger was tagged with last cycle's context, because any earlier change
  // already emptied the buffers, so one compare covers all of them.
  assign context_drop = control_generator_flush_s2 ||
      (control_generator_ctx_s2 != last_ctx_q) || (control_generator_priv_s2 != last_priv_q);

  // trigger buffers
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign push_entry[lane] = '{
            addr: trigger_generator_addr_s4[lane],
            step: trigger_generator_step_s4[lane],
            count: trigger_generator_count_s4[lane],
            cpc: trigger_generator_cpc_s4[lane],
            crossed: trigger_generator_crossed_s4[lane]
        };

    cpf_fifo #(
        .WIDTH(WORK_W),
        .DEPTH(1)
    ) u_trigger_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .clear(context_drop),
        .push_valid(trigger_generator_valid_s4[lane]),
        .push_ready(push_ready[lane]),
        .push_data(push_entry[lane]),
        .pop_valid(pop_valid[lane]),
        .pop_ready(pop_ready[lane]),
        .pop_data(pop_entry[lane]),
        .count(fifo_count[lane])
    );

    assign pop_ready[lane] = work_load && (load_lane == LANE_IDX_W'(lane));
  end

  // round robin between lanes
  always_comb begin
    load_lane  = lane_pointer_q;
    load_found = 1'b0;
    for (int offset = 0; offset < LANES; offset++) begin
      int unsigned candidate;
      candidate = int'(lane_pointer_q) + offset;
      if (candidate >= LANES) candidate = candidate - LANES;
      if (!load_found && pop_valid[candidate]) begin
        load_lane  = LANE_IDX_W'(candidate);
        load_found = 1'b1;
      end
    end
  end

  // working trigger
  assign output_free = !output_valid_q || arbiter_generator_ready_s8;
  assign work_emit = work_valid_q && output_free && !context_drop;
  assign work_done = work_emit && (work_q.count == 1);
  assign work_load = load_found && (!work_valid_q || work_done) && !context_drop;

  // steps keep one sign, so a candidate past the trigger page means every later one is too
  assign next_page_offset = {{STEP_W{1'b0}}, work_q.addr[PAGE_OFF_W-1:0]} +
      {{PAGE_OFF_W{work_q.step[STEP_W-1]}}, work_q.step};
  assign next_crossed = work_q.crossed || (next_page_offset[PAGE_OFF_W+STEP_W-1:PAGE_OFF_W] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_valid_q   <= 1'b0;
      lane_pointer_q <= '0;
    end else if (context_drop) begin
      work_valid_q <= 1'b0;
    end else if (work_load) begin
      work_valid_q   <= 1'b1;
      lane_pointer_q <= (int'(load_lane) == LANES - 1) ? '0 : load_lane + 1'b1;
    end else if (work_done) begin
      work_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (work_load) begin
      work_q <= pop_entry[load_lane];
    end else if (work_emit) begin
      work_q.addr <= work_q.addr + {{(VA_W - STEP_W) {work_q.step[STEP_W-1]}}, work_q.step};
      work_q.count <= work_q.count - 1'b1;
      work_q.crossed <= next_crossed;
    end
  end

  // presented candidate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= 1'b0;
    end else if (work_emit) begin
      output_valid_q <= 1'b1;
    end else if (context_drop || arbiter_generator_ready_s8) begin
      output_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (work_emit) begin
      output_candidate_q <= '0;
      output_candidate_q.addr <= {work_q.addr[VA_W-1:LINE_OFF_W], {LINE_OFF_W{1'b0}}};
      output_candidate_q.engine <= ENGINE;
      output_candidate_q.level <= LEVEL_L1;
      output_candidate_q.trigger_cpc <= work_q.cpc;
      output_candidate_q.page_cross <= work_q.crossed;
      output_candidate_q.ctx <= control_generator_ctx_s2;
      output_candidate_q.priv <= control_generator_priv_s2;
      output_candidate_q.trigger <= TRIGGER_BASELINE;
    end
  end

  assign generator_arbiter_valid_s8 = output_valid_q;
  assign generator_arbiter_candidate_s8 = output_candidate_q;

  // drop counts
  always_comb begin
    int unsigned full_drops;
    int unsigned flushed;
    full_drops = 0;
    flushed = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (trigger_generator_valid_s4[lane]) begin
        if (context_drop) begin
          flushed++;
        end else if (!push_ready[lane]) begin
          full_drops++;
        end
      end
      if (context_drop) begin
        flushed += int'(fifo_count[lane]);
      end
    end
    if (context_drop) begin
      flushed += int'(work_valid_q);
      flushed += int'(output_valid_q && !arbiter_generator_ready_s8);
    end
    generator_parent_events = '0;
    generator_parent_events[EV_ENGINE_FULL] = EVENT_INC_W'(full_drops);
    generator_parent_events[EV_FLUSHED] = EVENT_INC_W'(flushed);
  end

endmodule
