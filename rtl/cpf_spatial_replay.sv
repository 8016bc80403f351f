module cpf_spatial_replay
  import cpf_pkg::*;
#(
    parameter int unsigned LANES = 2,
    localparam int unsigned REGION_OFF_W = $clog2(SPATIAL_REGION_LINES),
    localparam int unsigned REGION_SHIFT = LINE_OFF_W + REGION_OFF_W
) (
    input logic clk,
    input logic rst_n,
    input logic control_replay_flush_s2,
    input logic [CTX_W-1:0] control_replay_ctx_s2,
    input logic [PRIV_W-1:0] control_replay_priv_s2,

    input logic [LANES-1:0] table_replay_valid_s3,
    input logic [LANES-1:0][VA_W-REGION_SHIFT-1:0] table_replay_region_s3,
    input logic [LANES-1:0][SPATIAL_REGION_LINES-1:0] table_replay_mask_s3,
    input logic [LANES-1:0][CPC_W-1:0] table_replay_cpc_s3,

    output logic replay_arbiter_valid_s8,
    output cpf_candidate_t replay_arbiter_candidate_s8,
    input logic arbiter_replay_ready_s8,

    output cpf_events_t replay_parent_events
);

  typedef struct packed {
    logic [VA_W-REGION_SHIFT-1:0] region;
    logic [SPATIAL_REGION_LINES-1:0] mask;
    logic [CPC_W-1:0] cpc;
  } replay_t;

  localparam int unsigned REPLAY_W = $bits(replay_t);
  localparam int unsigned LANE_IDX_W = (LANES > 1) ? $clog2(LANES) : 1;

  logic [CTX_W-1:0] last_ctx_q;
  logic [PRIV_W-1:0] last_priv_q;
  logic context_drop;

  replay_t [LANES-1:0] push_entry;
  logic [LANES-1:0] push_ready;
  logic [LANES-1:0] pop_valid;
  logic [LANES-1:0] pop_ready;
  replay_t [LANES-1:0] pop_entry;
  logic [LANES-1:0] fifo_count;

  logic work_valid_q;
  replay_t work_q;
  logic [LANE_IDX_W-1:0] lane_pointer_q;
  logic output_valid_q;
  cpf_candidate_t output_candidate_q;

  logic output_free;
  logic work_emit;
  logic work_done;
  logic work_load;
  logic [LANE_IDX_W-1:0] load_lane;
  logic load_found;
  logic [REGION_OFF_W-1:0] next_line;
  logic [SPATIAL_REGION_LINES-1:0] next_bit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ctx_q  <= '0;
      last_priv_q <= '0;
    end else begin
      last_ctx_q  <= control_replay_ctx_s2;
      last_priv_q <= control_replay_priv_s2;
    end
  end

  // Every buffered replay was tagged with last cycle's context, because any earlier change
  // already emptied the buffers, so one compare covers all of them.
  assign context_drop = control_replay_flush_s2 || (control_replay_ctx_s2 != last_ctx_q) ||
      (control_replay_priv_s2 != last_priv_q);

  // replay buffers
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign push_entry[lane] = '{
            region: table_replay_region_s3[lane],
            mask: table_replay_mask_s3[lane],
            cpc: table_replay_cpc_s3[lane]
        };

    cpf_fifo #(
        .WIDTH(REPLAY_W),
        .DEPTH(1)
    ) u_replay_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .clear(context_drop),
        .push_valid(table_replay_valid_s3[lane]),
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

  // lowest line first
  always_comb begin
    next_line = '0;
    for (int line = SPATIAL_REGION_LINES - 1; line >= 0; line--) begin
      if (work_q.mask[line]) begin
        next_line = REGION_OFF_W'(line);
      end
    end
    next_bit = '0;
    next_bit[next_line] = 1'b1;
  end

  assign output_free = !output_valid_q || arbiter_replay_ready_s8;
  assign work_emit   = work_valid_q && output_free && !context_drop;
  assign work_done   = work_emit && ((work_q.mask & ~next_bit) == '0);
  assign work_load   = load_found && (!work_valid_q || work_done) && !context_drop;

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
      work_q.mask <= work_q.mask & ~next_bit;
    end
  end

  // presented candidate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= 1'b0;
    end else if (work_emit) begin
      output_valid_q <= 1'b1;
    end else if (context_drop || arbiter_replay_ready_s8) begin
      output_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (work_emit) begin
      output_candidate_q <= '0;
      output_candidate_q.addr <= {work_q.region, next_line, {LINE_OFF_W{1'b0}}};
      output_candidate_q.engine <= ENGINE_SPATIAL;
      output_candidate_q.level <= LEVEL_L1;
      output_candidate_q.trigger_cpc <= work_q.cpc;
      output_candidate_q.ctx <= control_replay_ctx_s2;
      output_candidate_q.priv <= control_replay_priv_s2;
      output_candidate_q.trigger <= TRIGGER_BASELINE;
    end
  end

  assign replay_arbiter_valid_s8 = output_valid_q;
  assign replay_arbiter_candidate_s8 = output_candidate_q;

  // drop counts
  always_comb begin
    int unsigned full_drops;
    int unsigned flushed;
    full_drops = 0;
    flushed = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (table_replay_valid_s3[lane]) begin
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
      flushed += int'(output_valid_q && !arbiter_replay_ready_s8);
    end
    replay_parent_events = '0;
    replay_parent_events[EV_ENGINE_FULL] = EVENT_INC_W'(full_drops);
    replay_parent_events[EV_FLUSHED] = EVENT_INC_W'(flushed);
  end

endmodule
