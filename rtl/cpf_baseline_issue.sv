module cpf_baseline_issue
  import cpf_pkg::*;
#(
    parameter cpf_engine_e ENGINE = ENGINE_STRIDE,
    parameter int unsigned WORK_W = 8,
    parameter int unsigned LANES = DEMAND_LANES,
    parameter int unsigned TRIGGER_STAGE = 3,
    parameter bit LOAD_PROBE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic control_issue_flush_s2,
    input logic [CTX_W-1:0] control_issue_ctx_s2,
    input logic [PRIV_W-1:0] control_issue_priv_s2,

    input logic [LANES-1:0] trigger_issue_valid,
    input logic [LANES-1:0][WORK_W-1:0] trigger_issue_work,
    // read only by an engine that judges its loads
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LANES-1:0] trigger_issue_zero,
    input logic [LANES-1:0][LOAD_ID_W-1:0] trigger_issue_load_id,
    input logic [LANES-1:0][LOAD_PROBE_W-1:0] trigger_issue_probe_count,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [WORK_W-1:0] issue_parent_work,
    input logic [WORK_W-1:0] parent_issue_work_next,
    input logic parent_issue_work_last,
    input logic parent_issue_work_skip,
    input logic [VA_W-LINE_OFF_W-1:0] parent_issue_line,
    input logic [CPC_W-1:0] parent_issue_cpc,
    input logic parent_issue_page_cross,

    output logic issue_arbiter_valid_s8,
    output cpf_candidate_t issue_arbiter_candidate_s8,
    input logic arbiter_issue_ready_s8,

    output logic [LANES-1:0] issue_parent_probe,
    output logic [LANES-1:0] issue_parent_probe_write,
    output logic [LANES-1:0][LOAD_PROBE_W-1:0] issue_parent_probe_count,

    output cpf_events_t issue_parent_events
);

  localparam int unsigned LANE_IDX_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned STALE_CYCLES = (TRIGGER_STAGE > 3) ? TRIGGER_STAGE - 3 : 0;

  logic [CTX_W-1:0] last_ctx_q;
  logic [PRIV_W-1:0] last_priv_q;
  logic context_drop;
  logic trigger_stale;
  logic [LANES-1:0] push_valid;
  logic [LANES-1:0] trigger_silenced;

  logic [LANES-1:0] push_ready;
  logic [LANES-1:0] pop_valid;
  logic [LANES-1:0] pop_ready;
  logic [LANES-1:0][WORK_W-1:0] pop_entry;
  logic [LANES-1:0] fifo_count;

  logic work_valid_q;
  logic [WORK_W-1:0] work_q;
  logic [LANE_IDX_W-1:0] lane_pointer_q;
  logic output_valid_q;
  cpf_candidate_t output_candidate_q;

  logic output_free;
  logic work_step;
  logic work_emit;
  logic work_done;
  logic work_load;
  logic [LANE_IDX_W-1:0] load_lane;
  logic load_found;

  // context and privilege of every buffered trigger
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ctx_q  <= '0;
      last_priv_q <= '0;
    end else begin
      last_ctx_q  <= control_issue_ctx_s2;
      last_priv_q <= control_issue_priv_s2;
    end
  end

  // Every buffered trigger was tagged with last cycle's context, because any earlier change
  // already emptied the buffers, so one compare covers all of them.
  assign context_drop = control_issue_flush_s2 || (control_issue_ctx_s2 != last_ctx_q) ||
      (control_issue_priv_s2 != last_priv_q);

  // A trigger that enters after stage 3 can belong to an access sampled before the edge of a
  // change and still miss the clear of the buffers, so such triggers are dropped on entry.
  if (STALE_CYCLES > 0) begin : g_stale
    logic [STALE_CYCLES-1:0] drop_history_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_history_q <= '0;
      end else begin
        drop_history_q[0] <= context_drop;
        for (int cycle = 1; cycle < STALE_CYCLES; cycle++) begin
          drop_history_q[cycle] <= drop_history_q[cycle-1];
        end
      end
    end

    assign trigger_stale = |drop_history_q;
  end else begin : g_no_stale
    assign trigger_stale = 1'b0;
  end

  // load judgement
  // The judgement belongs to cycle t+2 of the access, where the counter and the probe count of
  // its load were read, so only the stale drop keeps a trigger unjudged. A context event of this
  // cycle came later and drops a judged trigger, unless the judgement silenced it. The judgement
  // comes before the lane buffer, so a probe that then finds its buffer full is counted full.
  // Lane 0 is judged first.
  if (LOAD_PROBE) begin : g_probe
    logic [LANES-1:0] judged;

    assign judged = trigger_issue_valid & ~{LANES{trigger_stale}} & trigger_issue_zero;

    // a judged lane hands the count it leaves to the later lanes of the same load
    always_comb begin
      logic [LANES-1:0][LOAD_PROBE_W-1:0] seen;
      seen = trigger_issue_probe_count;
      trigger_silenced = '0;
      issue_parent_probe = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        issue_parent_probe_count[lane] = (&seen[lane]) ? '0 : seen[lane] + 1'b1;
        if (judged[lane]) begin
          issue_parent_probe[lane] = &seen[lane];
          trigger_silenced[lane]   = !(&seen[lane]);
          for (int later = lane + 1; later < LANES; later++) begin
            if (trigger_issue_load_id[later] == trigger_issue_load_id[lane]) begin
              seen[later] = issue_parent_probe_count[lane];
            end
          end
        end
      end
    end

    assign issue_parent_probe_write = judged;
  end else begin : g_no_probe
    assign trigger_silenced = '0;
    assign issue_parent_probe = '0;
    assign issue_parent_probe_write = '0;
    assign issue_parent_probe_count = '0;
  end

  // trigger buffers
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cpf_fifo #(
        .WIDTH(WORK_W),
        .DEPTH(1)
    ) u_trigger_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .clear(context_drop),
        .push_valid(push_valid[lane]),
        .push_ready(push_ready[lane]),
        .push_data(trigger_issue_work[lane]),
        .pop_valid(pop_valid[lane]),
        .pop_ready(pop_ready[lane]),
        .pop_data(pop_entry[lane]),
        .count(fifo_count[lane])
    );

    assign push_valid[lane] = trigger_issue_valid[lane] && !trigger_stale &&
        !trigger_silenced[lane];
    assign pop_ready[lane] = work_load && (load_lane == LANE_IDX_W'(lane));
  end

  // round robin between lanes
  always_comb begin
    load_lane  = lane_pointer_q;
    load_found = 1'b0;
    for (int offset = 0; offset < LANES; offset++) begin
      int unsigned candidate;
      candidate = int'(lane_pointer_q) + offset;
      if (candidate >= LANES) begin
        candidate = candidate - LANES;
      end
      if (!load_found && pop_valid[candidate]) begin
        load_lane  = LANE_IDX_W'(candidate);
        load_found = 1'b1;
      end
    end
  end

  // working trigger
  // a skipped candidate steps the trigger without waiting for the arbiter
  assign output_free = !output_valid_q || arbiter_issue_ready_s8;
  assign work_step   = work_valid_q && (parent_issue_work_skip || output_free) && !context_drop;
  assign work_emit   = work_step && !parent_issue_work_skip;
  assign work_done   = work_step && parent_issue_work_last;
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
    end else if (work_step) begin
      work_q <= parent_issue_work_next;
    end
  end

  assign issue_parent_work = work_q;

  // presented candidate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= 1'b0;
    end else if (work_emit) begin
      output_valid_q <= 1'b1;
    end else if (context_drop || arbiter_issue_ready_s8) begin
      output_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (work_emit) begin
      output_candidate_q <= '0;
      output_candidate_q.addr <= {parent_issue_line, {LINE_OFF_W{1'b0}}};
      output_candidate_q.engine <= ENGINE;
      output_candidate_q.level <= LEVEL_L1;
      output_candidate_q.trigger_cpc <= parent_issue_cpc;
      output_candidate_q.page_cross <= parent_issue_page_cross;
      output_candidate_q.ctx <= control_issue_ctx_s2;
      output_candidate_q.priv <= control_issue_priv_s2;
      output_candidate_q.trigger <= TRIGGER_BASELINE;
    end
  end

  assign issue_arbiter_valid_s8 = output_valid_q;
  assign issue_arbiter_candidate_s8 = output_candidate_q;

  // drop counts
  always_comb begin
    int unsigned full_drops;
    int unsigned flushed;
    full_drops = 0;
    flushed = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (trigger_issue_valid[lane] && !trigger_silenced[lane]) begin
        if (context_drop || trigger_stale) begin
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
      flushed += int'(output_valid_q && !arbiter_issue_ready_s8);
    end
    issue_parent_events = '0;
    issue_parent_events[EV_ENGINE_FULL] = EVENT_INC_W'(full_drops);
    issue_parent_events[EV_FLUSHED] = EVENT_INC_W'(flushed);
    issue_parent_events[EV_LOAD_SILENCED] = EVENT_INC_W'($countones(trigger_silenced));
  end

endmodule
